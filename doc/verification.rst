Verification
============

The top-level testbench drives ``bf_bridge`` only through its ports, the way
a board would: eight XGMII link partners, an AXI4-Lite master and an
AXI4-Stream source and sink on the host side. It was written from the
Interface document and the Architecture document, without reading the RTL.
Every frame that leaves the bridge is compared byte for byte with the copy
that a transaction-level reference model predicts, and every egress capture
is dissected by tshark and has its FCS checked by Python's ``zlib``.

Testbench
---------

``tb_top`` instantiates the design with its default (full) sizes and these
models:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/bf_tb_pkg.sv``
     - frame class, the testbench's own bitwise CRC-32, pcap reader and
       writer, and the mailboxes between tests and models
   * - ``dv/tb/bf_tb_clock.sv``
     - clock with its own period offset and phase
   * - ``dv/tb/bf_xgmii_tx_bfm.sv``
     - link partner into a receive port: start on lane 0 or 4, deficit idle
       count, error character and FCS corruption, and the receive reset of
       the port. With the merge sublayer on, it also sends verify and
       respond mPackets and fragments preemptable frames
   * - ``dv/tb/bf_xgmii_rx_bfm.sv``
     - link partner of a transmit port: decodes XGMII, checks the framing and
       the minimum gap, time-stamps each start character, and drives the
       transmit reset of the port. With the merge sublayer on, it checks
       every mPacket and reassembles preemptable frames
   * - ``dv/tb/bf_mm_pkg.sv``
     - merge sublayer codes, mCRC, mPacket records and the controls of the
       partners
   * - ``dv/tb/bf_axil_master.sv``
     - AXI4-Lite master with random valid delays and ready stalls
   * - ``dv/tb/bf_axis_source.sv``, ``dv/tb/bf_axis_sink.sv``
     - host stream source with ``tvalid`` gaps, sink with random ``tready``
   * - ``dv/tb/bf_bridge_top_chk.sv``
     - port assertions, bound into ``bf_bridge``
   * - ``dv/model/bf_ref_pkg.sv``
     - reference model of forwarding
   * - ``dv/tb/bf_scoreboard_pkg.sv``
     - scoreboard and egress scheduling checks
   * - ``dv/tb/tb_top.sv``, ``dv/tb/bf_tb_env.svh``, ``dv/tb/bf_tb_regs.svh``
     - harness, resets, host records, register access, and the second bridge
       of the pair tests
   * - ``dv/tests/bf_top_tests.svh``
     - the tests
   * - ``dv/scripts/gen_frames.py``
     - scapy generator of the pcap files in ``dv/tests/cases/``
   * - ``dv/scripts/check_pcap.py``
     - tshark dissection and ``zlib`` FCS check of the egress captures

Each XGMII clock runs at 156.25 MHz with its own phase and a fixed offset
between -100 and +100 ppm, different for every port and direction. The link
partners time-stamp a frame at the clock edge where the bridge (or the PHY)
samples the word with its start character, plus 0.8 ns per lane, so a start
in lane 4 counts 3.2 ns later.

The frames come from scapy: every length from 64 to 1,518 bytes
(``lengths.pcap``), 64, 69 and 1,518 bytes, and a mix of common sizes. They
cycle through IPv4 and IPv6, UDP and TCP, untagged and tagged (VID 100), and
carry their FCS. Tests rewrite the MAC addresses and recompute the FCS. The
frames are regenerated with ``python3 dv/scripts/gen_frames.py`` from the
repository root.

Reference model and scoreboard
------------------------------

The model takes every frame when its link partner has sent it and applies the
rules of the Interface document, section Forwarding: receive checks (FCS,
error character, runt, maximum frame length), VLAN classification with PVID
and default PCP, the member check, learning per FID, static MAC entries,
flooding to the VLAN's members less the ingress port, the untagged set, PCP
remap, padding to 64 bytes, and the priority-to-class map. Host frames with
the direct bit go to their port set unedited. A bad frame on a cut-through
port gives copies that may appear with a stomped FCS on cut-through egress
ports, or not at all.

The scoreboard keeps the expected copies per egress port, receive context and
class, in arrival order. An egress frame must equal the head of one of these
queues. Skipping an expected copy to reach a match is an order error unless
the copy is optional. Copies still waiting at the end are lost, and frames
that match nothing are extra or corrupted. Strict priority is checked with a
margin: a frame of class c must not start while a copy of a higher class has
been waiting for more than 2 µs after its ingress end.

Copies become optional only where the Interface document allows a loss: a
frame on a port's receive side within 200 ns before or 500 ns after a receive
reset, copies queued for a port or arriving within 1 µs after its transmit
reset, copies pending at a core reset, and every copy in the congestion test,
where admission decides.

Running
-------

``make top-<name>`` builds one Verilator binary of ``tb_top`` (with
``--assert``) in ``build/top/`` and runs the test with ``+test=<name>``, seed
7 and ``+verilator+rand+reset+2``. It prints one line, ``PASS <name>`` or
``FAIL <name>: <reason>``. A test passes only when the simulation ends with
no error and every egress capture passes ``check_pcap.py`` (tshark must be
installed). ``make top`` runs every test in ``TOP_TESTS`` and fails only for
tests that are not listed in ``dv/known_failures.txt``.

``make test`` builds the binary while the unit tests run, then runs the
top-level tests, and ends with one tally. If the build fails, every top-level
test fails with it. ``make test-unit`` and ``make test-top`` are its two
halves. CI runs ``make coverage``, which is ``make test`` from instrumented
builds followed by the coverage report (section Coverage), while lint, elab
and the proofs run beside it.

Every test has a watchdog on core cycles. Every test ends by checking that
traffic stopped cleanly: ``FREE_CELLS`` is back at its value after
initialization (which must equal ``CELLS``), and ``CELLS_IN_USE``,
``QM_PORT_USED``, ``QM_ENTRIES_USED`` and ``QM_SHARED_USED`` are 0.

Unit tests run with ``make unit-<name>``, which builds
``dv/unit/<name>/<name>.f`` with the top ``tb_<name>`` in ``build/unit/`` and
prints the same result line. Paths in the file lists are relative to the
repository root, where make runs Verilator. Unit testbenches take their common
parts from these files in ``dv/unit/common``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``bf_unit_tb.svh``
     - clock and cycle watchdog macros, and the ``fail`` and ``pass`` functions
       that print the result line
   * - ``bf_unit_regs.svh``
     - register access on ``bf_reg_if`` with the request held until its
       acknowledge
   * - ``bf_time_tb.svh``
     - ``bf_time`` with its clock, cycle count, register commands and reset,
       for the time tests
   * - ``bf_unit_pkg.sv``
     - bitwise CRC-32 of the MAC tests
   * - ``tb_time_model_pkg.sv``
     - cycle model of the PHC
   * - ``mac_port.f``, ``time.f``
     - RTL and checkers of the MAC port tests and of the time tests

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points reached (checked in the test)
     - status
   * - ``smoke``
     - One unknown unicast from port 0 floods to ports 1 to 7, then a frame
       to the learnt source goes to port 0 alone. ``FDB_LEARNED`` matches the
       model.
     - flood, learned unicast
     - passes
   * - ``cut_through_latency``
     - Every length from 64 to 1,518 bytes from port 0 to an idle port 1,
       cut-through on at both. Start to start within 400 ns, worst figure
       printed. Learning of all eight stations.
     - all 1,455 lengths measured
     - passes
   * - ``line_rate``
     - All eight ports at line rate (port p to port p+1) with 64, 69 and
       1,518 bytes and mixed sizes: every frame delivered intact, ingress
       back to back, and no egress more than 500 ns behind an ideal port
       that sends back to back from a fixed latency.
     - four frame sets, 18,904 frames
     - passes
   * - ``congestion``
     - Ports 0 to 3 at line rate into port 4 (1,518 bytes). Every delivered
       frame intact and in order per context and class, and the missing
       copies equal ``CNT_DROP_ADMISSION`` of port 4.
     - at least one admission drop
     - passes (947 delivered, 1,460 dropped and counted)
   * - ``reset_rx``
     - Receive resets of 7 cycles on port 2 and 1 cycle on port 5 in
       mid-traffic, each released with a start character in the first cycle
       after it. Frames outside the reset window all delivered intact.
       ``CNT_RX_TRUNCATED`` counts the frame cut by each reset (one more is
       allowed for a frame still in the receive FIFO).
     - port 2 forwards after its reset
     - passes
   * - ``reset_tx``
     - Transmit resets of 9 cycles on port 3 and 1 cycle on port 6 in
       mid-traffic. The port sends idle from the second cycle of its reset,
       no cut frame continues after it, and later frames are delivered.
       ``CNT_DROP_TX_RESET`` equals the number of copies lost, the one cut
       on the wire included.
     - none beyond the scoreboard
     - passes
   * - ``reset_core``
     - Core reset of 5 cycles in mid-traffic, a register read and a direct
       host frame whose valids are seen in the first cycle after it, no
       ready signal high in reset, frames during the initialization sweep
       dropped, then set-up and forwarding again.
     - forwarding after the reset
     - passes
   * - ``host_inject``
     - 64 host frames, untagged and tagged, with the direct bit to one port
       each, classes 0 to 7, under ``tvalid`` gaps. Tags keep their VID and
       get the PCP of the class.
     - none beyond the scoreboard
     - passes
   * - ``host_records``
     - Broadcasts from all ports with the host in the VLAN reach the host as
       frame records under 60 % ``tready`` stalls. Record type, reason,
       length and context checked.
     - none beyond the scoreboard
     - passes
   * - ``bad_frames``
     - Port 0 sends good frames between frames with a wrong FCS, an error
       character, 60-byte runts and 1,530-byte frames. The bad ones are
       dropped, and ``CNT_RX_FCS_ERROR``, ``CNT_RX_XGMII_ERROR``,
       ``CNT_RX_OVERSIZE`` and ``CNT_RX_RUNT`` equal the model's drops. Then,
       with cut-through on at ports 0 and 1, bad broadcasts leave port 1 with
       a stomped FCS or not at all, and nowhere else.
     - stomped copies seen
     - passes (20 stomped copies)

The port assertions in ``bf_bridge_top_chk`` run in every test: no AXI4-Lite
or ``s_axis`` ready at a ``clk_core`` edge in core reset, no valid output from
the second edge of a core reset, response and record payloads held until
taken, ``m_axis_tkeep`` all ones before ``tlast``, known outputs out of reset,
and idle on a transmit port from the second cycle of its reset.

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - cut-through start to start, every length 64 to 1,518 bytes
     - 400 ns
     - 391.6 ns worst, at 210 bytes
     - ``make top-cut_through_latency``
   * - line rate, all eight ports, 64, 69, 1,518 bytes and mixed
     - no loss, no egress behind line rate
     - no loss, at most 54.6 ns behind the ideal port
     - ``make top-line_rate``

Known issues
------------

1. A transmit port can start a frame up to 12.8 ns after a core reset is
   asserted, and cuts it with an error character after as little as one
   data word. The Interface document allows this, and the testbench takes
   such a fragment as a copy cut by the reset (``reset_core``).

Not covered yet
---------------

These are not checked by the tests of this table: preemption, stream
identification, stream policing, FRER, gates, CBS, ATS, timestamps, PPS and
interrupts (stream identification, policing, FRER and ATS have their own
tests below), a maximum frame

These are not checked by any top-level test yet: stream identification,
PSFP, FRER, gates, CBS, ATS, timestamps, PPS and interrupts, a maximum frame
length other than the reset value, VLAN filtering drops, the frame and byte
counters against the model in the tests of this section (only the drop
counters named above are compared), and host frames looked up like a port's
frames. The stomped
copies of the ``bad_frames`` test are matched against the copy's bytes up to
the error character or the end, so a stomp that cuts the frame short is
accepted. The tests of this section still check strict priority with a
margin of 2 µs, so a wrong choice made faster than that is not seen there.
The scheduled traffic tests below use the time-annotated scheduler of the
model instead. The line-rate check
compares each egress with an ideal port. The reset windows in which frames may be lost are the
testbench's reading of the Interface document, not numbers from it. Of the
port configuration, only ``PORT_MAX_FRAME`` is written while frames run at
the top level (``err_max_frame_crossing`` below). The other writes are
checked in the MAC unit tests (``make unit-mac_rx``, ``make
unit-mac_preempt`` and ``make unit-mac_tx_core_reset``, described in the
MAC unit document).

