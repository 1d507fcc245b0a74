+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/chk/chk_common.f
dv/unit/ram/tb_ram.sv
