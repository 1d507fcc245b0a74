rtl/psfp/bf_psfp_gate_remainder.sv
rtl/psfp/bf_psfp_gate_sequencer.sv
rtl/psfp/bf_psfp_gate_planner.sv
rtl/psfp/bf_psfp_gate_parameters.sv
rtl/psfp/bf_psfp_gate_state.sv
rtl/psfp/bf_psfp_gates.sv
rtl/psfp/bf_psfp_meter.sv
rtl/psfp/bf_psfp.sv