Design-review tests
-------------------

These tests drive the cases of the Design review document through the top
level, with the same testbench, seed and end-of-test checks as the tests
above. They are in ``dv/tests/bf_review_tests.svh`` and listed in
``dv/tests/review.mk``, so ``make top`` runs them too. Where a test leaves
the reference model's forwarding decision to admission or to a reset, the
copies concerned are optional and the test compares the missing ones with
the drop counter instead.

.. list-table::
   :header-rows: 1

   * - test
     - review case
     - stimulus
     - checks
   * - ``dr_ct_no_copy``
     - 1
     - Cut-through on ports 0 to 3. Port 0 sends 80 mixed frames to port 1
       while class 0 of port 1 has a minimum and maximum of 0 cells, then 60
       frames to its own learnt address between frames to port 2, then 40
       frames of 1,518 bytes to port 1 through four transmit resets of port 1
       (1, 3, 7 and 2 cycles). Port 2 sends to port 3 throughout.
     - No copy leaves port 1 in the first part, and ``CNT_DROP_ADMISSION``
       of port 1 is 80. ``CNT_DROP_NO_DEST`` of port 0 equals the model's.
       ``CNT_DROP_TX_RESET`` of port 1 equals the number of copies lost. ``FREE_CELLS`` is back after each part.
   * - ``dr_multicast_ct``
     - 2
     - Cut-through on every port. Port 0 sends every third length from 64 to
       1,518 bytes at line rate, to the broadcast address, to a multicast
       set of ports 1 to 7, to a set of ports 1, 3, 5 and 7, and to an
       unknown multicast address in turn.
     - Every copy byte for byte, and the number of copies.
   * - ``dr_trim``
     - 7
     - Ports 2 and 3 send 1,518-byte frames of priority 7 to port 1 (two to
       one). Meanwhile port 0 sends 160 cut-through frames of 64 bytes in
       class 0 to port 1, whose class 0 has a minimum of 0 and a maximum of
       100 cells.
     - Class 0 is held back during the burst. ``QM_CLASS_USED`` of class 0
       reads 100 then, exactly 100 of the frames leave port 1 once class 7
       has drained, and ``CNT_DROP_ADMISSION`` of port 1 is 60.
   * - ``dr_line_rate_69_ct``
     - 9, 14
     - Cut-through on every port. Each port sends 600 frames of 69 bytes,
       then 600 of 64 bytes, at line rate to port p+1. The host sends 48
       direct frames to each set, spread over the ports and classes.
     - Every frame delivered intact, and ``FREE_CELLS`` back at the end.
   * - ``dr_sdu_late_ct``
     - 6, 12
     - Cut-through and null stream identification on port 0. Two streams
       (destination port 1 and port 2, VLAN 1) have filters with a maximum
       SDU of 72 bytes. Port 0 sends 240 frames back to back: 90-byte frames
       of the first stream between 64-byte frames of both streams.
     - A 90-byte copy leaves stomped or not at all. ``CNT_STREAM_SDU`` of the
       first stream equals the number of 90-byte frames and that of the
       second is 0. Every 64-byte frame is delivered intact.
   * - ``dr_reset_first_cycle``
     - 3
     - Cut-through on every port, all ports at line rate. A receive reset of
       port 2 for 200 cycles, released with a start character in the first
       cycle after it. A transmit reset of port 4 for 2 cycles. A core reset
       of 3 cycles with an AXI4-Lite write and a host beat in the first cycle
       after it, then set-up and forwarding again.
     - Frames starting more than 32 receive cycles after the receive reset
       are delivered, the receive error counters of port 2 stay 0 and
       ``CNT_RX_TRUNCATED`` counts the cut frame. The transmit reset drops
       are counted and port 4 sends again. The register write takes effect.
       The host frame is delivered intact or not at all.

Ingress pipeline tests
----------------------

These tests cover what the ingress pipeline decides for a frame: its VLAN,
its stream handle, its destination set, its sequence number and its stream
filter. They live in ``dv/tests/bf_pipeline_tests.svh`` and run like the
other top-level tests (``make top-pipe_vlan`` and so on, seed 7).

The reference model knows streams as well. For every good frame it builds the
keys of the section Lookup key in the Interface document (IP, then source
MAC, then destination MAC, each only where the ingress port enables it) and
looks them up by exact match. The handle then selects the static stream
entry, the stream filter and the sequence generation entry, and the model
counts ``CNT_STREAM_MATCH``, ``CNT_STREAM_PASS``, ``CNT_STREAM_SDU`` and
``CNT_STREAM_FILTER`` per handle. An R-TAG is placed right behind the VLAN
tag of a tagged copy and behind the source MAC of an untagged one. With no
stream tables written, the model forwards exactly as before, so the other
tests keep their expectations.

Where a key sits in the tables is the test's own business, as it is for
software. ``dv/model/bf_sid_place.svh`` hashes keys with the documented
CRC-32 fields (checked against the three examples of the section Hash
functions in ``pipe_stream_id``) and places them by cuckoo insertion with
a stash. Stash entries are made on purpose by filling both ways of a key
with two other keys first.

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus and checks
     - figure
     - result
   * - ``make top-pipe_vlan``
     - Four VLANs, PVIDs that point to a VLAN the port is not in or to an
       invalid VLAN, untagged, priority-tagged, 0x8100 and 0x88A8 tagged
       frames of 64 to 1,500 bytes, a reversed PCP remap on one port, a
       static unicast MAC entry, two MAC entries with multicast sets (one
       with a port outside the VLAN, one with the host) and a static entry
       whose port is not in the VLAN. ``CNT_DROP_VLAN`` and
       ``CNT_DROP_NO_DEST`` of every port equal the model's drops, and the
       learnt and moved counts match.
     - 16 VLAN drops, 4 empty-set drops
     - passes
   * - ``make top-pipe_stream_id``
     - One stream of each key kind (null, source MAC, IPv4 and IPv6 five-tuple,
       IPv4 with options) sent from ports with different enables, so the same
       frame is identified as IP, source MAC or null stream, or not at all,
       depending on the ingress port. One stash entry in each table. Every
       handle has a static entry to its own port, and ``CNT_STREAM_MATCH``
       of the ten handles equals the model's count.
     - 10 handles, 2 of them in a stash
     - passes
   * - ``make top-pipe_stream_1024``
     - 1,024 random null keys in VLANs 100, 200 and 300, placed at full
       size, one frame per stream from port h mod 8 to the port given by its
       static entry. ``CNT_STREAM_MATCH`` of every handle is 1.
     - 798 keys in way 0, 226 in way 1, none in the stash, 9 cuckoo moves
     - passes
   * - ``make top-pipe_seqgen``
     - Two enabled streams (one leaving tagged, one untagged) and one not
       enabled, interleaved and then back to back, one starting at 65,526 so
       that it wraps. Then ``RTAG_ETHERTYPE`` is changed and one stream is
       restarted at 7. ``RTAG_ETHERTYPE`` reads 0xF1C1 after reset, every
       copy matches the model's R-TAG, and the table entry reads back the
       model's next number.
     - 72 and 32 numbers taken
     - passes
   * - ``make top-pipe_table_race``
     - 400 back-to-back frames of one stream, and after a third of them the
       static stream entry is moved to another port. The same again with a
       static MAC entry. Every frame leaves exactly one of the two ports, and
       no frame reaches the old port after one has reached the new port.
     - the first 133 of 400 frames to the old port, both times
     - passes
   * - ``make top-pipe_sdu_sf``
     - Four streams from a store-and-forward port: a maximum SDU of 500
       without blocking, 300 with block on oversize, 1,000 with a priority
       override, and no filter. Frames just at and just above each limit.
       The blocked filter reads back blocked and passes again once written.
       The four stream counters of each handle equal the model's.
     - 6 SDU drops, 3 filtered frames
     - passes

Where the Interface document is silent, the tests take the most natural
reading: the R-TAG is six bytes (EtherType, two zero bytes, sequence number)
behind the VLAN tag, only TCP and UDP give L4 ports, and the maximum SDU is
compared with the received length including its tag.
Not covered here: frames that already carry an R-TAG, streams of host frames,
CNT_STREAM_MATCH of frames that are dropped after identification, IPv4
fragments and IPv6 extension headers, cut-through frames against the maximum
SDU, and table races for the stream identification and filter tables.

The figures below come from one run of each target with seed 7.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - main figure
   * - ``make top-dr_ct_no_copy``
     - passes
     - 80 copies refused and counted, ``FREE_CELLS`` back after every part,
       4 copies lost to 4 transmit resets with ``CNT_DROP_TX_RESET`` 4
   * - ``make top-dr_multicast_ct``
     - passes
     - 486 frames, 3,039 copies matched byte for byte
   * - ``make top-dr_trim``
     - passes
     - ``QM_CLASS_USED`` 100 while held, 100 of 160 frames delivered, 60
       refused
   * - ``make top-dr_line_rate_69_ct``
     - passes
     - 9,600 port frames and 96 host frames delivered, no loss
   * - ``make top-dr_sdu_late_ct``
     - passes
     - 100 oversize frames all dropped before they started, ``CNT_STREAM_SDU``
       100 and 0, 140 legal frames intact
   * - ``make top-dr_reset_first_cycle``
     - passes
     - the frame starting in the first cycle after the receive reset was
       ignored (allowed), 4 copies lost to the transmit reset with
       ``CNT_DROP_TX_RESET`` 4, 8 copies cut by the core reset accepted

Known issues of these tests:

A cut-through copy cut short by the receive reset of its ingress port
ends with one filler byte before its stomped FCS, which the scoreboard
skips.

Weaknesses: ``dr_trim`` reads the Interface document as saying that a 64-byte
cut-through frame has ended when its copies are enqueued, so it is charged
one cell. ``dr_sdu_late_ct`` never saw a 90-byte copy start (all were
dropped before egress), so the stomp path of a late SDU check was not
exercised with these frame lengths. The host frame offered in the first
cycle after the core reset is optional and no counter is compared for it.

