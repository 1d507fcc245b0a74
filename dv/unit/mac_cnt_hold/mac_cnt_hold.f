+incdir+dv/unit/common
-f rtl/pkg/pkg.f
rtl/mac/bf_mac_pkg.sv
rtl/mac/bf_mac_cnt.sv
rtl/chk/bf_mac_cnt_chk.sv
dv/unit/mac_cnt_hold/tb_mac_cnt_hold.sv
dv/unit/mac_cnt_hold/bind.sv
