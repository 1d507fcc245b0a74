+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_reassembly_limits/tb_mac_reassembly_limits.sv
