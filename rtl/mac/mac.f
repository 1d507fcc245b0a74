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
rtl/mac/bf_mac.sv
