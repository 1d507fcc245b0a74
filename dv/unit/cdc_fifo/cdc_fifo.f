+define+BF_SYNC_RANDOM_DELAY
+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/chk/chk_common.f
dv/unit/cdc_fifo/tb_cdc_fifo.sv
