+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_rx/tb_mac_rx.sv
