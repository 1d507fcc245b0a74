Port p (0 to 7) has a block of registers at 0x000 + 0x100 p, and its two
gate control lists at 0x8000 + 0x1000 p. The rules that these registers
control are in Scheduling rules. Every offset that is not listed is
unmapped. Times are PHC nanoseconds.

.. list-table:: Registers of port p, at 0x000 + 0x100 p
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x00
     - ``SCHED_CLASS_MAP``
     - RW
     - 0x00FAC688
     - Priority to class map. Bits 3k+2:3k hold the traffic class of
       internal priority k. A new map applies to frames that enter the
       scheduler stage in the cycle after the write.
   * - 0x04
     - ``SCHED_GCL_CONTROL``
     - RW
     - 0
     - Write bit 0 as 1 to arm a configuration change. The write is refused
       while a change is pending. Writing 0 does nothing, and a write that
       sets bit 1, 2 or 3 is refused. Read: bit 0 change
       pending, bit 1 change time valid, bit 2 an operational list exists,
       bit 3 gates held after a step until the restart time.
   * - 0x08, 0x0C
     - ``SCHED_ADMIN_BASE_LO``, ``_HI``
     - RW
     - 0
     - Administrative base time, 64 bits.
   * - 0x10
     - ``SCHED_ADMIN_CYCLE``
     - RW
     - 1,000,000
     - Administrative cycle time. Values below 128 are refused.
   * - 0x14
     - ``SCHED_ADMIN_EXTENSION``
     - RW
     - 0
     - Administrative cycle time extension.
   * - 0x18
     - ``SCHED_ADMIN_LENGTH``
     - RW
     - 1
     - Bits 8:0: entries in the administrative list, 1 to ``GCL_ENTRIES``.
       Other values are refused.
   * - 0x20, 0x24
     - ``SCHED_OPER_BASE_LO``, ``_HI``
     - RO
     - 0
     - Base time of the operational list.
   * - 0x28
     - ``SCHED_OPER_CYCLE``
     - RO
     - 0
     - Cycle time of the operational list.
   * - 0x2C
     - ``SCHED_OPER_EXTENSION``
     - RO
     - 0
     - Cycle time extension of the operational list.
   * - 0x30
     - ``SCHED_OPER_LENGTH``
     - RO
     - 0
     - Entries in the operational list.
   * - 0x34, 0x38
     - ``SCHED_CHANGE_TIME_LO``, ``_HI``
     - RO
     - 0
     - Change time of the pending (or the last) configuration change,
       valid while ``SCHED_GCL_CONTROL`` bit 1 is set.
   * - 0x3C
     - ``SCHED_CHANGE_ERRORS``
     - RO
     - 0
     - Configuration changes whose time could not be kept because of a
       phase step or a time set. Wraps at 2^32.
   * - 0x40
     - ``SCHED_HOLD_ADVANCE``
     - RW
     - 0
     - Bits 15:0: time by which ``hold`` rises before a set and hold entry.
   * - 0x44
     - ``SCHED_RELEASE_ADVANCE``
     - RW
     - 0
     - Bits 15:0: time by which ``hold`` falls before a set and release
       entry.
   * - 0x48
     - ``SCHED_CQF``
     - RW
     - 0
     - Bit 0: CQF enabled. Bits 6:4: class ``a``. Bits 10:8: class ``b``.
       A write that enables CQF with ``a`` equal to ``b`` is refused.
   * - 0x4C
     - ``SCHED_GATE_STATUS``
     - RO
     - 0x000000FF
     - Bits 7:0: gate states shown. Bit 8: ``hold``. Bits 23:16: entry of
       the last list change shown.
   * - 0x60 + 4c
     - ``SCHED_IDLE_SLOPE[c]``
     - RW
     - 0
     - Bits 16:0: idle slope of class c in units of 2^-16 of the line rate.
       Zero leaves the class unshaped. A write that takes the port's sum
       above 49,152 is refused.
   * - 0x80 + 4c
     - ``SCHED_OVERRUN[c]``
     - RO
     - 0
     - Frames of class c still being sent when their gate closed. Wraps at
       2^32.
   * - 0xA0 + 4c
     - ``SCHED_CREDIT[c]``
     - RO
     - 0
     - Credit of class c, signed, in units of 2^-16 bit.

.. list-table:: Bridge-wide registers
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x800
     - ``SCHED_SR_CLASS_A_INTERVAL``
     - RW
     - 125,000
     - Measurement interval of SR class A in ns, for software that computes
       idle slopes. The hardware does not use it.
   * - 0x804
     - ``SCHED_SR_CLASS_B_INTERVAL``
     - RW
     - 250,000
     - Measurement interval of SR class B in ns, as above.

A 64-bit value is read low word first, as for every 64-bit register pair.
A read of the low word of ``SCHED_OPER_BASE`` or ``SCHED_CHANGE_TIME`` keeps
the high word in a register of its port until the high word is read, so two
drivers may read the registers of two ports in turn.
Administrative registers and the administrative list of a port are refused
while a change of that port is pending. A write of ``SCHED_IDLE_SLOPE``
takes effect in the cycle after it.

Gate control lists
~~~~~~~~~~~~~~~~~~

Entry e of port p's administrative list is at 0x8000 + 0x1000 p + 8 e, and
of its operational list at 0x8800 + 0x1000 p + 8 e. Entries at or beyond
``GCL_ENTRIES`` are unmapped.

.. list-table:: Gate control list entry
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - 7:0
     - gate states, bit k for class k, 1 is open
   * - 0
     - 9:8
     - operation: 0 set gate states, 1 set and hold MAC, 2 set and release
       MAC
   * - 1
     - 31:0
     - time interval in ns, at least 64

Word 0 is written first and kept in a staging register of its port. The
write of word 1 stores the whole entry, with the word 0 last written to any
entry of the same port. Each port has its own staging register, so entries
of different ports may be written interleaved, for example by two drivers
that program two ports at once. Within one port the two words of an entry
must not be split by a word 0 write to another entry of that port. A word 0
write with operation 3, a word 1 write below 64, a write of either word
with partial strobes and every write to an operational list are refused. Reads
return the stored entry and may take a few cycles. The lists are RAMs and
are not reset, so an entry that was never written reads as an unknown
value.

The two lists of a port are two banks that swap at each configuration
change. After a change the administrative list therefore holds the list
that was operational before it, and software writes the whole
administrative list again before the next change. The administrative base
time, cycle time, extension and length registers keep their values.
