rtl/chk/bf_time_phc_chk.sv
rtl/chk/bf_time_log_chk.sv
rtl/chk/bf_time_map_chk.sv
rtl/chk/bf_time_pps_chk.sv
rtl/chk/bf_time_regs_chk.sv
rtl/chk/bf_time_txts_chk.sv
rtl/chk/bf_time_binds.sv
