rtl/chk/bf_gate_corner_cover.sv
rtl/chk/bf_mac_tx_corner_cover.sv
rtl/chk/bf_frer_corner_cover.sv
rtl/chk/bf_buf_reader_corner_cover.sv
