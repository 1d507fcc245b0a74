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
  underrun handling, and clock-crossing FIFOs with a reset handshake.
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
  transmit capture mapped through a PHC history, two-step timestamp queues,
  PPS.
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
`make lint`, `make elab`, `make test` and `make mutants`. `make formal`,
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
been placed, and the full-size synthesis has not finished (see Known issues),
so there is no timing figure. The proof and protocol model rows come from
runs of their own tasks before the units were merged; the whole `make
formal` and `make model` have not been run on the merged design.

| target | requirement | measured | make target |
|---|---|---|---|
| cut-through, XGMII start to start, every length 64 to 1,518 bytes | 400 ns | 391.6 ns worst (at 250 bytes) | `make top-cut_through_latency` |
| line rate, all eight ports loaded, 64, 69, 1,518 bytes and mixed | 10 Gb/s per port, no loss | no loss, every port within 55.7 ns of an ideal line-rate port | `make top-line_rate` |
| transmit rate of one port, back-to-back 64 to 1,518 bytes | 10 Gb/s | 100.005 % of line rate, gaps 9 to 15 bytes | `make unit-mac_tx` |
| express wait, two bridges back to back, every other class saturated by preemptable frames | the model's bound from the 64-byte minimum fragment (114.4 ns) plus 20 core cycles, 178.4 ns | 64.1 ns worst (1,493-byte express frame), every frame byte for byte | `make top-uc2_preempt` |
| express wait at every transmit word of a 120 to 136-byte preemptable frame | 178.4 ns, no fragment under 64 bytes | 121.7 ns worst over 347 cases, smallest fragments 68 bytes (non-final) and 64 bytes (final) | `make top-pre_sweep` |
| gate change at transmission selection | within one core clock of its time | first cycle at or after its time in every cycle of 556,289, with 54 list changes, 25 steps and rate trims | `make unit-sched_gate` |
| gate states at transmission selection against the model, random lists, list changes | within one core clock | 64,014 cycles compared, 1,767 changes all in their exact cycle, 16 at list changes, no frame outside its window | `make top-sched_uc3_gates` |
| CQF, one frame per window | leaves in the cycle after it arrived | 99 of 99, also across a backward step | `make top-sched_cqf`, `make top-sched_dr_step_cqf` |
| CBS, two shaped classes under strict-priority traffic | idle slope | 3.044 Gb/s (model 3.047) and 2.020 Gb/s (model 2.021) | `make top-sched_cbs` |
| redundant stream through two reordering, duplicating links, one path cut | every sequence number exactly once, none in the window lost | 240 of 240 once, recovery counters equal the model's | `make top-uc4_frer` |
| babbling talker with gate, meter and maximum SDU, store-and-forward and cut-through | drops equal the model's counters, latency of the other streams unchanged | every counter equal, latencies within the test plan's tolerance of the run without the babbler | `make top-uc5_babbler`, `make top-uc5_babbler_ct` |
| receive and transmit timestamps, all eight ports, lanes 0 and 4, through trims, steps both ways and a set | 3.2 ns | 1.956 ns worst over 210 timestamps (14 next to a step or set not compared); the test fails a cover point (Known issues) | `make top-time_uc6` |
| PPS edges through a rate trim and steps | edge in the cycle the model gives | every edge of 10 pulses in the model's cycle | `make top-time_pps` |
| 1,024 streams by null identification at full table size | 1,024 streams | all 1,024 placed and identified, none in the stash | `make top-pipe_stream_1024` |
| cell ownership protocol | no double free, no leak, no deadlock | 1.9 M and 15.5 M states, no error | `make model` |
| merge sublayer protocol | no error, every planted bug caught | 224,188 states, seven planted bugs caught | `make model` |
| reference counts and allocator | every cell freed exactly once | proven unbounded at small sizes | `make formal` |
| sequence recovery | no sequence number passes twice within its history | proven unbounded at two instances, 15-cycle bounded run | `make formal` |
| gate list swap | only at the change time | proven unbounded at 2 entries and 2 gates | `make formal` |
| planted test faults | 30, at most two waived | 25 killed, 1 equivalent (eqy), 1 waived, 3 lines gone | `make mutants` |
| RAM macros at full size | every array over 4,096 bits in macros | 4,220 `fakeregfile_128x64` tiles, 2,304 of them in the cell RAM, counted after elaboration | `make synth` |

## Known issues

Each line is a test that fails, a target that is missed, a feature not built
or not finished, or a weakness found by a test, a probe or by reasoning.
Failing tests still run in `make test` and are listed in
`dv/known_failures.txt`.

Not finished:
- `make synth` has not finished at full size. The flow's Yosys took about 45
  minutes to reach technology mapping, 30 minutes for ABC on `bf_buf` and
  more than 40 minutes on `bf_edit` at a peak of 7.3 GB, and was stopped with
  eight units still to map, on a machine shared with other jobs. A run at the
  reduced sizes of `make lint` was stopped in technology mapping after an
  hour. Cell counts, slack per clock and failing paths are not known, no path
  has been fixed for timing, and the timing script, the clock-crossing
  exceptions of the SDC and the report reader have not run on a netlist.
