// Selection terms of one port, all registered: which class heads fit the
// guard band before the gate's horizon behind the bytes already selected,
// have shaper credit and have reached their eligibility time. Credits, the
// backlog counters and the per-class overrun counters are kept here too. The
// gate states and held_rest are applied in bf_sched_select.
module bf_sched_port
  import bf_pkg::*;
  import bf_sched_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic   [  NumClasses-1:0]              head_valid,
    input  entry_t                                 head               [NumClasses],
    input  logic   [  NumClasses-1:0]              length_tracked,
    input  logic   [  NumClasses-1:0]              length_known,
    input  len_t                                   length             [NumClasses],
    input  logic   [  NumClasses-1:0]              preemptable_classes,
    input  logic   [  NumClasses-1:0]              gates,
    input  logic                                   hold,
    input  logic                                   tx_active,
    input  logic                                   tx_enable,
    input  logic   [GateHorizonW-1:0]              horizon            [NumClasses],
    input  logic   [          LenW:0]              max_frame_len,
    input  logic   [             1:0]              add_frag_size,
    input  logic   [  NumClasses-1:0][ SlopeW-1:0] idle_slope,
    input  logic                                   deq_valid,
    input  class_t                                 deq_class,
    input  logic                                   deq_preemptable,
    input  logic   [             1:0]              copy_end,
    input  len_t   [             1:0]              copy_len,
    input  logic   [             1:0]              length_found,
    input  len_t   [             1:0]              found_length,
    input  tick_t                                  tick,
    output logic   [  NumClasses-1:0]              may_start,
    output logic   [  NumClasses-1:0][CreditW-1:0] credit,
    output logic   [  NumClasses-1:0]              overrun
);

  localparam int BytesW = 12;
  localparam int BacklogW = 16;
  localparam int ChargeShift = 19;
  localparam int SlopeShift = 5;
  localparam int MinSent = 60;
  localparam logic [BacklogW-1:0] DrainPerCycle = BacklogW'(4);
  localparam logic [BacklogW-1:0] CutBytes = BacklogW'(24);
  localparam int HoldReach = 8;
  localparam int ResumeCycles = 65;
  localparam logic signed [CreditW-1:0] CreditMax = {1'b0, {(CreditW - 1) {1'b1}}};

  function automatic logic [BacklogW-1:0] drain(input logic [BacklogW-1:0] value);
    return (value > DrainPerCycle) ? value - DrainPerCycle : '0;
  endfunction

  function automatic logic [BacklogW-1:0] add_saturated(input logic [BacklogW-1:0] value,
                                                        input logic [BacklogW-1:0] bytes);
    logic [BacklogW:0] sum;
    sum = {1'b0, value} + {1'b0, bytes};
    return sum[BacklogW] ? '1 : sum[BacklogW-1:0];
  endfunction

  // Bytes sent after the edits, as bf_edit applies them
  function automatic logic signed [4:0] edit_delta(
      input logic vlan_valid, input logic untag, input rtag_op_e rtag_op, input logic [5:0] l2_len);
    logic signed [4:0] delta;
    delta = '0;
    if (vlan_valid && untag) delta = delta - 5'sd4;
    if (!vlan_valid && !untag) delta = delta + 5'sd4;
    if (rtag_op == RTAG_INSERT) delta = delta + 5'sd6;
    if (rtag_op == RTAG_STRIP && l2_len >= 6'd20) delta = delta - 5'sd6;
    return delta;
  endfunction

  function automatic logic [BytesW-1:0] sent_of(input len_t bytes, input logic signed [4:0] delta);
    logic signed [BytesW:0] sum;
    sum = $signed({2'b00, bytes}) + (BytesW + 1)'(delta);
    return (sum < (BytesW + 1)'(MinSent)) ? BytesW'(MinSent) : sum[BytesW-1:0];
  endfunction

  // Preemptable guard band bytes. The first cut falls after
  // 64 x (1 + addFragSize) frame bytes and leaves at least 60, so a shorter
  // frame goes whole.
  logic [BytesW-1:0] split_length;
  logic [BytesW-1:0] first_fragment_wire;
  logic [BytesW-1:0] unknown_preemptable_wire;

  assign split_length = BytesW'(124) + BytesW'({add_frag_size, 6'd0});
  assign first_fragment_wire = BytesW'(76) + BytesW'({add_frag_size, 6'd0});
  assign unknown_preemptable_wire = BytesW'(135) + BytesW'({add_frag_size, 6'd0});

  // An express frame can find a preemptable mPacket on the wire that cannot
  // be cut. The longest one, with its gap, is 147 + 64 x addFragSize bytes.
  logic [BytesW-1:0] express_extra;
  logic [BytesW-1:0] express_known_extra;
  logic [BytesW-1:0] express_unknown_extra;

  assign express_extra = (preemptable_classes != '0) ?
      BytesW'(147) + BytesW'({add_frag_size, 6'd0}) : '0;
  assign express_known_extra = BytesW'(12) + express_extra;
  assign express_unknown_extra = BytesW'(8) + express_extra;

  // Per-class head figures, registered
  logic [NumClasses-1:0] known;
  logic signed [4:0] delta[NumClasses];
  logic [BytesW-1:0] guard[NumClasses];
  logic [BytesW-1:0] guard_used[NumClasses];
  logic [BytesW-1:0] wire_bytes[NumClasses];
  logic [BacklogW-1:0] wire_cut_bytes[NumClasses];
  logic [NumClasses-1:0] tracked_1;
  logic [NumClasses-1:0] tracked_2;
  logic [GateHorizonW-1:0] horizon_held[NumClasses];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      logic signed [4:0] head_delta;
      logic [BytesW-1:0] sent;
      logic [BytesW-1:0] head_wire;
      head_delta = edit_delta(head[c].vlan_valid, head[c].untag, head[c].rtag_op, head[c].l2_len);
      sent = sent_of(length[c], head_delta);
      known[c] <= length_known[c];
      delta[c] <= head_delta;
      head_wire = length_known[c] ? sent + BytesW'(24) : max_frame_len + BytesW'(20);
      wire_bytes[c] <= head_wire;
      wire_cut_bytes[c] <= BacklogW'(head_wire) + CutBytes;
      if (length_known[c]) begin
        if (preemptable_classes[c] && sent >= split_length) begin
          guard[c] <= first_fragment_wire;
        end else if (preemptable_classes[c]) begin
          guard[c] <= sent + BytesW'(12);
        end else begin
          guard[c] <= sent + express_known_extra;
        end
      end else begin
        guard[c] <= preemptable_classes[c] ? unknown_preemptable_wire :
            max_frame_len + express_unknown_extra;
      end
      guard_used[c]   <= guard[c];
      horizon_held[c] <= horizon[c];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_1 <= '0;
      tracked_2 <= '0;
    end else begin
      tracked_1 <= length_tracked;
      tracked_2 <= tracked_1;
    end
  end

  // Transmit enable. The port stops in the cycle after tx_enable falls and
  // runs again 65 cycles after it rises. The delay covers the 16 transmit
  // edges of the MAC's copy, so a frame selected after it never goes on the
  // wire behind one that waited at the MAC for longer than the backlog says.
  // It starts stopped out of reset too, for the 24 edges of that copy.
  logic running;
  logic [6:0] resume_count;

  always_ff @(posedge clk) begin
    if (rst || !tx_enable) begin
      running <= 1'b0;
      resume_count <= '0;
    end else if (!running) begin
      running <= resume_count == 7'(ResumeCycles - 1);
      resume_count <= resume_count + 1'b1;
    end
  end

  // Backlog of wire bytes in an express and a preemptable part, and their
  // sum. The wire takes 4 bytes a cycle, express first. The preemptable part
  // stands still while hold is high or may not yet have fallen at the MAC,
  // because the rest of a frame cut by hold waits there. A rising hold and an
  // express selection onto an idle express part each add the mCRC, gap and
  // preamble of a cut. An express frame behind another cuts nothing, because
  // the preemptable part does not move in between.
  logic [BacklogW-1:0] backlog_all;
  logic [BacklogW-1:0] backlog_express;
  logic [BacklogW-1:0] backlog_preemptable;
  logic [BacklogW-1:0] backlog_all_used;
  logic [BacklogW-1:0] backlog_express_used;
  logic [HoldReach-1:0] hold_recent;
  logic [2:0] express_taken;
  logic [2:0] preemptable_taken;
  logic cut_idle;
  logic cut_express;

  always_comb begin
    logic [2:0] left;
    express_taken = (backlog_express > DrainPerCycle) ? 3'd4 : backlog_express[2:0];
    left = 3'd4 - express_taken;
    if (hold || hold_recent != '0) begin
      preemptable_taken = '0;
    end else begin
      preemptable_taken = (backlog_preemptable > BacklogW'(left)) ? left : backlog_preemptable[2:0];
    end
    if (!running) begin
      express_taken = '0;
      preemptable_taken = '0;
    end
    cut_idle = backlog_preemptable != '0 && hold && !hold_recent[0];
    cut_express = backlog_preemptable != '0 && (hold && !hold_recent[0] || backlog_express == '0);
  end

  // Next backlog for every class that may be selected, and for no
  // selection. The selection only picks one of them, so the adds are not in
  // series with it. The selected class is in the preemptable context exactly
  // when it is one of preemptable_classes.
  logic [BacklogW-1:0] drained_all;
  logic [BacklogW-1:0] drained_express;
  logic [BacklogW-1:0] drained_preemptable;
  logic [BacklogW-1:0] idle_all;
  logic [BacklogW-1:0] idle_preemptable;
  logic [BacklogW-1:0] express_cut_preemptable;
  logic [BacklogW-1:0] selected_all[NumClasses];
  logic [BacklogW-1:0] selected_part[NumClasses];

  // The adds saturate rather than wrap, because a wrapped backlog would let
  // a frame pass its guard band test
  always_comb begin
    drained_all = backlog_all - BacklogW'(express_taken + preemptable_taken);
    drained_express = backlog_express - BacklogW'(express_taken);
    drained_preemptable = backlog_preemptable - BacklogW'(preemptable_taken);
    idle_all = add_saturated(drained_all, cut_idle ? CutBytes : '0);
    idle_preemptable = add_saturated(drained_preemptable, cut_idle ? CutBytes : '0);
    express_cut_preemptable = add_saturated(drained_preemptable, cut_express ? CutBytes : '0);
    for (int c = 0; c < NumClasses; c++) begin
      if (preemptable_classes[c]) begin
        selected_all[c] = add_saturated(
            drained_all, cut_idle ? wire_cut_bytes[c] : BacklogW'(wire_bytes[c]));
        selected_part[c] = add_saturated(idle_preemptable, BacklogW'(wire_bytes[c]));
      end else begin
        selected_all[c] = add_saturated(
            drained_all, cut_express ? wire_cut_bytes[c] : BacklogW'(wire_bytes[c]));
        selected_part[c] = add_saturated(drained_express, BacklogW'(wire_bytes[c]));
      end
    end
  end

  // A copy selected while the transmit side is down is discarded by its
  // reader and never reaches the wire, so it adds nothing to the backlog.
  // The reader judges it by the same cycle's tx_active.
  logic counted;

  assign counted = deq_valid && tx_active;

  // Length correction. A counted copy of unknown length waits in its
  // context until the reader finds the frame's length, and the excess over
  // the maximum frame then waits for a cycle without a request, so that the
  // subtract never meets the request's add.
  logic [1:0] length_open;
  logic signed [4:0] open_delta[2];
  logic [1:0] trim_valid;
  logic [BacklogW-1:0] trim_bytes[2];
  logic trim_now;
  logic trim_express;
  logic [BacklogW-1:0] trim_amount;
  logic [BacklogW-1:0] trim_part;
  logic [BacklogW-1:0] trim_other;
  logic [BacklogW-1:0] trimmed_part;
  logic [BacklogW-1:0] trimmed_all;

  always_ff @(posedge clk) begin
    if (rst) begin
      length_open <= '0;
      trim_valid  <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (length_found[k] || copy_end[k]) begin
          length_open[k] <= 1'b0;
        end
        if (counted && deq_preemptable == k[0] && !known[deq_class]) begin
          length_open[k] <= 1'b1;
          open_delta[k]  <= delta[deq_class];
        end
        if (trim_now && trim_express == (k == 0)) begin
          trim_valid[k] <= 1'b0;
        end
        if (length_open[k] && length_found[k]) begin
          trim_valid[k] <= 1'b1;
        end
      end
    end
  end

  // Counted M + 20, sent S + 24. A frame that the edits make longer than the
  // maximum is left at the count it had.
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (length_open[k] && length_found[k]) begin
        logic [BytesW:0] excess;
        excess = (BytesW + 1)'(max_frame_len) - (BytesW + 1)'(4) -
            (BytesW + 1)'(sent_of(found_length[k], open_delta[k]));
        trim_bytes[k] <= excess[BytesW] ? '0 : BacklogW'(excess[BytesW-1:0]);
      end
    end
  end

  // The trimmed part goes down to zero at most, and the sum by what the
  // part lost, which is the larger of the sum less the excess and the
  // other part
  always_comb begin
    logic [BacklogW:0] all_less;
    trim_now = !deq_valid && trim_valid != '0;
    trim_express = trim_valid[0];
    trim_amount = trim_express ? trim_bytes[0] : trim_bytes[1];
    trim_part = trim_express ? drained_express : idle_preemptable;
    trim_other = trim_express ? idle_preemptable : drained_express;
    trimmed_part = (trim_part > trim_amount) ? trim_part - trim_amount : '0;
    all_less = {1'b0, idle_all} - {1'b0, trim_amount};
    trimmed_all = (all_less[BacklogW] || all_less[BacklogW-1:0] < trim_other) ? trim_other :
        all_less[BacklogW-1:0];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      backlog_all <= '0;
      backlog_express <= '0;
      backlog_preemptable <= '0;
      backlog_all_used <= '0;
      backlog_express_used <= '0;
      hold_recent <= '0;
    end else begin
      if (trim_now) begin
        backlog_all <= trimmed_all;
        backlog_express <= trim_express ? trimmed_part : drained_express;
        backlog_preemptable <= trim_express ? idle_preemptable : trimmed_part;
      end else if (!counted) begin
        backlog_all <= idle_all;
        backlog_express <= drained_express;
        backlog_preemptable <= idle_preemptable;
      end else if (deq_preemptable) begin
        backlog_all <= selected_all[deq_class];
        backlog_express <= drained_express;
        backlog_preemptable <= selected_part[deq_class];
      end else begin
        backlog_all <= selected_all[deq_class];
        backlog_express <= selected_part[deq_class];
        backlog_preemptable <= express_cut_preemptable;
      end
      backlog_all_used <= backlog_all;
      backlog_express_used <= backlog_express;
      hold_recent <= {hold_recent[HoldReach-2:0], hold};
    end
  end

  // Guard band test, registered for the next cycle
  logic [NumClasses-1:0] fits;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [GateHorizonW+1:0] room;
      logic [BacklogW:0] need;
      room = (GateHorizonW + 2)'(horizon_held[c]) + (GateHorizonW + 2)'(horizon_held[c] >> 2);
      need = (BacklogW + 1)'(preemptable_classes[c] ? backlog_all : backlog_express) +
          (BacklogW + 1)'(guard[c]);
      fits[c] <= (GateHorizonW + 2)'(need) <= room;
    end
  end

  // Overrun: bytes of the guarded part still to go when the gate falls.
  // The shaper also needs to know while a frame of the class is being sent.
  logic [BacklogW-1:0] remaining[NumClasses];
  logic [BacklogW-1:0] sending[NumClasses];
  logic [NumClasses-1:0] gates_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NumClasses; c++) begin
        remaining[c] <= '0;
        sending[c]   <= '0;
      end
      gates_before <= '1;
      overrun <= '0;
    end else begin
      gates_before <= gates;
      for (int c = 0; c < NumClasses; c++) begin
        if (deq_valid && deq_class == class_t'(c)) begin
          remaining[c] <= drain(
              (preemptable_classes[c] ? backlog_all_used : backlog_express_used) +
              BacklogW'(guard_used[c])
          );
          sending[c] <= drain(
              (preemptable_classes[c] ? backlog_all_used : backlog_express_used) +
              BacklogW'(wire_bytes[c])
          );
        end else if (running) begin
          remaining[c] <= drain(remaining[c]);
          sending[c]   <= drain(sending[c]);
        end
        overrun[c] <= gates_before[c] && !gates[c] && remaining[c] != '0;
      end
    end
  end

  // Credit-based shaper. One frame of unknown length per context can wait
  // for its charge.
  logic [1:0] charge_pending;
  class_t charge_class[2];
  logic signed [4:0] charge_delta[2];
  logic [NumClasses-1:0] charge_blocked;
  logic [NumClasses-1:0] charge_now;
  logic [BytesW-1:0] charge_bytes[NumClasses];
  logic [NumClasses-1:0] shaped;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      shaped[c] = idle_slope[c] != '0;
      charge_blocked[c] = 1'b0;
      charge_now[c] = 1'b0;
      charge_bytes[c] = wire_bytes[c];
      for (int k = 0; k < 2; k++) begin
        if (charge_pending[k] && charge_class[k] == class_t'(c)) begin
          charge_blocked[c] = 1'b1;
          if (copy_end[k] && copy_len[k] != '0) begin
            charge_now[c]   = 1'b1;
            charge_bytes[c] = sent_of(copy_len[k], charge_delta[k]) + BytesW'(24);
          end
        end
      end
      if (deq_valid && deq_class == class_t'(c) && known[c]) begin
        charge_now[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      charge_pending <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (copy_end[k]) begin
          charge_pending[k] <= 1'b0;
        end
        if (deq_valid && deq_preemptable == k[0] && !known[deq_class] && shaped[deq_class]) begin
          charge_pending[k] <= 1'b1;
          charge_class[k]   <= deq_class;
          charge_delta[k]   <= delta[deq_class];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      credit <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        logic signed [CreditW:0] raised;
        raised = $signed({credit[c][CreditW-1], credit[c]}) +
            $signed((CreditW + 1)'(idle_slope[c]) << SlopeShift);
        if (!shaped[c]) begin
          credit[c] <= '0;
        end else if (charge_now[c]) begin
          credit[c] <= credit[c] - (CreditW'(charge_bytes[c]) << ChargeShift);
        end else if (!gates[c] || !running) begin
          credit[c] <= credit[c];
        end else if (head_valid[c] || sending[c] != '0 || credit[c][CreditW-1]) begin
          credit[c] <= (raised > (CreditW + 1)'(CreditMax)) ? CreditMax : raised[CreditW-1:0];
        end else if (credit[c] != '0) begin
          credit[c] <= '0;
        end
      end
    end
  end

  // Eligibility, decided a cycle ahead
  // The tick counts every core cycle, and we register it before the compare
  // because it arrives late from the time unit. The head is then eligible in
  // the next cycle when tick_held + 2 - elig is not negative, which we test
  // on tick_held - elig (-2, -1, or non-negative and below the largest two)
  // without a second adder. A new head is tracked for three cycles before it
  // may start, so the head seen here is the one judged in the next cycle.
  tick_t tick_held;
  logic [NumClasses-1:0] eligible;

  always_ff @(posedge clk) begin
    tick_held <= tick;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eligible <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        logic [TickW-1:0] since;
        since = tick_held - head[c].elig;
        eligible[c] <= (since[TickW-1:1] == '1) || (!since[TickW-1] && since[TickW-2:1] != '1);
      end
    end
  end

  // May start, from registers only. The gate states, held_rest and the
  // length copy of this cycle are applied in bf_sched_select, so that no
  // input of this unit reaches its output in the same cycle.
  logic [NumClasses-1:0] shaped_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      shaped_held <= '0;
    end else begin
      shaped_held <= shaped;
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      may_start[c] = running && fits[c] && tracked_1[c] && tracked_2[c] &&
          (!shaped_held[c] || (!credit[c][CreditW-1] && !charge_blocked[c])) && eligible[c];
    end
  end

endmodule
