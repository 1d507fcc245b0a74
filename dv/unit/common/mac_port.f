dv/unit/common/bf_unit_pkg.sv
-f rtl/pkg/pkg.f
rtl/common/bf_sync.sv
rtl/common/bf_sync_pulse.sv
rtl/common/bf_sync_word.sv
rtl/common/bf_gray_sync.sv
rtl/common/bf_cdc_fifo.sv
rtl/common/bf_crc32_d64.sv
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
-f rtl/chk/chk_common.f
-f rtl/chk/mac_chk.f