- `make coverage` and `make pnr` do not exist yet, and `make formal` is not
  part of CI.
- The mutant table has no rows drawn on the files added since it was drawn
  (gate list engine, scheduler port, ATS stage, meters, stream gates, FRER
  recovery, RAM tiles). Rows m04, m07 and m17 lost their lines when their
  files changed.
- No top-level test drives preemption hold from a gate list, and design
  review case 15 (guard band with preemption at 123, 124 and unknown
  lengths) has no top-level test. Hold is tested by `make unit-mac_preempt`
  and the guard band rule by `make unit-sched_port`.

Failing tests:
- `make top-psfp_gate_octets`: a stream gate configuration change reports
  status 9, and the pass and gate drop counters of handles 112 and 113
  differ from the model (3 against 4 passed, 8 against 7 dropped, and 4
  against 8, 6 against 2). Not diagnosed.
- `make top-time_uc6`: every compared timestamp is within 1.956 ns, but no
  transmit timestamp of ports 6 and 7 started on lane 4 outside the windows
  next to a step or set, so a cover point of the test is not reached. The
  host frames of ports 6 and 7 were always sent last in a round and found
  their port idle. The test now rotates the port order and sends longer
  frames ahead, which has not been run yet.
- `make top-counters_readout`: `CNT_LEARN_DROP` of port 1 reads 1 after
  back-to-back frames of every drop reason, although every address is learnt
  and the per-port table of the Interface document counts only a full bucket
  or a full learn queue.
- `make unit-sched_port`: on the merged design the test's plan is seldom
  reached (3 preemptable selections and no unknown-length charge, against
  141 and 14 on the scheduler alone). Not diagnosed.

Weaknesses:
- Cut-through latency is 391.6 ns against 400 ns (`make
  top-cut_through_latency`), 32 ns more than before the policing and
  scheduling work. The ATS stage and the meters added six pipeline cycles
  (19.2 ns), so little margin is left for later stages.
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
- A learn request of a cut-through frame is dropped and counted when the next
  record of the same receive context overtakes the buffer stage's end notice.
- The per-stream counters lose events when one source sends to one bank
  faster than the bank serves it for a long time. The loss sets interrupt
  status bit 8.
- Gate list writes stage word 0 of an entry once for all ports, so software
  must not interleave the entry writes of two ports.
- The guard band backlog drains at 4 bytes per core cycle whatever the PHC
  rate, so it assumes trims within a few hundred ppm. After a pop, the next
  head of the same class waits at least three cycles before it may start.
- A stream gate remembers only the state before its last change, so a frame
  that waits through two changes of its gate before the check (an entry
  shorter than about 2 µs and a long store-and-forward frame) is judged by
  the state after its arrival. The 32 stream gates use 32 full gate list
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
  gate monitor accepts a change one cycle late, which use case 3 allows. The
  first-fragment size of the guard band is not pinned by a test, the overrun
  counters are only read as zero, and `make top-sched_extension` gives both
  lists the same extension.
- Tests: the stream tests report frames within 3 ticks (meters), 500 ns
  (stream gates) or one timer unit (FRER timeout) of a decision edge as
  undecided and keep the stimulus clear of them, so an error smaller than
  that margin is not seen. Meter behaviour at the 32-bit tick wrap and the
  elapsed-time limit is out of reach of a top-level simulation. The latent
  error count is checked against a range.
- Tests: the cycle in which a time command takes effect relative to the
  AXI4-Lite write response is not in the Interface document. The time tests
  take two cycles before the first `BVALID` cycle, which agrees with the
  design, so the timestamp figure after a time set rests on that reading.
- Tests: every test of the top, pipeline, design-review and time groups
  ends with a check of every per-port counter, the per-stream counters of
  the handles the model knows, and the scheduler, learning and time
  counters against the model. This check has not been run yet, so the tests
  that it makes fail are not known and not listed above. Next to a reset it
  accepts a range, and it takes the transmit counts from the copies the
  scoreboard matched. The scheduler, preemption and stream tests do not
  call it.
- Tests: no test provokes `CNT_DROP_NO_CELL`, a truncation for a missing
  cell, a full MAC bucket or an underrun, and no test runs one-bank counter
  traffic against a loss bound, because the Interface document gives none.
- Tests: a frame cut by a reset of its own port is accepted as a prefix of a
  frame that was on an ingress link, so after a core reset its egress port
  is not checked against the model.
- Several top-level tests take 30 to 120 s of wall time on a loaded machine,
  and the top-level binary, which now holds two bridges for the pair tests,
  takes about 10 minutes to build, so CI runs longer than the ten minutes it
  aims at.
