+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/frer/frer.f
-f rtl/chk/chk_common.f
-f rtl/chk/frer_chk.f
dv/unit/frer_seqgen/tb_frer_seqgen.sv
