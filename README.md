# Bielefeld-TSN

An eight-port 10 Gb/s Time-Sensitive Networking bridge in hand-written
SystemVerilog. Ports are 64-bit XGMII at 156.25 MHz and the core runs at
312.5 MHz. The host has a 64-bit AXI4-Stream pair for frames and timestamps
and a 32-bit AXI4-Lite register port. This is release 1.0, measured on
2026-12-21 by the runs named in the results table. The targets it still
misses are in the known issues.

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
- 802.3br preemption with verify, hold and release.
- 802.1CB stream identification and recovery, 802.1Qci filters, 32 stream
  gates and meters, and 802.1Qcr ATS for 1,024 streams.
- Per port: 256-entry gate lists with a hitless change, a length-aware guard
  band, CBS, CQF and strict priority.
- VLAN, PCP and R-TAG edits, a 1588 clock with two-step timestamps and PPS,
  64-bit counters, and the C header `sw/bf_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang, full and reduced size
make test       # unit and top-level tests
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make coverage   # instrumented make test, then the report
make formal     # SymbiYosys proofs, the same properties as SVA
make mutants    # deliberate test bugs against their tests
make model      # Murphi protocol models
make synth      # ASAP7 synthesis and timing at full size
make pnr        # ASAP7 layout of reduced-size blocks
make gl         # routed layout blocks from X and under their unit tests
make gl-bridge  # whole reduced-size netlist in Icarus, about 28 GB
```

CI runs `.ci/run`, which installs tshark and scapy and runs the first six
targets with Verilator 5, Yosys with `read_slang`, slang and SymbiYosys from
the path. `make model` needs rumur, and the last four the OpenROAD flow in
`FLOW_HOME`. Tests in `dv/known_failures.txt` run but do not fail
`make test`.

## Measured results

Full size, seed 7, from one `.ci/run` of the merged tree unless noted.
`make pnr` lays out blocks of the reduced build, each one unit or one
slice of a unit under 40,000 cells, as listed in `syn/pnr/blocks.txt`.

| target | requirement | measured | make |
|---|---|---|---|
| cut-through, 64 to 1,518 bytes | 400 ns | 391.6 ns (210 bytes) | `top-cut_through_latency` |
| eight ports, 64, 69, 1,518 bytes, mix | line rate | no loss, within 53.7 ns of ideal | `top-line_rate` |
| transmit rate of one port | 10 Gb/s | 100.005 % | `unit-mac_tx` |
| express wait, bridge pair | 178.4 ns (model 114.4 ns + 20 cycles) | 83.1 ns, frames intact | `top-uc2_preempt` |
| express wait, every word of 120 to 136-byte frames | 178.4 ns, fragments of 64 bytes or more | 122.1 ns over 347 cases, fragments 64 bytes or more | `top-pre_sweep` |
| express frames behind an mPacket | inside their window | all, `addFragSize` 0 to 3 | `top-pre_express_guard0` to `3` |
| gate change at selection | one core clock | exact in 593,121 cycles, 56 list changes, 27 steps | `unit-sched_gate` |
| gate states, random lists | one core clock | 5,372 changes exact, 16 at list changes | `top-sched_uc3_gates` |
| CQF | next cycle | 99 of 99, also across a backward step | `top-sched_cqf`, `top-sched_dr_step_cqf` |
| CBS, two classes | idle slope | 3.044, 2.020 Gb/s (model 3.047, 2.021) | `top-sched_cbs` |
| redundant stream, path cut | each number once | 240 of 240, across the wrap | `top-uc4_frer` |
| babbling talker | drops as model, latency kept | as model, within tolerance | `top-uc5_babbler`, `top-uc5_babbler_ct` |
| stream gates, 200 ns entries | judged at arrival | every frame | `top-psfp_gate_short` |
| timestamps, every lane | 3.2 ns | 1.911 ns over 229 | `top-time_uc6` |
| out of cells mid-frame | no cell leaked | 66 whole, 1 truncated and stomped, 5 dropped, every cell back | `top-err_no_cell` |
| counter events at each bank's worst rate, host reads every 7 cycles | none lost | none lost in 7 cases, host wait at most 54 cycles (unit run, not the CI run) | `unit-csr_counters` |
| protocol models | no error, bugs caught | both (earlier run, models unchanged) | `model` |
| freed once, recovery, list swap, class order | proved | unbounded at small sizes, order to 16 cycles | `formal` |
| line, branch coverage, cover points | 90 %, all | 98.6 %, 98.2 %, 18 of 18 | `coverage` |
| deliberate test bugs | 30, two waived at most | 52 rows: 51 killed, 1 equivalent | `mutants` |
| cells, full size | large arrays in macros | 4,155,252 (`bf_psfp` 1,352,972, `bf_buf` 677,778), 4,332 `fakeregfile_128x64` | `synth` |
| slack WC, setup / hold (ps) | not negative | core -1,724.2 / -17.4, rx 1,558.4 / 73.8, tx 1,093.0 / -112.2 | `synth` |
| slack BC, setup / hold (ps) | not negative | core -454.0 / -31.1, rx 1,581.3 / 36.7, tx 1,581.3 / -156.8 | `synth` |
| layout `bf_frer`, WC / BC (ps) | clean | 20,242 cells, 45.8 %, setup 461.7 / 1,094.1, hold 30.7 / 4.9 (macros 4.9), clean | `pnr PNR_BLOCKS=bf_frer` |
| layout `bf_sched_port`, WC / BC (ps) | clean | 19,801 cells, 41.9 %, setup 149.2 / 937.3, hold 28.5 / 11.1, clean | `pnr PNR_BLOCKS=bf_sched_port` |
| layout `bf_edit_ctx`, WC / BC (ps) | clean | 5,154 cells, 41.6 %, setup 807.1 / 1,212.6, hold 24.0 / 7.5, clean | `pnr PNR_BLOCKS=bf_edit_ctx` |
| CI, clean clone, empty HOME | 30 min | 33 min on 8 cores, 117 tests passed, the 3 known failures failed | `.ci/run` |

