+incdir+dv/unit/common
-f rtl/pkg/pkg.f
rtl/if/bf_eg_if.sv
rtl/if/bf_tx_if.sv
rtl/if/bf_cfg_if.sv
rtl/if/bf_reg_if.sv
rtl/if/bf_cnt_if.sv
rtl/common/bf_skid.sv
-f rtl/edit/edit.f
-f rtl/chk/edit_chk.f
rtl/chk/bf_skid_chk.sv
dv/unit/edit/bind.sv
dv/unit/edit/tb_edit.sv
