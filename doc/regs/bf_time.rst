.. list-table:: Time registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``PHC_NS_LO``
     - R
     - 0
     - PHC nanoseconds, bits 31:0. The read captures bits 63:32 for ``PHC_NS_HI``.
   * - 0x004
     - ``PHC_NS_HI``
     - R
     - 0
     - PHC nanoseconds, bits 63:32
   * - 0x008
     - ``SNAPSHOT``
     - RW
     - 0
     - A write with bit 0 set copies the PHC (nanoseconds and fraction) of the write cycle into the snapshot registers. Reads return 0.
   * - 0x010
     - ``SNAP_NS_LO``
     - R
     - 0
     - snapshot nanoseconds, bits 31:0
   * - 0x014
     - ``SNAP_NS_HI``
     - R
     - 0
     - snapshot nanoseconds, bits 63:32
   * - 0x018
     - ``SNAP_FRAC``
     - R
     - 0
     - snapshot fraction, in units of 2^-32 ns
   * - 0x020
     - ``INC_FRAC``
     - RW
     - 0x33333333
     - fraction of the increment, in units of 2^-32 ns. Held until ``INC_NS`` is written.
   * - 0x024
     - ``INC_NS``
     - RW
     - 3
     - whole nanoseconds of the increment, 0 to 15 (larger values are refused). A write applies ``INC_NS`` and ``INC_FRAC`` together as the new rate.
   * - 0x028
     - ``STEP_LO``
     - RW
     - 0
     - phase step, bits 31:0. Held until ``STEP_HI`` is written.
   * - 0x02C
     - ``STEP_HI``
     - RW
     - 0
     - phase step, bits 63:32. A write adds the signed 64-bit step to the PHC.
   * - 0x030
     - ``SET_FRAC``
     - RW
     - 0
     - fraction of the new time. Held until ``SET_NS_HI`` is written.
   * - 0x034
     - ``SET_NS_LO``
     - RW
     - 0
     - new time in nanoseconds, bits 31:0. Held until ``SET_NS_HI`` is written.
   * - 0x038
     - ``SET_NS_HI``
     - RW
     - 0
     - new time in nanoseconds, bits 63:32. A write loads the PHC with ``SET_NS_HI``, ``SET_NS_LO`` and ``SET_FRAC``.
   * - 0x040
     - ``RX_CAPTURE_DELAY``
     - RW
     - 18
     - bits 7:0, receive capture-path delay in quarter ticks (0.8 ns), added to every receive capture.
   * - 0x044
     - ``TX_CAPTURE_DELAY``
     - RW
     - 34
     - bits 7:0, transmit capture-path delay in quarter ticks, added to every transmit capture.
   * - 0x048
     - ``RX_CLAMPED``
     - R
     - 0
     - receive captures mapped by a fallback of section Timestamps (wraps)
   * - 0x04C
     - ``TX_CLAMPED``
     - R
     - 0
     - transmit captures mapped by a fallback of section Timestamps (wraps)
   * - 0x060
     - ``PPS_CONTROL``
     - RW
     - 0
     - bit 0, PPS enable.
   * - 0x064
     - ``PPS_WIDTH``
     - RW
     - 0
     - pulse width in nanoseconds
   * - 0x068
     - ``PPS_PERIOD``
     - RW
     - 0
     - pulse period in nanoseconds
   * - 0x070
     - ``PPS_TARGET_LO``
     - RW
     - 0
     - next rising edge time, bits 31:0. A write is held until ``PPS_TARGET_HI`` is written. A read returns the current target and captures bits 63:32 for ``PPS_TARGET_HI``.
   * - 0x074
     - ``PPS_TARGET_HI``
     - RW
     - 0
     - next rising edge time, bits 63:32. A write loads the target and arms the output.
   * - 0x080
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - interrupt causes, bit 0 two-step drop, bit 1 PPS rising edge, bit 2 capture mapped by a fallback. Writing 1 clears a bit.
   * - 0x084
     - ``IRQ_MASK``
     - RW
     - 0
     - bits 2:0, a set bit passes the matching cause to bit 1 (time) of the global ``IRQ_STATUS``.
   * - 0x100 + 8p
     - ``RX_LATENCY[p]``
     - RW
     - 0
     - receive latency of port p (0 to 7), signed nanoseconds, added to its receive timestamps
   * - 0x104 + 8p
     - ``TX_LATENCY[p]``
     - RW
     - 0
     - transmit latency of port p, signed nanoseconds, added to its transmit timestamps
   * - 0x140 + 8p
     - ``TXTS_LEVEL[p]``
     - R
     - 0
     - bits 2:0, records of port p waiting in its two-step queue (0 to 4)
   * - 0x144 + 8p
     - ``TXTS_DROPS[p]``
     - R
     - 0
     - transmit timestamps of port p dropped because its two-step queue was full (wraps)

A write to ``INC_NS``, ``STEP_HI``, ``SET_NS_HI`` or ``PPS_TARGET_HI`` acts
with the word merged from its strobed bytes when at least one byte is
strobed, and a write with no strobed byte changes nothing.
