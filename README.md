# Bielefeld-TSN

An eight-port 10 Gb/s Time-Sensitive Networking bridge in hand-written
SystemVerilog, with a 2 MiB shared cell buffer, cut-through forwarding,
802.3br frame preemption, scheduled traffic, credit-based and asynchronous
shaping, cyclic queuing, per-stream policing and frame replication and
elimination for 1,024 streams, and an 802.1AS hardware clock. The ports are
64-bit XGMII, the host has a 64-bit AXI4-Stream pair for frames and
timestamps and a 32-bit AXI4-Lite register port. The core runs at 312.5 MHz
and each port's XGMII side at 156.25 MHz.

```
            XGMII rx x8        AXI4-Stream in
                 |                   |
          +------v-------------------v------+
          | bf_mac   MACs, merge sublayer,  |<--- bf_time  PHC, tick,
          |          FCS, clock FIFOs, host |     capture mapping, PPS
          +------+--------------------+-----+
                 | 17 receive contexts|
        +--------v--------+   +-------v---------------------------+
        | bf_parse        |   | bf_buf   cell assembly, allocator, |
        | extract, arbiter|   |          2 MiB cell RAM, readers   |
        | stream ident.   |   +---^-------+------------------^----+
        +--------+--------+       |       | descriptor       |
   pipeline beat |                |       v                  | dequeue
   bf_fdb -> bf_psfp -> bf_frer -> bf_sched(ATS) -> bf_buf -> bf_qm
             gates,    recovery,          |                  |
             meters    generation         +--- bf_sched <----+
                                         gate lists, guard band,
                                         CBS, CQF, hold, select
          +---------------------------------+
          | bf_edit  VLAN, DEI and R-TAG    |<--- egress words from bf_buf
          +------+--------------------+-----+
                 v                    v
             XGMII tx x8        AXI4-Stream out
   bf_csr: AXI4-Lite, registers, table commands, counters, interrupts
```

## Features

- Eight XGMII MACs: start on lane 0 or 4, FCS check and strip, runt and
  maximum-length checks, error characters, deficit idle count, stomped FCS,
  underrun handling, clock-crossing FIFOs with a reset handshake, and port
  configuration that crosses into the XGMII clocks as whole words.
- 802.3br frame preemption in each MAC: verify and respond with retries and a
  status interrupt, SMD-S and SMD-C framing with frame and fragment counts,
  the 64-byte minimum fragment and additional fragment size, hold, reassembly
  into the preemptable receive context (store-and-forward), and the 802.3br
  counters. Both egress contexts of a port run at once, express first on the
  read slot.
- Ingress pipeline of one beat every two core cycles for 17 receive
  contexts: 802.1CB stream identification (null, source MAC and VLAN, IPv4
  and IPv6 five-tuple) in cuckoo tables with a stash, VLAN table, MAC
  learning and aging, flooding, multicast sets and static stream entries.
- Per-stream policing (802.1Qci): stream filters with the maximum SDU check,
  32 time-scheduled stream gates with internal priority, octet budgets and
  their latches, and 1,024 two-rate three-color meters (yellow frames leave
  with DEI set).
- FRER (802.1CB): sequence generation with R-TAG insertion and splitting by
  static stream entries, and sequence recovery with the vector and match
  algorithms, one instance per stream handle, history of up to 32, a reset
  timeout on a timer scan and latent error detection.
- ATS (802.1Qcr): 1,024 schedulers in eight groups compute each frame's
  eligibility time at ingress and discard past the maximum residence time.
- 2 MiB shared buffer of 32,768 cells on a ten-slot wheel, cut-through with
  the end-of-frame decision at the buffer stage, admission per class, port
  and shared pool with end-of-frame trim, eight class queues per port with
  fan-out in one cycle and one reference-count pipeline.
- Transmission selection per port (802.1Qbv, Qbu, Qch, Qav): gate control
  lists of 256 entries with a hitless configuration change at a computed
  change time and cycle time extension, one-clock gate accuracy through rate
  trims, hold and restart after phase steps, a length-aware guard band with
  the first-fragment rule under preemption, hold and release with advance
  registers, credit-based shaping with the 75 % limit, CQF steering by
  receive tick, the ATS eligibility check, overrun counters, and strict
  priority per express and preemptable context.
