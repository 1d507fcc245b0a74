-f dv/unit/common/frer.f
dv/unit/frer_seqgen/tb_frer_seqgen.sv
