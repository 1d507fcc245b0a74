-f dv/unit/common/psfp.f
dv/unit/psfp_gate/tb_psfp_gate.sv
