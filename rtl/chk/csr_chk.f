rtl/chk/bf_csr_chk.sv
rtl/chk/bf_csr_binds.sv
rtl/chk/bf_csr_counters_chk.sv
rtl/chk/bf_csr_cnt_merge_chk.sv
rtl/chk/bf_csr_counters_binds.sv
