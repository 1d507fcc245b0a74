+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/buf/bf_buf.f
-f rtl/chk/chk_common.f
-f rtl/chk/buf_chk.f
dv/unit/buf_path/tb_buf_path.sv
