# Scheduled traffic tests of bf_bridge, included by dv/top.mk

SCHED_TESTS := sched_priority sched_uc3_gates sched_change_in_guard sched_step_back sched_step_forward \
               sched_base_past sched_extension sched_cbs sched_cqf sched_dr_step_cqf \
               sched_dr_gate_trim sched_extension_armed sched_overrun_trim sched_guard_ct \
               sched_list_staging sched_cqf_edge sched_gate_status
SCHED_VFLAGS := +define+BF_GATE_PROBE
