+incdir+dv/unit/common
-f rtl/pkg/pkg.f
rtl/if/bf_eg_if.sv
rtl/if/bf_tx_if.sv
rtl/if/bf_cfg_if.sv
rtl/if/bf_reg_if.sv
rtl/if/bf_cnt_if.sv
-f rtl/edit/edit.f
-f rtl/chk/edit_chk.f
dv/unit/edit/tb_edit.sv
