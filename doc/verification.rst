Verification
============

The top-level testbench drives ``bf_bridge`` only through its ports, as a
board would: eight XGMII link partners, an AXI4-Lite master and an
AXI4-Stream source and sink. It was written from the Interface document and
the Architecture document without reading the RTL. Every frame that leaves
the bridge is compared byte for byte with the copy that a transaction-level
reference model predicts, and every egress capture is dissected by tshark and
has its FCS checked with Python's ``zlib``. The unit testbenches are
described in the unit documents.

Testbench
---------

``tb_top`` instantiates the design at full size with these models:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/bf_tb_pkg.sv``
     - frame class, bitwise CRC-32, pcap reader and writer, mailboxes
   * - ``dv/tb/bf_tb_clock.sv``
     - clock with its own period offset and phase
   * - ``dv/tb/bf_xgmii_tx_bfm.sv``
     - partner into a receive port: start on lane 0 or 4, deficit idle count,
       error character, bad FCS, receive reset, merge sublayer transmit
   * - ``dv/tb/bf_xgmii_rx_bfm.sv``
     - partner of a transmit port: framing and gap checks, start time stamps,
       transmit reset, merge sublayer receive and reassembly
   * - ``dv/tb/bf_mm_pkg.sv``
     - merge sublayer codes, mCRC, mPacket records
   * - ``dv/tb/bf_axil_master.sv``
     - AXI4-Lite master with random valid delays and ready stalls
   * - ``dv/tb/bf_axis_source.sv``, ``dv/tb/bf_axis_sink.sv``
     - host stream source with ``tvalid`` gaps, sink with random ``tready``
   * - ``dv/tb/bf_bridge_top_chk.sv``
     - port assertions, bound into ``bf_bridge``
   * - ``dv/tb/bf_gate_monitor.sv``
     - gate and ``hold`` checks in every core cycle
   * - ``dv/tb/bf_tb_link_pkg.sv``
     - links between bridge ports that reorder, duplicate and cut
   * - ``dv/model/``
     - reference models of forwarding, scheduling, policing, FRER and time
   * - ``dv/tb/bf_scoreboard_pkg.sv``
     - scoreboard and egress scheduling checks
   * - ``dv/tb/tb_top.sv``, ``bf_tb_env.svh``, ``bf_tb_regs.svh``,
       ``bf_tb_counters.svh``
     - harness, resets, host records, register access, end-of-test counter
       check, and the second bridge of the pair tests
   * - ``dv/tests/*.svh``, ``dv/tests/*.mk``
     - the tests and their lists
   * - ``dv/scripts/gen_frames.py``, ``dv/scripts/check_pcap.py``
     - scapy generator of ``dv/tests/cases/``, tshark and ``zlib`` check of
       the captures

Each XGMII clock runs at 156.25 MHz with its own phase and a fixed offset
between -100 and +100 ppm, different for every port and direction. A partner
time-stamps a frame at the clock edge where the word with its start character
is sampled, plus 0.8 ns per lane, so a start in lane 4 counts 3.2 ns later.

The frames come from scapy: every length from 64 to 1,518 bytes
(``lengths.pcap``), 64, 69 and 1,518 bytes, and a mix of common sizes, in
IPv4 and IPv6, UDP and TCP, untagged and tagged (VID 100). Tests rewrite the
MAC addresses and recompute the FCS. ``python3 dv/scripts/gen_frames.py``
regenerates them from the repository root.

Reference model and scoreboard
------------------------------

The model takes each frame when its partner has sent it and applies the
section Forwarding of the Interface document: receive checks, VLAN
classification, the member check, learning per FID, static entries,
flooding, the untagged set, PCP remap, padding and the class map. A copy to
the host is queued by its internal priority, as the host slice of ``bf_qm``
does. Each copy also carries the edit codes it must count at its egress
(tag inserted, stripped or rewritten, R-TAG inserted or stripped), so the edit
counters follow from the copies that left. Host frames
with the direct bit go to their port set unedited. A bad frame on a
cut-through port gives copies that may appear stomped on cut-through egress
ports, or not at all.

The scoreboard keeps the expected copies per egress port, receive context and
class in arrival order. An egress frame must equal the head of one of these
queues. Skipping a copy to reach a match is an order error unless the copy is
optional, copies left at the end are lost, and frames that match nothing are
extra. Outside the scheduled traffic tests, strict priority is checked with a
margin: a frame of class c must not start while a higher copy has waited more
than 2 µs past its ingress end.

Copies are optional only where the Interface document allows a loss: a frame
within 200 ns before or 500 ns after a receive reset of its port, copies
queued for a port or arriving within 1 µs after its transmit reset, copies
pending at a core reset, and every copy of a test where admission decides.
These windows are the testbench's reading of the Interface document.

Running
-------

``make top-<name>`` builds one Verilator binary of ``tb_top`` with
``--assert`` in ``build/top/`` and runs it with ``+test=<name>``, seed 7 and
``+verilator+rand+reset+2``. It prints ``PASS <name>`` or ``FAIL <name>:
<reason>``. A test passes only when the simulation ends without error and
every capture passes ``check_pcap.py``, so tshark must be installed.
``make top`` runs every test, and ``make test`` runs the unit tests while the
binary builds and ends with one tally. A build failure fails every top-level
test. A test listed in ``dv/known_failures.txt`` runs and counts but does not
fail the target.

``make unit-<name>`` builds ``dv/unit/<name>/<name>.f`` with the top
``tb_<name>`` in ``build/unit/``. The shared parts are in ``dv/unit/common``
(result macros, register access, the time harness and PHC model, CRC, and
the file lists ``mac_port.f`` and ``time.f``). ``dv/gl`` and ``dv/models``
both define ``bf_regfile_model``, so the two lists must never be compiled
together.

Checks in every test
--------------------

Every test has a cycle watchdog. The port assertions of
``bf_bridge_top_chk`` run throughout: no AXI4-Lite or ``s_axis`` ready in core
reset, no valid output from the second edge of a core reset, payloads held
until taken, ``m_axis_tkeep`` all ones before ``tlast``, known outputs out of
reset, and idle on a transmit port from the second cycle of its reset.

Once traffic has drained, ``FREE_CELLS`` must be back at ``CELLS``, and
``CELLS_IN_USE``, ``QM_PORT_USED``, ``QM_ENTRIES_USED`` and ``QM_SHARED_USED``
must be 0. Then ``check_end_counters`` reads every per-port code of every
index, the 16 per-stream codes of every handle the model knows,
``SCHED_CHANGE_ERRORS``, ``SCHED_OVERRUN`` and ``SCHED_CREDIT`` of every port
and class, ``FDB_LEARNED``, ``FDB_MOVED``, ``FDB_AGED``, ``RX_CLAMPED``,
``TX_CLAMPED`` and ``TXTS_DROPS``, and compares each with the model. It also
checks the timestamp records against the two-step model.

Receive codes are predicted frame by frame with the code precedence of the
Interface document (Register map, Counters). Transmit codes come from the
copies the scoreboard matched, and the host index counts every host frame
sent. A frame within 2 µs of a core reset, or inside a receive reset window
of its port, widens the expected value to a range. Counts before the last
core reset are cleared, and per-stream counters are not compared after a core
reset in mid-test. The model predicts zero for ``CNT_TX_UNDERRUN``,
``CNT_DROP_ADMISSION``, ``CNT_DROP_TX_RESET``, ``CNT_LEARN_DROP``,
``CNT_DROP_NO_CELL`` and ``CNT_HOST_DROP`` unless a test says otherwise, and
takes ``CNT_DROP_BAD_FRAME`` of a bad cut-through frame either way, because it
depends on the frame's length against its header point.

For the merge sublayer, a frame sent in n mPackets adds n - 1 to
``CNT_RX_FRAGMENTS`` and one to ``CNT_RX_ASSEMBLY_OK`` (or
``CNT_RX_ASSEMBLY_ERR`` when bad). Next to a receive reset its continuations
may count in ``CNT_RX_SMD_ERROR`` instead. ``CNT_TX_FRAGMENTS`` is taken from
the continuations the partner received. ``CNT_TX_HOLD`` must lie between the
rises that the lists give up to 64 cycles before the read and those up to its
end. ``PORT_STATUS`` must show verify succeeded when the partner answers,
failed when it does not, and status 0 with preemption active without
verification. In the bridge pair only the first bridge is checked in full.

A counter that a test compares itself is left out by name
(``counter_not_predicted``, printed in the log):

.. list-table::
   :header-rows: 1

   * - test
     - left out
   * - ``congestion``, ``uc2_preempt``
     - ``CNT_DROP_ADMISSION`` of the loaded port, compared with the missing
       copies
   * - ``reset_tx``, ``dr_reset_first_cycle``, ``pre_resets``
     - ``CNT_DROP_TX_RESET`` of the reset ports, compared with the copies lost
   * - ``dr_ct_no_copy``
     - ``CNT_DROP_ADMISSION`` and ``CNT_DROP_TX_RESET`` of port 1
   * - ``dr_trim``, ``sched_dr_gate_trim``
     - ``CNT_DROP_ADMISSION`` of port 1, compared with the frames past the
       class maximum
   * - ``dr_sdu_late_ct``
     - stream counters of handles 5 and 6, which the test compares itself
   * - ``pre_guard_band``
     - ``SCHED_OVERRUN`` and ``SCHED_CHANGE_ERRORS`` of port 1 where the model
       predicts an overrun
   * - ``frer_latent``
     - ``CNT_FRER_LATENT_RESET`` of handle 89, which follows the timer scan
   * - ``cnt_worst_rate``
     - ``CNT_DROP_ADMISSION`` of every index and ``CNT_TX_FRAMES`` and
       ``CNT_TX_BYTES`` of the host index, which the test compares itself

Many tests also check cover conditions of their own (for example a frame cut
on the link in each direction) and fail when one is missed. The figures come
from the ``make coverage`` run of the present design, which runs every target
from an instrumented build with seed 7. The figure of ``cnt_worst_rate`` is
the exception, because its stimulus changed after that run. It comes from
``make top-cnt_worst_rate`` with the present stimulus. A row whose test did
not finish in the coverage run keeps an earlier figure or is left empty. A
test that prints no figure of its own shows "passes".

Forwarding and reset tests
--------------------------

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``smoke``
     - An unknown unicast floods from port 0, then a frame to the learnt
       source goes to port 0 alone. ``FDB_LEARNED`` as the model.
     - passes
   * - ``cut_through_latency``
     - Every length from 64 to 1,518 bytes from port 0 to an idle port 1,
       cut-through on both, start to start within 400 ns.
     - worst 391.6 ns at 210 bytes
   * - ``line_rate``
     - All eight ports at line rate (port p to p+1) with 64, 69, 1,518 bytes
       and a mix. Every frame intact, and no egress more than 500 ns behind
       an ideal port sending back to back from a fixed latency.
     - 18,904 frames, at most 56.3 ns behind the ideal port
   * - ``congestion``
     - Ports 0 to 3 into port 4 at line rate (1,518 bytes). Delivered frames
       in order, missing copies equal to ``CNT_DROP_ADMISSION``.
     - 947 delivered, 1,460 dropped
   * - ``reset_rx``
     - Receive resets of 7 and 1 cycles in mid-traffic, each released with a
       start character in the first cycle after it. ``CNT_RX_TRUNCATED``
       counts the cut frame (one more allowed for a frame in the FIFO).
     - passes
   * - ``reset_tx``
     - Transmit resets of 9 and 1 cycles. Idle from the second cycle, no cut
       frame continues, later frames delivered, ``CNT_DROP_TX_RESET`` equal
       to the copies lost.
     - one copy lost on each reset port, cut on the wire,
       ``CNT_DROP_TX_RESET`` 1
   * - ``reset_core``
     - Core reset of 5 cycles, a register read and a host frame valid in the
       first cycle after it, frames during the sweep dropped, then set-up and
       forwarding again.
     - passes
   * - ``host_inject``
     - 64 direct host frames of classes 0 to 7 under ``tvalid`` gaps. Tags
       keep their VID and get the PCP of the class.
     - passes
   * - ``host_records``
     - Broadcasts reach the host as frame records under 60 % ``tready``
       stalls. Type, reason, length and context checked.
     - passes
   * - ``bad_frames``
     - Bad FCS, error character, 60-byte runts and 1,530-byte frames between
       good ones. The receive drop counters equal the model. With
       cut-through on, bad broadcasts leave port 1 stomped or not at all.
     - 20 stomped copies

Design review tests
-------------------

These drive the cases of the Design review document at the top level.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - stimulus and checks
     - figure
   * - ``dr_ct_no_copy``
     - 1
     - Cut-through on ports 0 to 3. 80 frames into a class of 0 cells, 60 to
       the sender's own address, then 40 frames of 1,518 bytes through four
       transmit resets of 1, 3, 7 and 2 cycles. Drop counters as the model,
       ``FREE_CELLS`` back after each part.
     - 4 copies lost to 4 resets, ``CNT_DROP_TX_RESET`` 4
   * - ``dr_multicast_ct``
     - 2
     - Every third length at line rate from port 0 to the broadcast address,
       two multicast sets and an unknown multicast address, cut-through on
       every port. Every copy byte for byte.
     - 3,039 copies of 486 frames
   * - ``dr_trim``
     - 7
     - Ports 2 and 3 load port 1 with class 7 while port 0 sends 160
       cut-through 64-byte frames into class 0 (maximum 100 cells).
       ``QM_CLASS_USED`` 100, exactly 100 leave, 60 refused.
     - 100 of 160 delivered, 60 refused
   * - ``dr_line_rate_69_ct``
     - 9, 14
     - 600 frames of 69 and 600 of 64 bytes per port at line rate,
       cut-through everywhere, and 48 direct host frames per set.
     - 9,752 copies matched, none lost, every cell back
   * - ``dr_sdu_late_ct``
     - 6, 12
     - Two streams with a 72-byte maximum SDU, 90-byte frames of one between
       64-byte frames of both. A 90-byte copy leaves stomped or not at all,
       ``CNT_STREAM_SDU`` counts them, every 64-byte frame intact.
     - 100 oversize frames, none stomped, 140 legal,
       ``CNT_STREAM_SDU`` 100 and 0
   * - ``dr_reset_first_cycle``
     - 3
     - All ports at line rate. A receive reset of 200 cycles released with a
       start character, a 2-cycle transmit reset, and a 3-cycle core reset
       with a write and a host beat in the first cycle after it. Frames from
       32 receive cycles after the reset delivered, the write takes effect.
     - 4 copies lost to the transmit reset, 8 cut by the core reset

Ingress pipeline and error tests
--------------------------------

The model also knows streams. For every good frame it builds the keys of the
section Lookup key of the Interface document, looks them up by exact match,
and applies the static stream entry, filter and sequence generation of the
handle. Where the Interface document is silent, the tests take the R-TAG as
six bytes behind the VLAN tag (behind the source MAC when untagged), L4 ports
only for TCP and UDP, and the maximum SDU against the received length with
its tag. ``dv/model/bf_sid_place.svh`` hashes keys with the documented CRC-32
fields and places them by cuckoo insertion, and a stash entry is forced by
filling both ways of a key first.

Where the outcome of a frame depends on timing that the model does not
follow, its copies are optional and the test bounds the outcome from the
Interface document.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``pipe_vlan``
     - Four VLANs, PVIDs outside the port's VLAN or invalid, untagged,
       priority-tagged, 0x8100 and 0x88A8 frames, a reversed PCP remap,
       static and multicast MAC entries. VLAN and empty-set drops, learnt
       and moved counts as the model.
     - 16 VLAN drops, 4 empty-set drops
   * - ``pipe_stream_id``
     - One stream of each key kind from ports with different enables, so one
       frame is IP, source MAC, null or no stream depending on the port. One
       stash entry per table. The three hash examples of the Interface
       document checked.
     - 5 MAC and 5 IP keys, one of each in a stash
   * - ``pipe_stream_1024``
     - 1,024 random null keys placed at full size, one frame per stream.
       ``CNT_STREAM_MATCH`` of every handle is 1.
     - 811 in way 0, 213 in way 1, 17 moves
   * - ``pipe_seqgen``
     - Two generating streams (tagged and untagged egress), one wrapping from
       65,526, then a new ``RTAG_ETHERTYPE`` (reset value 0xF1C1) and a
       restart at 7. Every R-TAG and the next number as the model.
     - 72 and 32 numbers
   * - ``pipe_table_race``
     - 400 frames of one stream while its static stream entry, then a static
       MAC entry, moves to another port. Each frame leaves one port, none
       reaches the old port after the new one.
     - 133 to the old port, both times
   * - ``pipe_sdu_sf``
     - Store-and-forward streams with limits of 500 (no block), 300 (block on
       oversize) and 1,000 (priority override), frames at and just above each.
       The blocked filter passes again once written.
     - 6 SDU drops, 3 filtered
   * - ``pipe_age_learn``
     - At ``FDB_AGE_INTERVAL`` 2 (a pass of 4,096 cycles) a station on
       port 2 and its peer on port 5 send to each other every half pass for
       12 half passes, and each frame must leave one port only. A new source
       on port 3 is then learnt at intervals 4, 3, 2 and 1, and a frame to it
       1,100 cycles after its end must leave port 3 alone. Every learnt
       address must age out once traffic stops.
     - 12 addresses learnt and aged out
   * - ``err_no_cell``
     - Ports 3 and 4 hold their class 0 gates closed while ports 1, 2, 6 and 7
       fill them to 31,200 cells. Port 0 sends 72 cut-through frames of 1,476
       bytes to ports 4 and 5. 66 to 68 pass whole, exactly one is truncated
       with a stomped copy on port 5, the rest count in ``CNT_DROP_NO_CELL``,
       and ``CELLS_IN_USE`` ends within 34 of ``CELLS`` and equals
       ``HIGH_WATER``. Transmit resets then discard part of the backlog, and
       every cell and charge must come back.
     - 66 whole, 1 truncated and stomped, 5 without a cell, every cell back
   * - ``err_learn_bucket_full``
     - Six sources in one bucket with a static entry in way 3. Three learnt,
       two refused and counted in ``CNT_LEARN_DROP``, a move still lands,
       frames to refused addresses flood.
     - bucket 57, 81 copies
   * - ``err_max_frame_crossing``
     - 100-byte frames while ``PORT_MAX_FRAME[0]`` toggles 16 times between 64
       and 1,522. A frame starting 16 receive cycles or more after a write
       response follows the new limit, one starting 4 cycles or more before
       the write the old one. Then a write during a receive reset (frames from
       32 cycles after it oversize) and a core reset (only frames within 24
       cycles of its end may count as oversize).
     - old limit seen up to 2.2 cycles before a response, new from 1.0 before
   * - ``err_counter_burst``
     - 900 minimum frames into port 0 while ports 2 and 3 overload it, so
       MAC, lookup and admission count for one port at once. The host reads
       the bank throughout and no low word may go back. Every counter as the
       model, ``IRQ_STATUS`` bit 8 clear.
     - 1,580 bank reads, 953 delivered, 854 refused
   * - ``err_tx_underrun``
     - Cut-through copies from a -100 ppm port to a +70 ppm port, every 13th
       length. With ``CT_START_CELLS`` 3 every copy whole. At 1 an underrun
       must show an error character and stomped FCS, and count in
       ``CNT_TX_UNDERRUN`` and not ``CNT_TX_FRAMES``.
     - 112 frames at ``CT_START_CELLS`` 1, no underrun
   * - ``err_rx_pause``
     - Express frames cut through while the partner preempts preemptable
       frames and holds three continuations for 6 µs, a bad preemptable
       frame, and a cut-through copy cut by a receive reset. Preemptable
       copies must be stored and forwarded, the bad one must leave no copy,
       and ``CNT_TX_UNDERRUN`` must stay 0.
     - 18 express copies cut through, 9 preemptable fragmented, one cut by the
       reset and stomped
   * - ``err_tx_reset_backlog``
     - 62 queued copies of 1,518 bytes to port 3, with a credit-based shaped
       class 5 and no gate list, discarded by an 800-cycle transmit reset,
       then class 5 bursts. Starts and rate as the model, for which the
       discarded bytes never count in the guard band backlog.
     - 13 of 13 starts as the model, burst at 1.998 Gb/s (model 2.000)
   * - ``err_tx_reset_selected``
     - Port 4 with class 3 and class 5 windows. A transmit reset of 8 cycles
       begins 30 ns after a class 3 opening, after the 1,500-byte class 3
       copy there has been selected and before it can reach XGMII, with a
       class 5 frame waiting for its window of the same cycle. That frame
       and the class 3 and class 5 frames of three further cycles start as
       the model says, which counts the aborted copy in ``B`` from its
       selection. The copy must be missing, no frame cut on the wire, and
       ``CNT_DROP_TX_RESET`` one.
     - 7 of 7 starts as the model, lost copy found
   * - ``err_oversize_xgmii``
     - 1,600-byte frames with an error character at byte 100, or at byte
       1,521 where the frame passes ``PORT_MAX_FRAME`` (1,522), each
       followed by a good 200-byte frame. Port 0 takes them express, and
       port 1 from a merge sublayer partner that cuts each after 64 bytes.
       The express frames count in ``CNT_RX_XGMII_ERROR``, the preemptable
       ones in ``CNT_RX_ASSEMBLY_ERR``, none as oversize, and every good
       frame is delivered.
     - passes
   * - ``err_runt_flood_port``
     - 30 broadcast runts of 19 bytes with a good FCS into port 0, each
       5 bytes after the one before, so their starts alternate between
       lanes 0 and 4, then eight good frames. Every runt counts in
       ``CNT_RX_RUNT``, and ``CNT_DROP_BAD_FRAME`` and ``CNT_DROP_NO_CELL``
       must add up to the runts sent. The good frames must be delivered and
       every cell must come back.
     - 30 runts counted and dropped, 15 on each lane, every cell back
   * - ``err_runt_flood_host``
     - The host sends 21 direct frames of 1 to 7 bytes plus FCS back to back
       to port 3, then eight good frames. The same counts at index 8, with
       the good frames delivered and every cell back.
     - 21 runts counted and dropped, every cell back
   * - ``err_runt_group``
     - A store-and-forward port drawn from the seed takes 40 groups, each
       after 200 to 400 idle cycles, at the 5-byte gap: a good frame of 72
       to 120 bytes, two runts of 1 to 8 frame bytes with a good FCS and a
       64-byte frame. Every good frame must be delivered as the model has
       it, every runt must count in ``CNT_RX_RUNT`` and
       ``CNT_DROP_BAD_FRAME``, ``CNT_DROP_NO_CELL`` must stay 0 and every
       cell must come back.
     - 80 runts counted, none refused, 136 frames as model
   * - ``err_runt_mix``
     - Runts of 1 to 59 frame bytes among good frames of 64 to 95 bytes:
       300 at the 5-byte gap on a port drawn from the seed, 200 preemptable
       ones from a merge sublayer partner on port 5, and 200 back to back
       from the host. The same checks, except that a host runt may also be
       refused (``CNT_DROP_NO_CELL``), because back-to-back host runts are a
       flood at the pipeline's rate.
     - none refused on any of the three, frames as model

Scheduled traffic tests
-----------------------

Egress scheduler model
~~~~~~~~~~~~~~~~~~~~~~

``dv/model/bf_ref_sched_pkg.sv`` builds each port's gate timeline in PHC
time. A configuration change adds its list from the change time, with cycle
time extension of the running list (a cycle end at or after
``max(C - extension, T0)`` runs on to ``C``), and after a step the list
restarts at the first cycle start at or after ``t(s) + 8,192 ns``. The change
time must equal ``SCHED_CHANGE_TIME`` for some ``T0`` between the PHC before
and after the arm write.

The egress model replays selection for the copies that left a port. A copy
of a cut-through candidate joins its class queue a bounded time after its
ingress start, and every other copy joins only when it becomes a complete
head after its ingress end, as the Interface document's Selection rules say
(bounds in the table below). A head is a candidate when it is complete, its
gate is open, it fits the guard band (bytes ``W`` plus backlog ``B`` at
0.8 ns a byte against the horizon ``H``) and its shaped class has no negative
credit. The highest candidate goes on a
wire at the port's own clock with preamble and a 12-byte gap. The CBS credit
keeps rising after a selection until the port's backlog, that frame
included, has gone. A cycle end counts as a change to the states of entry 0,
also one that is then extended.

The delay from selection to XGMII is not a documented figure, so the model
runs once at the lower and once at the upper latency bounds, and a start is
compared only where a selection is firm. A selection is firm when no bridge
with latencies between the bounds could have taken another head. A
selection within 128, 16 and 128 cycles after an arm, a list change or a
step, or the first one after them, is not firm.
Comparison resumes where both runs are in one state again and the bridge has
sent exactly their frames. Frames of one class from two receive contexts that
reach the queue within the latency spread of each other are not compared
either. Each test reports how many starts it compared and fails when none
could be.

.. list-table:: Latency bounds of the egress model
   :header-rows: 1

   * - quantity
     - lower
     - upper
   * - selection to XGMII start
     - 48 ns
     - 117.6 ns
   * - ingress end to a complete head (store-and-forward)
     - 0
     - 200 ns
   * - ingress start to the queued copy (cut-through candidate)
     - 0
     - 200 ns
   * - reader time per cell
     - 28.8 ns
     - 35.2 ns
   * - selection ahead of a free wire
     - 0
     - 320 ns
   * - slack on each compared start
     - 9.6 ns
     - 9.6 ns
   * - selection to the correction of a copy without length
     - 3 cycles
     - 120 cycles after the later of selection and ingress end

The upper delay comes from the Architecture document's budget (6 cycles to
dequeue, 12 for slot and read, 60 ns to the wire), and the lower is the sum of
the shortest stage delays. The correction bounds are those of the Interface
document (Guard band).

A cut-through copy has no length at its selection unless its frame ended at
ingress at least the ready bound earlier. Such a copy adds ``M + 20`` bytes
to ``B``, and its correction takes ``M - 4 - S`` off again, down to zero. The
lower run corrects at the earliest time and the upper run at the latest, and
a head whose length is known in one run and not in the other is not firm. A
copy that a transmit reset aborted after its selection counts in ``B`` but
takes no wire time. A test can restrict the compared starts to some
classes, for example when the model's ready bound does not hold for
cut-through copies. The 320 ns covers 32 transmit FIFO words and the
edit pipeline. The slack is the deficit idle count, the start lane and one
cycle.

The wire checks use the captures alone. Moved back by a selection delay
within the bounds, every frame must lie in one open window of its class, and
``SCHED_OVERRUN`` must read 0 unless the model counts one. The end check
expects every ``SCHED_CREDIT`` at zero (an unshaped class keeps its reset
value, and the shaper brings an idle shaped class back to zero). CQF frames must
leave in the first window of their steered class after arrival, except
within 60 ns of a window edge.

``dv/tb/bf_gate_monitor.sv`` samples ``u_sched.gate_states`` and
``time_base.phc_ns`` in every core cycle and compares the states with the
timeline, holding the states before a step until the restart. A change at
``T`` must show in the first cycle with ``t(n) >= T``. The cycle before is
accepted and counted as late, and a change less than 64 ns after the previous
one may be up to 64 ns late. The egress model takes its gates from the
monitor's record. The monitor needs ``+define+BF_GATE_PROBE``, set in
``dv/tests/sched.mk``, and fails every scheduled traffic test without it.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``sched_priority``
     - All gates open, two ports of mixed priorities into port 4. Every
       compared start against the model.
     - 26 of 127 starts compared
   * - ``sched_uc3_gates``
     - Use case 3. Random lists of 2, 256, 3 to 31 and 33 to 254 entries
       from 64 ns intervals, cycle times equal to, above and below the sum,
       random extensions, three list changes per port with base times past
       and future. Gate states in every cycle, starts, windows, change
       times.
     - 22, 17, 35 and 29 of 47 starts on ports 4 to 7
   * - ``sched_change_in_guard``
     - A list change 2.4 µs into an open 3 µs window with 1,518-byte frames
       queued. No overrun at the change.
     - 35 of 47 starts
   * - ``sched_step_back``, ``sched_step_forward``
     - Steps of -7 µs in a 20 µs cycle and +23 µs in a 5 µs cycle. Gates
       held until the restart, ``SCHED_CHANGE_ERRORS`` 0.
     - 23 of 97 and 71 of 97 starts
   * - ``sched_base_past``
     - Base times half the PHC in the past, and the example of the section
       Configuration change of the Interface document.
     - 35 and 48 of 67 starts
   * - ``sched_extension``, ``sched_extension_armed``
     - A 4 µs cycle with a 1 µs extension, the next base time exactly the
       extension after a cycle end on port 4 and 1 ns more on port 5. The
       armed variant gives the armed lists extensions that would flip both.
     - 30 and 37 of 57 starts in each
   * - ``sched_overrun_trim``
     - PHC increment 3.5 ns, class 5 windows of 1,150 to 1,420 ns for six
       frames of about 1,500 bytes. Each window takes exactly one frame, and
       ``SCHED_OVERRUN`` equals the model's count.
     - 6 of 6 starts, overrun 4
   * - ``sched_cbs``
     - Classes 6 and 5 shaped at 19,661 and 13,107 (30 % and 20 %), class 7
       above and class 0 below. The slope sum is refused at 49,153 and taken
       at 49,152. Bandwidth within 2 % of the model and at most 5 % above the
       idle slope, ``SCHED_CREDIT`` every 37 cycles within the model's range
       plus 0.2 µs of slope.
     - classes 5 and 6 at 2.020 and 3.044 Gb/s, model 2.020 and 3.043
   * - ``sched_cqf``, ``sched_dr_step_cqf``
     - CQF on classes 6 and 7 with 8 µs windows, 100 frames, and the same
       with a step of -5 µs (review case 5). A write with equal classes
       refused.
     - 100 of 107 starts in each
   * - ``sched_dr_gate_trim``
     - Review case 7 with the class 0 gate closed: 160 cut-through frames
       into a maximum of 100 cells, exactly 100 leave once it opens.
     - 100 of 160 delivered, 60 refused
   * - ``sched_guard_ct``
     - A class 5 window of 1,000 ns in a 5 µs cycle on port 4, behind
       bursts of 64 to 200-byte cut-through frames of class 0 and one more
       160 to 200-byte frame 700 ns before each window. A 688-byte class 5
       frame per window fits only when the copies without length have been
       corrected. Every class 5 start against the model (eight of eight),
       class 0 starts not compared.
     - 41 class 0 copies cut through, 8 class 5 starts compared
   * - ``sched_list_staging``
     - Two drivers write lists of 12 and 9 random entries for ports 5 and
       6 at once, word by word in turn. Both administrative lists read back
       before the arm and both operational lists after it, gate states in
       every cycle against the monitor, starts under traffic of every class.
     - 35 and 38 of 47 starts
   * - ``sched_cqf_edge``
     - CQF on classes 6 and 7 of port 4 with 2 µs windows. 82 frames of 100
       bytes start from 40 ns before to 40 ns after every opening and closing
       of gate a. Each leaves in the next window of the class that gate a
       at its arrival gives. Where gate a changes within a cycle of the
       start character, either class is allowed.
     - 82 frames, 11 undecided, none outside its window
   * - ``sched_gate_status``
     - A list of 0x0F, 0xF0 and 0x3C for 200, 232 and 264 ns on port 3, and
       ``SCHED_GATE_STATUS`` read 400 times back to back. Every read shows an
       entry with that entry's gate states and ``hold`` clear.
     - 400 reads, none with states of another entry or an entry not in force

Review case 10 is the gate monitor in ``sched_uc3_gates``, and case 15 is
``pre_guard_band``.

Frame preemption tests
----------------------

Merge sublayer partner
~~~~~~~~~~~~~~~~~~~~~~

Every link partner can speak the merge sublayer, with the SMD and count
codes of IEEE 802.3 clause 99 and the mCRC rule, as the Interface document
gives them in section Frame preemption.

The transmit half answers each verify unless told to stay silent or drop
some, and can verify the bridge itself. It cuts a preemptable frame where the
fragment holds 64 x (1 + addFragSize) bytes with its mCRC and 60 frame bytes
are left, or at byte counts a test gives. The receive half checks every
mPacket: SMD, counts, mCRC or FCS, fragment sizes against the bridge's
addFragSize (64 for a last fragment), no SMD-S or SMD-C before it has
answered a verify, and frame count 0 after a transmit reset. It reassembles
frames for the scoreboard and records every mPacket with its start time.

``tb_top`` holds a second ``bf_bridge`` with its own clocks, partners, model
and scoreboard, whose port 7 is wired to port 7 of the first. It runs only in
pair tests. A frame reassembled on the link is checked against the first
model and becomes an ingress frame of the second, so every frame is checked
at each hop.

The express bound is the longest preemptable frame that cannot be cut,
64 x (1 + addFragSize) + 59 bytes, with preamble and gap: 143 byte times, or
114.4 ns, at addFragSize 0. The tests allow 20 core cycles (64 ns) on top. An
express frame's wait is its latency through the loaded bridge less that of
the same frame through the idle one.

While preemption is active, a preemptable frame starts on XGMII only once its
end or 32 words are in hand (bf_mac unit document, Merge sublayer). While no
express copy is read, the reader brings one cell of eight words per wheel
revolution, so the 32nd word reaches the transmit FIFO up to three revolutions
and seven core cycles after the first. The end count crosses one transmit
cycle behind the write pointer, and one more transmit cycle covers the
sampling. The tests therefore add 131.2 ns to the upper selection-to-XGMII
bound of a preemptable frame.

Hold checks
~~~~~~~~~~~

With a gate list of set and hold and set and release entries, the gate
monitor compares ``u_sched.hold`` in every cycle with ``T - HOLD_ADVANCE`` and
``T - RELEASE_ADVANCE`` (entry 0 at the change itself), one cycle late
accepted. From the partner's mPackets the tests check that no fragment starts
while hold is seen, and that a fragment on the wire when hold rises is cut at
the first point the cut rule allows, or runs whole. That point is placed
between -4 ns and +64 ns from the rise on XGMII. Any other cut must fall
where an express frame waits.

The delay from ``hold`` to the MAC is measured at unit level by
``make unit-mac_hold`` (MAC document, section Verification).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``uc2_preempt``
     - Use case 2 on the bridge pair, cut-through everywhere, class 7 express.
       20 express frames of 64 to 1,518 bytes at random phases while ports 1
       to 6 saturate port 7 with preemptable frames (class queues capped at
       48 cells) and traffic flows back. Wait within the bound, every frame
       byte for byte at both hops, no stomped copy, fragment, assembly and
       frame counters equal to the monitors.
     - 296 frames on the link, 15 cut
   * - ``pre_verify``
     - ``VERIFY_TIME`` 8 (3.3 µs). A partner that drops two verifies (model
       case 7), a silent one, then verify disabled and enabled again, and the
       partner verifying the bridge. Three verifies spaced by the verify
       time, no SMD-S before the respond or while failed, ``PREEMPT_EVENT``.
     - passes
   * - ``pre_fragments``
     - 24 frames cut at random bytes, one in nine fragments, express frames
       between fragments, one frame with exactly two express frames during it
       (model case 6), addFragSize 2 on port 6.
     - 83 and 10 continuations, 1 count wrap, smallest 196 bytes
   * - ``pre_sweep``
     - Preemptable frames of 120 to 136 bytes, and a 64-byte express frame
       ready one transmit word later in each case (347 cases). No fragment
       under 64 bytes, frames under 128 bytes never cut, every length from
       128 cut once.
     - 347 cases, worst express wait 118.2 ns, smallest fragment 64 bytes
   * - ``pre_resets``
     - A transmit reset during a continuation, the first verify after it
       dropped (model case 8). Receive resets between fragments and inside a
       first fragment. ``CNT_RX_TRUNCATED`` one per reset,
       ``CNT_RX_SMD_ERROR`` three.
     - 2 copies lost to the transmit reset, ``CNT_DROP_TX_RESET`` 2
   * - ``pre_guard_band``
     - Review case 15. Class 0 windows of 96 and 160 ns in an 8 µs cycle,
       hold 128 ns after each close, frames of 123 to 129 and 1,000 bytes and
       1,500-byte cut-through frames of unknown length. Every start in the
       window the guard band gives, ``SCHED_OVERRUN`` as the model.
     - 11 starts compared, 4 cuts by hold, 45 hold edges exact
   * - ``pre_hold_release``
     - A 2 µs express window (hold, advance 300 ns) and an 8 µs preemptable
       window (release, advance 200 ns), 32 preemptable and 36 express
       frames. Express frames whole inside their window.
     - 14 hold edges in their cycle, 1 cut by hold
   * - ``pre_guard_hold``
     - A 1,504-byte class 0 frame cut by hold, a 1,504-byte express frame at
       the opening, a 1,004-byte class 1 frame. The model must find the
       express frame fits only without the held rest, and class 1 only at
       the second release. The rest is cut there again, so the class 1
       frame is selected when the stop behind it ends, and its start is
       compared with that end plus the selection delay and the
       selection-to-XGMII bounds.
     - rest ends at 49,138.8 ns, class 1 selected by 49,170.8 ns and started at
       49,337.2 ns
   * - ``pre_express_guard0`` to ``3``
     - addFragSize 0 to 3, no hold. Express class 7 opens 800 ns in a 2 µs
       cycle behind 200 back-to-back preemptable frames. Every express frame
       inside its window.
     - 24 express frames each, none outside its window
   * - ``pre_guard_hold_wire``
     - Seven rounds of a class 0 frame of 320 to 560 bytes at addFragSize 1,
       selected under hold and cut by hold in two 64 ns release windows, so
       each cut falls after the rise has crossed to the MAC. Its rest goes
       in the 500 ns class 1 window with a 300-byte class 1 frame waiting.
       No class 1 frame starts before it could be selected behind the last
       fragment of a held rest, one that waited at an opening inside the
       stop starts by the stop end plus the selection delay and bounds, and
       none goes behind more bytes than its window holds. Cover: a class 1
       frame behind a held rest, one timed from the end of a stop, a stop
       that is certain, and a class 0 frame cut twice.
     - 7 stops certain, 4 class 1 starts timed from a stop end, 16 cuts by hold (14 pinned)
   * - ``pre_hold_rest``
     - A 1,504-byte class 0 frame cut twice by hold and a 1,004-byte class 1
       frame waiting. The class 1 frame starts no earlier than the rest's
       last terminate plus the shortest selection-to-wire delay.
     - started 198.4 ns after the rest
   * - ``pre_port_config``
     - Port 1 with a merge sublayer partner under preemptable and express
       traffic, while ``addFragSize`` goes up and down (two writes inside the
       16-cycle bound), preemption goes off and on without verification,
       ``VERIFY_TIME`` drops from 8 to 3 between verifies, and a transmit and
       a core reset come. Every cut is one that a value the frame may have
       allows, no SMD-S goes out while preemption cannot be active, verifies
       keep the spacing they were sent with, and ``CNT_TX_FRAGMENTS`` and
       ``CNT_DROP_TX_RESET`` match the wire.
     - 715 frames matched, smallest fragment 64 bytes after each lowered size
   * - ``pre_tx_enable``
     - ``tx_enable`` of ports 1, 4 and 5 falls and rises three times each
       under load, port 1 about 200 bytes into the first fragment of a
       preemptable frame, with two express frames sent to it at once. Every
       frame arrives whole, no start character comes from the 17th transmit
       edge after a write of 0 to the write of 1 (one edge over the bound for
       the start lane), and every preemptable fragment on the wire from the
       write of 0 to that edge is cut at a point the cut rule allows, no
       later than the first one after it. Each stop of port 1 must find such
       a fragment. Cover: a frame cut by a stop, with nothing but verify and
       respond on the wire until the write of 1, and continued after it, and
       an express frame after a stop.
     - 9 stops, 3 fragments cut by a stop of port 1 and continued after the
       write of 1, 134 frames matched
   * - ``pre_inactive_order``, ``pre_inactive_verify``
     - Ten class 0 frames of 1,500 bytes back to back to port 1, where
       preemption is active without verification. While frame 2 is on the
       wire (100 to 300 bytes out) ``PORT_CTRL`` is written 0x003, or 0x01B
       with the partner answering the verify. Frames end in the order sent,
       none is cut, and every frame arrives whole.
     - write with 183 frame bytes out, no frame cut
   * - ``pre_inactive_stop``
     - Twelve such frames. While frame 3 is on the wire (150 to 350 bytes
       out), 0x009, 0x001 and 0x003 are written about 1 µs apart. Frame 3 is
       cut once inside the stop and its rest goes whole before frame 4, no
       other frame is cut, and frames end in the order sent.
     - 1 frame cut, 1 continuation

Stream policing and FRER tests
------------------------------

``dv/model/bf_ref_psfp_pkg.sv`` holds meters (tokens in 2\ :sup:`-14`
bytes, elapsed time limited to 2\ :sup:`28` ticks), stream gates with
latches, octet budgets and the hold after a step, and ATS schedulers (times in
2\ :sup:`-8` ticks). ``dv/model/bf_ref_frer_pkg.sv`` holds vector and match
recovery with the history, lost count, reset timeout and latent difference,
and is checked against the worked example of the Interface document first.
The order is filter, gate, maximum SDU, meter, recovery, ATS. A cut-through
frame is charged its filter's maximum SDU.

Meters and ATS use the arrival tick, taken as the partner's start time over
3.2 ns. Because the bridge samples it across a clock crossing, a frame whose
color differs within 3 ticks either side is undecided, as is a frame within
500 ns of a stream gate change or within one timer unit of a reset timeout.
An undecided frame fails the test. ``psfp_gate_short`` takes the PHC from the
gate monitor and narrows the band to 16 ns. ``psfp_gate_edge`` places frames
at the gate changes on purpose. There the model leaves a frame undecided when
its gate changes between two cycles before the edge of its start character
and one cycle after the character, with half a tick more on each side for a
capture delay other than the reset value. Its copies are optional, and the
test settles its counts from what the bridge did.

The links of ``dv/tb/bf_tb_link_pkg.sv`` share one grid of 400 ns slots with
one frame per slot. A frame waits a random number of slots up to the reorder
depth, a duplicate waits its own, and a cut link drops everything. The delays
come from the links' own 64-bit LCG, so they do not move when the design
changes. A link can hold back given numbers until it has carried a number a
given distance past them.

After the end check, every stream test reads the next number of each
generating handle, ``FRER_LATENT_ERRORS`` (0 outside ``frer_latent``) and
``SGATE_DROPS`` of each gate.

In ``uc5_babbler`` the babbler's frames are placed only where their color is
the same from 8 ticks before to 12 after the planned arrival. Each rank of a
well-behaved stream's sorted latencies must lie between 64 ns below and
403.2 ns above the same rank without the babbler (one 400-byte frame on the
wire plus 20 core cycles).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``uc4_frer``
     - Use case 4. 240 frames numbered from 65,436, split to ports 1 and 2,
       links with a reorder depth of 15 slots and 20 % duplicates, the port 2
       link cut after 120. Held copies around the wrap. Vector recovery,
       history 16. Every number once on port 5, next generation number 140.
     - 60 and 27 duplicates, 121 dropped on the cut path, 206 discarded, 4
       copies from before the wrap after ones from after it
   * - ``frer_wrap_dup``
     - Numbers 65,530 to 8 on two ports, 65,534 missing, history 8.
     - 14 passed, 6 discarded, 1 lost
   * - ``frer_timeout``
     - Reset timeout of 4 units, a second copy 6 units later passed as new,
       two scan resets within the documented window, then no further reset.
     - scan resets 67.9 and 99.0 µs after the last pass
   * - ``frer_vector_match``
     - The same 15 numbers into a vector and a match instance.
     - 11 and 12 passed
   * - ``frer_rogue``
     - Numbers 100 to 111 with rogue numbers just outside the window.
     - 4 rogue
   * - ``frer_latent``
     - Difference 6, both paths, one silent path, then the latent reset.
       Error count, handle, status bit and ``irq``.
     - 40 passed, 20 discarded
   * - ``uc5_babbler``
     - Use case 5. A babbler (maximum SDU 400, meter 100 and 50 Mb/s with
       bursts of 3,000 and 1,500 bytes, gate open 20 of 40 µs) beside two
       256-byte streams, all into port 2. Every counter and the latencies
       within the tolerance.
     - 94 gate, 13 SDU, 61 meter drops, 18 passed
   * - ``uc5_babbler_ct``, ``dr_babbler_ct``
     - The same with cut-through (review case 6). An oversize frame that
       passed is stomped or dropped and counted twice.
     - 3 and 2 stomped oversize frames
   * - ``psfp_meter_limits``
     - Frames at and one byte above both bursts, then the coupling flag.
     - second fill 2 green, 1 yellow, 2 red
   * - ``psfp_meter_color``
     - Color-aware meter, drop on yellow, mark all red with its latch.
     - 2 yellow dropped, 3 red
   * - ``psfp_meter_ct``
     - Cut-through frames charged the maximum SDU of 500, then
       store-and-forward frames charged 96 bytes.
     - 3 of 5 and 15 of 16 green
   * - ``psfp_meter_b2b``
     - Seven identical frames at once, six times, into one meter.
     - 21 passed, 21 red
   * - ``psfp_gate_octets``
     - A 1,000-byte octet budget with and without the exceeded latch.
     - 7 and 2 gate drops
   * - ``psfp_gate_ipv``
     - A gate with IPV 7 while class 0 of port 2 is full.
     - 24 frames overtaken
   * - ``psfp_gate_step``
     - Review case 5: a step of -10 µs inside an open window of a 40 µs
       cycle. Frames pass on the held state, the list restarts at the next
       cycle start.
     - restart at PHC 200 µs
   * - ``psfp_gate_short``
     - Two 200 ns entries, 1,518-byte frames 1.6 µs apart at phases 8 ns
       apart. Every frame judged by the state at its arrival.
     - 72 frames at 36 phases, 36 passed and 36 dropped as the model
   * - ``psfp_gate_edge``
     - A gate open 2 µs and closed 2 µs, and 100-byte frames from 48 ns before
       to 48 ns after every opening and closing, with ``RX_CAPTURE_DELAY``
       18, 0 and 60. A capture delay d moves the arrival by d - 18 quarter
       ticks. Every decided frame passes or is dropped as the gate state at
       its arrival gives.
     - 294 frames, 42 undecided, none against the gate state
   * - ``ats_order``
     - Two ATS streams of 100 and 50 Mb/s in one group. Every frame after
       its eligibility time, at most 2 µs after when held, in their order.
     - 4 held, interleaved six times
   * - ``ats_residence``
     - The worked example of the Interface document.
     - 2 residence-time discards

Stream gates at full size
~~~~~~~~~~~~~~~~~~~~~~~~~

``make unit-psfp_gates_all`` drives ``bf_psfp_gates`` on its own through its
ports, with all 32 gates of 16 entries, and compares every frame's drop and
IPV and every list read and gate register with ``bf_ref_sgate_list`` in
``dv/model/bf_ref_psfp_pkg.sv``. The model is written from the Interface
document (Stream gates, Gate control lists, Configuration change, and Phase
steps and time sets). It is advanced once per core cycle on the look-ahead
PHC that the testbench drives, so it runs four cycles ahead of the unit. It
records every change and every pass of an entry with its tick, and it judges
a frame by the newest change at or before its capture tick. The testbench
presents a frame as ``bf_psfp`` does, with the capture tick in cycle 0 and the
check in cycle 1, and takes the answer to a list command in cycle 6 and to a
register request in the next cycle.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - what shows that it happened
   * - all gates at the shortest interval
     - every gate runs 160 ns entries from one base time, with lists of 2 to
       16 entries, octet budgets on nine gates and a latch on two. Frames
       are captured at every tick of every gate's cycle, also across the
       wrap of the PHC low word.
     - every capture phase of every gate reached, entry starts of all 32
       gates in the same core cycle, every change time read 200 cycles after
       the last of 32 arms
   * - list change with extension
     - a new list on gate 5 from a base time in the past, armed so that the
       last cycle end before the change lies after T0, while gate 6 gets a
       change that cuts its cycle short
     - frames inside the extended entry, every tick around both changes,
       both lists read back swapped
   * - changes during planning
     - gates 10 and 14 in turn, and gate 11 rearmed 2 to 20 cycles after
       them, then gate 13 armed between 2 and 151 cycles before the change of
       gate 11
     - every tick around each change judged by the new list from the
       change time on
   * - phase steps
     - a step of -3,011 ns and one of +5,003 ns in mid-cycle, the first
       while gate 20 has a change pending whose time equals its restart.
       Then all 32 gates are armed back to back from a base time long past,
       and a step of -1,237 ns comes 60 cycles after the last arm.
     - frames captured before the step and checked after it, frames held,
       every gate restarted at entry 0, the change times computed again,
       and frames at each change tick and the tick before
   * - refusals
     - an entry below the shortest interval, a write to the operational
       list or while a change is pending, and changes with length 0 or 17,
       a cycle time below 160 ns, or while one is pending
     - the error answer, ``SGATE_STATUS`` bit 4 and ``irq``
   * - status of one cycle
     - ``SGATE_STATUS`` read every other cycle across the first change of
       gate 1 and across five changes of gate 2 between closed and open,
       started on both parities of the change tick
     - every read shows the pending bit and the state of one cycle, and
       each poll has reads on both sides of its change

A frame is sent only where the Interface document decides its outcome.
Random frames are captured at most 150 ticks (three entries of the shortest
interval) before their check, well within the 1,024 ticks of views that the
gates keep, and the model takes four ticks of margin below that window. A
frame that meets an open gate must also be captured in the pass in force at
its check whenever that pass or the pass of its capture has an octet budget.
The rule that a frame of an earlier pass is not compared with the octets
left is therefore not exercised by this test. Capture phases of the first case
that can be checked only across such a pass start are counted apart, and
more than one in ten fails the test. ``SGATE_CHANGE`` is read back 1,536
cycles after an arm or a step, the latest time at which the Interface
document has the new change time readable. Its value before that time is
not checked.

Partial register writes
-----------------------

These unit tests write registers with partial strobes and compare every read
with a byte merge, computed in the testbench, of the values written before.
Refusals are predicted from the merged value.

.. list-table::
   :header-rows: 1

   * - test
     - registers
     - cases
   * - ``unit-psfp_gate``
     - the admin registers, ``SGATE_CTRL``, ``SGATE_STATUS`` and
       ``SGATE_DROPS``
     - a partial first write of a field, 80 random writes with every strobe
       pattern including none, changes refused on a merged cycle time of 128
       and a merged length of 0, the change bit without byte 3, the clear
       bits without byte 0, and a drop count write with no strobe
   * - ``unit-buf_regs``
     - ``CT_START_CELLS``, ``HIGH_WATER``
     - 400 random writes with the error answer predicted, and every strobe
       pattern of ``HIGH_WATER`` with its restarts counted
   * - ``unit-parse_regs``
     - ``PARSE_HWM_CLEAR``
     - 200 writes of random data and strobes, with the marks of all 17
       receive contexts read after each
   * - ``unit-csr_axil``
     - counters
     - a clear with no strobe on either word, then one with byte 3 of the
       high word
   * - ``unit-time_phc``
     - ``STEP_HI``, ``SET_NS_HI``, ``INC_NS``
     - writes with no strobe, which must leave the PHC as the model has it,
       and a ``STEP_HI`` write of bytes 3 to 1 that steps by the merged word
   * - ``unit-sched_gcl_staging``
     - ``SCHED_GCL_CONTROL``
     - every strobe pattern without byte 0 while a change is pending, with
       bit 0 set in the data, answered without an error and without an arm
   * - ``unit-sched_gcl_staging``
     - gate control list words 0 and 1
     - every partial strobe pattern on both words, each refused with the
       entry and the staged word 0 unchanged

Time, counter and host port tests
---------------------------------

``bf_ref_time_pkg`` holds the PHC as segments, each a 96-bit start value and a
64-bit increment from a given core cycle. Cycle 0 is the first cycle after the
core reset. An increment write starts a segment nine cycles after its
acknowledge, and a step or set ten cycles after it. The tests take the
acknowledge two cycles before the first cycle of ``BVALID``. The Interface
document does not give that cycle, so this constant agrees with the design
rather than with a document. It matters only after a set, and each test
prints the errors that other choices would give. The ideal timestamp is the
PHC at the XGMII edge that sampled the start word, plus 3.2 ns for lane 4 and
the port's latency register. A capture within two cycles of a step or set is
left out, and more than one in ten left out fails the test.

The two-step model follows section Host stream of the Interface document. A
result enters its queue between its frame end on ``xgmii_txd`` and 200 ns
later, and a record leaves between the end of the record before and the
acceptance of its own first beat. Where these windows leave the outcome open,
``TXTS_DROPS`` is expected within a range.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - figure
   * - ``time_uc6``
     - Use case 6. Different latency registers per port, 14 rounds of
       receive and transmit timestamps on lanes 0 and 4, trims of +400, -300
       and +150 ppm, steps of +1,000,003 and -777,777 ns and a set. Every
       timestamp within 3.2 ns. Ports that show no transmit start on lane 4
       get up to 16 more rounds with a frame length swept one byte a round.
     - 1.950 ns worst over 229
   * - ``time_pps``
     - ``PPS_WIDTH`` 1 µs, ``PPS_PERIOD`` 5 µs, trims of +5,000 and
       -2,000 ppm and steps of +1,700 and -2,300 ns between pulses. Every
       edge in the model's cycle, interrupt cause bit 1.
     - 10 pulses
   * - ``counters_readout``
     - Every receive drop reason once per port, a stream SDU drop, host
       frames, a stomped copy, then every per-port and all 1,024 handles'
       stream counters.
     - 16,767 counters
   * - ``host_backpressure``
     - ``m_axis_tready`` low while 48 timestamped frames fill every two-step
       queue of four, one port overflowing while another accepts. Levels and
       drops as model and plan, records in order of frame end (within 50 ns
       across ports), every timestamp within 3.2 ns.
     - 56 timestamps within 1.692 ns
   * - ``csr_wstrb``
     - Every read-write register of every register window whose read
       returns a stored value, at a port, gate and index drawn from the
       seed. Each is written a legal value with full strobes, then a random
       word and a random field value with twelve strobe patterns (among them
       0x1, 0x2, 0x4, 0x8, 0xC, 0x3 and 0x0). The response and the read-back
       must match the testbench's byte merge, with the register's own range,
       field and whole-word rules applied to the merged value. The command
       and clear bits of ``SNAPSHOT``, ``PARSE_HWM_CLEAR``, ``SGATE_CTRL``,
       ``SGATE_STATUS``, ``SCHED_GCL_CONTROL`` and both ``IRQ_STATUS``
       registers must not act unless their byte is strobed, and
       ``HIGH_WATER`` restarts on every write that strobes a byte and keeps
       its value on a write that strobes none.
     - 59 registers
   * - ``cnt_worst_rate``
     - The worst traffic of the ``bf_csr`` unit document (Why no event is
       lost). Ports 0 to 3 send 256 minimum frames back to back, ports 4 to 7
       send 48 preemptable 188-byte frames cut into 64-byte fragments between
       112 express minimum frames, and the host sends 256 minimum frames
       back to back. The minimum frames are class 0, except that one in
       sixteen each is tagged with PCP 3, 5 and 7. The long frames carry
       PCP 6, above every preemptable class of the minimum frames, so at
       every egress their copies keep the preemptable context busy while
       the class 7 copies come on the express context, and every port must
       send continuation mPackets. Every frame floods to all ports and the
       host, with class and port maxima of 48 and 192 cells, and belongs to
       one of six streams per source (pass, yellow, red, SDU or blocked
       filter, tagless at recovery with generation, R-TAG duplicates with
       strip). The host reads four banks under traffic (no low word may go
       back) and ``irq`` is watched with only ``IRQ_MASK`` bit 8 set. At the
       end every per-port, edit and per-stream counter is compared with the
       model, and ``CNT_DROP_ADMISSION`` and the class block with the copies
       the scoreboard found refused. ``CNT_TX_HOLD`` is not driven.
     - 113 continuation mPackets, 8,122 copies refused, 128 refused-copy,
       edit and host counters compared, no low word went back
   * - ``cnt_host_tx``
     - Every port floods untagged broadcasts of 64 to 1,518 bytes into VLAN 1,
       of which the host is a member, one frame each and then nine more
       rounds. ``CNT_TX_FRAMES`` and ``CNT_TX_BYTES`` of index 8 are read
       after the first round and after the rest, and must count the frame
       records received.
     - 80 frame records of 51,340 bytes

Cover points
------------

Every ``cover property`` in a bound checker is a cover point. The corner
cases of the requirements have their own, in ``rtl/chk/cover_chk.f``, which
only the top-level build includes. The conditions are our own reading of the
corner cases:

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
   * - ``c_change_in_guard_band``
     - a list change is taken while its time lay within 1,240 ns before the
       next close of an open gate
   * - ``c_express_at_short_remainder``
     - an express frame waits during a fragment long enough to end whose
       remainder is under the 60 bytes needed to cut it
   * - ``c_duplicate_across_wrap``
     - recovery drops a copy whose number and the recovery number lie on
       opposite sides of the wrap (top four bits 0xF and 0x0)
   * - ``c_backward_step_while_running``
     - the look-ahead PHC goes backward while a gate list runs
   * - ``c_cut_through_stomp``
     - a cut-through copy already on its way out ends with a stomped FCS

Coverage
--------

``make coverage`` runs ``make test COVERAGE=1`` with Verilator's
``--coverage-line`` and ``--coverage-user``, building the top level once in
``build/top-cov/``, and ``dv/scripts/coverage.py`` merges the data. Line
coverage counts the lines of Verilator's block points and branch coverage
every arm of ``if`` and ``case``. Toggle coverage is not collected, and
``dv/coverage.vlt`` turns coverage off in the testbench. The figures cover
``rtl/`` less ``rtl/chk``, and a point counts when any instance hit it in any
test. The target fails below 90 % lines or branches, when a test left no
data, or when a cover point was never hit. A known failure stops on
``$fatal`` without data, so it is reported, not failed again.

Exclusions are in ``dv/coverage_exclusions.tsv`` with file, line text and
reason. A line is found by its text, and an exclusion whose text is gone
fails the target. Only unreachable defaults and code for parameter values no
build uses are excluded.

Limits
------

These are what the tests leave out or accept loosely. Failing tests and the
limits that affect the use of the block are known issues in the README.

Method:

* Outside the scheduled traffic tests strict priority is checked only with
  the scoreboard's margin, so a faster wrong choice is not seen there.
* Start times are compared only where the egress model's two latency runs
  agree, so many starts stay open, none where shaped classes compete. CBS
  timing is judged by bandwidth and credit range only.
* The latency bounds of the egress model, the 60 ns CQF edge band, the
  -4 to +64 ns hold point and the reset windows are the testbench's reading of
  the budgets, not documented figures. ``sched_overrun_trim`` allows up to
  eight cycles of selection delay after an opening, and ``pre_guard_hold``
  and ``pre_guard_hold_wire`` allow the same after the end of the stop
  behind a held rest.
  Without them the class 1 start of ``pre_guard_hold`` would be 14.4 ns
  late. Both cuts there come while ``hold`` is still crossing to the MAC,
  so the stop is not certain and the earliest start stays at the release.
* The gate monitor accepts changes one cycle late, which the requirement
  allows and the Interface document does not.
* The express guard band tests accept a late start up to the latest
  selection-to-XGMII delay (117.6 ns plus slack), because the ports do not
  show the selection time.
* A cut by ``hold`` is pinned to one point only when ``hold`` reaches the MAC
  before the frame's 64th byte, which no run has done. In ``pre_guard_band``
  a frame selected at an opening can reach XGMII up to 274.4 ns later, after
  hold, and is then sent whole.
* Every preemptable frame is allowed the 131.2 ns of a frame that waits for
  32 words (Frame preemption tests). A frame whose end is in its second cell
  waits at most one revolution, so its start may be up to 64 ns later than
  its own bound without failing a test.
* The express bound is checked as the model's worst case for every frame,
  not against a per-frame prediction of the cut point, and ``pre_sweep``
  places the express frame by its ingress time, so its arrival at the MAC
  moves by a few cycles.
* The step tests draw traffic from their own generator and compare few
  starts (see Scheduled traffic tests).
* At the nominal increment the end check expects no overrun, although a
  frame that met its guard band exactly may be counted.
* The end check takes ``CNT_TX_FRAGMENTS`` from the partner, accepts a range
  next to a reset, and leaves out by name the counters a test cannot predict.
  ``CNT_RX_TRUNCATED``, ``CNT_DROP_INIT`` and ``CNT_TX_UNDERRUN`` are only
  bounded.
* Stream tests keep frames clear of the decision edges given under Stream
  policing and FRER tests, and the latent error count is checked against a
  range.
* Two-step drop counts and the record order are checked within windows,
  because the ports do not show when a record enters its queue. Only the half
  of the turn rule between the two record kinds that the ports show is
  checked.
* A frame cut by a reset of its own port is accepted as a prefix, so egress
  after a core reset is not checked against the model. A cut-through copy cut
  by a receive reset ends with one filler byte before its stomped FCS, which
  the scoreboard skips. The host frame in the first cycle after a core reset
  is optional.
* Stomped copies in ``bad_frames`` are matched up to the error character or
  the end, so a stomp that cuts the frame short is accepted.
* ``dr_trim`` reads a 64-byte cut-through frame as ended when its copies are
  enqueued, so it is charged one cell.
* ``err_max_frame_crossing`` takes the write response at the cycle in which
  the bus model returns, at or after the handshake, so its 16-cycle bound has
  up to one core cycle to spare.
* The proofs run at small sizes with restricted neighbours (Formal proofs
  document, section Limits).

Not reached:

* No cut-through copy underran from the ports, so the underrun end (error
  character, stomped FCS, ``CNT_TX_UNDERRUN``) is checked at unit level only.
  ``dr_sdu_late_ct`` never saw a 90-byte copy start, so the stomp of a late
  SDU check is not exercised there.
* ``err_no_cell`` still accepts a truncated frame in ``CNT_RX_FRAMES`` or
  not, although the Interface document now counts it there.
* Host frames are always stored and forwarded (Interface document,
  Forwarding), so the host port cannot drive a cut-through underrun either.
* ``err_counter_burst`` drives one burst pattern, and no test runs sustained
  one-bank traffic against a loss bound, because the Interface document gives
  none.
* ``CNT_LEARN_DROP`` for a full learn queue is tested at unit level only.
* ATS charging of a frame of unknown length is not tested.
* Not covered at the top level: ``CNT_STREAM_MATCH`` of frames dropped after
  identification, frames that already carry an R-TAG, streams
  of host frames, FRER on host frames, IPv4 fragments and IPv6 extension
  headers, table races of the stream tables, the meter at its 32-bit tick
  wrap (13.7 s) and elapsed-time limit (0.86 s), the closed-due-to-invalid-
  receive latch, a stream gate list change or extension, tagless frames at a
  recovery instance, strip to a tagged and an untagged port in one run, and
  more than one latent reset period.
* The use case 5 check runs the well-behaved streams above the babbler's
  class, so a babbler not contained shows only as one frame of its length
  ahead of them, or as lost frames.
* The cycle in which a time command takes effect is not tested, because the
  Interface document does not give it.
