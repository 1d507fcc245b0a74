rtl/common/bf_ram_1r1w.sv
rtl/common/bf_ram_1p.sv
rtl/common/bf_sync.sv
rtl/common/bf_sync_pulse.sv
rtl/common/bf_sync_word.sv
rtl/common/bf_gray_sync.sv
rtl/common/bf_cdc_fifo.sv
rtl/common/bf_fifo.sv
rtl/common/bf_skid.sv
rtl/common/bf_crc32_d64.sv
rtl/common/bf_rr_arb.sv
rtl/common/bf_arb_2level.sv