Error paths under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive the limits of the buffer, the MAC table, the counter banks
and the clock crossings while frames run. They are in the same file as the
ingress pipeline tests. Where the outcome of one frame depends on timing that
the transaction-level model does not follow, its copies are optional and the
test bounds the outcome from the Interface document instead, as the table
says. Every test ends with the common counter check, and the counters that
it compares itself are left out of that check by name.

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus and checks
     - figure
     - result
   * - ``make top-err_no_cell``
     - Ports 3 and 4 hold their class 0 gates closed while ports 1, 2, 6 and
       7 send them 1,300 frames of 1,518 bytes (24 cells each), with every
       threshold at 0xFFFF. ``CELLS_IN_USE`` must then be 31,200. Port 0 sends 72
       cut-through frames of 1,476 bytes (23 cells) to ports 4 and 5 through
       a multicast entry. Of the 1,568 cells left, the other contexts may
       hold up to 34, so 66 to 68 frames pass whole, all before any dropped
       one. Exactly one frame is
       truncated (``CNT_RX_TRUNCATED``), its copy on port 5 carries a stomped
       FCS, and the rest count in ``CNT_DROP_NO_CELL``. ``CELLS_IN_USE`` ends
       within 34 cells of ``CELLS`` and equals ``HIGH_WATER``. Transmit
       resets of ports 3 and 4 with their gates opened then discard part of
       the backlog and the rest leaves after them. ``CNT_DROP_TX_RESET`` plus the copies
       sent must equal the held copies (one more for the truncated frame is
       allowed), and every cell and charge must come back.
     - not run in this form
     - not run in this form
   * - ``make top-err_learn_bucket_full``
     - Six source addresses that share one bucket of FID 1, with a static
       entry in way 3. Three are learnt, the next two are refused and
       counted in ``CNT_LEARN_DROP`` of their ingress port (port 1 twice,
       port 2 once), a move of a learnt address still lands, and frames to
       the refused addresses flood. The model keeps four entries per bucket.
     - bucket 57, 81 copies matched
     - passes
   * - ``make top-err_max_frame_crossing``
     - 100-byte frames from port 0 back to back while ``PORT_MAX_FRAME[0]``
       toggles 16 times between 64 and 1,522. A frame that starts 16 receive
       cycles or more after a write response must follow the new limit, one
       that starts 4 cycles or more before the write the old one, and
       ``CNT_RX_OVERSIZE`` must lie between the two counts. The latest start
       that kept the old limit and the earliest that took the new one are
       printed. Then a write during a receive reset, after which every frame
       starting 32 cycles or more after the reset must be oversize. Then a
       core reset with 64 in place, after which only frames starting within
       24 cycles of its end may count as oversize.
     - 266 frames had to pass, 126 had to be dropped, 28 either way. The old
       limit was seen up to 1.3 receive cycles before a write response and
       the new one from 0.9 cycles before it. 47 frames after the receive
       reset, all oversize. No oversize count after the core reset, with 3
       frames in its 24-cycle window.
     - passes
   * - ``make top-err_counter_burst``
     - Port 0 receives 900 minimum frames at line rate (a third dropped by
       the VLAN check, a third sent back to their own port) while ports 2
       and 3 overload port 0 with a class maximum of 40 cells, so the MAC,
       the lookup and admission all count for port 0 at once. The host reads
       the bank throughout, and no low word may go back. Every counter of
       the bank must equal the model, ``CNT_DROP_ADMISSION`` the missing
       copies, and ``IRQ_STATUS`` bit 8 must stay clear.
     - 1,568 bank reads during the burst, 953 copies to port 0 delivered and
       854 refused, ``IRQ_STATUS`` 0
     - passes
   * - ``make top-err_tx_underrun``
     - Cut-through copies from port 1 (receive clock -100 ppm) to an idle
       port 4 (transmit clock +70 ppm), every 13th length from 64 to 1,518
       bytes. With ``CT_START_CELLS`` at 3 every copy must leave whole. At 1
       a copy may end in an underrun, which must show an error character
       and a stomped FCS, count in ``CNT_TX_UNDERRUN`` and not in
       ``CNT_TX_FRAMES``.
     - 112 frames in each pass, no underrun at either setting
     - passes

The figures come from one run of each target with seed 7. ``err_no_cell``
was run only in an earlier form, with 1,518-byte frames from port 0 and the
fill held at port 4 alone. There 64 frames of port 0 passed whole and 8
found no cell, ``CELLS_IN_USE`` and ``HIGH_WATER`` both read 32,736, and the
other contexts held the last 32 cells, which left port 0 exactly 64 frames
of 24 cells, so nothing was truncated. The transmit reset discarded 35 copies
and 1,329 left after it. ``err_tx_underrun`` never saw an underrun, so its
underrun checks have not been exercised.

Questions these tests leave open are listed here with the reading the tests
take. A frame truncated for want of a cell may or may not count in
``CNT_RX_FRAMES``, so ``err_no_cell`` accepts both. A frame dropped whole for
want of a cell counts in ``CNT_RX_FRAMES``, because it was received good. The
copy of a truncated frame that is discarded at dequeue under a transmit reset
may or may not count in ``CNT_DROP_TX_RESET``. The write response time is
taken as the cycle in which the testbench's bus model returns, which is at
or after the handshake, so the 16-cycle bound is checked with up to one core
cycle to spare. Only the receive copy of the port configuration is covered at
the top level. The transmit copies (``PORT_CTRL`` bits 3 to 6 and
``VERIFY_TIME``) are checked in the MAC unit tests only.

Scheduled traffic tests
-----------------------

These tests check transmission selection at the top level: gate control
lists, configuration changes, phase steps, the guard band, the credit-based
shaper and CQF. They are in ``dv/tests/bf_sched_tests.svh``, listed in
``dv/tests/sched.mk`` and run like the other top-level tests (seed 7). Every
expected value comes from the Interface document, section Scheduling rules,
through the reference model.

Egress scheduler model
~~~~~~~~~~~~~~~~~~~~~~

``dv/model/bf_ref_sched_pkg.sv`` holds the time-annotated egress scheduler.
Its gate timeline of a port is a function of PHC time: each configuration
change adds the list from its change time on, with the cycle time
extension rule (a cycle end at or after ``max(C - extension, T0)`` runs on
to ``C``, where the extension is that of the running list) and the restart
after a step at the first cycle start at or after ``t(s) + 8,192 ns``. The change time itself is computed by the rule of
section Configuration change and must equal the value that
``SCHED_CHANGE_TIME`` reports for some ``T0`` between the PHC before and
after the arm write.

The egress model of a port takes every copy that left it, with its ingress
times, and replays selection in simulation time. Each class is a queue in
ingress order, and a head is a candidate when it is complete, its gate is
open, it fits the guard band of section Guard band (bytes ``W`` plus the
backlog ``B`` at 0.8 ns a byte against the horizon ``H``) and its shaped
class has no negative credit. The highest candidate is selected. The wire
then carries it at the port's own transmit clock, with preamble and a
12-byte gap, behind the frame before it. The CBS credit follows the table
of section Credit-based shaper, in bits, and keeps rising after a selection
until the port's backlog of wire bytes, that frame included, has gone.

A start time cannot be predicted exactly from the documents, because the
delay from selection to XGMII is not a scheduler figure. The model
therefore runs twice, once with every latency at its lower bound and once
at its upper bound, and a start is compared only where the two runs agree
on it. A selection is firm when no bridge whose latencies lie anywhere
between the bounds could have taken another head: the chosen head passes
gate and guard band over the whole window between its selection times in
the two runs (widened by the slack), and no head of a higher class, or of a
lower class while the chosen one may not yet have been complete, may have
been complete and passed inside that window. The starts from a firm
selection on, up to the next one that is not firm, must lie between the two
predictions, widened by the slack. A selection is also not firm when it is
made in the cycles after an arm, a list change or a step in which the
scheduler may not know its horizon yet (128, 16 and 128 cycles), or is the
first selection after them, because the bridge may have started that frame
inside them. After a selection that is not firm, comparison resumes at the
first selection where both runs are in one state again (the port empty, or
the wire free and the same selection time in both, such as a gate opening)
and the bridge had sent exactly the frames of the runs before it, its last
one ended by then. A step therefore no longer leaves every start open
until the port runs empty. Frames of one class from two
receive contexts that reach the queue within the latency spread of each
other may be queued either way and are not compared either. Every test
reports how many starts were compared and how many were left open, and
fails when none could be compared.

.. list-table:: Latency bounds of the egress model
   :header-rows: 1

   * - quantity
     - lower
     - upper
     - source
   * - selection to the XGMII start character
     - 76 ns
     - 117.6 ns
     - Architecture document, section Budgets: select and dequeue 6 cycles,
       slot wait and cell read 12 cycles, edit, transmit FIFO and MAC 60 ns.
       The lower bound takes off a wheel revolution (32 ns), an XGMII cycle
       (6.4 ns) and a lane (3.2 ns).
   * - ingress end to a complete head (store-and-forward)
     - 0
     - 200 ns
     - receive MAC and FIFO 30 ns, write slot 32 ns, status, with margin
   * - ingress start to the queued copy
     - 0
     - 200 ns
     - pipeline to enqueue 102 ns and arbiter wait, with margin
   * - reader time per cell, until the next selection
     - 28.8 ns
     - 35.2 ns
     - one wheel revolution, plus or minus a cycle
   * - how long before the wire is free the next frame can be selected
     - 0
     - 320 ns
     - not in the documents (the transmit FIFO depth is not given). The
       bound covers 32 FIFO words and the edit pipeline.
   * - slack on both sides of each compared start
     - 9.6 ns
     - 9.6 ns
     - deficit idle count (3 bytes), lane of the start (4 bytes), one cycle
       for a gate change

This replaces the 2 µs margin of the strict priority check in these tests.
A wrong choice of class changes the order or moves a start out of its
interval, so it is seen.

The wire checks use the captures alone. Every frame, moved back by a
selection delay within the bounds above, must lie from its start character
to its last FCS byte in one open window of its class, so no frame leaves a
closed queue and none overruns a guard band. ``SCHED_OVERRUN`` of every
class of every port used must read 0 at the end. CQF frames must leave in
the first window of their steered class after their arrival, and frames
that arrive within 60 ns of a window edge are not judged, because the
receive tick is captured a few receive cycles after the start character.

Every test then ends with the end-of-test counter check (section Counters
at the end of a test). Besides every per-port counter, the learning and the
time counters, it reads ``SCHED_CHANGE_ERRORS``, ``SCHED_OVERRUN`` and
``SCHED_CREDIT`` of all eight ports, not only the ports a test uses. The
model expects no change error and no overrun, except where a test gives
the model's own count, and a credit of zero: an unshaped class keeps its
reset value, and a shaped class that has gone idle with its gate open is
brought back to zero by the shaper.

Gate monitor
~~~~~~~~~~~~

