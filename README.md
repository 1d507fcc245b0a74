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

- Eight XGMII MACs (start on lane 0 or 4, FCS check and strip, length
  checks, deficit idle count, stomped FCS, underrun end) with clock-crossing
  FIFOs that carry a reset handshake.
- 802.3br preemption in every MAC: verify and respond, SMD-S and SMD-C
  framing, the 64-byte minimum fragment with `addFragSize`, hold and
  release, reassembly and the 802.3br counters.
- Ingress pipeline for 17 receive contexts: 802.1CB stream identification
  (null, source MAC and VLAN, IPv4 and IPv6 five-tuple) in cuckoo tables,
  VLAN table, MAC learning and aging, flooding, multicast and static stream
  entries.
- 802.1Qci policing: stream filters with maximum SDU, 32 stream gates with
  internal priority and octet budgets, 1,024 two-rate three-color meters.
- 802.1CB FRER: sequence generation with R-TAG insertion and splitting,
  vector and match recovery per stream handle with a history of up to 32,
  reset timeout and latent error detection.
- 802.1Qcr ATS: 1,024 schedulers compute eligibility times at ingress.
- 2 MiB buffer of 32,768 cells on a ten-slot wheel, cut-through, admission
  per class, port and shared pool, eight class queues per port with
  fan-out in one cycle.
- Transmission selection per port: 256-entry gate control lists with a
  hitless change and cycle time extension at one-clock accuracy, a
  length-aware guard band under preemption, hold and release, CBS with the
  75 % limit, CQF, the ATS eligibility check and strict priority.
- Egress edit: VLAN insert and strip, PCP remap, DEI marking, R-TAG insert
  and strip.
- 1588 clock: 64-bit PHC with a 32-bit fraction, rate trim, phase step,
  receive and transmit timestamps, per-port two-step queues, PPS.
- AXI4-Lite registers with shadowed table commands, 64-bit per-port and
  per-stream counters, interrupts. The C header is `sw/bf_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang, full and reduced size
make test       # unit and top-level tests, ends with "N passed, N failed"
make elab       # Yosys reads the design, no latch, loop or bad net
make coverage   # every test from instrumented builds, then lines, branches and cover points
make formal     # SymbiYosys proofs and the same properties as SVA
make mutants    # planted test bugs against their tests
make model      # Murphi models of cell ownership and the merge sublayer
make synth      # ASAP7 synthesis at full size, timing at the slow and fast corners
make gl         # the reduced-size netlist in Icarus from X
```

CI runs `.ci/run`, which installs tshark (apt) and scapy (pip) and runs
`make lint`, `make elab` and `make formal` beside `make coverage`, then
`make mutants`. The mutants take their unmodified results from the test
logs. `make model`, `make synth` and `make gl` run outside CI. `make synth`
and `make gl` need the OpenROAD flow in `FLOW_HOME`. Verilator 5, Yosys with
`read_slang`, slang, SymbiYosys and, for `make model`, rumur are expected on
the path. A failing test listed in `dv/known_failures.txt` still runs and
counts, but does not fail `make test`.

The documents are in `doc/`: the Interface document (ports, registers and
every rule a test needs), the Architecture document, one document per unit,
and the Verification, Formal proofs, Protocol models, Mutation testing,
Design review and Synthesis and timing documents.

## Measured results

Full size, seed 7, each figure from the make target named. The `make synth` rows are from the design before this release's area and guard band changes; the other rows are from this release.

