+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_verify_restart/tb_mac_verify_restart.sv
