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
make pnr        # ASAP7 layout of the reduced build, block by block
make gl         # reduced-size netlist in Icarus from X
```

CI runs `.ci/run`, which installs tshark and scapy and runs lint, elab,
formal, coverage and mutants. Verilator 5, Yosys with `read_slang`, slang
and SymbiYosys must be on the path. `make synth`, `make pnr` and `make gl` need the
OpenROAD flow in `FLOW_HOME`, and `make model` needs rumur. A test listed in
`dv/known_failures.txt` still runs but does not fail `make test`. The
Interface document in `doc/` gives everything seen at the ports and
registers.

## Measured results

Full size, seed 7, from one `.ci/run` of the merged tree unless the row says
otherwise. `make synth` times each unit alone before placement, after buffer
trees are inserted, with ideal wires. `make pnr` lays out the reduced build
of `make lint`: `bf_frer` and `bf_time` whole, and one slice each of
`bf_sched` (port, gate engine), `bf_buf` (reader, writer), `bf_qm` (port
queue) and `bf_edit` (context), as listed in `syn/pnr/blocks.txt`.

| target | requirement | measured | make target |
|---|---|---|---|
| cut-through, XGMII start to start, 64 to 1,518 bytes | 400 ns | 391.6 ns worst (210 bytes) | `make top-cut_through_latency` |
| line rate, eight ports, 64, 69, 1,518 bytes and mixed | 10 Gb/s, no loss | no loss, within 52.6 ns of an ideal port | `make top-line_rate` |
| transmit rate of one port | 10 Gb/s | 100.005 % of line rate | `make unit-mac_tx` |
| express wait, bridge pair, other classes saturated | 178.4 ns (model bound 114.4 ns plus 20 cycles) | 83.1 ns worst, every frame byte for byte | `make top-uc2_preempt` |
| express wait at every word of a 120 to 136-byte preemptable frame | 178.4 ns, no fragment under 64 bytes | 121.8 ns worst over 347 cases, smallest fragments 68 and 64 bytes | `make top-pre_sweep` |
| express frames behind a preemptable mPacket | none ends after its gate closes | none, `addFragSize` 0 to 3 | `make top-pre_express_guard0` to `3` |
| gate change at transmission selection | within one core clock | in its cycle in all 556,289 cycles, 54 list changes, 25 steps | `make unit-sched_gate` |
| gate states against the model, random lists | within one core clock | 5,059 changes in their exact cycle, 16 at list changes | `make top-sched_uc3_gates` |
| CQF, one frame per window | leaves in the next cycle | 99 of 99, also across a backward step | `make top-sched_cqf`, `make top-sched_dr_step_cqf` |
| CBS, two shaped classes | idle slope | 3.043 and 2.019 Gb/s (model 3.047 and 2.021) | `make top-sched_cbs` |
| redundant stream, one path cut | each number once, none lost | 240 of 240 once, across the wrap | `make top-uc4_frer` |
| babbling talker | drops equal the model, others' latency unchanged | every counter equal, latency within tolerance | `make top-uc5_babbler`, `make top-uc5_babbler_ct` |
| stream gates with 200 ns entries | judged at arrival | every frame judged at arrival | `make top-psfp_gate_short` |
| timestamps, trims, steps and a set, every transmit lane | 3.2 ns | 1.912 ns worst over 229 | `make top-time_uc6` |
| buffer out of cells mid-frame | truncated, stomped, no cell leaked | 66 whole, 1 truncated and counted, 5 without a cell, 1 stomped, every cell back | `make top-err_no_cell` |
| cell ownership and merge sublayer protocols | no error, planted bugs caught | no error, every bug caught | `make model` |
| freed once, recovery, list swap, order in a class | proved | unbounded at small sizes, order bounded at 16 cycles | `make formal` |
| line and branch coverage, cover points | 90 %, every point | 98.5 % and 97.9 %, 16 of 16 | `make coverage` |
| deliberate test bugs | 30, at most two waived | 52 rows: 47 killed, 1 equivalent, 4 lines gone | `make mutants` |
| cells at full size | arrays over 4,096 bits in macros | 4,155,252 cells (`bf_psfp` 1,352,972, `bf_buf` 677,778, `bf_mac` 572,457, `bf_parse` 411,997, `bf_sched` 371,028), 4,332 `fakeregfile_128x64`, no other macro | `make synth` |
| worst slack, slow corner (WC), ps | none negative | core setup -1,724.2, hold -17.4; XGMII rx setup 1,558.4, hold 73.8; tx setup 1,093.0, hold -112.2 | `make synth` |
| worst slack, fast corner (BC), ps | none negative | core setup -454.0, hold -31.1; XGMII rx setup 1,581.3, hold 36.7; tx setup 1,581.3, hold -156.8 | `make synth` |
| layout, `bf_frer` (whole unit) | routed, no DRC, no negative slack at WC and BC | 20,242 cells, 2 macros, 45.8 %; setup 461.7 / 1,094.1 ps, hold 30.7 / 4.9 ps (WC / BC), macro input hold 4.9 ps; 0 DRC, 0 unrouted | `make pnr PNR_BLOCKS=bf_frer` |
| layout, `bf_sched_port` (one of eight) | same | 15,873 cells, 43.0 %; setup -829.6 / -384.0 ps, hold 32.4 / 15.4 ps; 0 DRC, 0 unrouted (run before the registered eligibility) | `make pnr PNR_BLOCKS=bf_sched_port` |
| CI on a clean clone | half an hour | 47.5 min for this tree on a shared machine under load (113 of 116 tests passed; `pre_port_config` then passed once its check waited for the write to settle), 29.8 min in CI for the previous landing | `.ci/run` |

## Known issues

Tests listed as failing are in `dv/known_failures.txt`. The Verification
document, section Limits, lists what the tests leave out.

Not finished:
- `make synth` misses the core clock after its second and last attempt. The paths still failing, at WC: the `bf_parse` IP key hash (`u_sid.s1_hdr` to `s2_hash_ip`, -1,724.2 ps, 78 levels), the `bf_sched` register decode (`regs.addr` to `port_cfg`, -234.6 ps, 33 levels) and the `bf_buf` high-water update (`rx.nbytes` to `cells_high_water`, -204.4 ps, 33 levels), because each is too deep for one cycle.
- `make synth` also fails every path from a unit input to a unit output, because the unit-by-unit timing gives such a path no budget: `bf_buf` `beat_in` to `free_in.ready` (-938.1 ps), `bf_sched` selection from `pstate`, `head_valid`, `reader_idle` and `held_rest` to `deq_class` (-523.9 ps), `bf_parse` `cfg` to `mgmt_*.ready` (-389.0 ps), `bf_mac` `m_axis_tready` to `txts.ready` (-136.1 ps, kept because a timestamp record must leave its queue in the cycle its first beat is taken) and `bf_buf` `rec_room` to `head_valid` (-91.2 ps).
- Hold fails before layout at the XGMII transmit outputs (-112.2 ps WC, -156.8 ps BC), because each comes straight from a flop against the SDC's -200 ps minimum output delay, and at core unit inputs (-17.4 / -31.1 ps), because their minimum delay is 0. Both are left to the layout flow's hold repair, which met hold in `bf_frer`.
- The `make synth` figures are from the merged design before its last commits to the RAM read multiplexers, the count forwarding copy and the split stream gate lookup, because the 70-minute run had started.
- The netlist is timed unit by unit, with half a core period at unit ports and ideal wires, because the whole would need about 12 GB in OpenSTA and 24 GB in repair.
- The 32 stream gates carry 32 full gate list engines (1.19 M of the 1.35 M cells of `bf_psfp`), because a shared engine with one-clock accuracy has not been written.
- The `bf_buf` staging areas take 26,112 flops, because no RAM serves 17 writers in one cycle. Read addresses of tile arrays without read groups reach every tile from caller logic (about 130 pins on the status RAM), because registering them would change the read latency.
- `make pnr` fails on `bf_sched_port`, because `may_start` is combinational from unit inputs to a unit output (-829.6 ps at WC, measured before `may_start` took registered terms, and the gate inputs still pass through it). `bf_edit_ctx` failed setup at `in_ready` (-232.7 ps) in a first run that does not count, made before its skid buffers.
- `make pnr` has no result yet for `bf_qm_slice`, `bf_buf_reader`, `bf_buf_writer`, `bf_gate_engine` and `bf_time`, because each run takes 40 to 60 minutes here. `bf_mac`, `bf_psfp`, `bf_parse`, `bf_fdb`, `bf_csr` and the shared logic of `bf_buf`, `bf_qm`, `bf_sched` and `bf_edit` are not laid out, because no block under 40,000 cells has been cut from them (a MAC port slice alone is 51,511 cells).
- `make pnr` refers every port delay to the block's earliest or latest flop after clock tree synthesis, which assumes a balanced tree at the top, so port setup is optimistic by up to the block's clock skew (19 ps seen).
- `make gl` has no result, because the reduced netlist is still about 2.7 M cells with two stream gates (ports, contexts and queue slices are fixed), and Icarus needs about 10.5 KB per cell to compile it (about 28 GB).

Failing tests:
- `make top-pre_guard_hold`, because the class 1 frame behind the held rest starts at 49,305.2 ns, after the latest start the model allows (48,936.8 to 49,125.2 ns). Not diagnosed.
- `make top-pre_guard_hold_wire`, because its cover point (a class 1 frame waiting behind a held rest) was not reached. Not diagnosed.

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
- A transmit reset of a port without a gate list adds every discarded copy to the 16-bit guard band backlog, which wraps past 65,535 bytes, so for up to 52 µs after a long reset a shaped class counts as sending for the wrong time (found by reasoning, no test).
- The cell_three_frames model needs 172 to 223 s of its 300 s limit under load, so `make model` can fail on time on a loaded machine.
