# Bielefeld-TSN

An eight-port 10 Gb/s Time-Sensitive Networking bridge in hand-written
SystemVerilog. Ports are 64-bit XGMII at 156.25 MHz and the core runs at
312.5 MHz. The host has a 64-bit AXI4-Stream pair for frames and timestamps
and a 32-bit AXI4-Lite register port. Each figure below names the run that
measured it. The targets the block still misses are in the known issues.

```
   XGMII rx x8, AXI4-Stream in              XGMII tx x8, AXI4-Stream out
         |                                              ^
   +-----v----------------------------------------------+---------+
   | bf_mac   MACs, merge sublayer, FCS, clock FIFOs, host adapter |
   +-----+----------------------------+-----------------^---------+
         | headers                    | words           | words
         v                            v                 |
   bf_parse   stream identity       bf_buf  -------->  bf_edit
   bf_fdb     VLAN, MAC      +----> cells, allocator,  VLAN, PCP, R-TAG
   bf_psfp    policing       |      readers
   bf_frer    FRER           |        |         ^
   bf_sched   ATS -----------+        v         | dequeue
                                    bf_qm  ---> bf_sched
                                    queues      gates, CBS, CQF, hold

   bf_time: PHC, capture, PPS      bf_csr: AXI4-Lite, tables, counters
```

## Features

- 2 MiB buffer of 32,768 cells, cut-through, eight class queues per port.
- 802.3br preemption with verify, hold and release, and `tx_enable` per port.
- 802.1CB stream identification and recovery, 802.1Qci filters, 32 stream
  gates on one shared list engine, meters, and 802.1Qcr ATS for 1,024 streams.
- Per port: 256-entry gate lists with a hitless change, a length-aware guard
  band, CBS, CQF and strict priority.
- VLAN, PCP and R-TAG edits, a 1588 clock with two-step timestamps and PPS,
  64-bit counters that lose no event, and the C header `sw/bf_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang, full and reduced size
make test       # unit and top-level tests
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make coverage   # instrumented make test, then the report
make formal     # SymbiYosys proofs, the same properties as SVA
make mutants    # deliberate test bugs against their tests
make model      # Murphi protocol models
make synth      # ASAP7 synthesis and timing at full size (SYNTH_UNIT=<unit> for one unit)
make pnr        # ASAP7 layout of the reduced build, block by block
make gl         # routed layout blocks from X and under their unit tests
make gl-bridge  # whole reduced-size netlist in Icarus, about 28 GB
```

CI runs `.ci/run`, which installs tshark and scapy and runs the first six
targets with Verilator 5, Yosys with `read_slang`, slang and SymbiYosys from
the path. `make model` needs rumur, and the last four the OpenROAD flow in
`FLOW_HOME`. Tests in `dv/known_failures.txt` run but do not fail
`make test`.

## Measured results

Full size, seed 7. Unit and top-level figures come from `make test` or
`make top-<test>`; rows marked earlier run predate the last RTL change.

