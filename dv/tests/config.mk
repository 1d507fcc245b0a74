# Register and port configuration tests of bf_bridge, included by dv/top.mk
CONFIG_TESTS := csr_wstrb
