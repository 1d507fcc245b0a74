Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show, and a second reading added cases 11 to 15. Each row gives the failing
case, its severity, the fix in the design and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A cut-through frame loses its last copy (refused, or released by a
       transmit reset) while its cells are still written, and the splice uses
       a stale tail.
     - high
     - The receive context keeps a reference until it has published tail and
       status.
     - ``unit-buf_path``, ``unit-psfp_meter``, ``top-dr_ct_no_copy``,
       ``top-uc5_babbler_ct``, ``make model``, ``make formal``
   * - 2
     - Two ports decrement one head's count a cycle apart, both read the old
       count, and the frame leaks.
     - high
     - One read-modify-write pipeline takes every count update, merges
       same-cycle updates and forwards writes in flight.
     - ``unit-qm_refcount``, ``top-dr_multicast_ct``, ``make model``,
       ``make formal``
   * - 3
     - A transmit reset clears only the read pointer of a clock-crossing FIFO
       and the MAC sends stale words (core and receive resets likewise).
     - high
     - ``bf_cdc_fifo`` has a reset handshake, and both sides hold until both
       pointers are cleared.
     - ``unit-cdc_fifo``, ``unit-mac_tx_core_reset``, ``top-reset_rx``,
       ``top-reset_tx``, ``top-reset_core``, ``top-dr_reset_first_cycle``
   * - 4
     - A cut-through preemptable frame is preempted on the ingress wire, or a
       host frame drops ``tvalid``, and the egress copy underruns.
     - high
     - Preemptable-context frames with receive preemption active, and host
       frames, are store-and-forward.
     - ``unit-mac_preempt``, ``top-host_inject``, ``top-uc2_preempt``
   * - 5
     - After a backward PHC step a frame is judged against a gate change of
       the old time base.
     - high
     - Gate engines record the local tick of each change, and frames carry
       their receive tick.
     - ``unit-sched_gate``, ``unit-sched_port``, ``top-sched_dr_step_cqf``,
       ``top-psfp_gate_step``
   * - 6
     - Oversize cut-through frames pass the maximum SDU check and the meter,
       because the header pass has no length.
     - high
     - The writer enforces the returned maximum SDU, and meters and ATS charge
       the filter's maximum SDU for an unknown length.
     - ``unit-psfp_sdu``, ``unit-buf_path``, ``unit-psfp_meter``,
       ``unit-sched_ats``, ``top-dr_sdu_late_ct``, ``top-dr_babbler_ct``,
       ``top-psfp_meter_ct``, ``top-uc5_babbler_ct``. ATS with an unknown
       length is not tested at the top level.
   * - 7
     - 64-byte cut-through frames behind a closed gate are charged as maximum
       frames, and admission refuses at 4 % buffer use.
     - high
     - Each slice trims a copy's charge to the actual cell count at the
       writer's release.
     - ``unit-qm_queues``, ``top-dr_trim``, ``top-sched_dr_gate_trim``
   * - 8
     - With eight ports of preemptable minimum frames, an express header waits
       18 to 34 cycles in a flat round robin.
     - high
     - A two-level arbiter serves express contexts first, and express goes
       first on the write and read slots.
     - ``unit-arb``, ``unit-parse_sid``, ``unit-buf_path``,
       ``unit-mac_preempt``, ``top-uc2_preempt``, ``top-pre_sweep``
   * - 9
     - A link write per cell plus the splices needs about 10.8 link writes per
       revolution with 69-byte frames on eight ports.
     - high
     - A cell's link is written with the next cell of its frame, and a splice
       writes only the old tail's link.
     - ``top-line_rate``, ``top-dr_line_rate_69_ct``, the splice queue
       assertion, ``make formal``
   * - 10
     - A 64-bit gate compare over two stages with a registered output lands a
       change two or three cycles late.
     - high
     - Changes are compared against a look-ahead PHC.
     - ``unit-time_phc``, ``unit-sched_gate``, ``unit-sched_port``,
       ``make formal``, ``top-sched_uc3_gates``
   * - 11
     - A rate trim in mid-cycle freezes the lists until the next cycle
       boundary and a window is lost.
     - high
     - The look-ahead uses the PHC's increment, so only a step or a set holds
       the gates.
     - ``unit-time_phc``, ``unit-sched_gate`` (trims of up to 5 %)
   * - 12
     - A 90-byte cut-through frame with a 72-byte limit ends before its beat
       reaches the filter, and the limit hits the context's next frame.
     - high
     - The buffer stage decides atomically whether the frame has ended and
       checks an ended frame against the limit in its beat, so a limit never
       outlives its frame.
     - ``unit-buf_path``, ``top-dr_sdu_late_ct``
   * - 13
     - 1,024 MAC-keyed streams in two ways of 1,024 fail to place about one
       time in five.
     - high
     - Ways of 2,048 entries and an eight-entry stash.
     - ``unit-parse_sid``, ``top-pipe_stream_1024``
   * - 14
     - 64-byte cut-through frames on eight ports need 357 M count updates/s
       against one per core cycle, and a release can overtake its set.
     - high
     - An ended frame's count is set without the writer's reference and gets
       no release, and a release always follows its set.
     - ``unit-qm_refcount``, ``unit-buf_path``, ``top-dr_line_rate_69_ct``,
       ``make model``
   * - 15
     - A 123-byte preemptable frame starts because its first fragment fits,
       cannot be split and overruns the close by 59 bytes.
     - medium
     - A frame under 128 bytes (cuts fall on 8-byte multiples) must fit
       whole, a cut frame needs room for a 68-byte first fragment, and an
       unknown length 127 bytes.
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
     - A short cut-through frame's learn request waits for its end notice and
       is dropped as abandoned when the next record passes the lookup.
     - medium
     - Two learn slots per context, each waiting for its release or end
       notice.
     - ``unit-fdb_learn``
   * - 17
     - Eight ports end frames from new sources at once into a learn queue of
       four.
     - medium
     - The learn queue holds sixteen requests.
     - ``unit-fdb_learn``, not at the top level
   * - 18
     - Counter events at one per cycle lose events after eight host reads,
       each taking a bank cycle.
     - medium
     - A host read takes a cycle without an event, or the next after 16 cycles
       of waiting.
     - ``unit-csr_counters``, ``unit-csr_axil``
   * - 19
     - The backlog drains while hold is high, and a frame selected at the
       release runs past its close behind the rest without an overrun count.
     - medium
     - The backlog has an express and a preemptable part. The preemptable part
       stands still during hold and 8 cycles after, and a rise adds 24 bytes.
     - ``unit-sched_port``, ``top-pre_guard_hold``
   * - 20
     - ``PORT_MAX_FRAME`` written under traffic crosses bit by bit, and a
       frame meets a limit never written (1,535 seen as 272).
     - medium
     - Each configuration word crosses whole with a handshake, and a frame
       keeps the values it started with.
     - ``unit-mac_rx``, ``unit-mac_preempt``, ``unit-mac_tx_core_reset``,
       ``top-err_max_frame_crossing``
   * - 21
     - One port's transmit timestamps fill a shared two-step queue of 16 and
       other ports lose theirs.
     - low
     - A queue of four records and a drop count per port, records leaving in
       capture order.
     - ``unit-time_map``, ``top-host_backpressure``
   * - 22
     - A stream gate with 200 ns entries changes about seven times before a
       1,518-byte frame's check, and one kept state judges it wrongly.
     - high
     - The views of all stream gates are written to a RAM at every tick and
       read at the frame's capture tick, so a frame checked within 1,024
       ticks is judged exactly. Beyond that the last change of its gate and
       the view before it decide, and an age sweep marks old changes. (This
       replaced a history of the last 12 changes per gate.)
     - ``unit-psfp_gate``, ``top-psfp_gate_short``, ``top-uc5_babbler``,
       ``top-psfp_gate_step``
   * - 23
     - An express window closes while a preemptable frame is in its first 64
       bytes without hold, and the express frame ends late.
     - high
     - With a preemptable class on the port, an express guard band adds
       ``147 + 64 x addFragSize`` bytes, and an express selection onto an
       empty express part adds 24 bytes to the preemptable part.
     - ``unit-sched_port``, ``top-pre_express_guard0`` to ``3``
   * - 24
     - A frame cut twice by hold leaves a rest up to about 240 bytes longer
       than selection counts, and the next frame leaves its window.
     - medium
     - The MAC reports a frame cut under hold until its last fragment ends,
       and the preemptable context selects nothing meanwhile.
     - ``unit-mac_hold``, ``unit-sched_port``, ``top-pre_hold_rest``
   * - 25
     - ``CNT_TX_HOLD`` read soon after a rise misses it, because the MAC
       scanned 234 pairs per count (up to 749 ns).
     - low
     - A waiting hold count takes a free scan cycle and is sent within 22
       cycles, inside the documented 64.
     - ``unit-mac_cnt_hold``
   * - 26
     - The buffer runs out of cells inside a cut-through frame and
       ``CNT_RX_TRUNCATED`` stays 0, because only the MAC counted truncations.
     - low
     - The receive context counts a frame it cut for want of a cell once the
       frame ends good on the wire.
     - ``unit-buf_path`` (14 cuts uncounted before the fix),
       ``top-err_no_cell``
   * - 27
     - A preemptable frame far above ``max_frame_len`` arrives in fragments.
       Reassembly marks it oversize only at its FCS, so all of it reaches
       the core, where an express frame of the same length would have been
       cut at the limit.
     - medium
     - Reassembly ends the frame as oversize at the byte where the receive
       MAC ends an express frame of that length and ignores its rest.
     - ``unit-mac_reassembly_limits``
   * - 28
     - A preemptable frame of fewer than 16 frame bytes, or of none, is
       dropped without any count, because its only words lack the sop.
     - low
     - The first tail word carries the sop, a frame with no byte is
       reported as a runt, and both count in ``CNT_RX_RUNT``.
     - ``unit-mac_reassembly_limits``
   * - 29
     - The link partner is replaced, or the receive side is reset while its
       transmit side runs. Verification is not restarted, so a port stays
       verified against a partner without a merge sublayer, or stays failed
       against one that has it.
     - medium
     - A receive reset and a link fault (fault ordered sets) restart
       verification, as IEEE 802.3br does on a link failure.
     - ``unit-mac_verify_restart``
   * - 30
     - A core reset is asserted just before a transmit clock edge, inside the
       synchronizer's metastability window. The last byte of the frame on
       the wire reaches XGMII 26.2 ns after the assertion, past the 25.6 ns
       of the Interface document, which left out that window.
     - low
     - The Interface document gives five transmit clock cycles (32 ns), as
       for ``hold``.
     - ``unit-mac_tx_core_reset`` (seeds 1 to 4 and 8)
   * - 31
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
   * - 32
     - An earlier ``make synth`` run than that of the Synthesis and timing
       document fails setup by 234.6 ps from ``regs.addr`` of
       ``bf_sched`` to ``port_cfg`` (33 levels at the slow corner), through
       the address decode, the write check and the idle slope sum.
     - low
     - The register window registers its address decode, write enable,
       data and strobes before the check and the write, so it answers a
       cycle later.
     - ``unit-sched_port``, ``unit-sched_select``, ``unit-sched_gate``,
       ``make synth``
   * - 33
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
   * - 34
     - ``make synth`` at full size times the IP five-tuple key hash of
       stream identification from the beat register to the hash register
       through 79 levels, 1,796.7 ps short of the core clock. The byte loop
       of the CRC-32 synthesized into a chain of one step per key bit.
     - high
     - Each hash bit is one XOR tree over a constant mask of key bits plus a
       constant, with the masks computed at elaboration. The MAC key hashes
       are built the same way. No stage or cycle is added.
     - ``unit-parse_sid`` (all 32 bits of both hashes against zlib),
       ``top-pipe_stream_id``, ``top-pipe_stream_1024``
   * - 35
     - ``make synth`` times the buffer's high-water mark from a context's
       ``rx.nbytes`` through the cell take, the sum of the seventeen takes
       and the compare, 32 levels and 169.5 ps short.
     - medium
     - The compare uses the registered ``CELLS_IN_USE``, so ``HIGH_WATER``
       follows it one cycle later.
     - ``unit-buf_path`` (exhaustion shows a full buffer), ``top-err_no_cell``
   * - 36
     - With bf_buf timed alone, ``free_in.ready`` depends on ``beat_in``
       through the stage's status read, which holds the free front. The
       input-to-output path has no budget and fails by 938.1 ps.
     - medium
     - Frees enter through a skid buffer, whose ``ready`` is a register.
       A free passes it without delay while the free front takes it.
     - ``unit-buf_path``, ``top-line_rate``, ``top-congestion``
   * - 37
     - With bf_buf timed alone, ``head_valid`` depends on the parser's
       ``rec_room`` in the same cycle and fails by 91.2 ps.
     - low
     - The writer registers ``rec_room`` and refuses a frame whose ``sop``
       follows another frame's ``sop`` by one cycle, which the parser's
       room does not cover.
     - ``unit-buf_path`` (refused runt), ``top-smoke``,
       ``top-cut_through_latency``
   * - 38
     - With bf_parse timed alone, the ``ready`` of every management source
       depends on the configuration (``init_done``) and on the ``valid`` of
       all three sources through the arbiter, and fails by 389.0 ps.
     - medium
     - Each management source enters through a skid buffer, and the host
       source is closed by a registered copy of the initialization hold.
     - ``unit-parse_sid`` (no host command taken before ``init_done``),
       ``top-pipe_table_race``, ``top-reset_core``
   * - 39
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
   * - 40
     - ``bf_edit_ctx`` laid out alone fails setup by 237.4 ps at WC from
       ``in_meta`` to ``in_ready``, because the realigners pass the splice
       decision and ``out_ready`` to their input ready within the cycle and
       the skid buffer sat outside the context.
     - medium
     - The skid buffer moves into ``bf_edit_ctx``, and ``bf_skid`` takes
       its input ready from a flop, so neither the reset nor the output
       ready reaches it in the same cycle.
     - ``unit-edit``, ``unit-mac_host``, ``unit-mac_top``, layout of
       ``bf_edit_ctx`` in ``make pnr``
   * - 41
     - Software writes ``tx_enable`` low to stop a port, and the port goes on
       sending, because the bit was stored and never used.
     - medium
     - The MAC starts nothing but verify and respond while its copy is low
       and cuts a preemptable frame as under ``hold``. The scheduler stops
       the port from the cycle of the write, holds its backlog and credits,
       and runs again 64 cycles after a write of 1, once the MAC copy has
       surely risen.
     - ``unit-mac_tx_enable`` and ``unit-sched_tx_enable`` (both failed
       before the fix)
   * - 42
     - A frame selected in the first cycles after ``tx_enable`` rises is
       tested against a backlog that drained while the port was stopped,
       goes on the wire behind a frame that waited at the MAC, and overruns
       its gate. The same holds after a core reset, when the MAC copy keeps
       its old value for up to 24 transmit cycles.
     - medium
     - The backlog takes nothing off while the port is stopped, and the
       port starts stopped out of a core reset.
     - ``unit-sched_tx_enable`` (exact backlog and resume cycle, first
       selection in the 65th cycle out of reset), ``unit-sched_select``
   * - 43
     - An express frame cuts a preemptable frame just before the MAC copy
       of ``tx_enable`` falls. The rest waits without ``held_rest``, so after
       the stop the preemptable context can select a frame whose test
       counted a shorter rest.
     - low
     - ``held_rest`` also rises while the copy is low and a preemptable
       frame waits between fragments.
     - ``unit-mac_tx_enable`` (ten rounds with an express cut before the
       stop, which failed before the fix)
   * - 44
     - Two drivers program gate lists of two ports at once. Word 0 of one
       port's entry is replaced by the other's before its word 1 arrives,
       so the entry gets the wrong gate states. Reads of the 64-bit change
       time of two ports in turn mix their high words in the same way.
     - medium
     - Word 0 and the captured high word are kept per port.
     - ``unit-sched_gcl_staging`` (failed before the fix)
   * - 45
     - A one-word frame followed by a ``sop`` of the same context in the
       next cycle is refused by the buffer writer, and no test sends it.
     - low
     - No change in the writer. ``bf_buf_writer_chk`` asserts that no
       ``sop`` follows a ``sop`` in the next cycle, and the bf_buf unit
       document (Cell assembly) shows that neither the MAC contexts nor the
       host adapter can send one.
     - the assertion in ``unit-buf_path`` and every top-level test
   * - 46
     - A preemptable frame is held between fragments by express frames and
       hold for 3.3 µs or more from its SMD-S to its end. Its receive
       capture is then older than the 1,020 ticks of the mapping ring and is
       clamped to the oldest entry, microseconds off, although the Interface
       sets no limit on the wait.
     - high
     - A command log keeps, at each of the last four command landings, the
       tick before it, its PHC and the increment that led up to it. An older
       capture is extrapolated exactly from the first logged command after
       it, or from the previous tick. Only a capture with more than four
       commands after it, or of an age the tick cannot place, takes a
       counted fallback.
     - ``unit-time_map`` (captures of long age, which failed before the
       fix), ``top-err_rx_pause``, ``top-time_uc6``
   * - 47
     - A frame result written just before a transmit reset reaches the core
       side after the frame FIFO is active again. The core side has already
       counted the frame in ``CNT_DROP_TX_RESET``, and the late result then
       retires a new frame, so a later drop is missed. No assertion checked
       that results beat the FIFO handshake.
     - low
     - The bound is stated in the ``bf_mac`` unit document (about 48 ns for
       a result against at least 102.4 ns for the handshake), and the port
       checker asserts at every transmit reset that every result written
       has been read when the frame FIFO turns active again.
     - ``unit-mac_tx``, ``unit-mac_preempt``, ``top-reset_tx``,
       ``top-err_tx_reset_backlog``
   * - 48
     - A per-port bank takes events from six units. While ``bf_mac`` scans
       one port and sends 16 events in 26 cycles to its bank, the buffer,
       lookup, admission and edit units report drops of the same port, and
       a source queue stuck behind that bank fills while its later events
       wait for other banks. The loss was bounded only by one operation per
       cycle.
     - medium
     - Per-port counters are split into wire banks fed by ``bf_mac`` alone
       and forwarding banks fed by 24-bit merge registers per index and
       owned code, scanned one register per cycle, so every queue feeds banks
       of its own source. The derivation is in the ``bf_csr`` unit document,
       section Why no event is lost.
     - ``unit-csr_counters`` (every source at its worst rate together),
       ``unit-csr_axil``, and ``bf_csr_counters_chk`` in every top-level test
   * - 49
     - A ``hold`` turn of the port being scanned stops the MAC scan for a
       cycle, so the MAC asks for one wire bank in runs of up to 52 cycles.
       A host read that waits only 32 cycles would then take a cycle from
       the MAC queue, and a host polling that bank would fill it.
     - medium
     - The host waits up to 64 cycles on a wire or per-stream bank, and a
       counter access is answered within 80 cycles.
     - ``unit-csr_counters`` (runs of 52 with host reads, wait at most 54)
   * - 50
     - A forwarding code sent by a unit that does not own it takes the queue
       path and gets its bank only in a cycle whose scanned register is
       zero. Owners that keep all 22 registers of an index non-zero would
       starve it.
     - low
     - None needed in the bridge, where every forwarding code comes from its
       owner. ``bf_csr_counters_chk`` asserts that in every test except
       ``unit-csr_axil``, whose random sources send any code.
     - ``unit-csr_axil``, top-level tests
   * - 51
     - ``bf_edit`` sent no counter events, and refused copies were counted
       per destination only, so a class filled until its copies are refused
       could not be told from the others.
     - low
     - ``bf_edit`` counts tag and R-TAG edits per port at sop, and ``bf_qm``
       counts refused copies per destination and class in the block at
       0xC1000.
     - ``unit-edit``, ``unit-qm_queues``, ``unit-csr_axil``
   * - 52
     - A stream of 64 to 200-byte cut-through frames shares a port with a
       scheduled class. Every copy selected before its frame has ended, or
       selected after its release went past while it was deep in the queue,
       counts ``M + 20`` (1,542) bytes in the guard band backlog. The backlog
       grows by about 1,450 bytes per copy, saturates, and the scheduled
       frames fail their guard band test for whole windows.
     - high
     - The egress reader reports the length it learns from the writer's
       release or the status read, and the port lowers the part of the
       copy's context by ``M - 4 - S`` in the next cycle without a request,
       down to zero at most (Interface document, Guard band).
     - ``unit-sched_port`` (random trims against the model, which failed
       before the fix at cycle 2,273, and a directed scheduled frame behind
       short cut-through copies, which missed its window without the trim)
   * - 53
     - After a transmit reset of a port without a gate list, the second
       class 5 frame of a burst of 1,000-byte store-and-forward frames
       starts about 0.8 µs after the model's window, and every later one
       with it. The model let the credit of the idle shaped class rise
       while the first frame of the burst arrived, and the Interface
       document did not say when a copy joins its queue.
     - low
     - None in the RTL, which enqueues a copy of a frame that is not a
       cut-through candidate at its header pass after the frame's end. The
       Interface document states that rule (Selection), and the egress
       model queues such copies at their end, in the order in which they
       join their queues.
     - ``top-err_tx_reset_backlog``, ``top-sched_cbs``,
       ``top-sched_priority``, ``unit-sched_port`` (transmit side down in
       the cycle after a counted selection)
   * - 54
     - A preemptable frame cut by ``hold`` while ``hold`` is still crossing
       to the MAC may or may not be cut, so no test could time a selection
       from the end of the stop behind it, and the Interface document did
       not say how soon that selection comes.
     - low
     - Interface document, Guard band: from the first cycle that the stop
       does not cover a preemptable head is a candidate and is selected
       then when its context is free. The crossing bound of ``hold`` is the
       one given under Frame preemption, Transmit. ``top-pre_guard_hold_wire``
       is retimed so that its cuts fall after the crossing.
     - ``top-pre_guard_hold_wire``
   * - 55
     - A two-cell frame, two runts and a 64-byte frame at the smallest gap on
       one port. The runts keep their staging cells behind the first frame's
       last cell, which waits up to a turn of the wheel for its slot, and
       the 64-byte frame is refused with a free cell.
     - high
     - A bad frame that ends in its first cell gives its staging cell back
       at once, and its record retires without a write as the oldest or the
       newest record. A writer counts the cell written in its own slot as
       free in that cycle.
     - ``unit-buf_path`` (runt staging on express, preemptable and host
       contexts), ``top-err_runt_group``, ``top-err_runt_mix``
   * - 56
     - A partial write to a stream gate, buffer or parser register, or to a
       scheduler list word, changes bytes that were not strobed, and range
       checks see the raw word.
     - medium
     - Every window merges the strobes before its checks, command and clear
       bits act only with their byte strobed, and the list words refuse
       partial writes.
     - ``unit-psfp_gate``, ``unit-buf_regs``, ``unit-parse_regs``,
       ``unit-sched_gcl_staging``, ``top-csr_wstrb``