| target | requirement | measured | make |
|---|---|---|---|
| cut-through, 64 to 1,518 bytes | 400 ns | 391.6 ns (210 bytes) | `top-cut_through_latency` |
| eight ports, 64, 69, 1,518 bytes, mix | line rate | no loss, within 56.3 ns of ideal | `top-line_rate` |
| transmit rate of one port | 10 Gb/s | 100.005 % | `unit-mac_tx` |
| express wait, bridge pair | 178.4 ns (model 114.4 ns + 20 cycles) | 97.4 ns, frames intact | `top-uc2_preempt` |
| express wait, every word of 120 to 136-byte frames | 178.4 ns, fragments of 64 bytes or more | 118.2 ns over 347 cases, fragments 64 bytes or more | `top-pre_sweep` |
| express frames behind an mPacket | inside their window | all, `addFragSize` 0 to 3 | `top-pre_express_guard0` to `3` |
| gate change at selection | one core clock | exact in 593,121 cycles, 56 list changes, 27 steps (earlier run) | `unit-sched_gate` |
| gate states, random lists | one core clock | 3,656 changes exact, 16 at list changes | `top-sched_uc3_gates` |
| CQF | next cycle | 100 of 100, also across a backward step | `top-sched_cqf`, `top-sched_dr_step_cqf` |
| stream gates and CQF at a gate edge | state of the arrival cycle | stream gates: 294 frames near an edge at `RX_CAPTURE_DELAY` 0, 18 and 60, none against the gate state; CQF: 82 frames, none outside its window | `top-psfp_gate_edge`, `top-sched_cqf_edge` |
| `SCHED_GATE_STATUS` | entry and states of one cycle | 400 of 400 reads | `top-sched_gate_status` |
| preemption made inactive mid-frame | no cut, class order kept | frames in order, one cut only inside a stop | `top-pre_inactive_order`, `_verify`, `_stop` |
| CBS, two classes | idle slope | 3.044, 2.020 Gb/s (model 3.043, 2.020) | `top-sched_cbs` |
| shaped class after a transmit reset | starts as model | 13 of 13 starts, 1.998 Gb/s (model 2.000) | `top-err_tx_reset_backlog` |
| scheduled frames behind short cut-through frames | in their windows | 8 of 8 starts as model, 41 copies selected without length | `top-sched_guard_ct` |
| guard band backlog at its limit | saturates | saturates, class held until drained | `unit-sched_port` |
| redundant stream, path cut | each number once | 240 of 240, across the wrap | `top-uc4_frer` |
| babbling talker | drops as model, latency kept | as model, within tolerance | `top-uc5_babbler`, `top-uc5_babbler_ct` |
| stream gates, 200 ns entries | judged at arrival | every frame | `top-psfp_gate_short` |
| 32 stream gates, 160 ns entries, changes in one cycle | first cycle at or after the change time | every change, 1,024-tick view window | `unit-psfp_gates_all` |
| timestamps, every lane | 3.2 ns | 1.950 ns over 229 | `top-time_uc6` |
| out of cells mid-frame | no cell leaked | 66 of 72 whole, 1 truncated and stomped, every cell back | `top-err_no_cell` |
| runt floods, port and host | counted, no stop | counted as model, every cell back | `unit-buf_path`, `top-err_runt_flood_port`, `top-err_runt_flood_host` |
| runts behind a waiting cell, at the 5-byte gap | dropped and counted, good frames forwarded | 40 groups and 700 mixed frames on a port, a preemptable partner and the host: none refused, frames as model | `top-err_runt_group`, `top-err_runt_mix` |
| partial register writes | only strobed bytes change | 59 registers, 1,481 writes as model, 300 of them refused as model | `top-csr_wstrb` |
| host transmit counters | frame records | as model | `top-cnt_host_tx` |
| learning beside aging, `FDB_AGE_INTERVAL` 1 to 4 | learnt and refreshed at every interval | 12 sources learnt within their allowance and refreshed, all aged out once traffic stopped | `top-pipe_age_learn` |
| counter events, every bank at its worst rate | none lost | none lost in 2 cases, host wait at most 54 cycles | `unit-csr_counters` |
| counters, all sources at the worst rate, top level | read back as model | 128 as model, no event lost, 113 continuation mPackets sent, at least one per port | `top-cnt_worst_rate` |
| protocol models | no error, bugs caught | both, the retirement of a bad one-cell frame in the two-frame cell model only | `model` |
| freed once, recovery, list swap, class order | proved | unbounded at small sizes, order to 16 cycles | `formal` |
| line, branch coverage, cover points | 90 %, all | 98.8 %, 98.6 %, 22 of 22 (run of commit `1fb8003`) | `coverage` |
| deliberate test bugs | 30, two waived at most | 57 rows: 56 killed, 1 equivalent | `mutants` |
| cells of `bf_psfp`, full size | 150,000 | 166,572 (was 1,349,319), 99 register file tiles | `synth SYNTH_UNIT=bf_psfp` |
| cells and macros, full size | large arrays in macros | 3,263,259 in 11 units before repair | `synth` |
| unit slack WC, setup / hold (ps) | not negative | core -419.0 / 11.1 (`bf_sched` and `bf_buf` fail setup), rx 1,486.5 / 53.8, tx 969.3 / 53.8 | `synth` |
| unit slack BC, setup / hold (ps) | not negative | core -228.5 / 0.0 (`bf_sched`), rx 1,520.6 / 16.7, tx 1,520.6 / 9.9 | `synth` |
| whole netlist, one OpenSTA run, setup / hold (ps) | not negative | BC: core 821.2 / 0.1, rx 986.4 / 16.7, tx 1,019.7 / 9.9; WC: core -1.9 / 53.8, rx 813.1 / 53.8, tx 884.2 / 53.8 | `synth` |
| CI, clean clone, empty HOME | 30 min | 105 min on 8 cores beside layout and synthesis runs; PASS, 147 of 147 tests (commit `1fb8003`) | `.ci/run` |