``dv/tb/bf_gate_monitor.sv`` samples the probe that the scheduler's unit
document names (``u_sched.gate_states`` and ``time_base.phc_ns`` of the same
cycle) at every rising edge of ``clk_core``. It computes the gate states of
every port from the model's timeline for that PHC, holds the states of the
cycle before a step until the restart time, and compares. The Interface
document shows a change at ``T`` in the first cycle with ``t(n) >= T``. The
monitor also accepts the states of the cycle before, which is the one core
clock of use case 3, and counts such late changes separately. A change that
follows the one before by less than 64 ns may be up to 64 ns late, as the
Interface document allows. The monitor records every entry shown, with its
time, and the egress model takes its gates from that record. It needs
``+define+BF_GATE_PROBE`` (set in ``dv/tests/sched.mk``) and fails every
scheduled traffic test without it.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus
     - checks
     - cover points (checked in the test)
   * - ``make top-sched_priority``
     - Every gate open. Ports 0 and 1 send 120 mixed frames of all eight
       priorities to port 4 at two thirds of the line rate each.
     - Every start time against the egress model. Frame and byte counters.
       At the end, every counter against the model, with every scheduler
       counter and credit zero.
     - at least one start compared
   * - ``make top-sched_uc3_gates``
     - Use case 3. Ports 4 to 7 get random lists of 2, 256, 3 to 31 and 33 to
       254 entries, intervals from 64 ns, one all-open entry of 2 µs, cycle
       times equal to, longer or shorter than the sum, random extensions.
       Three list changes per port at random times, base times in the past
       and in the future. Ports 0 to 3 send 40 frames each of random
       priority and 64 to 1,518 bytes.
     - Gate states in every cycle against the timeline. Start times, wire
       windows, ``SCHED_OVERRUN``, the reported change times, frame and byte
       counters, no admission drop. At the end, every counter against the
       model, with no change error, overrun or credit on any port after the
       16 list changes.
     - every list change seen at selection, four changes per port taken
   * - ``make top-sched_change_in_guard``
     - Class 0 open 3 µs in a 4 µs cycle with 1,518-byte frames queued. A new
       list takes effect 2.4 µs into an open window.
     - as above, and at the end no overrun of class 0 at the change
     - a head held by the guard band with the change time as its horizon
   * - ``make top-sched_step_back``
     - A 20 µs cycle with windows for classes 7, 0 and 1 to 6 under traffic.
       A step of -7 µs in the window of class 0.
     - as above, gates held until the restart, ``SCHED_CHANGE_ERRORS`` 0
       (no change pending at the step) read by the test and again at the
       end
     - backward step seen, hold ended
   * - ``make top-sched_step_forward``
     - The same with a 5 µs cycle and a step of +23 µs (over four cycles).
     - as ``sched_step_back``
     - forward step seen, hold ended
   * - ``make top-sched_base_past``
     - Base times half the PHC in the past on ports 4 and 5, and the example
       of section Configuration change.
     - as ``sched_uc3_gates``
     - none beyond the checks
   * - ``make top-sched_extension``
     - Ports 4 and 5 run a 4 µs cycle with a 1 µs extension. The next base
       time is exactly the extension after a cycle end on port 4, and 1 ns
       more on port 5.
     - as ``sched_uc3_gates``
     - port 4 runs an extended cycle, port 5 does not
   * - ``make top-sched_extension_armed``
     - As ``sched_extension``, with armed lists of 400 ns and 2,500 ns
       extension, so the outcome on both ports would flip if the armed
       list's extension were used.
     - as ``sched_uc3_gates``
     - port 4 runs an extended cycle, port 5 does not
   * - ``make top-sched_overrun_trim``
     - PHC increment 3.5 ns. Port 4 opens class 5 in windows of 1,150,
       1,266, 1,420 and 1,300 ns of PHC time, 4 µs apart, for six frames of
       about 1,500 bytes from port 0.
     - The window of every start as the model gives it from the guard band
       in PHC time. Copies that left before the list began (the learning
       frames) are in no window. A window must take exactly one frame, so
       the test fails if the guard band test with the first frame's wire
       bytes as ``B``, from two cycles after the opening on, could pass a
       second. ``SCHED_OVERRUN`` of class 5 equal to the model's
       count of frames whose bytes were not all taken off at their close
       (four), every other class 0. Window lengths at selection against the
       list. At the end, every counter against the model, with the same
       count on class 5 of port 4 and zero on every other class and port, so
       a counter stuck at zero or one that counts too many fails.
     - a non-zero overrun count
   * - ``make top-sched_cbs``
     - Classes 6 and 5 of port 4 shaped at 19,661 and 13,107 (30 % and 20 %),
       class 7 above at a tenth of the line, class 0 below from a port at
       line rate. The slope sum is refused at 49,153 and taken at 49,152.
     - Start times with the shaper in the model. Bandwidth of each shaped
       class within 2 % of the model and at most 5 % above its idle slope.
       ``SCHED_CREDIT`` sampled every 37 cycles within the model's credit
       range plus 0.2 µs of idle slope and 64 bits. At the end, every
       counter against the model, and the credit of classes 5 and 6 equal
       to the model's shaper once both are idle (zero).
     - credit built up while blocked, for both classes
   * - ``make top-sched_cqf``
     - CQF on port 4 with classes 6 and 7 and 8 µs windows. Port 0
       sends 100 frames of priority 6 spread over the windows.
     - Each frame in the first window of its steered class after its
       arrival. A write with equal classes refused. At the end, every
       counter against the model, with every scheduler counter and credit
       zero.
     - frames steered to both classes, at least 60 judged
   * - ``make top-sched_dr_step_cqf``
     - Design review case 5: the CQF run with a step of -5 µs in mid-window.
     - as above, across the step, with ``SCHED_CHANGE_ERRORS`` 0 at the end
       (no change pending at the step)
     - backward step seen
   * - ``make top-sched_dr_gate_trim``
     - Design review case 7: the gate of class 0 of port 1 closed while port
       0 sends 160 cut-through frames of 64 bytes into a class maximum of
       100 cells, then opened.
     - Nothing leaves while closed. ``QM_CLASS_USED`` 100, exactly 100
       delivered after the gate opens, ``CNT_DROP_ADMISSION`` 60. At the
       end, every other counter against the model (``CNT_DROP_ADMISSION`` of
       port 1 is left out of that check, because the model has no
       admission), with every scheduler counter and credit zero.
     - none beyond the checks

Design review case 10 (every gate change against its scheduled time, across
a list change) is the gate monitor in ``sched_uc3_gates``. Case 15 (guard
band with preemption at 123, 124 and unknown lengths) is ``make
top-pre_guard_band`` among the preemption tests.

Results
~~~~~~~

One run of each target with seed 7 on the merged design with the changed
overrun checker and the split guard band backlog, after the egress model
was changed to resume comparison after an unknown horizon. The end-of-test
check compared 399 values in every test (398 in ``sched_dr_gate_trim``,
which leaves one out), and all of them equalled the model.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - figures
   * - ``make top-sched_priority``
     - passes
     - 18 of 127 starts compared, none outside its interval
   * - ``make top-sched_uc3_gates``
     - passes
     - 77,613 cycles compared, 5,059 gate changes all in their exact cycle,
       16 at list changes, no mismatch, 112 of 188 starts compared
   * - ``make top-sched_change_in_guard``
     - passes
     - 35 of 47 starts compared, the guard band cover point reached
   * - ``make top-sched_step_back``
     - passes
     - 23 of 97 starts compared, gates held until the restart
   * - ``make top-sched_step_forward``
     - passes
     - 71 of 97 starts compared, none outside its interval, gates held
       until the restart, every counter equal to the model at the end
   * - ``make top-sched_base_past``
     - passes
     - 81 of 134 starts compared, change times as the rule gives
   * - ``make top-sched_extension``, ``make top-sched_extension_armed``
     - fail
     - port 4 extended its last cycle, port 5 ran a short one, 46 of 114
       starts compared. On port 4 class 3 copy 70 (1,518 bytes) fits 1,220.8
       ns before the change time at 73,719 ns PHC in the extended cycle, and
       the model starts it at about 72,270 ns of simulation time. The bridge
       starts it 14 µs later, after the change, as if the extended cycle end
       at 72,719 ns closed class 3 (see below).
   * - ``make top-sched_overrun_trim``
     - passes
     - 6 of 6 starts in the window the model gives, ``SCHED_OVERRUN`` of
       class 5 equal to the model's 4. The 7 learning copies left before the
       list began.
   * - ``make top-sched_cbs``
     - passes
     - class 6 at 3.044 Gb/s against 3.047 Gb/s in the model (idle slope
       3.0 Gb/s), class 5 at 2.020 against 2.021 Gb/s. Credits read within
       the model's range while frames wait and zero at the end. No start
       compared (shaped classes compete).
   * - ``make top-sched_cqf``
     - passes
     - 99 frames judged against the next window, both classes used, 99 of
       107 starts compared
   * - ``make top-sched_dr_step_cqf``
     - passes
     - 100 frames judged across the step of -5 µs, both classes used, 100
       of 107 starts compared
   * - ``make top-sched_dr_gate_trim``
     - passes
     - ``QM_CLASS_USED`` 100 behind the closed gate, 100 of 160 delivered,
       60 refused

Each of these runs takes 24 to 41 s of wall time on a loaded machine
(``sched_uc3_gates`` 21 s when run alone).

The step tests draw their frame lengths from a generator of their own, so
their traffic does not move with the design's random initial values, which
use the simulator's random stream. In ``sched_step_forward`` class 7 and
class 3 frames queued before the step of +23 µs wait through the held
gates, and the port's queues do not run empty again. Comparison resumes at
the first gate opening after the restart where both runs and the bridge
meet.

Section Guard band of the Interface document counts a cycle end as a
change to the gate states of entry 0, also one that is then extended. The
gate monitor records an extended cycle end in the first core cycle whose
PHC reaches it, as every shown change is recorded, with the shown states
for the gate checks and with the states of entry 0 of the running list for
the horizon. Before that cycle end the horizon of a class that entry 0
closes is the cycle end itself, although the extended entry keeps the gate
open. Once it has passed, the next change is the change time ``C``. A class
that entry 0 keeps open has the change after the cycle end as its horizon,
and a pending change still limits it to ``C``.

Known issues and weaknesses of these tests:

* ``sched_uc3_gates`` once wrote the lists of two ports at the same time.
  Because word 0 of a list entry is staged once for all ports, entries of
  one port were stored with the other port's gate states. The test now
  writes one list at a time.
* The bounds on the delay from selection to XGMII and on the reader's lead
  are the testbench's reading of the budgets. A first reading put the lower
  delay bound at 76 ns, and the bridge starts 67 ns after a gate opens, so
  the bound is now the sum of the shortest stage delays (48 ns).
* Many starts are left open by the comparison rules, and none where shaped
  classes compete, so CBS timing is judged by bandwidth and credit range
  only.
* The monitor accepts changes one cycle late, which the requirement allows
  and the Interface document does not.
* ``sched_overrun_trim`` takes a selection delay of up to eight cycles after
  a gate opens, which is the testbench's allowance and not a documented
  figure. Its windows keep every decision at least four cycles from the
  overrun boundary.
* The ``sched_dr_step_cqf`` step comes while CQF frames are queued, but the
  test does not check that a frame arrived just before the step.
* At the nominal increment the end check expects no overrun, although the
  Interface document lets a frame that met its guard band test exactly be
  counted. The model cannot place a selection to the cycle, so it cannot
  rule such a frame out.

Frame preemption tests
----------------------

These tests cover the merge sublayer of IEEE 802.3br at the top level and
use case 2 of the requirements. They live in
``dv/tests/bf_preempt_tests.svh`` and are listed in ``dv/tests/preempt.mk``.
They were written from the section Frame preemption of the Interface
document and from IEEE 802.3 clause 99, without reading the MAC.

Merge sublayer partner
~~~~~~~~~~~~~~~~~~~~~~

Every XGMII link partner can speak the merge sublayer. Its codes were taken
from clause 99 and agree with the Interface document: SMD-E 0xD5, SMD-V 0x07,
SMD-R 0x19, SMD-S 0xE6, 0x4C, 0x7F and 0xB3 for frame counts 0 to 3, SMD-C
0x61, 0x52, 0x9E and 0x2A, and fragment counts 0 to 3 coded like SMD-S. A
continuation starts with the start character, five 0x55, SMD-C and the
fragment count. The mCRC is the CRC of the frame bytes so far XORed with
0x0000FFFF, with x31 sent first, which inverts the last two bytes on the
wire. The partner computes it with the testbench's own bitwise CRC.

The transmit half answers each verify with a respond, unless a test tells it
to stay silent or to drop a number of verifies. It can verify the bridge
itself, with up to three verifies a verify time apart. Once verified, it
cuts a preemptable frame when an express frame is ready or its hold is set,
at the first byte where the fragment holds 64 x (1 + addFragSize) bytes with
its mCRC and 60 frame bytes are left. A test can instead give the byte counts
after which a frame is cut, at any byte, since the bridge does not check
fragment sizes on receive.

The receive half checks every mPacket: the preamble and SMD, verify and
respond contents, frame and fragment counts, the mCRC or FCS at the end of
each fragment, every fragment's size against the bridge's addFragSize (at
least 64 x (1 + addFragSize) bytes for a fragment that is not the last, 64
for the last), that no SMD-S or SMD-C comes before the partner has answered
a verify, and that the frame count is 0 after a transmit reset and then
advances by one per frame. It reassembles the frames for the scoreboard and
records every mPacket with its kind, counts, length and start time, which
the tests use for their cover points.

Bridge pair
~~~~~~~~~~~

``tb_top`` holds a second ``bf_bridge`` with the same parameters and its own
clocks, link partners, AXI4-Lite master, reference model, scoreboard and
captures (``<test>_pair_port<e>.pcap``). Its port 7 is wired to port 7 of
the first bridge, and each receive clock of the link is the transmit clock
of the other side. Its clocks run only in a pair test, so the other tests
simulate one bridge as before. The partners of the two ports 7 then only
watch the link. A frame reassembled on the link is matched against the first
bridge's model and then becomes an ingress frame of the second bridge's
model, and the other way round, so every frame is checked byte for byte at
each hop and at the far end.

Express bound
~~~~~~~~~~~~~

