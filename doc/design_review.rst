Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second review of the plan added five more cases. Each row gives the failing
case, its severity, the fix now in the design, and the test or run that covers
it. "Not covered yet" means that no test of the case runs today, and the case
is then in the README's known issues.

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
       released by a transmit reset, while its cells are still being written.
       The splice uses a stale tail and corrupts the free list.
     - high
     - The receive context holds its own reference until it has published the
       tail and status.
     - ``make unit-buf_path`` (no admitted copy, copy discarded while written), ``make top-dr_ct_no_copy``, ``make model`` (cell ownership), ``make formal``. A meter drop leaves the pipeline like a filter drop, with ``dest`` cleared, and ``make unit-psfp_meter`` checks it. No top-level test drops a cut-through frame at a meter or a stream gate yet.
   * - 2
     - A split stream goes cut-through to two idle ports and their last-cell
       decrements of one head come one cycle apart. Both read the old count,
       the frame leaks and the buffer drains away.
     - high
     - One read-modify-write pipeline takes every count update, merges
       same-cycle updates of one head and forwards writes in flight.
     - ``make unit-qm_refcount``, ``make top-dr_multicast_ct``, ``make model``, ``make formal`` (reference counts)
   * - 3
     - A transmit reset clears only the read pointer of a clock-crossing FIFO,
       and the MAC sends stale words after reset. Core and receive resets show
       the mirror cases.
     - high
     - ``bf_cdc_fifo`` carries a reset handshake, and both sides hold until
       both pointers are cleared.
     - ``make unit-cdc_fifo``, ``make unit-mac_tx_core_reset``, ``make top-reset_rx``, ``make top-reset_tx``, ``make top-reset_core``, ``make top-dr_reset_first_cycle``
   * - 4
     - A preemptable frame is cut through and then preempted on the ingress
       wire by a long express frame, or a host frame loses ``tvalid``. The
       egress copy underruns.
     - high
     - Frames on preemptable contexts with receive preemption active, and host
       frames, are store-and-forward.
     - ``make top-host_inject`` (host frames with ``tvalid`` gaps). ``make unit-mac_preempt`` (reassembled frames only on the preemptable context, express frames between fragments on the express context). ``make top-uc2_preempt``: two bridges back to back with cut-through on every port, express frames of up to 1,518 bytes cutting preemptable frames on the link, every reassembled frame byte for byte at the far end and no stomped copy.
   * - 5
     - After a backward PHC step, a frame's receive time is compared with a
       gate change recorded in the old time base, so it is gated or steered
       to the wrong CQF queue.
     - high
     - Gate engines record the local tick of each change and frames carry the
       tick of their receive capture.
     - ``make unit-sched_gate`` (the tick history of the gate states across
       forward and backward steps), ``make unit-sched_port`` (CQF steering by
       receive tick against the model's history, without a step),
       ``make top-sched_dr_step_cqf`` (backward step during a CQF cycle, steering checked against the receive time).
       ``make top-psfp_gate_step`` (stream gates: a backward step inside an
       open window, the held state until the next cycle start).
   * - 6
     - A babbling talker's oversize cut-through frames pass the maximum SDU
       check and the meter, because the header pass has no length.
     - high
     - The writer enforces the maximum SDU returned by the pipeline. Meters
       and ATS charge the filter's maximum SDU when the length is unknown.
     - ``make unit-psfp_sdu``, ``make unit-buf_path``, ``make unit-psfp_meter``, ``make unit-sched_ats``, ``make top-dr_sdu_late_ct``, ``make top-dr_babbler_ct`` (cut-through babbler: SDU and meter drop counters against the model), ``make top-psfp_meter_ct`` (unknown length charged the maximum SDU), ``make top-uc5_babbler_ct`` (the same with the stream gate). ATS charging of an unknown length is not tested.
   * - 7
     - 64-byte cut-through frames queued behind a closed gate are charged as
       maximum frames, and admission refuses frames at 4 % buffer use.
     - high
     - Each slice trims a copy's charge to the actual cell count at the
       writer's release.
     - ``make unit-qm_queues`` (trims), ``make top-dr_trim``, ``make top-sched_dr_gate_trim`` (class 0 gate held closed)
   * - 8
     - With eight ports of preemptable minimum frames, an express header waits
       18 to 34 cycles in a flat round robin and misses the express bound.
     - high
     - A two-level arbiter serves express contexts first, and express goes
       first on the write and read slots.
     - ``make unit-arb``, ``make unit-parse_sid`` (arbiter), ``make unit-buf_path`` (express first on the read slot while the preemptable copy of the port is mid-read), ``make unit-mac_preempt`` (cut at the first allowed point). ``make top-uc2_preempt`` (ports 1 to 6 loading the arbiter and saturating port 7, each express frame's wait through the pair against the model's bound plus 20 core cycles) and ``make top-pre_sweep`` (the same bound at every transmit word of a preemptable frame).
   * - 9
     - Writing a link for every cell plus the splices needs about 10.8 link
       writes per ten-cycle revolution with 69-byte frames on eight ports.
     - high
     - A cell's link is written only with the next cell of its frame, and the
       splice writes only the old free-list tail's link.
     - ``make top-line_rate``, ``make top-dr_line_rate_69_ct``, splice queue assertion in the allocator checker, ``make formal`` (allocator)
   * - 10
     - A 64-bit gate compare split over two stages with a registered output
       lands a change two or three cycles late.
     - high
     - Changes are compared against a look-ahead PHC, so they land in the
       first core cycle at or after their time.
     - ``make unit-time_phc`` (look-ahead equals the PHC four cycles later), ``make unit-sched_gate`` (every change checked in every cycle against its time, across 54 configuration changes), ``make unit-sched_port`` (gate states at selection through the register window), ``make formal`` (the list swaps only at the change time), ``make top-sched_uc3_gates`` (every gate change at selection against its scheduled time, across list changes), which fails for now (README, Known issues)
   * - 11
     - A gPTP servo trims the rate in mid-cycle. If an increment write froze
       the gate lists until the next cycle boundary, a class whose window
       comes later in that cycle would get none.
     - high
     - The look-ahead time is accumulated with the same increment as the PHC,
       so a trim keeps every gate change within one clock. Only a phase step
       or a time set holds the gates.
     - ``make unit-time_phc`` (no step pulse and a consistent look-ahead across increment writes), ``make unit-sched_gate`` (one-clock accuracy across rate trims of up to 5 %)
   * - 12
     - A 90-byte cut-through frame of a stream with a 72-byte maximum SDU ends
       before its beat reaches the filter stage. A limit returned to the
       receive context then arrives too late for this frame and is applied
       to the next frame of another stream.
     - high
     - The buffer stage decides atomically whether the frame has ended. An
       ended frame is checked there against the limit carried in its beat.
       Only a frame that has not ended is checked by its writer. A limit is
       never held by a context beyond its own frame.
     - ``make unit-buf_path`` (limits on ended and open frames), ``make top-dr_sdu_late_ct``
   * - 13
     - With 1,024 streams on MAC keys, two ways of 1,024 single-entry slots
       are 50 % full, where a random key set has no valid cuckoo placement
       about one time in five.
     - high
     - Each way is 2,048 entries deep, and an eight-entry stash is searched
       in parallel with the two ways.
     - ``make unit-parse_sid`` (stash), ``make top-pipe_stream_1024``
   * - 14
     - Eight ports of 64-byte cut-through frames need three count updates per
       frame (set, writer release, decrement), 357 M updates/s against one
       per core cycle. The writer's release can also overtake the set.
     - high
     - The buffer stage decides at enqueue whether the frame has ended. An
       ended frame's count is set without the writer's reference and its
       writer sends no release, so minimum frames need two updates. The
       release of a frame that has not ended always follows its set.
     - ``make unit-qm_refcount``, ``make unit-buf_path``, ``make top-dr_line_rate_69_ct``, ``make model``
   * - 15
     - A 123-byte preemptable frame starts because its first fragment fits
       before the gate closes, but a frame under 124 bytes cannot be split,
       so it overruns the close by 59 bytes.
     - medium
     - A preemptable frame that the MAC cannot cut must fit whole, and one of
       unknown length needs room for the longest such frame. Because cuts
       fall on multiples of 8 frame bytes, that is every frame under 128
       bytes, a cut frame needs room for a 68-byte first fragment, and an
       unknown length room for 127 bytes (Interface document, Guard band).
     - ``make top-pre_guard_band`` directs 123 to 129 bytes and unknown
       lengths at a narrow and a wide window against the model, with hold at
       the close. ``make unit-sched_port`` checks every selection against the
       rule, with random and unknown lengths.

Found after the reviews
-----------------------

These cases were found by reasoning and by unit tests once the design ran at
the top level. They are kept in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 16
     - A 90-byte cut-through frame asks to learn its source. It ends before
       its beat reaches the buffer stage, so its learn request waits for the
       stage's end notice, and the next record of the same context passes
       the lookup first. The waiting request was taken as abandoned, dropped
       and counted, and the address was not learnt.
     - medium
     - Each receive context has two learn slots, and a request waits until
       its release or end notice. A request is dropped only when both slots
       of its context are taken.
     - ``make unit-fdb_learn`` (end notices 20 to 80 cycles after the
       record, behind the next record of the context)
   * - 17
     - Eight store-and-forward ports end frames from new source addresses
       in the same few cycles. While their headers wait, management beats
       get one beat in sixteen, so eight learn requests meet a shared queue
       of four and an output register, and three are dropped.
     - medium
     - The shared learn queue holds sixteen requests.
     - ``make unit-fdb_learn`` (a full queue of sixteen). Not covered at the
       top level yet.
   * - 18
     - One unit sends one counter event per cycle to a bank that the host
       polls. Each read took a bank cycle at once, so the unit's queue grew
       by one per read and lost events after eight reads.
     - medium
     - A host read or clear takes a cycle in which no event waits for the
       bank, or the next cycle after waiting 16 cycles. Loss now begins only
       above one operation per bank and cycle, which the Interface document
       states.
     - ``make unit-csr_counters``, ``make unit-csr_axil``
   * - 19
     - Hold cuts a preemptable frame at a gate close, and its rest waits in
       the MAC until hold is released at the next opening. The guard band
       backlog had drained during the hold, so a preemptable frame selected
       at the release passed its test, went on the wire behind the rest and
       ran past its own close without an overrun count.
     - medium
     - The backlog keeps an express and a preemptable part. The preemptable
       part stands still while hold is high and for 8 cycles after it falls,
       and a rising hold adds the 24 bytes of the cut.
     - ``make unit-sched_port`` (hold case, which failed before the fix).
       ``make top-pre_guard_hold`` does not reach its checks yet (README).
   * - 20
     - Software writes ``PORT_MAX_FRAME`` or the preemption settings while
       frames flow. Each bit crossed into the XGMII clock on its own, so a
       frame could be checked against a limit that was never written (a
       1,535-byte limit seen as 272).
     - medium
     - Each configuration word crosses whole with a request and answer
       handshake, and a frame keeps the values it started with.
     - ``make unit-mac_rx``, ``make unit-mac_preempt`` (both failed before
       the fix), ``make unit-mac_tx_core_reset``
   * - 21
     - One port sends many event frames while the host stream is slow. Its
       transmit timestamps filled the shared two-step queue of 16, so the
       next Sync timestamp of every other port was dropped.
     - low
     - Each port has its own two-step queue of four records and its own
       drop count, and records leave in capture order across ports.
     - ``make unit-time_map``, ``make top-host_backpressure``
   * - 22
     - A stream gate with 200 ns entries and a 1,518-byte store-and-forward
       frame that arrived while the gate was open. The gate changes about
       seven times before the check, and with only the state before its last
       change kept, the frame was judged by the state between the last two
       changes and dropped.
     - high
     - Each stream gate keeps its last 12 changes with their ticks, and a
       frame is judged by the newest change at or before its capture tick.
       This is exact for entries of at least 200 ns and checks within 2.0 µs
       of arrival. Old changes are marked by an age sweep, so a gate that
       has not changed for longer than the tick wraps keeps its state.
     - ``make unit-psfp_gate`` (200 ns entries, every capture phase, waits
       of 25 to 618 ticks, failed before the fix), ``make top-uc5_babbler``,
       ``make top-psfp_gate_step``
   * - 23
     - An express window closes while a preemptable frame is in its first
       64 bytes and ``hold`` is not used. The express frame's test counted
       no preemptable mPacket on the wire, so it started up to 117.6 ns late
       and ended after its gate closed.
     - high
     - With a preemptable class on the port, an express frame's guard band
       bytes add ``147 + 64 x addFragSize``, the longest preemptable mPacket
       that cannot be cut with its gap. An express selection onto an empty
       express part adds the 24 bytes of a cut to the preemptable part.
     - ``make unit-sched_port`` (express frames against the rule, with
       ``addFragSize`` 0 to 3, which failed before the fix),
       ``make top-pre_express_guard0`` to ``3`` (2 and 5 of 24 express
       frames late before the fix at ``addFragSize`` 2 and 3).
   * - 24
     - A 1,504-byte frame is cut twice by hold. The preemptable part counts
       the held rest as selection sees the wire, up to about 240 bytes less
       than the MAC keeps, so a frame selected at the next release goes on
       the wire behind the rest and outside its window.
     - medium
     - The MAC reports a frame cut while hold was asserted until its last
       fragment has ended, and the preemptable context selects nothing
       while the report stands.
     - ``make unit-mac_hold`` (report against the wire, cut once and twice,
       none for an express cut), ``make unit-sched_port`` (hold case with a
       rest longer than the backlog), ``make top-pre_hold_rest`` (the frame
       selected after the rest starts no earlier than the rest's last
       terminate plus the shortest selection to wire delay, and started
       198.4 ns after it). It was not run on the tree before the fix.
   * - 25
     - Software reads ``CNT_TX_HOLD`` while the gate list runs. The MAC sent
       each count when its scan of 234 pairs came round, up to 749 ns after
       the rise, so a read soon after a rise missed it (13 read where 14
       rises had happened).
     - low
     - A waiting hold count takes a scan cycle whose pair is zero, or the
       scan's cycle after waiting one, and is sent within 22 cycles. The
       Interface document gives the bound as 64 cycles from the rise to the
       read.
     - ``make unit-mac_cnt_hold`` (failed before the fix).
       ``make top-pre_guard_hold`` now finds ``CNT_TX_HOLD`` and its other
       399 end counters equal to the model's.
   * - 26
     - The buffer runs out of cells inside a cut-through frame. The started
       copy is stomped and the cells come back, but ``CNT_RX_TRUNCATED``
       stays 0, because only the MAC counted truncations.
     - low
     - The receive context counts a frame it cut for want of a cell once
       the frame ends good on the wire. One that ends bad counts only under
       its MAC error.
     - ``unit-buf_path`` (14 cuts uncounted before the fix),
       ``top-err_no_cell``