The `make synth` rows are from its run of commit `a974a18` with hold repair
(Synthesis and timing, Results).

`make pnr` lays out the reduced build (`SMALL_G` of the Makefile) unit by
unit: a unit whole where it fits in 40,000 cells, one instance of each kind
of repeated slice, and the rest of a unit as a block of its own with those
instances cut out (64 blocks in `syn/pnr/blocks.txt`). The table gives the
last routed run of each block that has one, with the sign-off constraints of
the Synthesis and timing document, slack in ps after routing, every row
without a router DRC violation or an unrouted net, and the reset check from
X and unit test on the routed netlist (`make gl GL_BLOCKS=<block>`). The
commit is that of the run, and no block's RTL has changed since. A plain
`make pnr` fails, because of the failing rows and the blocks not yet laid
out (known issues).

| block | commit | cells | setup WC / BC | hold WC / BC | result | gate level |
|---|---|---|---|---|---|---|
| `bf_mac_merge_rx` | `50efb5d` | 6,864 | 332.4 / 674.7 | 53.1 / 12.4 | PASS | both pass |
| `bf_buf_writer` | `372e731` | 10,645 | 50.6 / 133.5 | 48.1 / 13.3 | PASS | both pass |
| `bf_csr_global` | `bf43eb5` | 7,638 | 712.5 / 895.8 | 41.6 / 8.2 | PASS | reset passes |
| `bf_edit_ctx` | `50efb5d` | 5,563 | 529.3 / 967.4 | 29.3 / 7.8 | PASS | both pass |
| `bf_edit_ctx_host` | `bfa5b91` | 5,473 | 776.9 / 1,201.9 | 22.4 / 7.0 | PASS | reset passes |
| `bf_csr_cnt_merge` | `1fb8003` | 9,504 | 303.4 / 982.0 | 35.2 / 16.8 | PASS | reset passes |
| `bf_psfp_gate_state` | `1e315cc` | 5,888 | 782.7 / 1,174.4 | 33.9 / 7.9 | PASS | reset passes |
| `bf_mac_rx` | `dbaf5f7` | 3,850 | 268.1 / 454.1 | 43.6 / 8.4 | PASS | both pass |
| `bf_mac_tx` | `da988ea` | 5,679 | 297.6 / 491.2 | 90.2 / 24.1 | PASS | both pass |
| `bf_time_phc` | `da988ea` | 4,154 | 1,080.9 / 1,329.8 | 28.6 / 9.8 | PASS | both pass |
| `bf_mac_merge_tx` | `da988ea` | 4,305 | 91.5 / 177.0 | 42.6 / 8.4 | PASS | both pass |
| `bf_mac_rx_fifo` | `da988ea` | 5,280 | 49.6 / 109.8 | 42.7 / 6.6 | PASS | both pass |
| `bf_buf_alloc` | `da988ea` | 4,037 | 404.1 / 537.8 | 32.5 / 8.0 | PASS | reset passes |
| `bf_time_pps` | `da988ea` | 2,017 | 869.3 / 1,232.4 | 35.8 / 10.5 | PASS | both pass |
| `bf_csr_cnt_lane_stream` | `4f20b85` | 3,455 | 748.3 / 1,190.5 | 32.6 / 4.7 | PASS | not run |
| `bf_edit_top` | `4f20b85` | 2,447 | 1,147.0 / 1,364.1 | 31.9 / 11.9 | PASS | not run |
| `bf_time_top` | `4f20b85` | 5,080 | 981.0 / 1,289.7 | 24.4 / 8.0 | PASS | reset fails |
| `bf_edit_regs` | `da988ea` | 1,334 | 932.2 / 1,283.3 | 39.3 / 15.9 | PASS | both pass |
| `bf_fdb_regs` | `da988ea` | 964 | 1,019.1 / 1,316.4 | 22.4 / 10.7 | PASS | both pass |
| `bf_mac_tx_core` | `da988ea` | 528 | 90.1 / 204.0 | 31.5 / 8.5 | PASS | both pass |
| `bf_sched_regs_port` | `a2dfbd2` | 6,902 | -987.5 / -495.4 | 34.8 / 8.2 | FAIL | not run |
| `bf_mac_top` | `4f20b85` | 4,549 | -354.3 / -189.1 | 19.9 / 8.3 | FAIL | not run |
| `bf_csr_top` | `4f20b85` | 2,471 | -141.2 / -92.5 | 14.0 / 7.2 | FAIL | not run |
| `bf_mac_rx_core` | `da988ea` | 1,021 | -263.9 / -147.9 | 29.6 / 8.5 | FAIL | both pass |
| `bf_fdb_top` | `4f20b85` | 160 | -139.1 / -93.0 | 34.8 / 8.3 | FAIL | not run |
| `bf_mac_tx_fifo` | `95933f1` | 16,052 | -19.5 / 71.7 | 50.9 / 10.7 | FAIL | not run |

