rtl/fdb/bf_fdb_pkg.sv
rtl/fdb/bf_fdb_learn.sv
rtl/fdb/bf_fdb_regs.sv
rtl/fdb/bf_fdb_bucket.sv
rtl/fdb/bf_fdb_decide.sv
rtl/fdb/bf_fdb_lookup.sv
rtl/fdb/bf_fdb.sv