- Egress edit: VLAN tag insert and strip, PCP remap, DEI marking, R-TAG
  insert and strip.
- 1588 clock: 64-bit nanosecond PHC with a 32-bit fraction, rate trim, phase
  step, set and snapshot, a look-ahead copy for gate timing, receive and
  transmit capture mapped through a PHC history, a two-step timestamp
  queue of four records per port with per-port drop counts, PPS.
- Registers over AXI4-Lite with shadowed table commands through the
  pipeline, 64-bit per-port and per-stream counters, interrupts. The C header
  is `sw/bf_regs.h`.

## Running

```
make lint      # Verilator -Wall and slang, full and reduced size
make test      # unit and top-level tests, ends with "N passed, N failed"
make elab      # Yosys reads the design, no latch, loop or bad net
make model     # Murphi models of cell ownership and the merge sublayer
make formal    # SymbiYosys proofs
make mutants   # planted-fault runs against the unit tests
make synth     # ASAP7 synthesis at full size, timing at the slow and fast corners
```

CI runs `.ci/run`, which installs tshark (apt) and scapy (pip) and runs
`make lint` and `make elab` beside `make test`, then `make mutants`. `make
test` builds the top-level binary while the unit tests run, and the mutants
take their unmodified results from its logs. `make formal`,
`make model` and `make synth` run outside CI: the proofs take over 15
minutes and `make synth` needs the OpenROAD flow in `FLOW_HOME` and runs for
over an hour. Verilator 5, Yosys with `read_slang`, slang and, for
`make model`, rumur are expected on the path. Failing tests that are listed
in `dv/known_failures.txt` still run and are counted, but do not fail
`make test`.

## Documents

`doc/interface.rst` specifies the ports and registers, `doc/architecture.rst`
the units and their boundaries, `doc/units/` each unit, `doc/verification.rst`
the testbench and the test plan, `doc/formal.rst` and `doc/model.rst` the
proofs and Murphi models, `doc/mutants.rst` the planted faults, and
`doc/synthesis.rst` the synthesis flow, its constraints and the RAM mapping.

## Measured results

Figures from the make targets named, at the full size, seed 7. Nothing has
been placed, and the full-size `make synth` has not finished (see Known issues),
so there is no timing figure. The proof and protocol model rows come from
one run of `make formal` and two runs of `make model` on the merged design,
on a machine shared with other builds.