## Known issues

Synthesis, layout and gate level:
- `make synth` fails, because in its unit timing `bf_sched` misses setup by 419.0 ps at WC from `egress[p].head_valid` to its dequeue outputs, a unit input to a unit output that the half-period unit budgets leave no time (the whole netlist passes it at BC), and `bf_buf` by 154.3 ps from `rx[p].nbytes` to the cell count of `u_alloc` (31 levels). In the whole netlist, timed in one run per corner, neither path fails; there the only miss is -1.9 ps at WC over two endpoints from the `rst_core` pin (1,000 ps input delay) through 33 levels into the counter totals of `u_mac.u_cnt`, and the WC run needed its own rerun, because the first stopped at its 12 GB memory limit beside layouts.
- `bf_psfp` has 166,572 cells against its target of 150,000 after two reductions, because the per-gate cycle time, length and next-entry compares stay in flops (the unit document names the next step).
- `bf_buf` staging takes 26,112 flops, because no RAM takes 17 writes a cycle.
- `make pnr` fails, because five routed blocks and two more by their estimate after global routing miss setup on a combinational path from a block input to a block output (`bf_sched_regs_port` -987.5 ps, `bf_mac_top` -354.3 ps, `bf_mac_rx_core` -263.9 ps, `bf_csr_top` -141.2 ps, `bf_fdb_top` -139.1 ps at WC; `bf_fdb_learn` -816.2 ps and `bf_psfp_gates` -769.1 ps estimated), which half-period budgets on both sides leave no time; each needs a register on one side or a budget split with both neighbours laid out again, and OpenSTA before layout finds the same in `bf_sched_top`, `bf_qm_top`, `bf_psfp_top` and `bf_parse_top`.
- `bf_mac_tx_fifo` missed setup by 19.5 ps at WC behind `wr_rst`, because hold buffers on the reset trunk took the last margin; its setup margin of 50 ps is not yet routed, because both runs with it were stopped for memory.
- 38 of the 64 blocks have no routed run of their present RTL (the Synthesis and timing document gives the cause of each stopped run), because detailed routing of the larger blocks ran out of memory or was stopped beside synthesis and CI runs on the shared eight-core machine, and a full `make pnr` takes longer than the time that was left; `make gl` over all blocks fails on them.
- `bf_csr_counters_top` has 53,438 cells after synthesis, and `bf_buf_top` (39,175) and `bf_mac_cnt` (39,149) will pass 40,000 with the port buffers of layout, because the queue and bank multiplexers of the counters, the write-word multiplexer of the cell RAM and the counters of every MAC port and code are each one module.
- The port logic of `bf_mac_port` (about 4,300 gates on three clocks) and the two gates of the top level have no layout block, because the block constraints know one clock or a write and a read clock; the top-level gates are timed in the whole netlist of `make synth` only.
- Detailed routing of a block of 30,000 cells or more needs about 10 GB here (memory follows die area), so `make pnr` with its default of three blocks at once can run out of memory on a 24 GB machine; `PNR_JOBS=1` avoids it.
- The reset check of `bf_time_top` fails on the slot words of the capture log, which are data qualified per slot by `slot_valid` (reset), because the check takes one valid bit per data output.
- The port budgets of `bf_buf_stage` leave no time between its `retire_valid` input and its `claim_valid` output (about 220 ps of logic), and the `bf_buf` side of the `drop_take` budget of `bf_buf_writer` has about 140 ps to spare before wires, because only the writer side of these paths has been laid out.
- Layout port setup is optimistic by the clock skew (19 ps seen), because port delays assume a balanced tree; the 20 ps of skew in the clock uncertainty stand for it.
- The unit test on the netlist of `bf_mac_rx` ran with the library's flip-flop tables, which can make a pass or a failure depend on Verilator's evaluation order, because that netlist was not at hand when `make gl` took its own flip-flop models.
- Ten blocks have no unit test on their netlist (fixed sizes in their testbenches or reads of internal signals), and blocks with cut instances have renamed ports and no unit test, so these get the reset check only.
- `make gl-bridge` does not fit, because Icarus needs about 28 GB for the 2.7 M-cell reduced netlist; `make gl` runs the laid-out blocks instead.

