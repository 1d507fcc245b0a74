+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_hold/tb_mac_hold.sv