| target | requirement | measured | make target |
|---|---|---|---|
| cut-through, XGMII start to start, 64 to 1,518 bytes | 400 ns | 391.6 ns worst (at 210 bytes) | `make top-cut_through_latency` |
| line rate, all eight ports, 64, 69, 1,518 bytes and mixed | 10 Gb/s, no loss | no loss, every port within 52.3 ns of an ideal port (branch run before the merge) | `make top-line_rate` |
| transmit rate of one port, back-to-back frames | 10 Gb/s | 100.005 % of line rate | `make unit-mac_tx` |
| express wait, two bridges back to back, other classes saturated | 178.4 ns (114.4 ns model bound plus 20 cycles) | 83.1 ns worst (616-byte express frame), every frame byte for byte | `make top-uc2_preempt` |
| express wait at every word of a 120 to 136-byte preemptable frame | 178.4 ns, no fragment under 64 bytes | 121.8 ns worst over 347 cases, smallest fragments 68 (non-final) and 64 bytes (final) | `make top-pre_sweep` |
| express frames behind a preemptable mPacket, `hold` unused, `addFragSize` 0 to 3 | no frame ends after its gate closes | none late after the fix (2 and 5 of 24 late before it at `addFragSize` 2 and 3) | `make top-pre_express_guard0` to `3` |
| gate change at transmission selection | within one core clock | first cycle at or after its time in all of 556,289 cycles, 54 list changes, 25 steps | `make unit-sched_gate` |
| gate states against the model, random lists and list changes | within one core clock | 64,014 cycles compared, 1,767 changes in their exact cycle, 16 at list changes | `make top-sched_uc3_gates` |
| CQF, one frame per window | leaves in the next cycle | 99 of 99, also across a backward step | `make top-sched_cqf`, `make top-sched_dr_step_cqf` |
| CBS, two shaped classes under strict priority | idle slope | 3.044 Gb/s (model 3.047), 2.020 Gb/s (model 2.021) | `make top-sched_cbs` |
| redundant stream, reordering and duplicating links, one path cut | each number once, none lost | 240 of 240 once, 4 copies from before the wrap after ones from after it | `make top-uc4_frer` |
| babbling talker, store-and-forward and cut-through | drops equal the model, others' latency unchanged | every counter equal, latencies within tolerance | `make top-uc5_babbler`, `make top-uc5_babbler_ct` |
| stream gates with 200 ns entries, 1,518-byte frames, every arrival phase | judged at arrival | every frame judged at arrival (before the fix 14 of 36 open arrivals dropped) | `make top-psfp_gate_short`, `make unit-psfp_gate` |
| timestamps, all ports, lanes 0 and 4, trims, steps and a set | 3.2 ns | 1.927 ns worst over 206 timestamps (previous release) | `make top-time_uc6` |
| `hold` at the transmit MAC | after 12.8 ns, by 25.6 ns | 12.863 to 20.167 ns over 270 changes at every clock phase | `make unit-mac_hold` |
| buffer out of cells mid-frame | truncated, stomped, no cell leaked | fails, no truncation seen (Known issues) | `make top-err_no_cell` |
| cell ownership protocol | no double free, leak or deadlock | 1.9 M states at two frames, 5.9 M at three (second context limited to its first frame) | `make model` |
| merge sublayer protocol | no error, planted bugs caught | 224,188 states, 7 of 7 caught | `make model` |
| proofs: reference counts and allocator, recovery, gate list swap | hold | unbounded at small sizes | `make formal` |
| order per stream within a class through the queues | kept | bounded proof of one queue slice, 16 cycles, two classes | `make formal` |
| line and branch coverage of `rtl/` less the checkers | 90 % each, every cover point hit | 98.5 % of lines, 97.9 % of branches, 16 of 16 cover points hit | `make coverage` |
| planted test bugs | 30, at most two waived | 52 rows: 47 killed, 1 equivalent (eqy), 4 lines gone, none waived | `make mutants` |
| standard cells and macros at full size | every array over 4,096 bits in macros | 4,750,722 cells (`bf_mac` 1,422,016, `bf_psfp` 1,285,176, `bf_buf` 608,924, `bf_parse` 404,526, `bf_sched` 339,474), 4,332 `fakeregfile_128x64` | `make synth` |
| worst slack, slow corner (WC) | none negative | `clk_core` setup -3,219,920 ps, hold -17.4 ps; XGMII rx setup 1,558.4, hold 73.8; tx setup 1,129.0, hold -112.2 | `make synth` |
| worst slack, fast corner (BC) | none negative | `clk_core` setup -10,763,905 ps, hold -26.9 ps; XGMII rx setup 1,581.3, hold 36.7; tx setup 1,581.3, hold -156.8 | `make synth` |
| CI, `.ci/run` on a clean clone | half an hour | not measured; lint, elab, formal, unit tests and the instrumented top build (13 min) ran, the top tests and mutants ran separately | `.ci/run` |

