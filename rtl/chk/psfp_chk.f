rtl/chk/bf_psfp_chk.sv
rtl/chk/bf_psfp_gates_chk.sv
rtl/chk/bf_psfp_binds.sv
