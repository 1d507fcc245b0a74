+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/psfp/psfp.f
-f rtl/chk/chk_common.f
-f rtl/chk/psfp_chk.f
dv/unit/psfp_reset_outputs/psfp_reset_outputs.vlt
dv/unit/psfp_reset_outputs/tb_psfp_reset_outputs.sv
