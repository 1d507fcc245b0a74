-f dv/unit/common/psfp.f
dv/unit/psfp_meter/tb_psfp_meter.sv
