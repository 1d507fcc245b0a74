+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/chk/chk_common.f
-f rtl/chk/csr_chk.f
dv/unit/csr_axil/tb_csr_axil.sv
