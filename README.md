# Bielefeld-TSN

An eight-port 10 Gb/s Time-Sensitive Networking bridge in hand-written
SystemVerilog. It has a 2 MiB shared cell buffer, cut-through forwarding,
802.3br frame preemption, scheduled traffic, credit-based and asynchronous
shaping, and per-stream policing and frame replication and elimination for
1,024 streams, all under one 802.1AS hardware clock. The ports are 64-bit
XGMII. The host gets a 64-bit AXI4-Stream pair for frames and timestamps and
a 32-bit AXI4-Lite register port. The core runs at 312.5 MHz and each XGMII
side at 156.25 MHz. There is no release yet.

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

- XGMII MACs with 802.3br preemption (verify, `addFragSize`, hold and
  release, reassembly) and clock-crossing FIFOs with a reset handshake.
- One ingress pipeline for 17 receive contexts with 802.1CB stream
  identification in cuckoo tables, VLAN table, learning and aging.
- 802.1Qci stream filters, 32 stream gates and 1,024 two-rate three-color
  meters. 802.1CB sequence generation, splitting, vector and match recovery,
  and latent error detection. 802.1Qcr ATS with 1,024 schedulers.
- 32,768 cells on a ten-slot wheel, admission per class, port and shared
  pool, and eight class queues per port with fan-out in one cycle.
- Per port: 256-entry gate control lists with a hitless change at one-clock
  accuracy, a length-aware guard band, CBS, CQF and strict priority.
- Egress VLAN, PCP, DEI and R-TAG edits, a 1588 clock with timestamps,
  two-step queues and PPS, and 64-bit counters. The C header is
  `sw/bf_regs.h`.

## Running

```
make lint       # Verilator -Wall and slang, full and reduced size
make test       # unit and top-level tests, ends with "N passed, N failed"
make elab       # Yosys: no latch, loop, undriven or multiply driven net
make coverage   # make test from instrumented builds, then the report
make formal     # SymbiYosys proofs and the same properties as SVA
make mutants    # deliberate test bugs against their tests
make model      # Murphi models of cell ownership and the merge sublayer
make synth      # ASAP7 synthesis and timing at full size
make gl         # reduced-size netlist in Icarus from X
```

CI runs `.ci/run`, which installs tshark and scapy and runs lint, elab,
formal, coverage and mutants. Verilator 5, Yosys with `read_slang`, slang
and SymbiYosys must be on the path. `make synth` and `make gl` need the
OpenROAD flow in `FLOW_HOME`, and `make model` needs rumur. A test listed in
`dv/known_failures.txt` still runs but does not fail `make test`. The
Interface document in `doc/` gives everything seen at the ports and
registers.

## Measured results

Full size, seed 7. The `make synth` rows are from the design before the
latest area and guard band changes.

| target | requirement | measured | make target |
|---|---|---|---|
| cut-through, XGMII start to start, 64 to 1,518 bytes | 400 ns | 391.6 ns worst (210 bytes) | `make top-cut_through_latency` |
| line rate, eight ports, 64, 69, 1,518 bytes and mixed | 10 Gb/s, no loss | no loss, within 52.3 ns of an ideal port (run before the last merge) | `make top-line_rate` |
| transmit rate of one port | 10 Gb/s | 100.005 % of line rate | `make unit-mac_tx` |
| express wait, bridge pair, other classes saturated | 178.4 ns (model bound 114.4 ns plus 20 cycles) | 83.1 ns worst, every frame byte for byte | `make top-uc2_preempt` |
| express wait at every word of a 120 to 136-byte preemptable frame | 178.4 ns, no fragment under 64 bytes | 121.8 ns worst, smallest fragments 68 and 64 bytes | `make top-pre_sweep` |
| express frames behind a preemptable mPacket | none ends after its gate closes | none, `addFragSize` 0 to 3 | `make top-pre_express_guard0` to `3` |
| gate change at transmission selection | within one core clock | in its cycle in all 556,289 cycles, 54 list changes, 25 steps | `make unit-sched_gate` |
| gate states against the model, random lists | within one core clock | 1,767 changes in their exact cycle, 16 at list changes | `make top-sched_uc3_gates` |
| CQF, one frame per window | leaves in the next cycle | 99 of 99, also across a backward step | `make top-sched_cqf`, `make top-sched_dr_step_cqf` |
| CBS, two shaped classes | idle slope | 3.044 and 2.020 Gb/s (model 3.047 and 2.021) | `make top-sched_cbs` |
| redundant stream, one path cut | each number once, none lost | 240 of 240 once, across the wrap | `make top-uc4_frer` |
| babbling talker | drops equal the model, others' latency unchanged | every counter equal, latency within tolerance | `make top-uc5_babbler`, `make top-uc5_babbler_ct` |
| stream gates with 200 ns entries | judged at arrival | every frame judged at arrival | `make top-psfp_gate_short` |
| timestamps, trims, steps and a set | 3.2 ns | 1.927 ns worst over 206 (run before the latest timing changes) | `make top-time_uc6` |
| buffer out of cells mid-frame | truncated, stomped, no cell leaked | fails (Known issues) | `make top-err_no_cell` |
| cell ownership and merge sublayer protocols | no error, planted bugs caught | no error, every bug caught | `make model` |
| freed once, recovery, list swap, order in a class | proved | unbounded at small sizes, order bounded at 16 cycles | `make formal` |
| line and branch coverage, cover points | 90 %, every point | 98.5 % and 97.9 %, 16 of 16 | `make coverage` |
| deliberate test bugs | 30, at most two waived | 52 rows: 47 killed, 1 equivalent, 4 lines gone | `make mutants` |
| cells at full size | arrays over 4,096 bits in macros | 4,750,722 cells, 4,332 `fakeregfile_128x64` | `make synth` |
| worst slack, slow corner | none negative | core setup -3,219,920 ps, hold -17.4 ps, XGMII tx hold -112.2 ps | `make synth` |
| worst slack, fast corner | none negative | core setup -10,763,905 ps, hold -26.9 ps, XGMII tx hold -156.8 ps | `make synth` |
| CI on a clean clone | half an hour | not measured as a whole, its parts ran separately (instrumented top build 13 min) | `.ci/run` |

