-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/fdb/bf_fdb_pkg.sv
rtl/fdb/bf_fdb_learn.sv
rtl/chk/bf_fdb_learn_chk.sv
dv/unit/fdb_age_interval/tb_fdb_age_interval.sv
