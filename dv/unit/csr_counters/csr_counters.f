-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/chk/chk_common.f
rtl/chk/bf_csr_counters_chk.sv
rtl/chk/bf_csr_cnt_merge_chk.sv
rtl/chk/bf_csr_counters_binds.sv
dv/unit/csr_counters/tb_csr_counters.sv