## Known issues

Tests listed as failing are in `dv/known_failures.txt`. The Verification
document, section Limits, lists what the tests leave out.

Not finished:
- `make synth` misses core setup in eight units, because RAM tile write controls are fed by deep logic and left unbuffered, and the `bf_qm` count update has 3.3 ns of logic. No path is fixed yet.
- Hold fails on the XGMII transmit outputs (-157 ps), because a flop drives each port directly against the -200 ps minimum output delay. Direct flop-to-macro paths may also miss the macros' 50 ps input hold (not measured).
- `make synth` (40 minutes) was not repeated after the latest changes to `bf_edit`, `bf_buf`, the MAC FIFOs, `bf_psfp` and `bf_sched`, so the stream gate history lookup (384 subtractions in one cycle) and the hold turn of `bf_mac_cnt` are untimed.
- The netlist is timed unit by unit, with half a core period at unit ports, because OpenSTA would need about 14 GB for the whole.
- The `bf_buf` stage lookup and the readers' 17-way progress multiplexer are not pipelined, and the 17 staging areas take 26,112 flops, because no RAM serves 17 writers in one cycle.
- The 32 stream gates carry 32 full gate list engines (1.29 M cells), because a shared engine with one-clock accuracy has not been written.
- `make pnr` does not exist, because nothing has been placed yet.
- `make gl` fails, because Icarus needs about 47 GB for the reduced netlist (the MAC ports and stream gates do not shrink with the tables). The reset check passed only on single partitions, by hand.

Failing tests:
- `make top-pre_guard_hold`, because the model still selects the class 1 frame at the release, where the Interface document now waits for the held rest to end.
- `make top-pre_guard_hold_wire`, because its cover check needs a class 1 frame behind a held rest, which the design no longer selects.
- `make top-err_no_cell`, because no frame of port 0 was truncated for want of a cell (1 expected). Not diagnosed.
- `make top-time_uc6`, because its cover point (a transmit timestamp on lane 4 of port 3) was missed after a timing change, so accuracy was not compared.

Limits in use:
- Cut-through has 8.4 ns of margin, and another transmit clock phase may give up to 394.8 ns, because starts fall on lane boundaries.
- An express window loses up to 117.6 ns at its end on a port with a preemptable class, even when `hold` keeps the wire free, because the guard band cannot see a preemptable mPacket on the wire. The allowance covers one mPacket per express burst, so a continuation between two express frames can delay the later one again (found by reasoning, not tested).
- After a cut by `hold`, no preemptable frame is selected until the rest has ended, so the line idles for one selection-to-wire delay. The preemptable backlog stands still while `hold` is high and 8 cycles after, and each rise adds 24 bytes even with nothing to cut (reasoned, not measured).
- The Interface document gives no bound from selection to XGMII (up to about 194 ns), so `hold` cannot be planned exactly against a short window.
- The guard band backlog drains at 4 bytes per core cycle whatever the PHC rate, so it assumes trims within a few hundred ppm.
- A stream gate keeps 12 changes, so a frame is judged at its arrival only while at most 11 changes lie before its check (2.0 µs with 200 ns entries). A preemptable or host frame that waits longer is judged by the oldest kept change.
- Gate list writes stage word 0 of an entry once for all ports, so software must not interleave the entries of two ports.
- A longer `FRER_HISTORY_LENGTH` written while frames flow lets numbers pass again, so it must be changed with the instances disabled.
- Learn requests are dropped and counted when both slots of a context or the queue of 16 are full, so new sources at line rate on every port lose learns.
- Counter loss per bank is bounded only by the Interface document's rate of one operation per cycle.
- A core reset can let a frame start up to 12.8 ns after it and cut it after one word, and a preemptable frame waiting between fragments is lost, as the Interface document allows.
- After a receive reset the port ignores frames for up to 32 receive cycles while its FIFOs finish their handshake, and verify is not restarted.
- `CNT_DROP_TX_RESET` is exact only if every frame result reaches the core before the transmit FIFO handshake ends, which `make unit-mac_tx_core_reset` shows but no assertion checks.
