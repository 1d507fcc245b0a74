rtl/edit/bf_edit_pkg.sv
rtl/edit/bf_edit_align.sv
rtl/edit/bf_edit_ctx.sv
rtl/edit/bf_edit_regs.sv
rtl/edit/bf_edit.sv
