rtl/csr/bf_csr_pkg.sv
rtl/csr/bf_csr_cnt_lane.sv
rtl/csr/bf_csr_cnt_merge.sv
rtl/csr/bf_csr_counters.sv
rtl/csr/bf_csr_global.sv
rtl/csr/bf_csr.sv
