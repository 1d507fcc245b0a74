+incdir+dv/unit/common
-f dv/unit/common/time.f
dv/unit/time_phc/tb_time_phc.sv
