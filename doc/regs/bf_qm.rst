.. list-table::
   :header-rows: 1
   :widths: 14 20 8 10 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000 + 0x100 d + 4 c
     - ``QM_CLASS_MIN``
     - RW
     - 32
     - Guaranteed use of class c at destination d, in cells (bits 15:0). 0 is allowed.
   * - 0x020 + 0x100 d + 4 c
     - ``QM_CLASS_MAX``
     - RW
     - 4096
     - Maximum use of class c at destination d, in cells (bits 15:0). 0 is allowed.
   * - 0x040 + 0x100 d
     - ``QM_PORT_MAX``
     - RW
     - 8192
     - Maximum use of destination d, in cells (bits 15:0).
   * - 0x044 + 0x100 d
     - ``QM_PORT_USED``
     - RO
     - 0
     - Cells charged to destination d (bits 19:0).
   * - 0x048 + 0x100 d
     - ``QM_ENTRIES_USED``
     - RO
     - 0
     - Queue entries held by destination d, out of 4,096 (bits 12:0).
   * - 0x060 + 0x100 d + 4 c
     - ``QM_CLASS_USED``
     - RO
     - 0
     - Cells charged to class c at destination d (bits 16:0).
   * - 0x900
     - ``QM_SHARED_SIZE``
     - RW
     - 32768
     - Size of the shared pool, in cells (bits 15:0).
   * - 0x904
     - ``QM_SHARED_USED``
     - RO
     - 0
     - Cells charged to all destinations together (bits 23:0).

Destination d is port 0 to 7, or 8 for the host, and c is the traffic class
0 to 7. The thresholds are read by admission in the cycle after the write.
Every other offset is unmapped.
