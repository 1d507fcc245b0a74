Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show, and a second reading added cases 11 to 15. Each row gives the failing
case, its severity, the fix now in the design and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A cut-through frame gets no admitted copy, or its only started copy is
       released by a transmit reset, while its cells are still written. The
       splice uses a stale tail and corrupts the free list.
     - high
     - The receive context holds its own reference until it has published
       tail and status.
     - ``unit-buf_path``, ``unit-psfp_meter``, ``top-dr_ct_no_copy``,
       ``top-uc5_babbler_ct``, ``make model``, ``make formal``
   * - 2
     - A split stream goes cut-through to two idle ports, whose last-cell
       decrements of one head come a cycle apart and both read the old
       count. The frame leaks.
     - high
     - One read-modify-write pipeline takes every count update, merges
       same-cycle updates and forwards writes in flight.
     - ``unit-qm_refcount``, ``top-dr_multicast_ct``, ``make model``,
       ``make formal``
   * - 3
     - A transmit reset clears only the read pointer of a clock-crossing
       FIFO, and the MAC sends stale words. Core and receive resets show the
       mirror cases.
     - high
     - ``bf_cdc_fifo`` has a reset handshake, and both sides hold until both
       pointers are cleared.
     - ``unit-cdc_fifo``, ``unit-mac_tx_core_reset``, ``top-reset_rx``,
       ``top-reset_tx``, ``top-reset_core``, ``top-dr_reset_first_cycle``
   * - 4
     - A cut-through preemptable frame is preempted on the ingress wire by a
       long express frame, or a host frame loses ``tvalid``. The egress copy
       underruns.
     - high
     - Frames on preemptable contexts with receive preemption active, and
       host frames, are store-and-forward.
     - ``unit-mac_preempt``, ``top-host_inject``, ``top-uc2_preempt`` (no
       stomped copy across the bridge pair)
   * - 5
     - After a backward PHC step, a frame's receive time is compared with a
       gate change of the old time base and is gated or steered wrongly.
     - high
     - Gate engines record the local tick of each change, and frames carry
       their receive tick.
     - ``unit-sched_gate``, ``unit-sched_port``, ``top-sched_dr_step_cqf``,
       ``top-psfp_gate_step``
   * - 6
     - A babbling talker's oversize cut-through frames pass the maximum SDU
       check and the meter, because the header pass has no length.
     - high
     - The writer enforces the returned maximum SDU. Meters and ATS charge
       the filter's maximum SDU for an unknown length.
     - ``unit-psfp_sdu``, ``unit-buf_path``, ``unit-psfp_meter``,
       ``unit-sched_ats``, ``top-dr_sdu_late_ct``, ``top-dr_babbler_ct``,
       ``top-psfp_meter_ct``, ``top-uc5_babbler_ct``. ATS with an unknown
       length is not tested at the top level.
   * - 7
     - 64-byte cut-through frames behind a closed gate are charged as maximum
       frames, and admission refuses frames at 4 % buffer use.
     - high
     - Each slice trims a copy's charge to the actual cell count at the
       writer's release.
     - ``unit-qm_queues``, ``top-dr_trim``, ``top-sched_dr_gate_trim``
   * - 8
     - With eight ports of preemptable minimum frames, an express header
       waits 18 to 34 cycles in a flat round robin.
     - high
     - A two-level arbiter serves express contexts first, and express goes
       first on the write and read slots.
     - ``unit-arb``, ``unit-parse_sid``, ``unit-buf_path``,
       ``unit-mac_preempt``, ``top-uc2_preempt``, ``top-pre_sweep``
   * - 9
     - A link write for every cell plus the splices needs about 10.8 link
       writes per revolution with 69-byte frames on eight ports.
     - high
     - A cell's link is written only with the next cell of its frame, and
       the splice writes only the old tail's link.
     - ``top-line_rate``, ``top-dr_line_rate_69_ct``, the splice queue
       assertion, ``make formal``
   * - 10
     - A 64-bit gate compare over two stages with a registered output lands
       a change two or three cycles late.
     - high
     - Changes are compared against a look-ahead PHC, so they land in the
       first cycle at or after their time.
     - ``unit-time_phc``, ``unit-sched_gate``, ``unit-sched_port``,
       ``make formal``, ``top-sched_uc3_gates``
   * - 11
     - A servo trims the rate in mid-cycle. If an increment write froze the
       lists until the next cycle boundary, a later window would be lost.
     - high
     - The look-ahead is accumulated with the PHC's increment, so only a
       step or a set holds the gates.
     - ``unit-time_phc``, ``unit-sched_gate`` (trims of up to 5 %)
   * - 12
     - A 90-byte cut-through frame with a 72-byte limit ends before its beat
       reaches the filter, and the returned limit hits the context's next
       frame.
     - high
     - The buffer stage decides atomically whether the frame has ended and
       checks an ended frame against the limit in its beat. A limit never
       outlives its frame.
     - ``unit-buf_path``, ``top-dr_sdu_late_ct``
   * - 13
     - 1,024 MAC-keyed streams fill two ways of 1,024 slots to 50 %, where a
       random key set fails to place about one time in five.
     - high
     - Ways of 2,048 entries and an eight-entry stash searched in parallel.
     - ``unit-parse_sid``, ``top-pipe_stream_1024``
   * - 14
     - Eight ports of 64-byte cut-through frames need set, release and
       decrement per frame, 357 M updates/s against one per core cycle, and
       the release can overtake the set.
     - high
     - An ended frame's count is set without the writer's reference and
       gets no release, and a release always follows its set.
     - ``unit-qm_refcount``, ``unit-buf_path``, ``top-dr_line_rate_69_ct``,
       ``make model``
   * - 15
     - A 123-byte preemptable frame starts because its first fragment fits,
       but it cannot be split and overruns the close by 59 bytes.
     - medium
     - A frame the MAC cannot cut (every frame under 128 bytes, as cuts fall
       on 8-byte multiples) must fit whole, a cut frame needs room for a
       68-byte first fragment, and an unknown length room for 127 bytes.
     - ``unit-sched_port``, ``top-pre_guard_band``

