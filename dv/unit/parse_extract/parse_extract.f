+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/parse/bf_parse_pkg.sv
rtl/parse/bf_parse_extract.sv
-f rtl/chk/chk_common.f
rtl/chk/bf_parse_extract_chk.sv
dv/unit/parse_extract/tb_parse_extract.sv
