+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/common/common.f
rtl/qm/bf_qm_refcount.sv
-f rtl/chk/chk_common.f
rtl/chk/bf_qm_refcount_chk.sv
rtl/chk/bf_qm_refcount_bind.sv
dv/unit/qm_refcount/tb_qm_refcount.sv
