.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x00 + 0x4 * p (p = 0 to 7)
     - ``PCP_REMAP``
     - RW
     - 0x00FAC688
     - PCP sent for internal priority k in bits 3k+2:3k (k = 0 to 7), used
       for tags that egress port p inserts or rewrites. A new table applies
       to the copies whose first word enters the egress edit after the
       write.
