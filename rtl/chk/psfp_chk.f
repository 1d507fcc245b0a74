rtl/chk/bf_psfp_chk.sv
rtl/chk/bf_psfp_gates_chk.sv
rtl/chk/bf_psfp_gate_planner_chk.sv
rtl/chk/bf_psfp_gate_sequencer_chk.sv
rtl/chk/bf_psfp_binds.sv