The reference model gives the express bound from the 64-byte minimum
fragment (``express_wait_bound_ps``). Once an express frame is ready, the
longest that preemptable traffic can keep it off the wire is a preemptable
frame one byte too short to be cut, that is 64 x (1 + addFragSize) + 59
bytes, with its 8 bytes of preamble and the 12-byte gap behind it. With
addFragSize 0 that is 143 byte times, 114.4 ns. A fragment that has just
started, or the tail of a frame that can no longer be cut, is shorter. The
tests allow 20 core cycles (64 ns) on top for the implementation's share.

An express frame's wait is its latency (ingress start to egress start)
through the loaded bridge or pair less the latency of the same frame through
the idle bridge or pair.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus
     - checks and cover points (checked in the test)
   * - ``make top-uc2_preempt``
     - Use case 2. Two bridges back to back on port 7, preemption and
       verification on at both ends, classes 0 to 6 preemptable and class 7
       express, cut-through on every port of both bridges. 20 express frames
       of random length from 64 to 1,518 bytes go from port 0 of the first
       bridge to port 4 of the second, first one at a time through the idle
       pair, then at random phases 1.6 to 3.2 µs apart while ports 1 to 3
       send preemptable frames of random length and ports 4 to 6 minimum
       frames at line rate into port 7 (classes 0 to 6, each class queue of
       port 7 capped at 48 cells). The second bridge sends preemptable and
       express frames back over the link. Because those leave gaps, the test
       ends with a 1,500-byte preemptable frame sent back over the idle link
       and a 200-byte express frame that reaches the second bridge 600 ns
       after it, while it is still on the link.
     - Every express frame's wait within the bound plus 20 core cycles.
       Every frame byte for byte on the link and at the far end, no stomped
       copy (review case 4). Class 7 on SMD-E, the others on SMD-S. No SMD-S
       before the respond. ``CNT_DROP_ADMISSION`` of port 7 equals the missing
       copies, and ``CNT_TX_FRAGMENTS``, ``CNT_RX_FRAGMENTS``,
       ``CNT_RX_ASSEMBLY_OK``, ``CNT_RX_ASSEMBLY_ERR``, ``CNT_TX_FRAMES`` and
       ``CNT_RX_FRAMES`` at both ends equal the monitors' records. Every
       counter of the first bridge in the end check. Cover: a frame cut on
       the link in each direction, an express frame inside a preemptable
       frame, all four frame counts.
   * - ``make top-pre_verify``
     - ``VERIFY_TIME`` 8 (3.3 µs). Port 1 verifies against a partner that
       drops the first two verifies, with preemptable and express traffic
       queued from the start (model case 7). Port 3 verifies against a
       silent partner, sends frames while failed, and is verified again
       after bit 4 of ``PORT_CTRL`` is cleared and set. The partner of port 0
       verifies the bridge, whose port 0 has preemption off, and then sends
       frames in two fragments.
     - Three verifies on each of ports 1 and 3, spaced by the verify time,
       status succeeded and failed, no SMD-S before the respond, no SMD-S
       while failed, status 0 with preemption active when verification is
       disabled, ``PREEMPT_EVENT`` bits 1 and 3, the partner's own
       verification succeeded, ``CNT_RX_FRAGMENTS`` and
       ``CNT_RX_ASSEMBLY_OK`` of port 0, ``CNT_TX_FRAMES`` of port 1. The
       end check.
   * - ``make top-pre_fragments``
     - The partner of port 0 sends 24 frames, one cut into nine fragments,
       the others at up to five random bytes, with express frames between
       fragments. Port 1 sends 16 long preemptable frames under bursts of
       express frames from two ports, then one long frame with exactly two
       express frames during it (model case 6). Port 6 runs with
       addFragSize 2.
     - Every frame byte for byte. Cover: a fragment count past 3 from the
       bridge, all four frame counts, express frames between fragments, a
       frame in three fragments with fragment counts 0 and 1, a frame cut on
       port 6 with every non-final fragment at least 192 bytes. Fragment,
       assembly and frame counters of ports 0, 1 and 6, and the end check.
   * - ``make top-pre_sweep``
     - The corner case of the requirements. Preemptable frames of 120 to 136
       bytes (a remainder of 56 to 72 bytes behind the first 64) leave ports
       1 and 4, and for each length a 64-byte express frame is placed so that
       it becomes ready one transmit word later in each case, from one word
       before the frame to two words after it (381 cases, two at a time).
     - No fragment under 64 bytes, every express wait within the bound plus
       20 core cycles (against its mean idle latency over 12 samples),
       frames under 128 bytes never cut, and every length from 128 bytes cut
       at least once. ``CNT_TX_FRAGMENTS`` of ports 1 and 4, and the end
       check.
   * - ``make top-pre_resets``
     - A transmit reset of port 1 while a continuation of an open frame is
       on the wire, with the partner dropping the first verify after it
       (model case 8). Receive resets of port 0 while the partner holds a
       frame between fragments and inside the first fragment of another.
     - The partner sees the cut frame abandoned, two verifies after the
       reset, frame count 0 first, no SMD-S before its respond. Neither frame
       cut by a receive reset is delivered, the frames after them arrive
       whole, ``CNT_RX_TRUNCATED`` counts one per receive reset,
       ``CNT_RX_SMD_ERROR`` the three continuations after them,
       ``CNT_RX_ASSEMBLY_ERR`` none, ``CNT_DROP_TX_RESET`` of port 1 the
       copies its transmit reset cost. The end check.

The sweep places
the express frame by its ingress time, so its arrival at the MAC moves by a
few cycles of clock-crossing and wheel phase around each word. The express
bound is checked as the model's worst case for every frame, not against a
per-frame prediction of the cut point.

Guard band and hold with a gate list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three tests run a gate list with set and hold and set and release entries on
port 1, with a verified partner. The gate monitor compares ``u_sched.hold``
in every cycle with the edges the lists give (``T - HOLD_ADVANCE`` and
``T - RELEASE_ADVANCE``, entry 0 at the change itself), one cycle late
accepted as for the gates. From the partner's mPackets the tests rebuild
each preemptable frame and check that no fragment starts while hold is seen,
and that a fragment on the wire when hold rises is cut at the first point the
cut rule allows after hold reached the MAC, or runs whole when there is
none. The model places that point between -4 ns and +64 ns from the probe's
rise on XGMII (the synchronizer, the word in hand and the transmit
pipeline), which the documents do not give. Any other cut must fall where an
express frame may wait.

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus
     - checks
   * - ``make top-pre_guard_band``
     - Design review case 15. Class 0 of port 1 (preemptable) opens for
       96 ns and for 160 ns in an 8 µs cycle, with hold 128 ns after each
       close and release 1.5 µs before each opening. Port 0 queues frames of 123, 124,
       127, 128, 1,000, 125, 129 and 126 bytes (store-and-forward), and port
       2 sends 1,500-byte cut-through frames that are still arriving when a
       narrow and two wide windows open (unknown length).
     - The window of every start from the model's guard band rows, with the
       frame's start on XGMII within the selection delay of that opening or
       after the release that follows. A frame that cannot be cut on the
       wire no longer than its window. Hold and cuts as above,
       ``SCHED_OVERRUN`` of class 0 as the model, ``CNT_TX_HOLD`` equal to
       the rises of the lists, the end check. Cover: a frame cut by hold.
   * - ``make top-pre_hold_release``
     - A 10 µs cycle on port 1: an express window of 2 µs (set and hold,
       advance 300 ns) and a preemptable window of 8 µs (set and release,
       advance 200 ns). Port 0 sends 32 preemptable frames of 400 to 1,000
       bytes, port 2 36 express frames of 64 to 300 bytes at random times.
     - Express frames whole inside their window, allowing the express wait
       bound of use case 2 once hold has fallen, hold and cuts as above,
       every frame byte for byte, ``CNT_TX_HOLD`` and ``CNT_TX_FRAGMENTS``,
       no overrun, the end check.
   * - ``make top-pre_guard_hold``
     - A 2 µs cycle on port 1: an express window of 1,400 ns (set and
       hold, class 7) and a preemptable window of 600 ns (set and release,
       classes 0 and 1), advances 0. A 1,504-byte class 0 frame starts at a
       preemptable opening, and at the next express opening a 1,504-byte
       express frame waits. A 1,004-byte class 1 frame arrives after the
       class 0 selection.
     - The model follows ``B`` in its two parts, with the held rest of the
       class 0 frame, and must find that the express frame fits with the
       express part alone but would not with the rest, and that the class 1
       frame does not fit at the first release but fits at the next. The
       express frame starts within the selection delay and the express
       bound of its opening, the class 1 frame within the selection delay
       of the second release. The class 0 frame cut by hold as above, the
       end check.
   * - ``make top-pre_express_guard0`` to ``make top-pre_express_guard3``
     - ``addFragSize`` 0 to 3, hold never used. A 2 µs cycle on port 1
       opens express class 7 for 800 ns and keeps class 0 open. Port 0
       sends 200 preemptable frames of 124 to 400 bytes back to back. Port
       2 sends one 300-byte express frame a cycle, ready at a random point
       between where it fits with the longest preemptable mPacket that
       cannot be cut ahead of it and 60 ns after where it fits alone.
     - Every express frame on the wire inside an open window of class 7,
       with the selection to XGMII delay anywhere in the testbench's bounds.
       Cuts only where an express frame waits, at points the cut rule
       allows, ``CNT_TX_FRAGMENTS``, the end check. Cover: an express frame
       that started behind a first fragment.
   * - ``make top-pre_guard_hold_wire``
     - The lists of ``pre_guard_hold``, but class 1 is open only for the
       first 160 ns of each 600 ns release window. In eight rounds a class 0
       frame of 1,464 to 1,518 bytes waits for a release and is cut by hold
       at the next two express openings, and a 300-byte class 1 frame waits
       from the first cut on.
     - The class 1 frame, with the preemptable mPackets that went on the
       wire between the opening of its window and its own start (all
       selected before it and not begun at the opening), must fit that
       window by the guard band rows. Hold and cuts as above, the end check.
       Cover: a class 0 frame cut twice and a class 1 frame behind its rest.

The check of ``pre_express_guard`` does not know the selection time, so it
accepts an express frame that ends up to the latest selection to XGMII delay
(117.6 ns plus the slack) after its gate closed, minus the actual delay. It
catches a wait for the preemptable mPacket only where that wait is longer
than this allowance. ``pre_guard_hold_wire`` needs no delay. Bytes that
begin on the wire after an opening were all still ahead of any frame
selected in that window, so the check holds wherever the frame was selected.

In ``pre_guard_band`` hold rises 128 ns after each close. A frame selected
at an opening reaches XGMII up to 194 ns later by the testbench's latency
bounds (eight cycles of selection delay, 117.6 ns from selection to XGMII and
51.2 ns of look-ahead in the merge sublayer). With hold at the close, hold
can reach the MAC before the frame's first word, and the MAC then keeps the
frame until the release and sends it whole. The rules allow that, because
the guard band is defined at selection, but then no frame is cut by hold.

