-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/common/common.f
rtl/sched/bf_gate_sequencer.sv
rtl/sched/bf_gate_planner.sv
rtl/sched/bf_gate_executor.sv
rtl/sched/bf_gate_engine.sv
-f rtl/psfp/psfp.f
-f rtl/chk/chk_common.f
-f rtl/chk/psfp_chk.f
dv/unit/psfp_gate/tb_psfp_gate.sv
