+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_tx_enable/tb_mac_tx_enable.sv