Test runs:
- `.ci/run` misses its 30-minute aim (32 minutes on an idle eight-core machine for the previous release, 105 minutes for this one beside layout and synthesis runs), because the instrumented unit and top-level tests, the mutants and the proofs together take longer than that; no phase was timed alone.
- slang reports 22 errors in the top-level testbench (identifiers such as `GapBytes` imported from two packages, counter codes used before their declaration), because only Verilator builds the testbench and it accepts them.

Failing tests (`dv/known_failures.txt`):
- None; the list is empty.

Not built (unit documents):
- Inner VLAN tag edits in `bf_edit`, because the edit parses only the outer tag, and a receive start in the word of the previous terminate, because such a gap is below the five bytes a receiver must accept.
- A shared-pool charge per multicast frame rather than per copy, because the admission rule charges each copy.

Open in the Interface document:
- Admin writes to a stream gate while its change is pending, and the class of a host copy whose IPV a stream gate sets, because no rule states them; the tests accept either reading.
- Which bytes a partial write of `PPS_TARGET_LO` keeps (the held word or the current target), and whether an `SGATE_ADMIN_LENGTH` outside 1 to 16 is refused at the write or at the arm, because the register tables do not say; `top-csr_wstrb` leaves the first out and accepts either answer to the second.

Limits in use:
- Cut-through has about 5 ns of margin (391.6 ns measured, up to 394.8 ns estimated at another clock phase), because starts fall on lane boundaries.
- Express windows can lose up to P at their end (117.6 ns at `addFragSize` 0, 271.2 ns at 3), because the guard band cannot see preemptable mPackets.
- A cut by `hold` idles the line for one selection-to-wire delay, because preemptable selection waits for the rest to end.
- `hold` cannot be timed exactly for a short window, because selection to XGMII has no specified bound (the egress model allows 117.6 ns plus slack, and 131.2 ns more for a preemptable frame).
- `CNT_TX_HOLD` is not driven at its bank's worst rate at the top level, because list entries of 64 ns or more cannot raise `hold` every other cycle.
- The guard band assumes trims within a few hundred ppm, because its backlog drains at 4 bytes a cycle.
- A cut-through copy counts 1,542 bytes in the guard band backlog until its reader finds its length, because its length is unknown at selection.
- Near 65,535 bytes of guard band backlog the span of a selected frame can wrap and the two parts can saturate apart from their sum, because these sums are 16 bits wide; no test reaches either, and `a_backlog_sum` would report the second.
- A stream gate judges a frame exactly only when the frame is checked within 1,024 ticks (3.28 µs) of its arrival or the gate changed at most once in between, because only that many views are kept; a preemptable or host frame held up longer at a gate with short entries can be judged by the state before the last change.
- The first frames after `tx_enable` rises can wait for guard band bytes that already went out, because the backlog stands still while the port is stopped.
- `FRER_HISTORY_LENGTH` must be changed with instances disabled, because otherwise numbers can pass again.
- New sources at line rate on every port lose learns, because each context has two slots and the queue 16.
- A core reset can cut a frame after one word and loses a preemptable frame between fragments, because the reset rule of the Interface document discards a context's frame state.
- A receive reset blinds its port for up to 32 receive cycles, because its FIFOs finish a reset handshake across both clocks first.
- `CNT_DROP_TX_RESET` is exact only while frame results beat the FIFO handshake (about 48 ns against at least 102.4 ns), because it counts frames from their results; the port checker asserts the margin at every transmit reset that begins after a core reset has finished.
- Transmit underrun is tested at unit level only, because every frame whose receive side can pause is stored and forwarded.
- `make model` can fail on time under load, because `cell_three_frames` took 164 s of its 300 s in the run of the model document and takes longer on a loaded machine; it also leaves out the retirement of a bad one-cell frame, because only the two-frame model has that step.
- With `RX_CAPTURE_DELAY` near its maximum the arrival tick lies up to 59 ticks after the start character, because the delay moves it, and an early cut-through check can then precede it.
- Runts flooding many ports at once can still fill the three frame records of a receive context, because a runt's record retires only in its port's slot or in a cycle free of status writes; the start refused then counts in `CNT_DROP_NO_CELL`.
- A good frame's cell can wait one more turn of the write wheel (32 ns) behind a runt's record at the front of its receive context, because the last cell of a frame retires the oldest record.
- While a change of the class split waits for the port to drain, no frame of the port is selected, because the takeover needs both contexts idle to the wire.
