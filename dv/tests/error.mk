# Error path tests of bf_bridge, included by dv/top.mk
ERROR_TESTS := err_rx_pause err_tx_reset_backlog err_tx_reset_selected err_oversize_xgmii err_runt_flood_port err_runt_flood_host \
               err_runt_group err_runt_mix
