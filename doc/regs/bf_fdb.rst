.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x0000
     - ``FDB_AGE_INTERVAL``
     - RW
     - 0
     - Local ticks (core cycles) between the aging visits of two buckets.
       0 stops aging. How long a pass takes is given in Forwarding.
   * - 0x0004
     - ``FDB_LEARNED``
     - RO
     - 0
     - Addresses inserted by learning, wrapping at 2\ :sup:`32`.
   * - 0x0008
     - ``FDB_MOVED``
     - RO
     - 0
     - Dynamic entries whose destination was changed by learning.
   * - 0x000C
     - ``FDB_AGED``
     - RO
     - 0
     - Dynamic entries removed by aging.

Every other offset is unmapped. For a pass of 300 s at 312.5 MHz with 2,048
buckets, ``FDB_AGE_INTERVAL`` is 45,776,367.