Results of the preemption tests, seed 7. These runs predate the end-of-test
counter check of the preemption tests, the hold 128 ns after each close in
``pre_guard_band`` and the test ``pre_guard_hold``. The rows from
``pre_guard_hold`` down come from runs on the present design:

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - main figure
   * - ``make top-uc2_preempt``
     - passes
     - worst express wait 51.5 ns (an 887-byte frame) against 178.4 ns, 269
       frames on the link of which 15 were cut, every frame byte for byte at
       both hops, no stomped copy
   * - ``make top-pre_sweep``
     - passes
     - 347 cases, worst express wait 130.1 ns against 178.4 ns, smallest
       fragments 68 bytes (non-final) and 64 bytes (final)
   * - ``make top-pre_verify``, ``make top-pre_fragments``,
       ``make top-pre_resets``
     - pass
     - 69 continuations from the partner, 2 fragment count wraps from the
       bridge, smallest non-final fragment 196 bytes with addFragSize 2
   * - ``make top-pre_guard_band``
     - fails (README, Known issues)
     - start decisions as the guard band rows give them, but with hold at
       each close no frame was cut by hold, so the cover point was missed
   * - ``make top-pre_hold_release``
     - passes
     - 36 express frames inside their windows, hold 14 edges in their exact
       cycle, 2 cuts by hold, 68 frames byte for byte
   * - ``make top-pre_guard_hold``
     - passes
     - the read of ``CNT_TX_HOLD`` came within 64 cycles of a rise, which
       the end check now accepts either way
   * - ``make top-pre_express_guard0``, ``make top-pre_express_guard1``
     - pass
     - 24 express frames each, every one behind a preemptable mPacket (5
       and 7 behind a first fragment), none outside the testbench's delay
       bounds
   * - ``make top-pre_express_guard2``, ``make top-pre_express_guard3``
     - fail (README, Known issues)
     - 2 and 5 of 24 express frames end after their gate closed by more than
       the latest selection to XGMII delay allows
   * - ``make top-pre_guard_hold_wire``
     - fails (README, Known issues)
     - in 3 of 8 rounds (class 0 frames of 1,464 to 1,480 bytes) the class 1
       frame goes on the wire behind 196 to 220 bytes of the held rest and
       needs 217.6 to 236.8 ns of its 160 ns window. Every class 0 frame was
       cut twice.

Stream policing and FRER tests
------------------------------

These tests cover use cases 4 and 5 of the requirements and the corner cases
of stream policing and sequence recovery that show at the ports. They are in
``dv/tests/bf_stream_tests.svh`` and listed in ``dv/tests/stream.mk``, and
run like the other top-level tests (``make top-uc4_frer`` and so on, seed 7).
Every test ends with the end-of-test counter check (Counters at the end of a
test), which compares every per-port counter and the 16 per-stream codes of
every handle the test used with the model. After it the test reads the next
sequence number of every generating handle in ``TBL_FRER_GEN``, the latent
error count of every recovery instance without latent error detection, and
``FRER_LATENT_ERRORS``, which must be 0 outside ``frer_latent``. The gate
tests also compare ``SGATE_DROPS`` of each gate with the model, and every
test ends with the free-cell check.

The reference model gains the rules of the Interface document, sections
Stream policing and Frame replication and elimination, written without the
RTL. ``dv/model/bf_ref_psfp_pkg.sv`` holds the meters (tokens in
2\ :sup:`-14` bytes, the elapsed time limited to 2\ :sup:`28` ticks), the
stream gates on the PHC with their latches, octet budgets and the hold after
a phase step, and the ATS schedulers (times in 2\ :sup:`-8` ticks, shared
group eligibility times). ``dv/model/bf_ref_frer_pkg.sv`` holds the vector
and match algorithms with the history depth, the lost count, the reset
timeout and the latent difference. The forwarding model calls them in the
documented order: filter, gate, maximum SDU, meter, then recovery, then ATS.
A cut-through frame is charged its filter's maximum SDU, and one that ends
oversize after it passed is expected stomped or not at all. The recovery
model is checked against the worked example of the Interface document before
``uc4_frer`` and ``frer_wrap_dup`` start.

Meters and ATS use a frame's arrival tick, which the model takes as its
start time at the link partner divided by 3.2 ns. Only differences between
arrivals matter, because a table write fills the buckets. The bridge samples
that tick across a clock crossing, so the model meters every frame at its
nominal tick and at 3 ticks either side, and counts the frame as undecided
when the color differs. Likewise a frame within 500 ns of a stream gate
change, and a recovery decision within one timer unit of the reset timeout,
are undecided. A test with an undecided frame fails, because its counters
could not be predicted. The PHC is related to simulation time by a snapshot,
which is exact to half the duration of one AXI4-Lite write.
``psfp_gate_short`` instead takes the PHC of a core cycle from the gate
monitor and narrows the undecided band to 16 ns, because its entries are
only 200 ns long.

The testbench links of ``dv/tb/bf_tb_link_pkg.sv`` take the frames that leave
a bridge port and send them into another one. All links of a test share one
grid of 400 ns slots with one frame per slot. A frame waits a random number
of slots up to the reorder depth, a duplicate waits its own random number,
and a cut link drops everything. Because frames into different ports end at
least a slot apart, the bridge takes them in the same order as the model.
The delays come from the fabric's own generator (a 64-bit linear
congruential generator with a fixed start), so they stay the same when the
design changes. A link can also hold back the copies of given R-TAG numbers
until it has carried a number a given distance past them, and then send them
in the next free slot behind that frame. The held copies take the same draws
as the others, so no other frame's delay changes.

In ``uc5_babbler`` the babbler's frames are placed by a copy of the model's
meter: a slot is used only when the frame's color is the same over 8 ticks
before to 12 ticks after its planned arrival, so no babbler frame is
undecided and the drop counters can be compared exactly. The latency
tolerance of the well-behaved streams is one babbler frame of the maximum SDU
on the wire (400 bytes, FCS, preamble and gap, 339.2 ns) plus 20 core cycles
(64 ns) of pipeline and wheel jitter. Each rank of a stream's sorted
latencies with the babbler must lie between 64 ns below and 403.2 ns above
the same rank without it.

.. list-table::
   :header-rows: 1

   * - make target
     - stimulus and checks
     - cover points (checked in the test)
   * - ``make top-uc4_frer``
     - Use case 4. Port 0 sends 240 frames of one stream, which generation
       numbers from 65,436 and splits to ports 1 and 2. Links carry them into
       ports 3 and 4 with a reorder depth of 15 slots and 20 % duplicates,
       and the link from port 2 is cut after 120 frames. Around the wrap the
       link into port 3 holds 65,534 and 65,535 back until 1 and 2 have
       gone by, and the link into port 4 holds 65,535 until 1, so the first
       copy of 65,535 passes out of order and the others are duplicates.
       Recovery (vector, history 16, R-TAG stripped) sends the stream to
       port 5. Every number leaves port 5 exactly once, every copy on ports
       1, 2 and 5 equals the model's, the recovery counters equal the
       model's, and generation's next number is 140.
     - reordering of at least two numbers and below the history, a copy from
       before the wrap arriving after one from after it, every held copy
       sent, a duplicate and an out-of-order pass decided across the wrap
       in the model, duplicates on both links, drops on the cut link
   * - ``make top-frer_wrap_dup``
     - 20 frames with numbers 65,530 to 8 on two ports, reordered, duplicated,
       65,534 missing on both. History 8.
     - a duplicate and an out-of-order pass decided across the wrap, 65,534
       counted lost
   * - ``make top-frer_timeout``
     - Reset timeout of 4 units. The second copy of 12 comes 6 units after
       the first and is passed as new. Then the silent instance must be
       reset by the scan within its documented window (polled), and a
       number far away is taken as new. After that the instance falls
       silent once more and its scan reset is awaited in the same way. The
       test then waits one unit and one scan round, in which a second reset
       would be counted, and ``CNT_FRER_RESETS`` must not have counted
       again.
     - a timeout between two copies of one number, a scan reset
   * - ``make top-frer_vector_match``
     - The same 15 numbers, with duplicates and older numbers, into a vector
       and a match instance.
     - the match instance passes a frame that the vector instance discards
   * - ``make top-frer_rogue``
     - Numbers 100 to 111 with rogue numbers far away and just outside the
       window on both sides (history 16).
     - at least three rogue frames
   * - ``make top-frer_latent``
     - Latent error detection (two paths, difference 6). Both paths, then
       one silent path, then the latent reset alone. Rounds are observed
       through ``CNT_FRER_LATENT_RESET``. ``FRER_LATENT_ERRORS`` is 0 with
       both paths and from 1 to the number of rounds that fit after the
       path went silent, the instance's difference reads the model's, the
       handle, status bit and ``irq`` are set and cleared.
     - a latent error raised by a silent path, a latent reset
   * - ``make top-uc5_babbler``
     - Use case 5. A babbler on port 0 (maximum SDU 400, meter of 100 Mb/s
       and 50 Mb/s with bursts of 3,000 and 1,500 bytes, stream gate open 20
       of 40 µs, priority override) sends 300-byte frames every 320 ns and
       every seventh frame of 600 bytes, next to two streams of 256-byte
       frames every 6.4 µs on ports 0 and 1, all to port 2. Two gate
       cycles without and two with the babbler. Every counter of the three
       handles and ``SGATE_DROPS`` equal the model's, and the latencies of
       the two streams stay within the tolerance above.
     - gate, SDU and meter drops, yellow frames, babbler frames passed
   * - ``make top-uc5_babbler_ct``
     - The same with cut-through on ports 0 to 2 (design review case 6): the
       babbler's frames are charged the maximum SDU, and an oversize frame
       that passed is stomped or dropped and counted twice.
     - as above
   * - ``make top-psfp_meter_limits``
     - Frames exactly at the committed and excess bursts and one byte above
       them (rates 0), then the coupling flag against the same meter without
       it.
     - green, yellow and red at each limit, a yellow frame only through
       coupling
   * - ``make top-psfp_meter_color``
     - Color-aware meter with DEI set on input, drop on yellow, and mark all
       frames red with its latch read back and cleared.
     - yellow input with green tokens left, a dropped yellow frame, the latch
       set and cleared
   * - ``make top-psfp_meter_ct``
     - One meter: five 100-byte cut-through frames charged the maximum SDU of
       500 (three green), then sixteen store-and-forward frames charged 96
       bytes each.
     - a cut-through frame of unknown length charged the maximum SDU
   * - ``make top-psfp_meter_b2b``
     - Seven ports send one identical frame each at once, six times, to one
       meter whose burst admits one to six of them.
     - frames of one meter in consecutive pipeline beats
   * - ``make top-psfp_gate_octets``
     - Octet budget of 1,000 bytes per pass with and without the octets
       exceeded latch, over two passes of a one-entry list (every cycle
       restarts the entry), then the latch cleared.
     - the latch set, interrupt source 4, a small frame passing what is left
   * - ``make top-psfp_gate_ipv``
     - A gate whose first entry has IPV 7, while ports 1 and 4 fill class 0
       of port 2 with 1,518-byte frames.
     - a frame moved by the IPV overtakes earlier class 0 frames, the PCP
       unchanged
   * - ``make top-psfp_gate_step``
     - Design review case 5 with stream gates: a step of -10 µs 15 µs into an
       open window of a 40 µs cycle. Frames 25 and 32 µs into the cycle of
       the new time base pass on the held state, and the list restarts at
       the next cycle start.
     - frames passed on the held state
   * - ``make top-psfp_gate_short``
     - A gate of two 200 ns entries, open and closed. 1,518-byte
       store-and-forward frames arrive 1.6 µs apart, at phases of the
       400 ns cycle 8 ns apart and at least 32 ns from an edge, two rounds.
     - every frame judged by the state at its arrival, although its check
       comes about 1.3 µs later, ``CNT_STREAM_GATE``, ``CNT_STREAM_PASS``
       and ``SGATE_DROPS`` as the model, the end check
   * - ``make top-ats_order``
     - Two streams with ATS schedulers of 100 and 50 Mb/s in one group, in
       one class of port 2. Every frame leaves after its eligibility time,
       at most 2 µs after it when held, and in the order of the eligibility
       times.
     - frames held by ATS, the two streams interleaved
   * - ``make top-ats_residence``
     - The worked example of the Interface document: three 1,000-byte frames
       at once with a maximum residence time of 20,000 ticks, then two more.
     - residence-time discards

