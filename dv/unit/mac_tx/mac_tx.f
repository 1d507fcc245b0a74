+incdir+dv/unit/common
-f dv/unit/common/mac_port.f
dv/unit/mac_tx/tb_mac_tx.sv
