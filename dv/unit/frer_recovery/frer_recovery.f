-f dv/unit/common/frer.f
dv/unit/frer_recovery/tb_frer_recovery.sv
