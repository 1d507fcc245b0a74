dv/unit/mac_top/timescale.sv
+incdir+dv/unit/common
dv/unit/common/bf_unit_pkg.sv
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/mac/mac.f
-f rtl/chk/chk_common.f
rtl/chk/bf_mac_rx_chk.sv
rtl/chk/bf_mac_rx_core_chk.sv
rtl/chk/bf_mac_tx_chk.sv
rtl/chk/bf_mac_tx_core_chk.sv
rtl/chk/bf_mac_port_chk.sv
rtl/chk/bf_mac_cnt_chk.sv
rtl/chk/bf_mac_host_rx_chk.sv
rtl/chk/bf_mac_host_tx_chk.sv
rtl/chk/bf_mac_binds.sv
dv/unit/mac_top/tb_mac_top.sv