The results below come from one run of each target with seed 7, three at a
time on a shared machine, with the end-of-test counter check. In every run
that passed, the end check compared 343 to 376 counters with the model and
all were equal. ``uc4_frer`` and ``frer_timeout`` were run again
after the last change to the link fabric and to ``frer_timeout``, and their
rows give that run.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - main figure
   * - ``make top-uc4_frer``
     - passes
     - 240 numbers each delivered once, links reordered by up to 5 numbers,
       87 duplicates, 121 frames dropped on the cut path, 4 copies held back
       and 4 copies from before the wrap after ones from after it (1 passed
       out of order, 3 discarded). Recovery passed 240, discarded 206, 64
       out of order, none lost. Next generation number 140.
   * - ``make top-frer_wrap_dup``
     - passes
     - 14 passed, 6 discarded, 6 out of order, 65,534 lost
   * - ``make top-frer_timeout``
     - passes
     - 3 resets: one between the copies of 12, and scan resets 68.0 µs and
       99.0 µs after the last pass (window 39 µs to 446 µs). No further
       reset in the 418 µs up to the end check.
   * - ``make top-frer_vector_match``
     - passes
     - vector passed 11 of 15 frames, match 12
   * - ``make top-frer_rogue``
     - passes
     - 4 rogue frames
   * - ``make top-frer_latent``
     - passes
     - no error with both paths, error count, handle, status and ``irq`` after
       20 frames on one path, difference cleared by the latent reset.
       ``CNT_FRER_LATENT_RESET`` left out of the end check.
   * - ``make top-uc5_babbler``
     - passes
     - 186 babbler frames: 94 gate drops, 13 SDU drops, 61 meter drops, 18
       passed (6 yellow). Minimum, median and maximum latency of the two
       streams within 1.0 ns of the run without the babbler.
   * - ``make top-uc5_babbler_ct``
     - passes
     - 186 babbler frames: 95 gate drops, 3 SDU drops, 78 meter drops, 13
       passed (4 yellow), 3 oversize frames that passed stomped on port 2.
       Minimum, median and maximum latency within 1.8 ns of the run without
       the babbler.
   * - ``make top-dr_babbler_ct``
     - passes
     - 186 babbler frames: 173 meter drops, 13 passed (4 yellow), 2 oversize
       frames that passed the meter ended bad and counted twice. Minimum,
       median and maximum latency of the two streams within 2.6 ns of the
       run without the babbler.
   * - ``make top-psfp_meter_limits``
     - passes
     - green, yellow and red exactly at the bucket limits
   * - ``make top-psfp_meter_color``
     - passes
     - 2 yellow, 2 yellow dropped, 3 red behind the latch
   * - ``make top-psfp_meter_ct``
     - passes
     - 3 of 5 cut-through frames green (charged 500 bytes), 15 of 16
       store-and-forward frames green (charged 96 bytes)
   * - ``make top-psfp_meter_b2b``
     - passes
     - 21 passed and 21 red over six bursts of seven
   * - ``make top-psfp_gate_octets``
     - passes
     - 7 gate drops with the latch and 2 without, the budget reloaded in
       every cycle of the one-entry list, ``SGATE_DROPS`` of both gates equal
       to the model's
   * - ``make top-psfp_gate_ipv``
     - passes
     - IPV frames overtook 24 earlier class 0 frames
   * - ``make top-psfp_gate_step``
     - passes
     - 5 passed and 2 gate drops across the step, the list restarted at
       PHC 200 µs
   * - ``make top-psfp_gate_short``
     - fails (README, Known issues)
     - of 72 frames the model passes the 36 that arrived open. The bridge
       dropped 14 of those and passed 14 that arrived closed, as its check
       phase, not the arrival, decided.
   * - ``make top-ats_order``
     - passes
     - 4 frames held by ATS, the streams interleaved six times, every frame
       after its eligibility time
   * - ``make top-ats_residence``
     - passes
     - 2 residence-time discards as in the worked example

Not covered by these tests: the meter at a wrap of its 32-bit last tick
(13.7 s) and at the elapsed-time limit of 2\ :sup:`28` ticks (0.86 s), which
a top-level simulation cannot reach; ATS charged with the maximum SDU of a
cut-through frame; the closed-due-to-invalid-receive latch; a stream gate
list change while a list is running and the cycle time extension; frames
without an R-TAG at a recovery instance (``CNT_FRER_TAGLESS`` is compared, but
is 0 in every test) and take no sequence; recovery with strip off to a
tagged and an untagged port in one run; FRER on host frames; more than one
latent error reset period. The use case 5 latency check compares the
well-behaved streams with strict priority above the babbler's class, so a
babbler that was not contained would show only as a frame of at most its
length ahead of them, or as lost frames.

Time, counter and host port tests
---------------------------------

These tests check the time base through the ports: receive timestamps in
frame records, transmit timestamps in two-step records, ``pps_out``, and the
counters and the host stream around them. They live in
``dv/tests/bf_time_tests.svh`` and run like the other top-level tests
(``make top-time_uc6`` and so on, seed 7).

The PHC has its own reference model, ``bf_ref_time_pkg``, written from the
Interface document (section Timestamps and the Time registers) and the time
unit document (section Commands). It holds the PHC as a chain of segments,
each a 96-bit start value and a 64-bit increment from a given core cycle on.
Cycle 0 is the first cycle after the core reset, in which the PHC reads 0.
An increment write starts a new segment nine cycles after its acknowledge,
and a step or a set ten cycles after it. The PHC at an instant between core
clock edges is interpolated with the increment of that cycle. The ideal
timestamp of a start character is the PHC at the XGMII edge at which the
word holding it is sampled, plus 3.2 ns for lane 4 and the port's latency
register. The link partners record that edge (see Testbench), so the model
never looks at the design's time.

The two-step queues have a model of their own in the same package, written
from section Host stream of the Interface document. It takes the tagged host
copies that the scoreboard matched on their ports and the timestamp records
seen on ``m_axis``. A result enters its port's queue between the end of its
frame on ``xgmii_txd`` and 200 ns later, and a record leaves its queue
between the end of the record before it on ``m_axis`` and the acceptance of
its own first beat. Going through the results in the order of their frame
ends, the model decides from these windows whether the port's queue had
room. A decision that the windows leave open may go either way, so
``TXTS_DROPS[p]`` is then expected within a range, and a record seen on
``m_axis`` shows that its result was kept. The tests that read a queue's
level or drops in mid-run arrange the traffic so that the model is exact.

The Interface document does not say in which cycle a time command takes
effect relative to the AXI4-Lite write response. The tests take the window
acknowledge to lie two cycles before the first cycle of ``BVALID``, our
reading of the access table of the register block document. A first run with
three cycles failed only for timestamps after the time set (up to 4.72 ns),
and with two cycles all passed, so this one constant agrees with the design
rather than with a document. It matters only after a set, because a step
does not depend on its cycle and a rate trim moves the PHC by picoseconds per
cycle. The tests therefore also print the worst error before the set, and
the errors that other choices of the constant would give.

A capture within two cycles of the cycle in which a step or a set lands may
be in either time base, so it is left out and counted. A test fails when more
than one capture in ten is left out.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and checks
     - cover points (checked in the test)
   * - ``time_uc6``
     - Receive and transmit latency registers different on every port. In
       14 rounds every port sends a frame to the host (starting on lane 0
       or 4 in turn) and behind it one to the next port, and the host sends
       a timestamped direct frame to every port, in a port order that
       rotates from round to round so that every port is sometimes still
       busy when its host frame arrives. Between pairs of rounds:
       rate trims of +400, -300 and +150 ppm, steps of +1,000,003 ns and
       -777,777 ns, and a time set with a fraction. Every receive and
       transmit timestamp within 3.2 ns of the model's ideal, one record per
       frame, ``TXTS_LEVEL`` and ``TXTS_DROPS`` of every port against the
       two-step model, and the end-of-test counter check.
     - every port's receive and transmit timestamps on lane 0 and on lane 4
   * - ``time_pps``
     - ``PPS_WIDTH`` 1 µs, ``PPS_PERIOD`` 5 µs. A trim of +5,000 ppm, a step
       of +1,700 ns, a step of -2,300 ns and a trim of -2,000 ppm, each in a
       gap between pulses, then disable. Every rising and falling edge of
       ``pps_out`` in the core cycle that the model gives (the first cycle
       whose PHC is at or past the target, or past the target plus the
       width). Interrupt cause bit 1 set by the edges and cleared by a write.
       The end-of-test counter check.
     - at least eight pulses
   * - ``counters_readout``
     - Every port sends good unicasts, a broadcast, and one frame each with
       a bad FCS, an error character, 60 bytes, 1,530 bytes, an invalid VID
       and no destination. A null stream on port 0 with a maximum SDU of 200
       bytes gets two passing frames and one too long. The host sends direct
       and looked-up frames. Ports 2 and 3 then switch to cut-through and a
       1,000-byte frame with a bad FCS must leave port 3 stomped. Then the
       end-of-test check reads every per-port counter (codes 0 to 25 at
       indices 0 to 8) and all 16 per-stream codes of all 1,024 handles,
       and the test adds ``SGATE_DROPS`` of the 32 stream gates,
       ``FRER_LATENT_ERRORS``, ``QM_CLASS_USED`` of every destination
       and class, and ``TXTS_LEVEL`` and ``TXTS_DROPS`` of every port. No
       timestamp is requested, so the two-step values are all zero here, and
       ``host_backpressure`` checks them nonzero.
     - every drop reason of the receive path once per port, a stomped copy
   * - ``host_backpressure``
     - ``m_axis_tready`` held low while 16 frame records wait, the first of
       them held on ``m_axis`` before any timestamp is captured. The host
       then sends timestamped direct frames: six to port 0, four to port 1,
       and the rest in turns across the ports up to five to seven per port,
       48 in all. Port 0 alone must show level 4 and 2 drops, port 1 must
       fill to level 4 without a drop while port 0 is full, and at the end
       of the stretch every port shows level 4 with the rest of its
       timestamps dropped. Each value equals both the two-step model and
       the test's plan, no record leaves, and interrupt cause bit 0 is set.
       After the release a timestamp record follows every frame record
       while timestamp records wait. A second stretch of 25 µs holds eight more frame
       records. Each port's four records are its first four timestamps in
       order, the records leave in the order of their frame ends (exactly
       within a port, within 50 ns across ports), and each timestamp is
       within 3.2 ns of the model. A third stretch of 38 µs holds 32 frame
       records while the host sends a direct frame of every class and a
       priority-tagged looked-up frame of every priority to every port.
       The end-of-test check compares ``TXTS_DROPS`` of every port with the
       model.
     - every two-step queue full at once, one port overflowing while
       another accepts, both record kinds waiting at a release, host frames
       of every class to all eight ports, direct and looked up

Counters at the end of a test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every test of the top, pipeline, design-review, scheduled traffic, time,
preemption and stream groups ends with ``check_end_counters``, once its traffic has drained. It
reads every per-port code of every index, the 16 per-stream codes of every
handle the model knows (identified, filtered, recovered or numbered, and
handle 0), ``SCHED_CHANGE_ERRORS`` of every port, ``SCHED_OVERRUN`` and
``SCHED_CREDIT`` of every port and class, ``FDB_LEARNED``, ``FDB_MOVED``,
``FDB_AGED``, ``RX_CLAMPED``, ``TX_CLAMPED`` and ``TXTS_DROPS`` of every port, and
compares each with the model. The scheduler values are zero unless a test
sets the model's own value (``sched_overrun_trim`` its overrun count,
``sched_cbs`` the credits of its shaper once idle).
It also checks the timestamp records against the two-step model: a record
for every result the model keeps, none for a result it drops, no record
without a timestamped copy, and the order of section Host stream of the
Interface document.

Receive codes are predicted frame by frame from what each link partner sent
and the model's decision on it, with the code precedence of the per-port
table (Interface document, Register map, Counters). Transmit frames, bytes
and stomped frames come from the copies that the scoreboard matched to the
model's expected copies. The host index counts every host frame the source
sent. A frame within 2 µs of a core reset (up to the end of the
initialization sweep) or inside the window of any receive reset of its port
may be counted, cut or dropped for initialization, so it widens the
expected value to a range instead of an exact count. Counts from before the
last core reset are cleared, and per-stream counters are not compared after
a core reset in mid-test, because the model's stream counts survive it.

