+incdir+dv/unit/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/qm/qm.f
-f rtl/chk/chk_common.f
-f rtl/chk/qm_chk.f
dv/unit/qm_queues/tb_qm_queues.sv