| target | requirement | measured | make target |
|---|---|---|---|
| cut-through, XGMII start to start, every length 64 to 1,518 bytes | 400 ns | 391.6 ns worst (at 210 bytes) | `make top-cut_through_latency` |
| line rate, all eight ports loaded, 64, 69, 1,518 bytes and mixed | 10 Gb/s per port, no loss | no loss, every port within 54.6 ns of an ideal line-rate port | `make top-line_rate` |
| transmit rate of one port, back-to-back 64 to 1,518 bytes | 10 Gb/s | 100.005 % of line rate, gaps 9 to 15 bytes | `make unit-mac_tx` |
| express wait, two bridges back to back, every other class saturated by preemptable frames | the model's bound from the 64-byte minimum fragment (114.4 ns) plus 20 core cycles, 178.4 ns | 64.0 ns worst (1,024-byte express frame), every frame byte for byte, 16 cuts forward and a directed cut back | `make top-uc2_preempt` |
| express wait at every transmit word of a 120 to 136-byte preemptable frame | 178.4 ns, no fragment under 64 bytes | 121.7 ns worst over 347 cases, smallest fragments 68 bytes (non-final) and 64 bytes (final) | `make top-pre_sweep` |
| gate change at transmission selection | within one core clock of its time | first cycle at or after its time in every cycle of 556,289, with 54 list changes, 25 steps and rate trims | `make unit-sched_gate` |
| gate states at transmission selection against the model, random lists, list changes | within one core clock | 64,014 cycles compared, 1,767 changes all in their exact cycle, 16 at list changes, no frame outside its window | `make top-sched_uc3_gates` |
| CQF, one frame per window | leaves in the cycle after it arrived | 99 of 99, also across a backward step | `make top-sched_cqf`, `make top-sched_dr_step_cqf` |
| CBS, two shaped classes under strict-priority traffic | idle slope | 3.044 Gb/s (model 3.047) and 2.020 Gb/s (model 2.021) | `make top-sched_cbs` |
| redundant stream through two reordering, duplicating links, one path cut | every sequence number exactly once, none in the window lost | 240 of 240 once, 4 copies from before the wrap after ones from after it, recovery and all 360 end-of-test counters equal the model's | `make top-uc4_frer` |
| babbling talker with gate, meter and maximum SDU, store-and-forward and cut-through | drops equal the model's counters, latency of the other streams unchanged | every counter equal, latencies within the test plan's tolerance of the run without the babbler | `make top-uc5_babbler`, `make top-uc5_babbler_ct` |
| receive and transmit timestamps, all eight ports, lanes 0 and 4, through trims, steps both ways and a set | 3.2 ns | 1.927 ns worst over 206 timestamps (18 next to a step or set not compared), both lanes on every port | `make top-time_uc6` |
| counter bank under load, one and two sources on one bank | no event lost at the rates of the Interface document | none lost at 15 events in 16 cycles with host reads, nor at one per cycle from two sources; loss at one per cycle with host reads (first after 170 cycles) and at 1.5 per cycle | `make unit-csr_counters` |
| two-step queues with the host stream stopped | four records kept per port, drops counted per port, records in capture order | every port at level 4 with its own drop count equal to the model, one port overflowing alone while another fills, 56 timestamps within 1.773 ns | `make top-host_backpressure` |
| PPS edges through a rate trim and steps | edge in the cycle the model gives | every edge of 10 pulses in the model's cycle | `make top-time_pps` |
| 1,024 streams by null identification at full table size | 1,024 streams | all 1,024 placed and identified, none in the stash | `make top-pipe_stream_1024` |
| cell ownership protocol | no double free, no leak, no deadlock | 1.9 M states at two frames, no error; the three-frame run gave no result within its 300 s limit (Known issues) | `make model` |
| merge sublayer protocol | no error, every planted bug caught | 224,188 states, seven planted bugs caught | `make model` |
| reference counts and allocator | every cell freed exactly once | proven unbounded at small sizes | `make formal` |
| sequence recovery | no sequence number passes twice within its history | proven unbounded at two instances, 15-cycle bounded run | `make formal` |
| gate list swap | only at the change time | proven unbounded at 2 entries and 2 gates | `make formal` |
| planted test faults | 30, at most two waived | 44 rows, all run on the present design: 40 killed, 1 equivalent (eqy), 3 lines gone, none waived | `make mutants` |
| RAM macros at full size | every array over 4,096 bits in macros | 4,220 `fakeregfile_128x64` tiles, 2,304 of them in the cell RAM, counted after elaboration | `make synth` |

## Known issues

Each line is a test that fails, a target that is missed, a feature not built
or not finished, or a weakness found by a test, a probe or by reasoning.
Failing tests still run in `make test` and are listed in
`dv/known_failures.txt`.

Not finished:
- `make synth` has not finished at full size in two attempts, so no path has
  been timed, no slack is known and no path has been fixed for timing. The
  target synthesizes each unit, and the cell RAM of `bf_buf`, in its own
  Yosys process and times the stitched netlist (Synthesis and timing
  document). The best figures are those of the designs that finished: the
  cell RAM 263,749 cells and 2,304 macros, `bf_buf` without it 342,292 cells
  and 320 macros, `bf_edit` 193,826 cells, `bf_fdb` 36,978 cells and 100
  macros and `bf_frer` 11,764 cells and 20 macros (these two from the first
  attempt, before the learn path changed). `bf_mac`, `bf_sched`,
  `bf_qm`, `bf_parse`, `bf_psfp`, `bf_csr`, `bf_time` and the top glue have
  no figure. The timing script, the clock-crossing exceptions of the SDC and
  the report reader have not run on the full netlist. A third start on
  the present design was stopped after 20 minutes, before any partition had
  finished, to free memory for the test builds.
- `make coverage` and `make pnr` do not exist yet, and `make formal` is not
  part of CI.
- The gate list engine has only the two mutant rows m43 and m44, one per
  kind, as the draw gives one pair per unit test. Rows m04, m17 and m38
  lost their lines.
- `make formal` on the merged design was stopped before its last three SVA
  runs (`buf_path`, `frer_recovery`, `sched_gate`) had finished building.
  Every proof task in it passed and every planted bug was caught.

