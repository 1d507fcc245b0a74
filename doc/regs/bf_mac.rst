.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000 + 0x100 * p (p = 0 to 7)
     - ``PORT_STATUS``
     - RO
     - 0x0
     - bit 0 receive active (``rx[2p].active``), bit 1 transmit active
       (``tx[2p].active``), bit 2 link seen (a start character received since
       the last receive reset), bit 3 preemption active, bits 5 to 4 verify
       status (0 not verifying, 1 verifying, 2 succeeded, 3 failed, as in
       Frame preemption), other bits 0
   * - 0x800
     - ``HOST_STATUS``
     - RO
     - 0x0
     - bit 0 a host frame is being received on ``s_axis``, bit 1 a record is
       being sent on ``m_axis``, other bits 0
   * - 0x804
     - ``VERIFY_TIME``
     - RW
     - 0x5F5E
     - verify time of the merge sublayer for every port, bits 19 to 0, in
       units of 64 transmit clock cycles (409.6 ns), 1 to 0xFFFFF. The reset
       value is 10.0 ms. A verify that is already waiting keeps the time it
       was sent with.
   * - 0x808
     - ``PREEMPT_EVENT``
     - W1C
     - 0x0
     - bit p is set when the verify status of port p changes, and cleared by
       writing 1 to it. ``IRQ_STATUS`` bit 0 (MAC) follows the OR of bits 7
       to 0. Other bits 0.

A write to a read-only register, a write of 0 to ``VERIFY_TIME``, or a
write to ``VERIFY_TIME`` with ``wstrb`` other than 0xF
answers ``err``. A write to ``PREEMPT_EVENT`` clears the bits set in byte 0
when ``wstrb`` bit 0 is set and is otherwise ignored.
