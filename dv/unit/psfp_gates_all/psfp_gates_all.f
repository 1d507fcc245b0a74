-f dv/unit/common/psfp.f
dv/model/bf_ref_psfp_pkg.sv
dv/unit/psfp_gates_all/tb_psfp_gates_all.sv
