+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/parse/parse.f
-f rtl/chk/chk_common.f
-f rtl/chk/parse_chk.f
dv/unit/parse_sid/tb_parse_sid.sv