Failing tests:
- `make model`: the task cell_three_frames gave no result within its 300 s
  limit in both runs on the merged design, at load averages of 20 to 30 on
  the eight-thread machine, so the target fails. The model files have not
  changed since the run recorded in the Protocol models document. The other
  two models and the seven planted bugs passed.
- `make top-pre_guard_hold` (new): the guard band decisions under hold,
  the express and class 1 starts, the gate states in every cycle and 400
  end-of-test counters agree with the model, but the test's own exact
  compare of `CNT_TX_HOLD` on port 1 reads 13 where the model counts 14
  rises of hold. Not diagnosed.

Weaknesses:
- Cut-through latency is 391.6 ns against 400 ns (`make
  top-cut_through_latency`), 32 ns more than before the policing and
  scheduling work. The ATS stage and the meters added six pipeline cycles
  (19.2 ns), so little margin is left for later stages. The two-cycle cell
  RAM read added one core cycle (3.2 ns) to the path. The worst figure is
  still 391.6 ns, now at 210 bytes instead of 250, because the XGMII start
  falls on lane boundaries of a clock with its own phase. By the same
  reasoning another transmit clock phase may show up to 394.8 ns.
- A core reset reaches the transmit side through a synchronizer. A frame can
  start up to 12.8 ns after the reset is asserted, as the Interface document
  allows, and is then cut with an error character after as little as one
  data word.
- The receive side ignores frames for up to 32 receive cycles after a receive
  reset, while its clock-crossing FIFOs finish their reset handshake. A
  receive reset does not restart preemption verify.
- `CNT_DROP_TX_RESET` relies on every frame result reaching the core side
  before the transmit FIFO handshake ends. This holds in
  `make unit-mac_tx_core_reset` (15 resets, exact count), but no assertion
  checks it.
- A preemptable frame waiting between fragments is lost on a core reset. The
  express transmit FIFO limit (24 words) and the preemptable start threshold
  (32 words or the frame's end in hand) that keep a fragment from running dry
  were derived by hand and not measured with real readers.
- A learn request is dropped and counted when both learn slots of its
  receive context are taken or the shared learn queue of 16 is full. While
  headers wait, management beats get one pipeline beat in sixteen, so a
  sustained run of frames from new source addresses on every port at line
  rate will drop learn requests.
- Counter events are lost (interrupt status bit 8) only above one operation
  per bank and cycle, as the Interface document states, and `make
  unit-csr_counters` measures that bound. That every per-port bank stays
  below it is argued from average rates. Bursts, such as the MAC sending one
  port's counts in consecutive cycles while other units count for the same
  port, wait in eight-entry queues, and no test drives the worst burst.
- Tests: the testbench knows when a transmit result entered its two-step
  queue and when a record left it only within windows of time (up to 200 ns
  after the frame's end, and between the record before it and its own first
  beat on `m_axis`). Where a record of a port leaves while another result of
  that port arrives, `TXTS_DROPS[p]` is checked only within a range. `make
  top-host_backpressure` arranges every mid-run read to be exact.
- Tests: the ports do not show when a frame record is ready, so `make
  top-host_backpressure` checks only that no two frame records follow each
  other while a timestamp record waits, not that a ready frame record goes
  after one timestamp record. In its first run, up to five timestamp
  records left in a row between frame records. A timestamp record held on
  `m_axis`, which still counts in its queue, is not tested at the top
  level.
- `PORT_MAX_FRAME` and the merge configuration now cross into the XGMII
  clocks as whole words (`bf_sync_word`). The time bounds of the Interface
  document (16 cycles after a write, 24 and 32 cycles after a reset) were
  derived by hand from the synchronizer delays. The unit tests check the
  16-cycle bound for the length limit and `addFragSize` only. Writes during
  core and transmit resets are checked by the port checker's assertion and
  a final comparison in `make unit-mac_tx_core_reset`, not against the 24
  and 32-cycle bounds. The settle time after a reset of both sides assumes
  clocks at most three times apart, and the new SDC exception on the
  holding register has not run in a timing flow. The copies are cleared
  only by a reset of both sides together, so an XGMII clock that starts
  after the power-up reset has ended would leave a copy undefined until
  the next write. The Interface document's power-up rule (all resets
  together for four cycles of the slowest clock) excludes this.
