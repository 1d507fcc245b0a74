-f dv/unit/common/psfp.f
dv/unit/psfp_sdu/tb_psfp_sdu.sv
