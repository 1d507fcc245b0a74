+incdir+dv/unit/common
-f dv/unit/common/time.f
dv/unit/time_lane_step/tb_time_lane_step.sv