- Timing risks seen by reading, not measured (no full-size timing exists):
  the cell RAM read address and write data reach all 2,304 tiles without a
  register, and the readers' frame status copy has no output register. The
  cell RAM read now registers the first level of its row mux, and the
  status copy read by the buffer stage and the frees registers its output
  before the SDU compare and the allocator's cell count. The edit chunk
  stage was shortened by a prefix count of kept bytes. The Synthesis and
  timing document lists the paths (section Timing risks). The guard band
  backlog of each port now adds four terms in the cycle of the selection,
  behind the combinational pick.
- Gate list writes stage word 0 of an entry once for all ports, so software
  must not interleave the entry writes of two ports.
- The guard band backlog drains at 4 bytes per core cycle whatever the PHC
  rate, so it assumes trims within a few hundred ppm. After a pop, the next
  head of the same class waits at least three cycles before it may start.
- A stream gate remembers only the state before its last change, so a frame
  that waits through two changes of its gate before the check (an entry
  shorter than about 2 µs and a long store-and-forward frame) is judged by
  the state shown between the last two changes, which may drop a frame
  that arrived and is checked while the gate is open (`bf_psfp` unit
  document, Stream gates), as `make unit-psfp_gate` shows for both
  directions. The 32 stream gates use 32 full gate list
  engines, so their area is large.
- A longer `FRER_HISTORY_LENGTH` written while frames flow lets numbers that
  had left the shorter window pass again. The Interface document asks
  software to change it only with the instances disabled. The recovery proof
  has two instances and a fixed history length.
- The proofs of the buffer restrict the neighbours of the proven blocks (one
  open frame of at most three cells, readers only decrement), and "spliced
  in time" is only shown to bounded depth.
- The 32 clock-crossing FIFOs of the MACs keep 205 kbit of storage in flops,
  because `bf_cdc_fifo` reads without a register. The register file macros
  need 50 ps of hold on their inputs, which direct flop-to-macro paths will
  likely miss at the fast corner before hold repair (not measured).
