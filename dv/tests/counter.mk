# Counter bank tests of bf_bridge, included by dv/top.mk
COUNTER_TESTS := cnt_worst_rate cnt_host_tx
