rtl/pkg/bf_pkg.sv
rtl/common/bf_ram_1r1w.sv
rtl/common/bf_ram_1p.sv
rtl/common/bf_sync.sv
rtl/common/bf_sync_pulse.sv
rtl/common/bf_gray_sync.sv
rtl/common/bf_cdc_fifo.sv
rtl/common/bf_fifo.sv
rtl/common/bf_crc32_d64.sv
rtl/common/bf_rr_arb.sv
rtl/common/bf_arb_2level.sv
rtl/sched/bf_gate_sequencer.sv
rtl/sched/bf_gate_planner.sv
rtl/sched/bf_gate_executor.sv
rtl/sched/bf_gate_engine.sv
rtl/chk/bf_ram_1r1w_chk.sv
rtl/chk/bf_ram_1p_chk.sv
rtl/chk/bf_fifo_chk.sv
rtl/chk/bf_cdc_fifo_chk.sv
rtl/chk/bf_rr_arb_chk.sv
rtl/chk/bf_arb_2level_chk.sv
rtl/chk/bf_common_binds.sv
rtl/chk/bf_sched_select_chk.sv
rtl/chk/bf_gate_engine_chk.sv
rtl/chk/bf_gate_executor_chk.sv
rtl/chk/bf_sched_port_chk.sv
rtl/chk/bf_sched_trim_chk.sv
rtl/chk/bf_sched_regs_chk.sv
rtl/chk/bf_sched_regs_port_chk.sv
rtl/chk/bf_sched_binds.sv
dv/unit/sched_gate/tb_sched_gate.sv
