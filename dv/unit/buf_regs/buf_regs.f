+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/buf/bf_buf_pkg.sv
rtl/buf/bf_buf_regs.sv
dv/unit/buf_regs/tb_buf_regs.sv
