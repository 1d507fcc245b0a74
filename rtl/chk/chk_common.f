rtl/chk/bf_ram_1r1w_chk.sv
rtl/chk/bf_ram_1p_chk.sv
rtl/chk/bf_fifo_chk.sv
rtl/chk/bf_skid_chk.sv
rtl/chk/bf_cdc_fifo_chk.sv
rtl/chk/bf_sync_word_chk.sv
rtl/chk/bf_sync_word_send_chk.sv
rtl/chk/bf_rr_arb_chk.sv
rtl/chk/bf_arb_2level_chk.sv
rtl/chk/bf_common_binds.sv
