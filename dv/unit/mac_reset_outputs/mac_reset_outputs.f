+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/mac/bf_mac_pkg.sv
rtl/mac/bf_mac_rx.sv
rtl/mac/bf_mac_rx_core.sv
rtl/mac/bf_mac_tx_core.sv
rtl/mac/bf_mac_merge_tx.sv
rtl/mac/bf_mac_tx.sv
rtl/mac/bf_mac_merge_rx.sv
rtl/mac/bf_mac_verify.sv
rtl/mac/bf_mac_core_rx.sv
rtl/mac/bf_mac_core_tx.sv
rtl/mac/bf_mac_port.sv
rtl/mac/bf_mac_cnt.sv
rtl/mac/bf_mac_host_rx.sv
rtl/mac/bf_mac_host_tx.sv
rtl/mac/bf_mac_regs.sv
-f rtl/chk/chk_common.f
-f rtl/chk/mac_chk.f
dv/unit/mac_reset_outputs/tb_mac_reset_outputs.sv
