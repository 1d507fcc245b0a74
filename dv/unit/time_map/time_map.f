+incdir+dv/unit/common
-f dv/unit/common/time.f
dv/unit/time_map/tb_time_map.sv