## Known issues

One line each, with its reason. Tests listed here as failing are in
`dv/known_failures.txt`.

Not finished:
- `make synth` fails timing at full size (first attempt at the clock): core setup fails in `bf_buf`, `bf_fdb`, `bf_qm`, `bf_parse`, `bf_frer`, `bf_sched`, `bf_edit` and `bf_mac`, because RAM tile write controls are fed by deep logic and left unbuffered and the `bf_qm` count update has 3.3 ns of logic; no path has been fixed yet.
- Hold fails on the XGMII transmit outputs (-157 ps at BC), because the flop drives the port directly against the -200 ps minimum output delay.
- The 4.75 M-cell netlist is timed unit by unit with half a core period at unit ports, because OpenSTA would need about 14 GB for the whole; a path between units is checked only against that budget.
- `make synth` has not run since the changes of `bf_edit`, `bf_buf`, the MAC FIFOs, `bf_psfp` and `bf_sched` that its run prompted, because the run takes about 40 minutes and was not repeated.
- The 32 stream gates still carry 32 full gate list engines (1.29 M cells in `bf_psfp`), because a shared engine with one-clock accuracy has not been written.
- `make pnr` does not exist, because nothing has been placed yet.
- `make gl` fails: Icarus needs about 47 GB to compile the 4.74 M-cell reduced netlist, because the MAC port slices and the stream gates do not shrink with the table sizes; the reset check passed only on single partitions by hand.
- The files changed in this release (`bf_edit`, `bf_buf` reader and RAM tiles, `bf_psfp_gates`, the hold path) have no new mutant rows, because the draw for them was left to the next run of `dv/mutants/draw.py --add`; row m07 lost its line.
- The transmit-side port configuration (`PORT_CTRL` bits 3 to 6, `VERIFY_TIME`) is not written under traffic at the top level, because only `PORT_MAX_FRAME` has such a test.

Failing tests:
- `make top-pre_guard_hold`: the model still selects the class 1 frame at the release, while the Interface document now holds preemptable selection until the held rest has ended, so the model must follow.
- `make top-pre_guard_hold_wire` (new): its cover check needs a class 1 frame behind a held rest, which the fixed design no longer selects, so the test must be rewritten for the new rule.
- `make top-err_no_cell` (new): no frame of port 0 was truncated for want of a cell (1 expected); the fill, high-water and cell-return checks of an earlier form passed. Not diagnosed.
- `make top-time_uc6`: its own cover point (a transmit timestamp starting on lane 4 of port 3) was missed after the design's timing changed, so the accuracy figure below is from the previous release.

