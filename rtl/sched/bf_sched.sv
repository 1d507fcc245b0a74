// Scheduler: the traffic class stage of the ingress pipeline and the
// transmission selection of every destination. The pipeline stage maps each
// frame's internal priority to a class per egress port, steers CQF frames by
// the gate history and stamps the eligibility time. Each port runs a gate list
// engine, and its selection takes strict priority per context among the
// heads that the gates, the guard band, the shaper and eligibility allow.
module bf_sched
  import bf_pkg::*;
  import bf_sched_pkg::*;
#(
    parameter int STREAMS = StreamsMax,
    parameter int GCL_ENTRIES = GateListEntries
) (
    input  logic                             clk,
    input  logic                             rst,
           bf_beat_if.dst                    beat_in,
           bf_beat_if.src                    beat_out,
           bf_egress_if.sched                egress   [NumDest],
           bf_eof_if.dst                     eof,
           bf_time_if.dst                    time_base,
           bf_cfg_if.dst                     cfg,
           bf_pstate_if.dst                  pstate,
    output logic              [NumPorts-1:0] hold,
           bf_reg_if.dev                     regs,
           bf_cnt_if.src                     cnt,
    output logic                             init_busy,
    output logic                             irq
);

  localparam int MapW = NumClasses * ClassW;
  localparam int IndexW = $clog2(GCL_ENTRIES);

  logic [MapW-1:0] class_map[NumPorts];
  sched_port_cfg_t port_cfg[NumPorts];
  sched_port_status_t port_status[NumPorts];
  logic [NumPorts-1:0] arm;
  list_write_t list_write;
  logic [NumPorts-1:0] list_read;
  logic list_read_oper;
  // Upper index bits are unused at reduced list sizes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ListIndexW-1:0] list_read_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumPorts-1:0] list_read_done;
  list_entry_t list_read_entry[NumPorts];

  // Probes: gate states and hold of each port in the cycle of phc_ns
  logic [NumClasses-1:0] gate_states[NumPorts];
  logic [GateHorizonW-1:0] horizon[NumPorts][NumClasses];

  // CQF history of gate a: its state and the tick of the first cycle
  // that showed it
  logic [NumPorts-1:0] cqf_state;
  tick_t cqf_tick[NumPorts];

  always_ff @(posedge clk) begin
    if (rst) begin
      cqf_state <= '1;
      for (int p = 0; p < NumPorts; p++) begin
        cqf_tick[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (gate_states[p][port_cfg[p].cqf_a] != cqf_state[p]) begin
          cqf_state[p] <= gate_states[p][port_cfg[p].cqf_a];
          cqf_tick[p]  <= time_base.tick;
        end
      end
    end
  end

  // Traffic class map, first stage
  beat_t mapped;
  class_t mapped_class[NumPorts];
  logic [NumPorts-1:0] open_at_arrival;
  logic [2:0] class_prio;

  // A stream gate's IPV selects the class but leaves the PCP alone
  assign class_prio = beat_in.beat.frame.ipv_valid ? beat_in.beat.frame.ipv : beat_in.beat.frame.prio;

  // CQF: the class of the pair whose gate was closed at arrival
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      tick_t since;
      since = beat_in.beat.frame.cap.tick - cqf_tick[p];
      open_at_arrival[p] = since[TickW-1] ? !cqf_state[p] : cqf_state[p];
      mapped_class[p] = class_map[p][ClassW*class_prio+:ClassW];
      if (port_cfg[p].cqf_enable &&
          (mapped_class[p] == port_cfg[p].cqf_a || mapped_class[p] == port_cfg[p].cqf_b)) begin
        mapped_class[p] = open_at_arrival[p] ? port_cfg[p].cqf_b : port_cfg[p].cqf_a;
      end
    end
  end

  always_comb begin
    mapped = beat_in.beat;
    if (!beat_in.beat.mgmt_valid && beat_in.beat.frame.drop == DROP_NONE) begin
      for (int p = 0; p < NumPorts; p++) begin
        mapped.frame.tclass[ClassW*p+:ClassW] = mapped_class[p];
      end
      mapped.frame.elig = time_base.tick;
    end
  end

  // ATS eligibility
  logic ats_discard;
  stream_t ats_discard_index;

  bf_sched_ats #(
      .SCHEDULERS(STREAMS)
  ) u_ats (
      .clk          (clk),
      .rst          (rst),
      .tick         (time_base.tick),
      .in_valid     (beat_in.valid),
      .in_beat      (mapped),
      .out_valid    (beat_out.valid),
      .out_beat     (beat_out.beat),
      .discard_valid(ats_discard),
      .discard_index(ats_discard_index),
      .init_busy    (init_busy)
  );

  assign cnt.valid   = ats_discard;
  assign cnt.counter = CNT_ATS_DISCARD;
  assign cnt.index   = ats_discard_index;
  assign cnt.amount  = 16'd1;

  // Gate list engine per port
  for (genvar p = 0; p < NumPorts; p++) begin : g_engine
    logic [IndexW-1:0] entry_index;
    logic [IndexW:0] oper_length;
    // The history of all states serves stream gates, CQF keeps its own
    /* verilator lint_off UNUSEDSIGNAL */
    logic [NumClasses-1:0] prev_gates;
    tick_t change_tick;
    tick_t entry_tick;
    /* verilator lint_on UNUSEDSIGNAL */

    bf_gate_engine #(
        .ENTRIES(GCL_ENTRIES),
        .GATES  (NumClasses)
    ) u_engine (
        .clk                 (clk),
        .rst                 (rst),
        .phc_ns              (time_base.phc_ns),
        .phc_ahead_ns        (time_base.phc_ahead_ns),
        .step                (time_base.step),
        .tick                (time_base.tick),
        .admin_base          (port_cfg[p].admin_base),
        .admin_cycle         (port_cfg[p].admin_cycle),
        .admin_extension     (port_cfg[p].admin_extension),
        .admin_length        (port_cfg[p].admin_length[IndexW:0]),
        .hold_advance        (port_cfg[p].hold_advance),
        .release_advance     (port_cfg[p].release_advance),
        .arm                 (arm[p]),
        .list_write          (list_write.valid && list_write.port == port_t'(p)),
        .list_write_index    (list_write.index[IndexW-1:0]),
        .list_write_states   (list_write.states),
        .list_write_operation(list_write.operation),
        .list_write_interval (list_write.interval),
        .list_read           (list_read[p]),
        .list_read_oper      (list_read_oper),
        .list_read_index     (list_read_index[IndexW-1:0]),
        .list_read_done      (list_read_done[p]),
        .list_read_states    (list_read_entry[p].states),
        .list_read_operation (list_read_entry[p].operation),
        .list_read_interval  (list_read_entry[p].interval),
        .pending             (port_status[p].pending),
        .time_valid          (port_status[p].time_valid),
        .running             (port_status[p].running),
        .step_hold           (port_status[p].step_hold),
        .change_time         (port_status[p].change_time),
        .oper_base           (port_status[p].oper_base),
        .oper_cycle          (port_status[p].oper_cycle),
        .oper_extension      (port_status[p].oper_extension),
        .oper_length         (oper_length),
        .change_error        (port_status[p].change_error),
        .entry_index         (entry_index),
        .gates               (gate_states[p]),
        .hold                (hold[p]),
        .prev_gates          (prev_gates),
        .change_tick         (change_tick),
        .entry_tick          (entry_tick),
        .horizon             (horizon[p])
    );

    assign port_status[p].oper_length = ListLengthW'(oper_length);
    assign port_status[p].entry_index = ListIndexW'(entry_index);
    assign port_status[p].gates = gate_states[p];
    assign port_status[p].hold = hold[p];
  end

  // Selection per destination
  for (genvar d = 0; d < NumDest; d++) begin : g_dest
    logic [NumClasses-1:0] may_start;
    cell_t head_cell[NumClasses];
    logic [NumClasses-1:0] head_len_valid;
    len_t head_len[NumClasses];
    logic [NumClasses-1:0] express_class;
    logic preempt_active;
    logic [NumClasses-1:0] dest_gates;
    logic held_rest;
    logic [1:0] tx_idle;
    // The host destination selects without these
    /* verilator lint_off UNUSEDSIGNAL */
    entry_t head_entry[NumClasses];
    logic [NumClasses-1:0] preemptable_classes;
    logic [NumClasses-1:0] length_tracked;
    logic [NumClasses-1:0] length_known;
    len_t length[NumClasses];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      assign head_cell[c] = egress[d].head[c].head;
      assign head_entry[c] = egress[d].head[c];
      assign head_len_valid[c] = egress[d].head[c].len_valid;
      assign head_len[c] = egress[d].head[c].len;
    end

    if (d == HostDest) begin : g_host
      // The host destination has no gates, shapers or eligibility times
      assign express_class  = '1;
      assign preempt_active = 1'b0;
      assign may_start      = '1;
      assign dest_gates     = '1;
      assign held_rest      = 1'b0;
      assign tx_idle        = 2'b11;
    end else begin : g_port
      assign express_class  = cfg.port_cfg[d].express_class;
      assign preempt_active = pstate.state[d].preempt_active;
      assign dest_gates     = gate_states[d];
      assign held_rest      = pstate.state[d].held_rest;
      assign tx_idle        = pstate.state[d].tx_idle;

      bf_sched_port u_port (
          .clk                (clk),
          .rst                (rst),
          .head_valid         (egress[d].head_valid),
          .head               (head_entry),
          .length_tracked     (length_tracked),
          .length_known       (length_known),
          .length             (length),
          .preemptable_classes(preemptable_classes),
          .gates              (gate_states[d]),
          .hold               (hold[d]),
          .tx_active          (pstate.state[d].tx_active),
          .tx_enable          (cfg.port_cfg[d].tx_enable),
          .horizon            (horizon[d]),
          .max_frame_len      (cfg.port_cfg[d].max_frame_len),
          .add_frag_size      (cfg.port_cfg[d].add_frag_size),
          .idle_slope         (port_cfg[d].idle_slope),
          .deq_valid          (egress[d].deq_valid),
          .deq_class          (egress[d].deq_class),
          .deq_preemptable    (egress[d].deq_preemptable),
          .copy_end           (egress[d].copy_end),
          .copy_len           (egress[d].copy_len),
          .length_found       (egress[d].length_found),
          .found_length       (egress[d].found_length),
          .tick               (time_base.tick),
          .may_start          (may_start),
          .credit             (port_status[d].credit),
          .overrun            (port_status[d].overrun)
      );
    end

    bf_sched_select #(
        .HOST(d == HostDest)
    ) u_select (
        .clk                (clk),
        .rst                (rst),
        .head_valid         (egress[d].head_valid),
        .head_cell          (head_cell),
        .head_len_valid     (head_len_valid),
        .head_len           (head_len),
        .reader_idle        (egress[d].reader_idle),
        .tx_idle            (tx_idle),
        .express_class      (express_class),
        .preempt_active     (preempt_active),
        .may_start          (may_start),
        .gates              (dest_gates),
        .held_rest          (held_rest),
        .eof_valid          (eof.valid),
        .eof_head           (eof.eof.head),
        .eof_len            (eof.eof.len),
        .deq_valid          (egress[d].deq_valid),
        .deq_class          (egress[d].deq_class),
        .deq_preemptable    (egress[d].deq_preemptable),
        .preemptable_classes(preemptable_classes),
        .length_tracked     (length_tracked),
        .length_known       (length_known),
        .length             (length)
    );
  end

  bf_sched_regs #(
      .GCL_ENTRIES(GCL_ENTRIES)
  ) u_regs (
      .clk            (clk),
      .rst            (rst),
      .regs           (regs),
      .class_map      (class_map),
      .port_cfg       (port_cfg),
      .port_status    (port_status),
      .arm            (arm),
      .list_write     (list_write),
      .list_read      (list_read),
      .list_read_oper (list_read_oper),
      .list_read_index(list_read_index),
      .list_read_done (list_read_done),
      .list_read_entry(list_read_entry),
      .irq            (irq)
  );

endmodule
