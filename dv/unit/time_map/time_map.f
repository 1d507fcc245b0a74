+incdir+dv/unit/common
-f dv/unit/common/time.f
dv/model/bf_ref_time_pkg.sv
dv/unit/time_map/tb_time_map.sv