Weaknesses:
- Cut-through has 8.4 ns of margin (391.6 ns at 210 bytes); another transmit clock phase may show up to 394.8 ns, because the start falls on lane boundaries of a clock with its own phase.
- An express window loses up to 117.6 ns (`P`) at its end whenever the port has a preemptable class, also when `hold` keeps the wire free, because the guard band cannot see whether a preemptable mPacket is on the wire.
- `P` covers one preemptable mPacket per express burst; a continuation that slips between two express frames at the MAC can delay the later one again (found by reasoning, no test).
- After a rest cut by `hold`, no preemptable frame is selected until that rest ends, so the preemptable line idles for one selection-to-wire delay.
- A stream gate judges a frame by its state at arrival only while at most 11 changes lie between arrival and check (200 ns entries and a check within 2.0 µs); a preemptable or host frame that waits longer is judged by the oldest kept change, because the history holds 12 changes.
- Untimed logic added in this release: the stream gate history lookup (384 16-bit subtractions in one cycle) and the hold turn of `bf_mac_cnt` (two wide multiplexers in series).
- The `bf_buf` buffer stage lookup and the readers' 17-way progress mux are not pipelined; the 17 staging areas keep 26,112 bits in flops, because no shared RAM serves 17 writers in one cycle.
- The register file macros need 50 ps of input hold, which direct flop-to-macro paths may miss at the fast corner (not measured).
- A core reset can let a frame start up to 12.8 ns after it and cut it after one word, and a preemptable frame waiting between fragments is lost, as the Interface document allows.
- The receive side ignores frames for up to 32 receive cycles after a receive reset while its FIFOs finish their handshake, and a receive reset does not restart verify.
- `CNT_DROP_TX_RESET` relies on every frame result reaching the core before the transmit FIFO handshake ends; `make unit-mac_tx_core_reset` shows it, no assertion checks it.
- Learn requests are dropped and counted when both learn slots of a context or the queue of 16 are full, so new sources at line rate on every port lose learns.
- Counter loss per bank is bounded only by the Interface document's rate of one operation per cycle; `make top-err_counter_burst` drives one burst pattern.
- Gate list writes stage word 0 of an entry once for all ports, so software must not interleave two ports' entries.
- The guard band backlog drains at 4 bytes per core cycle whatever the PHC rate, so it assumes trims within a few hundred ppm.
- The preemptable backlog stands still while `hold` is high and 8 cycles after, and a rise of `hold` adds 24 bytes even with no frame to cut; both figures are reasoned, not measured.
- The Interface document gives no bound from selection to XGMII (up to about 194 ns), so software cannot plan `hold` against a short preemptable window exactly.
- A longer `FRER_HISTORY_LENGTH` written while frames flow lets numbers pass again, so software must change it with the instances disabled.
- The buffer proofs restrict the neighbours of the proven blocks, and the queue order proof is bounded at 16 cycles with two classes (an unbounded run did not converge).
- Tests: the express guard band tests accept a late start up to the latest selection-to-XGMII delay, because the ports do not show the selection time.
- Tests: outside the scheduled traffic tests strict priority is checked with a 2 µs margin, and the scheduled traffic tests compare a start only where no other head could have gone.
- Tests: the step tests draw traffic from their own generator, and `sched_step_back` compares 23 of 97 starts.
- Tests: a cut by `hold` is pinned to one point only when `hold` reaches the MAC before the frame's 64th byte, which no run has done.
- Tests: the end-of-test counter check takes `CNT_TX_FRAGMENTS` from the link partner, accepts a range next to a reset, and leaves out by name the counters a test cannot predict.
- Tests: stream tests keep frames clear of decision edges (3 ticks, 500 ns, one timer unit), meters at the tick wrap are out of reach, and the latent error count is checked against a range.
- Tests: two-step drop counts and the record turn rule are checked within windows, because the ports do not show when a record enters its queue.
- Tests: no cut-through copy underran from the ports, so the underrun end (error character, stomped FCS, `CNT_TX_UNDERRUN`) is checked at unit level only.
- Tests: a frame cut by a reset of its own port is accepted as a prefix, so egress after a core reset is not checked against the model.
- Tests: the corner cover points are the testbench's own definitions (for example, a list change inside a guard band is one within 1,240 ns before a close of an open gate).
- The Interface document does not say whether a frame truncated for want of a cell counts in `CNT_RX_FRAMES`; `make top-err_no_cell` accepts both.
- `dv/gl` and `dv/models` both define `bf_regfile_model`, so the two lists must never be compiled together.
