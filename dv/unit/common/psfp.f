+incdir+dv/unit/common
-f rtl/pkg/pkg.f
dv/unit/common/bf_unit_beat_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/psfp/psfp.f
-f rtl/chk/chk_common.f
-f rtl/chk/psfp_chk.f