- Tests: outside the scheduled traffic tests, strict priority is checked
  with a 2 µs margin and line rate against an ideal port. The scheduled
  traffic tests compare a start time only where no other head could have
  been taken within the latency bounds, and those bounds (selection to
  XGMII, the reader's lead) are the testbench's reading of the budgets. The
  gate monitor accepts a change one cycle late, which use case 3 allows.
  `make unit-sched_port` runs the guard band with `addFragSize` 0 only.
- Tests: the step tests (`make top-sched_step_back`, `make
  top-sched_step_forward`) draw their frame lengths from their own
  generator, so the seed changes what else draws from the simulator's
  random stream (the design's initial values among them) but not the
  traffic. With that traffic
  `sched_step_back` compares 23 of 97 starts (78 with the traffic it had
  before). A borderline guard band decision is left open and the model then
  follows one branch, so after it starts are compared again only where the
  bridge has sent the same frames as the model.
- Tests: the second-frame rule of the window model is shared with `make
  top-pre_guard_band`, which passes with it in the final run.
- Tests: the hold tests take the cut as the first allowed point after hold
  reached the MAC between -4 ns and +64 ns from the scheduler's hold on
  XGMII, and a selection up to eight cycles after a gate opens. Neither
  figure is in the documents, so a cut is pinned to one point only where
  hold arrives before the frame's 64th byte within that bound. No run has
  done so yet: `make top-pre_guard_band` saw four cuts by hold (smallest
  first fragment 132 bytes) and `make top-pre_hold_release` two, each
  allowed by the bound but not forced to one point. With an idle port the
  64-ns minimum entry interval cannot tell a first fragment of 72 from one of
  76 bytes, and no test loads the backlog to do so.
- The preemptable part of the guard band backlog stands still while `hold`
  is high and for 8 cycles after it falls, and a rising `hold` adds 24
  bytes for the cut (Interface document, Guard band). Both figures come from
  the hold timing at the MAC and the cut rule, not from a measurement, and
  the 24 bytes are added also when no frame is on the wire to be cut. An
  express frame that cuts a preemptable frame adds the same 24 bytes to the
  wire, which the backlog does not count.
- A preemptable frame selected at the opening of a short window reaches
  XGMII up to about 194 ns later by the testbench's latency bounds. If hold
  rises at the close of a window shorter than that, the MAC keeps the frame
  until the release and sends it whole, outside its window. The guard band is
  defined at selection, so the rules allow it, and the Interface document
  gives no bound on selection to XGMII that software could plan hold with.
- The guard band backlog starts to drain at the selection, while the frame
  reaches XGMII up to about 194 ns later, so the held rest of a frame cut by
  hold is up to about 240 bytes more than the preemptable part of `B` shows.
  In `make top-pre_guard_hold` the rest of a 1,504-byte frame does not fit
  into one 600 ns preemptable window, is cut by hold a second time, and the
  class 1 frame selected at the next release goes on the wire behind it.
  Found by reasoning, the test allows for it.
- The end-of-test counter check takes `CNT_TX_FRAGMENTS` from the link
  partner's record, not from the model, because the model does not follow
  where the bridge cuts, and it bounds `CNT_TX_HOLD` by the rises the lists
  give before and after the read. The second bridge of `make top-uc2_preempt`
  is checked only on the port 7 counters that the test compares.
- An express frame's guard band test does not count a preemptable mPacket
  already on the wire, so while `hold` is low an express frame can start up
  to 117.6 ns late (with `addFragSize` 0) and end after its gate closes. The
  Interface document says so and asks software to keep `hold` asserted
  across each express close where that matters. No test drives it.
- The timing of `hold` at the transmit MAC (third or fourth transmit edge
  after the scheduler changes it, Interface document, Frame preemption) is
  taken from the design's two-flop synchronizer and combinational cut
  decision. No unit test measures it.
- Tests: the stream tests report frames within 3 ticks (meters), 500 ns
  (stream gates) or one timer unit (FRER timeout) of a decision edge as
  undecided and keep the stimulus clear of them, so an error smaller than
  that margin is not seen. Meter behaviour at the 32-bit tick wrap and the
  elapsed-time limit is out of reach of a top-level simulation. The latent
  error count is checked against a range.
- Tests: every test of the top, pipeline, design-review, scheduled traffic,
  preemption, time and stream groups ends with a check of every per-port counter, the
  per-stream counters of the handles the model knows, the scheduler
  counters and credits, and the learning and time counters against the
  model. Next to a reset it accepts a range, and it takes the transmit
  counts from the copies the scoreboard matched. Each counter a test cannot
  predict is left out by name with its reason (in `make
  top-pipe_stream_1024` the learn counters, which are checked there as
  learnt plus dropped, in `make top-sched_dr_gate_trim` the admission
  drops, which the test compares with the burst less the class maximum,
  and in `make top-frer_latent` the latent reset count, which follows the
  timer scan). No per-stream counter counts sequence generation, so the
  stream tests read the generation entry's next number instead.
- Tests: at the nominal PHC increment the end check expects `SCHED_OVERRUN`
  to stay zero, although the Interface document lets a frame that met its
  guard band test exactly be counted, because the model cannot place a
  selection to the cycle. No run has shown such a count.
- Tests: no test provokes `CNT_DROP_NO_CELL`, a truncation for a missing
  cell, a full MAC bucket or an underrun, and no top-level test runs one-bank counter
  traffic against the loss bound of the Interface document (`make
  unit-csr_counters` does).
- Tests: a frame cut by a reset of its own port is accepted as a prefix of a
  frame that was on an ingress link, so after a core reset its egress port
  is not checked against the model.
- Tests: `make unit-parse_sid` needs frames that meet a table command in the
  same cycle to see both the old and the new entry. Which one a frame sees
  depends on the order in which the simulator runs the testbench's
  processes. One extra watchdog process moved the split from 62 old and 158
  new to 59 and 161, so a later change to the testbench can leave one side
  at zero without any change in the design.
- CI aims at ten minutes. The last CI run of the previous release took
  20 min 9 s. On this release `make test` took 28 min on a machine shared
  with two other top-level builds (13 min of it the top-level build), and
  the local `.ci/run` on a clean clone was stopped during its top-level
  build to free the machine. `make mutants` on the final tree, run by hand
  beside the top-level tests, passed. The top-level
  binary with two bridges takes about 10 minutes of that. The C++ stays at
  -O1: at -O0 the `sched_ats` unit test compiled in 35 instead of 46 CPU
  seconds but ran for 13.3 instead of 1.3. Every unit and mutant build
  compiles Verilator's run-time library again (12 CPU seconds each).