Clean is every net routed, no router DRC violation and no negative slack.

## Known issues

Synthesis, layout and gate level:
- `make synth` misses the core clock after two attempts, and its figures predate the fixes of the paths it found, because no 70-minute run has followed them.
- Hold fails before layout at the XGMII transmit outputs and core unit inputs, because of the SDC minimum delays; the layout flow repairs it.
- The `bf_time` figures predate its command log, whose paths no synthesis has timed yet.
- Units are timed alone with ideal wires, because the whole needs about 12 GB in OpenSTA and 24 GB in repair.
- The top-level tests have not run on the shared stream gate engine yet, so the figures of `top-psfp_gate_short`, `top-uc5_babbler`, `top-uc5_babbler_ct` and the other stream tests above come from the earlier design with one gate list engine per stream gate. The engine passes `unit-psfp_gate` and `unit-psfp_gates_all`, and the bridge passes `lint`.
- `bf_psfp` is estimated at 132,751 generic cells against its target of 150,000 standard cells (`make psfp-stat`), with the stream gate views kept by tick and the gate parameters in RAMs; `make synth` has not run since the engine was shared, and its ASAP7 count runs above the generic one, so the target is not shown to be met.
- A stream gate judges a frame exactly only when the frame is checked within 1,024 ticks (3.28 µs) of its arrival or its gate changed at most once in between, because only that many views are kept. A preemptable frame held up longer by express traffic, or a slow host frame, at a gate with short entries can be judged by the state before the last change instead (Interface document, Stream gates). The history of 12 changes that this replaced covered such frames for up to 11 changes.
- `bf_buf` staging takes 26,112 flops, because no RAM takes 17 writes a cycle.
- `make pnr` has passed only `bf_frer`, `bf_sched_port` and `bf_edit_ctx` after two attempts, because each layout takes 15 to 60 minutes here; `bf_time` (43,474 cells) was stopped, and the MAC port, stream identification, stream gate engine, `bf_fdb` and counters have no block under 40,000 cells.
- Layout port setup is optimistic by the clock skew (19 ps seen), because port delays assume a balanced tree.
- `make gl` has no result after two attempts, because Icarus needs about 28 GB for the 2.7 M-cell reduced netlist.

Not built (unit documents):
- Inner VLAN tag edits in `bf_edit`, and a receive start in the word of the previous terminate.
- A shared-pool charge per multicast frame rather than per copy.

Not yet run:
- The split counter banks, the edit counters and the refused-copy counters per class have passed lint and `unit-csr_counters`, `unit-csr_axil`, `unit-edit` and `unit-qm_queues`, but no top-level test, because the top-level build had not finished.

Failing tests (`dv/known_failures.txt`):
- `make top-pre_guard_hold_wire`, because its cuts by hold all fall while hold crosses to the MAC, so a start timed from a stop end is never covered.
- `make top-err_rx_pause`, not rerun since captures of any age are mapped exactly; its last run counted `RX_CLAMPED` 6 against 0 for preemptable frames open 3.3 µs or more.
- `make top-err_tx_reset_backlog`, because the egress model let the credit of an idle shaped class rise while a store-and-forward frame arrived (model now follows the Interface document, not yet run).

Limits in use:
- Cut-through has 8.4 ns of margin (394.8 ns at another clock phase), because starts fall on lane boundaries.
- Express windows can lose up to 117.6 ns at their end, because the guard band cannot see preemptable mPackets.
- A cut by `hold` idles the line for one selection-to-wire delay, because preemptable selection waits for the rest to end.
- `hold` cannot be timed exactly for a short window, because selection to XGMII (up to 194 ns) has no specified bound.
- The guard band assumes trims within a few hundred ppm, because its backlog drains at 4 bytes a cycle.
- A cut-through copy counts 1,542 bytes in the guard band backlog until its reader finds its length, because the count is corrected only then (bound argued, not measured at the top level).
- A frame checked after more than 11 later stream gate changes is judged by the oldest, because a gate keeps 12.
- The first frames after `tx_enable` rises can wait for guard band bytes that already went out, because the backlog stands still while the port is stopped.
- `FRER_HISTORY_LENGTH` must be raised with instances disabled, because otherwise numbers can pass again.
- New sources at line rate on every port lose learns, because each context has two slots and the queue 16.
- A core reset can cut a frame after one word and loses a preemptable frame between fragments, as specified.
- A receive reset blinds its port for up to 32 receive cycles while its FIFOs finish their handshake.
- `CNT_DROP_TX_RESET` is exact only while frame results beat the FIFO handshake (about 48 ns against at least 102.4 ns), which the port checker asserts at every transmit reset that begins after a core reset has finished.
- Transmit underrun is tested at unit level only, because every frame whose receive side can pause is stored and forwarded.
- `make model` can fail on time under load, because `cell_three_frames` needs up to 223 s of 300 s.