The merge sublayer codes follow the same scheme. A frame that the link
partner sent in n mPackets adds n - 1 to ``CNT_RX_FRAGMENTS`` and one to
``CNT_RX_ASSEMBLY_OK`` (or to ``CNT_RX_ASSEMBLY_ERR`` when it ends bad).
Next to a receive reset its continuations may instead count in
``CNT_RX_SMD_ERROR``, which is otherwise zero. ``CNT_TX_FRAGMENTS`` is taken
from the continuations that the partner received, because where the bridge
cuts depends on wire timing that the transaction model does not follow. The
cut points themselves are checked by the preemption tests. A continuation cut
by a transmit reset is not in the partner's record and may or may not be
counted. ``CNT_TX_HOLD`` must lie between the rises of hold that the lists
give up to 64 cycles before the read and those up to its end, because the
lists keep running and a rise reaches the counter only within those 64
cycles. For every
port with preemption enabled in the model, ``PORT_STATUS`` must show verify
status succeeded and preemption active when the partner answers verifies,
failed when it does not, and status 0 with preemption active without
verification.

In the bridge pair of ``uc2_preempt`` the check reads the first bridge. The
second bridge's ingress frames go to its own model, which keeps no receive
log or drop reasons, so of its counters only those of port 7 that the test
compares with the link monitors are checked.

A counter that the model cannot predict in a test is listed in that test
with ``counter_not_predicted`` and its reason, and the log names every
such counter. The lists are:

.. list-table::
   :header-rows: 1

   * - test
     - left out
     - reason
   * - ``congestion``
     - ``CNT_DROP_ADMISSION`` of port 4
     - compared by the test with the copies the scoreboard found missing
   * - ``reset_tx``
     - ``CNT_DROP_TX_RESET`` of ports 3 and 6
     - compared by the test with the copies each reset cost
   * - ``dr_ct_no_copy``
     - ``CNT_DROP_ADMISSION`` and ``CNT_DROP_TX_RESET`` of port 1
     - compared by the test with the refused copies and the copies the
       resets cost
   * - ``dr_trim``
     - ``CNT_DROP_ADMISSION`` of port 1
     - compared by the test with the frames past the class maximum
   * - ``dr_reset_first_cycle``
     - ``CNT_DROP_TX_RESET`` of port 4
     - compared by the test with the copies the reset cost
   * - ``sched_dr_gate_trim``
     - ``CNT_DROP_ADMISSION`` of port 1
     - compared by the test with the burst less the class maximum
   * - ``dr_sdu_late_ct``
     - ``CNT_STREAM_MATCH``, ``CNT_STREAM_PASS`` and ``CNT_STREAM_SDU`` of
       handles 5 and 6
     - the streams are written to the bridge only, and the test compares
       ``CNT_STREAM_SDU`` with the oversize frames it sent
   * - ``uc2_preempt``
     - ``CNT_DROP_ADMISSION`` of port 7
     - compared by the test with the copies the scoreboard found missing
   * - ``pre_resets``
     - ``CNT_DROP_TX_RESET`` of port 1
     - compared by the test with the copies its transmit reset cost
   * - ``pre_guard_band``
     - ``SCHED_OVERRUN`` and ``SCHED_CHANGE_ERRORS`` of port 1, only when
       the model predicts an overrun
     - the test compares ``SCHED_OVERRUN`` of class 0 with the model's start
       decisions
   * - ``frer_latent``
     - ``CNT_FRER_LATENT_RESET`` of handle 89
     - latent reset rounds follow the timer scan, whose round times the
       model does not follow. The test waits for each round on this counter
       and leaves the reset period at one unit, so rounds go on counting up
       to the end.

The model predicts zero for ``CNT_TX_UNDERRUN``, ``CNT_DROP_ADMISSION``,
``CNT_DROP_TX_RESET``, ``CNT_LEARN_DROP``, ``CNT_DROP_NO_CELL`` and
``CNT_HOST_DROP`` outside the lists above, and for a
bad frame of a cut-through port it accepts ``CNT_DROP_BAD_FRAME`` with or
without a count, because whether such a frame had ended before its header
was complete depends on its length against the header point.

What the counter tests do not cover:

* ``CNT_RX_TRUNCATED``, ``CNT_DROP_INIT`` and ``CNT_TX_UNDERRUN`` are only
  bounded, next to resets, and no test makes an underrun.
* ``CNT_DROP_NO_CELL`` and a truncation for a missing cell are never
  provoked, because no test fills the buffer of 32,768 cells.
* ``CNT_LEARN_DROP`` for a full bucket is not provoked.
* The per-stream meter, gate, ATS and FRER codes are nonzero only in the
  stream tests, which compare them in their own checks and again in the
  end-of-test check.
* No per-stream counter counts sequence generation. The stream tests compare
  the next number of the generation entry with the model instead.
* No test runs sustained one-bank counter traffic against a loss bound,
  because the Interface document gives none.
* The cycle in which a time command takes effect is not tested, because the
  Interface document does not give it.

Results of one run of each target with seed 7 on the design with a
two-step queue per port, all four from one make invocation:

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - main figure
   * - ``make top-time_uc6``
     - passes
     - 206 timestamps compared, 18 next to a step or set left out, worst
       error 1.927 ns, both lanes on every port. With the command constant
       one cycle off either way the worst error is 4.6 to 4.9 ns. 335
       counters equal the model at the end.
   * - ``make top-time_pps``
     - passes
     - 10 pulses, every edge in the model's cycle, rising edges at most
       3.2 ns after the instant at which the PHC reaches the target
   * - ``make top-counters_readout``
     - passes
     - 16,703 counters of 1,024 handles and every per-port index compared
       with the model, none left out, a stomped copy on port 3
   * - ``make top-host_backpressure``
     - passes
     - every level and drop count of every port equal to the model and the
       plan, each port's first four timestamps kept, the records in the
       order of their frame ends (7 neighbours from two ports under 50 ns
       apart), 56 timestamps within 1.773 ns, 335 counters equal the model
       at the end. After the release no two frame records followed each
       other, and 23 timestamp records came straight after another one.

An earlier version of ``host_backpressure`` required the two kinds of
record to alternate strictly after the release and failed, because
timestamp records also leave while the next frame is still being read from
the buffer. Section Host stream of the Interface document now states that
rule, and the test checks the half of it that the ports show.

Coverage
--------

``make coverage`` runs every unit and top-level test of ``make test`` from
builds instrumented with Verilator's ``--coverage-line`` and
``--coverage-user`` (``make test COVERAGE=1``), and then reports with
``make coverage-report``. The top-level binary is built once, in
``build/top-cov/``, and CI runs its top-level tests from that binary
instead of building ``tb_top`` a second time without coverage. Every run
leaves ``coverage.dat`` in its own folder. ``dv/scripts/coverage.py`` merges
them with ``verilator_coverage --write``, writes annotated sources to
``build/coverage/annotated/`` and prints the figures per unit.

Line coverage counts the source lines of Verilator's block points, and
branch coverage counts the arms of every ``if`` and ``case``. Toggle
coverage is not collected, and ``dv/coverage.vlt`` turns coverage off in the
testbench, whose counters would only slow the simulation. The figures cover ``rtl/`` less the bound
checkers in ``rtl/chk``. A point counts as hit when any instance of its
module hit it, in any test. The target fails when the merged line or branch
figure is below 90 %, when a test left no coverage data, or when a cover
point was never hit. A simulation that fails stops on ``$fatal`` and writes
no data, so a test listed in ``dv/known_failures.txt`` is reported without
data instead of failing the target a second time.

Exclusions are listed in ``dv/coverage_exclusions.tsv``, one line each,
with the file, the text of the excluded line and the reason. The line is
found by its text, so an exclusion follows its line when the file changes,
and an exclusion whose text is no longer in the file fails the target. Only
unreachable defaults and code for parameter values that no build uses may
be excluded.

Cover points
~~~~~~~~~~~~

Every ``cover property`` in a bound checker is a cover point, counted in the
same data (``--coverage-user``) and reported per point. The corner cases of
the requirements have their own points:

.. list-table::
   :header-rows: 1

   * - cover point
     - checker
     - hit when
   * - ``c_change_in_guard_band``
     - ``bf_gate_corner_cover`` on ``bf_gate_executor``
     - a list change is taken while, in the cycle before, its time lay
       within 1,240 ns (one maximum frame) before the next close of an open
       gate
   * - ``c_express_at_short_remainder``
     - ``bf_mac_tx_corner_cover`` on ``bf_mac_tx``
     - an express frame waits during preemptable data whose fragment is long
       enough to end, but whose remainder is under the 60 bytes needed to
       cut it
   * - ``c_duplicate_across_wrap``
     - ``bf_frer_corner_cover`` on ``bf_frer``
     - recovery drops a tagged copy while the copy's number and the recovery
       number lie on opposite sides of the 16-bit wrap (top four bits 0xF
       and 0x0)
   * - ``c_backward_step_while_running``
     - ``bf_gate_corner_cover`` on ``bf_gate_executor``
     - the look-ahead PHC goes backward while a gate list runs
   * - ``c_cut_through_stomp``
     - ``bf_buf_reader_corner_cover`` on ``bf_buf_reader``
     - a cut-through copy already on its way out ends with a stomped FCS

The checkers are listed in ``rtl/chk/cover_chk.f``, which every top-level
build includes. The unit builds do not include them.

Coverage results
~~~~~~~~~~~~~~~~

So far only the unit half of ``make coverage`` has been run: ``make
test-unit COVERAGE=1`` (36 unit tests, all passing) and then
``dv/scripts/coverage.py`` on their data. The top-level half, with the
instrumented ``tb_top``, has not been run yet, so the top-level figures, the
five corner-case cover points (which only the top-level build contains) and
the overhead of the instrumented top-level build are not measured. The
report of the unit half therefore fails on those five points. The figures
below cover only the files that some unit test instantiates (``bf_bridge``
itself, for one, is not among them).

.. list-table:: Unit tests only, no exclusions
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - buf
     - 243 of 246 (98.8 %)
     - 187 of 188 (99.5 %)
   * - common
     - 150 of 159 (94.3 %)
     - 102 of 102 (100 %)
   * - csr
     - 262 of 266 (98.5 %)
     - 131 of 134 (97.8 %)
   * - edit
     - 78 of 78 (100 %)
     - 73 of 74 (98.6 %)
   * - fdb
     - 292 of 292 (100 %)
     - 127 of 130 (97.7 %)
   * - frer
     - 209 of 213 (98.1 %)
     - 110 of 118 (93.2 %)
   * - mac
     - 534 of 543 (98.3 %)
     - 340 of 364 (93.4 %)
   * - parse
     - 334 of 338 (98.8 %)
     - 150 of 152 (98.7 %)
   * - psfp
     - 419 of 438 (95.7 %)
     - 160 of 162 (98.8 %)
   * - qm
     - 184 of 184 (100 %)
     - 134 of 134 (100 %)
   * - sched
     - 645 of 677 (95.3 %)
     - 269 of 274 (98.2 %)
   * - time
     - 244 of 253 (96.4 %)
     - 91 of 92 (98.9 %)
   * - total
     - 3,594 of 3,687 (97.5 %)
     - 1,874 of 1,924 (97.4 %)

The ten cover points of the unit builds were all hit. The unit half took
21 minutes of wall time with two tests at a time on a shared eight-thread
machine (load average 12 to 15).

Instrumentation slows the simulation. Two unit binaries, each built with
and without coverage, were run back to back at the same load:
``psfp_meter`` took 25.5 s against 7.4 s, and ``csr_axil`` 15.5 s against
10.5 s. Their builds took 84 s against 52 s and 192 s against 60 s of
Verilator build time, at loads that differed between the two builds. Those
instrumented builds still counted the testbench. With ``dv/coverage.vlt``
in place, ``psfp_meter`` ran in 15.1 s, against 18.6 s with the testbench
counted and 6.0 s without coverage, in a later back-to-back run.
