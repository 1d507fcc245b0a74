+incdir+dv/unit/common
-f dv/unit/common/time.f
dv/unit/time_pps/tb_time_pps.sv
