rtl/time/bf_time_phc.sv
rtl/time/bf_time_log.sv
rtl/time/bf_time_map.sv
rtl/time/bf_time_pps.sv
rtl/time/bf_time_regs.sv
rtl/time/bf_time_txts.sv
rtl/time/bf_time.sv
