.. list-table::
   :header-rows: 1
   :widths: 14 22 8 12 44

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x0000
     - ``PSFP_STATUS``
     - RO
     - 1
     - Bit 0: the filter, meter or stream gate tables are being cleared after
       reset.
   * - 0x1000 + 0x40 g
     - ``SGATE_CTRL``
     - RW
     - 0
     - Bit 0: gate enabled. While clear the gate is open. Bit 1: closed due to
       invalid receive enable. Bit 2: closed due to octets exceeded enable.
       Bit 8: admin gate state before the list starts (1 open). Bit 31:
       configuration change, self-clearing, reads 0.
   * - 0x1004 + 0x40 g
     - ``SGATE_STATUS``
     - W1C
     - 0x1
     - Bit 0: operational gate state (RO). Bit 1: closed due to invalid
       receive latch. Bit 2: closed due to octets exceeded latch. Bit 3:
       configuration change pending (RO). Bit 4: configuration error, the last
       change was refused. Writing 1 clears bits 1, 2 and 4.
   * - 0x1008 + 0x40 g
     - ``SGATE_ADMIN_BASE_LO``
     - RW
     - 0
     - Admin base time, nanoseconds, bits 31:0.
   * - 0x100C + 0x40 g
     - ``SGATE_ADMIN_BASE_HI``
     - RW
     - 0
     - Admin base time, nanoseconds, bits 63:32.
   * - 0x1010 + 0x40 g
     - ``SGATE_ADMIN_CYCLE``
     - RW
     - 0
     - Admin cycle time, nanoseconds.
   * - 0x1014 + 0x40 g
     - ``SGATE_ADMIN_EXTENSION``
     - RW
     - 0
     - Admin cycle time extension, nanoseconds.
   * - 0x1018 + 0x40 g
     - ``SGATE_ADMIN_LENGTH``
     - RW
     - 0
     - Bits 4:0: entries in the admin list, 1 to 16.
   * - 0x101C + 0x40 g
     - ``SGATE_DROPS``
     - RW
     - 0
     - Frames dropped at this gate, wrapping at 2\ :sup:`32`. A write of any
       value clears it. The write acts when at least one byte is strobed,
       and a write with no strobed byte changes nothing.
   * - 0x1020 + 0x40 g
     - ``SGATE_OPER_BASE_LO``
     - RO
     - 0
     - Operational base time, bits 31:0.
   * - 0x1024 + 0x40 g
     - ``SGATE_OPER_BASE_HI``
     - RO
     - 0
     - Operational base time, bits 63:32.
   * - 0x1028 + 0x40 g
     - ``SGATE_OPER_CYCLE``
     - RO
     - 0
     - Operational cycle time.
   * - 0x102C + 0x40 g
     - ``SGATE_OPER_LENGTH``
     - RO
     - 0
     - Entries in the operational list.
   * - 0x1030 + 0x40 g
     - ``SGATE_CHANGE_LO``
     - RO
     - 0
     - Time of the pending or last configuration change, bits 31:0.
   * - 0x1034 + 0x40 g
     - ``SGATE_CHANGE_HI``
     - RO
     - 0
     - Time of the pending or last configuration change, bits 63:32.

Gate g is 0 to 31. A configuration change is refused, and sets bit 4 of
``SGATE_STATUS``, when the admin length is 0 or above 16, the admin cycle
time is below 160 ns, or a change of the gate is already pending. Writes to
the operational registers are refused. Bits 1, 2 and 4 of ``SGATE_STATUS``
drive interrupt source 4. The filters, meters and gate lists are reached through
the table commands (``TBL_FILTER``, ``TBL_METER``, ``TBL_SGATE_LIST``). Every
other offset is unmapped.
