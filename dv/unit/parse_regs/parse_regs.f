+incdir+dv/unit/common
-f rtl/pkg/pkg.f
rtl/parse/bf_parse_regs.sv
dv/unit/parse_regs/tb_parse_regs.sv
