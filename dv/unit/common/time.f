-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/time/time.f
-f rtl/chk/chk_common.f
-f rtl/chk/time_chk.f
dv/unit/common/tb_time_model_pkg.sv
