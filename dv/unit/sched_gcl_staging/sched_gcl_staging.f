rtl/pkg/bf_pkg.sv
rtl/if/bf_beat_if.sv
rtl/if/bf_cfg_if.sv
rtl/if/bf_cnt_if.sv
rtl/if/bf_ctxhead_if.sv
rtl/if/bf_desc_if.sv
rtl/if/bf_eg_if.sv
rtl/if/bf_egress_if.sv
rtl/if/bf_eof_if.sv
rtl/if/bf_event_if.sv
rtl/if/bf_free_if.sv
rtl/if/bf_hdr_if.sv
rtl/if/bf_mgmt_if.sv
rtl/if/bf_pstate_if.sv
rtl/if/bf_ref_if.sv
rtl/if/bf_reg_if.sv
rtl/if/bf_rx_if.sv
rtl/if/bf_time_if.sv
rtl/if/bf_tsmap_if.sv
rtl/if/bf_tx_if.sv
rtl/if/bf_txcap_if.sv
rtl/if/bf_txts_if.sv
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
rtl/sched/bf_sched_pkg.sv
rtl/sched/bf_gate_sequencer.sv
rtl/sched/bf_gate_planner.sv
rtl/sched/bf_gate_executor.sv
rtl/sched/bf_gate_engine.sv
rtl/sched/bf_sched_port.sv
rtl/sched/bf_sched_ats.sv
rtl/sched/bf_sched_regs_port.sv
rtl/sched/bf_sched_regs.sv
rtl/sched/bf_sched_select.sv
rtl/sched/bf_sched.sv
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
dv/unit/sched_gcl_staging/tb_sched_gcl_staging.sv
