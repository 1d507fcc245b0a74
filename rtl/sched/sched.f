rtl/sched/bf_sched_pkg.sv
rtl/sched/bf_gate_sequencer.sv
rtl/sched/bf_gate_planner.sv
rtl/sched/bf_gate_executor.sv
rtl/sched/bf_gate_engine.sv
rtl/sched/bf_sched_port.sv
rtl/sched/bf_sched_regs_port.sv
rtl/sched/bf_sched_regs.sv
rtl/sched/bf_sched_select.sv
rtl/sched/bf_sched_ats.sv
rtl/sched/bf_sched.sv
