+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/chk/chk_common.f
dv/unit/fifo/tb_fifo.sv