Found after the reviews
-----------------------

These cases were found by reasoning and by tests once the design ran at the
top level.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - A short cut-through frame's learn request waits for the end notice,
       the next record of the context passes the lookup first, and the
       request is dropped as abandoned.
     - medium
     - Two learn slots per context, each waiting for its release or end
       notice.
     - ``unit-fdb_learn``
   * - 17
     - Eight store-and-forward ports end frames from new sources at once,
       and eight learn requests meet a queue of four.
     - medium
     - The shared learn queue holds sixteen requests.
     - ``unit-fdb_learn``. Not tested at the top level.
   * - 18
     - A unit sends one counter event per cycle while the host polls, each
       read takes a bank cycle, and events are lost after eight reads.
     - medium
     - A host read takes a cycle without a waiting event, or the next after
       16 cycles of waiting.
     - ``unit-csr_counters``, ``unit-csr_axil``
   * - 19
     - Hold cuts a preemptable frame, the backlog drains during the hold, and
       a frame selected at the release runs past its own close behind the
       rest without an overrun count.
     - medium
     - The backlog keeps an express and a preemptable part. The preemptable
       part stands still while hold is high and 8 cycles after, and a rise
       adds 24 bytes.
     - ``unit-sched_port``. ``top-pre_guard_hold`` fails (README).
   * - 20
     - ``PORT_MAX_FRAME`` written under traffic crosses bit by bit, so a
       frame meets a limit never written (1,535 seen as 272).
     - medium
     - Each configuration word crosses whole with a handshake, and a frame
       keeps the values it started with.
     - ``unit-mac_rx``, ``unit-mac_preempt``, ``unit-mac_tx_core_reset``,
       ``top-err_max_frame_crossing``
   * - 21
     - One port's transmit timestamps fill a shared two-step queue of 16 and
       other ports lose their Sync timestamps.
     - low
     - A queue of four records and a drop count per port, records leaving
       in capture order.
     - ``unit-time_map``, ``top-host_backpressure``
   * - 22
     - A stream gate with 200 ns entries changes about seven times before a
       1,518-byte frame's check, and with one previous state kept the frame
       is judged wrongly.
     - high
     - Each stream gate keeps its last 12 changes with their ticks, and an
       age sweep marks old ones.
     - ``unit-psfp_gate``, ``top-psfp_gate_short``, ``top-uc5_babbler``,
       ``top-psfp_gate_step``
   * - 23
     - An express window closes while a preemptable frame is in its first
       64 bytes without hold, and the express frame ends after its close.
     - high
     - With a preemptable class on the port, an express frame's guard band
       adds ``147 + 64 x addFragSize`` bytes, and an express selection onto
       an empty express part adds 24 bytes to the preemptable part.
     - ``unit-sched_port``, ``top-pre_express_guard0`` to ``3``
   * - 24
     - A frame cut twice by hold leaves a rest up to about 240 bytes longer
       than selection counts, and the next frame runs outside its window.
     - medium
     - The MAC reports a frame cut under hold until its last fragment ends,
       and the preemptable context selects nothing meanwhile.
     - ``unit-mac_hold``, ``unit-sched_port``, ``top-pre_hold_rest``
   * - 25
     - ``CNT_TX_HOLD`` read soon after a rise misses it, because the MAC sent
       each count on a scan of 234 pairs (up to 749 ns).
     - low
     - A waiting hold count takes a free scan cycle and is sent within 22
       cycles. The Interface document bounds it at 64 cycles.
     - ``unit-mac_cnt_hold``
   * - 26
     - The buffer runs out of cells inside a cut-through frame. The started
       copy is stomped and its cells come back, but ``CNT_RX_TRUNCATED``
       stays 0, because only the MAC counted truncations.
     - low
     - The receive context counts a frame it cut for want of a cell once the
       frame ends good on the wire.
     - ``unit-buf_path`` (14 cuts uncounted before the fix),
       ``top-err_no_cell``
   * - 27
     - ``bf_sched_port`` laid out alone fails setup by 829.6 ps, because
       ``may_start`` is combinational from the gate states, ``held_rest``,
       the length copy bit, the class contexts and the idle slopes, all
       inputs of the block.
     - medium
     - The gate states, ``held_rest`` and the length copy bit are applied
       in ``bf_sched_select``, and the shaped flag is registered, so every
       output of ``bf_sched_port`` comes from a register. A gate edge still
       reaches the pick in the cycle in which the engine shows it.
     - ``unit-sched_port``, ``unit-sched_select``, ``unit-sched_gate``,
       ``top-sched_uc3_gates``, ``top-cut_through_latency``, layout of
       ``bf_sched_port`` in ``make pnr``
   * - 28
     - ``make synth`` fails setup by 234.6 ps from ``regs.addr`` of
       ``bf_sched`` to ``port_cfg`` (33 levels at the slow corner), through
       the address decode, the write check and the idle slope sum.
     - low
     - The register window registers its address decode, write enable,
       data and strobes before the check and the write, so it answers a
       cycle later.
     - ``unit-sched_port``, ``unit-sched_select``, ``unit-sched_gate``,
       ``make synth``
   * - 29
     - A transmit reset of a port without a gate list discards a copy every
       few cycles, each adding up to 1,542 bytes to the guard band backlog,
       and the 16-bit counters wrap past 65,535 bytes. A gate list set up
       later then sees a wrong backlog.
     - medium
     - A copy selected while ``tx_active`` is low adds nothing to the
       backlog, and ``bf_buf`` registers ``tx_active`` so that its reader
       discards exactly those copies. The backlog adds saturate instead
       of wrapping. Copies of unknown length still count ``M + 20`` bytes
       each and saturate the backlog under short cut-through frames.
     - ``unit-sched_port`` (transmit reset case, which failed on the
       selection model before the fix), ``unit-buf_path``
   * - 30
     - Before a cycle end that is extended to a pending change time ``C``,
       the horizon of a gate that entry 0 keeps open is entry 1 of a cycle
       that never starts instead of ``C``. A 1,518-byte frame that fits
       before ``C`` is held back past the cycle end, and later frames of
       other classes go first.
     - medium
     - The executor flags the first two queued changes whose time is at or
       after ``max(C - extension, T0)``. While a change is pending, a
       flagged cycle end that keeps the gate open gives the horizon ``C``.
     - ``unit-sched_gate`` (directed extended cycle end, which failed
       before the fix), ``unit-sched_port``, ``unit-sched_select``
