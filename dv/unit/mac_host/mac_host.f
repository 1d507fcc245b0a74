+incdir+dv/unit/common
-f rtl/pkg/pkg.f
rtl/mac/bf_mac_pkg.sv
rtl/mac/bf_mac_host_rx.sv
rtl/mac/bf_mac_host_tx.sv
-f rtl/chk/mac_chk.f
dv/unit/mac_host/tb_mac_host.sv
