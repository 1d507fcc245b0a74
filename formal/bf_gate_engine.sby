[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 96

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D LEMMAS --top bf_gate_engine_formal bf_pkg.sv bf_ram_1r1w.sv bf_gate_sequencer.sv bf_gate_planner.sv bf_gate_executor.sv bf_gate_engine.sv bf_gate_engine_formal.sv
bmc: read_slang -D SYNTHESIS --top bf_gate_engine_formal bf_pkg.sv bf_ram_1r1w.sv bf_gate_sequencer.sv bf_gate_planner.sv bf_gate_executor.sv bf_gate_engine.sv bf_gate_engine_formal.sv
cover: read_slang -D SYNTHESIS -D COVER --top bf_gate_engine_formal bf_pkg.sv bf_ram_1r1w.sv bf_gate_sequencer.sv bf_gate_planner.sv bf_gate_executor.sv bf_gate_engine.sv bf_gate_engine_formal.sv
prep -top bf_gate_engine_formal
memory_map
opt -fast

[files]
rtl/pkg/bf_pkg.sv
rtl/common/bf_ram_1r1w.sv
rtl/sched/bf_gate_sequencer.sv
rtl/sched/bf_gate_planner.sv
rtl/sched/bf_gate_executor.sv
rtl/sched/bf_gate_engine.sv
formal/bf_gate_engine_formal.sv
