rtl/chk/bf_sched_select_chk.sv
rtl/chk/bf_gate_engine_chk.sv
rtl/chk/bf_gate_executor_chk.sv
rtl/chk/bf_sched_port_chk.sv
rtl/chk/bf_sched_trim_chk.sv
rtl/chk/bf_sched_regs_chk.sv
rtl/chk/bf_sched_regs_port_chk.sv
rtl/chk/bf_sched_binds.sv
