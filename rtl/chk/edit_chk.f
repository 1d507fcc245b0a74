rtl/chk/bf_edit_align_chk.sv
rtl/chk/bf_edit_ctx_chk.sv
rtl/chk/bf_edit_binds.sv
