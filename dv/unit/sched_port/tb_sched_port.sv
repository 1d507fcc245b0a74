// Scheduler with gate lists, guard band, CBS, eligibility times and CQF
// against a model of the scheduling rules, checked in every cycle
module tb_sched_port;
  import bf_pkg::*;

  localparam int Entries = 16;
  localparam int Cycles = 180_000;
  localparam int WatchdogCycles = 400_000;
  localparam logic [19:0] SchedBase = 20'h90000;
  localparam longint unsigned HorizonMax = (1 << GateHorizonW) - 1;
  localparam int MaxFrame = 1522;
  localparam int Tolerance = 24;
  localparam longint BacklogMax = 65535;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL sched_port: %s", reason);
    $fatal(1);
  endtask

  int cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
    end
  end

  // Device under test and time base

  bf_beat_if beat_in ();
  bf_beat_if beat_out ();
  bf_egress_if egress[NumDest] ();
  bf_eof_if eof ();
  bf_time_if time_base ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic [NumPorts-1:0] hold;
  logic init_busy;
  logic irq;

  bf_sched #(
      .GCL_ENTRIES(Entries)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .beat_in  (beat_in),
      .beat_out (beat_out),
      .egress   (egress),
      .eof      (eof),
      .time_base(time_base),
      .cfg      (cfg),
      .pstate   (pstate),
      .hold     (hold),
      .regs     (regs),
      .cnt      (cnt),
      .init_busy(init_busy),
      .irq      (irq)
  );

  longint unsigned ahead_ns;
  int unsigned ahead_frac;
  bit step_request;
  longint step_delta;
  logic [63:0] phc_line[4];
  logic [31:0] frac_line[5];

  always @(posedge clk) begin
    longint unsigned sum;
    sum = longint'(ahead_frac) + 64'h3333_3333;
    ahead_frac = sum[31:0];
    ahead_ns = ahead_ns + 3 + longint'(sum[32]);
    time_base.step <= 1'b0;
    if (step_request) begin
      ahead_ns = ahead_ns + step_delta;
      step_request = 1'b0;
      time_base.step <= 1'b1;
    end
    time_base.phc_ahead_ns <= ahead_ns;
    frac_line[0] <= ahead_frac;
    phc_line[0] <= time_base.phc_ahead_ns;
    for (int k = 1; k < 4; k++) phc_line[k] <= phc_line[k-1];
    for (int k = 1; k < 5; k++) frac_line[k] <= frac_line[k-1];
    time_base.tick <= rst ? '0 : time_base.tick + 1'b1;
  end

  assign time_base.phc_ns = phc_line[3];
  assign time_base.phc_frac = frac_line[4];
  assign time_base.tick_gray = '0;

  // Port 0 carries the traffic, port 1 the CQF list
  logic [NumClasses-1:0] head_valid;
  entry_t head[NumClasses];
  logic [1:0] reader_idle;
  logic [1:0] copy_end;
  len_t copy_len[2];
  logic [1:0] length_found;
  len_t found_length[2];

  for (genvar d = 0; d < NumDest; d++) begin : g_egress
    if (d == 0) begin : g_traffic
      assign egress[d].head_valid = head_valid;
      assign egress[d].reader_idle = reader_idle;
      assign egress[d].copy_end = copy_end;
      assign egress[d].copy_unknown_len = '0;
      assign egress[d].copy_len[0] = copy_len[0];
      assign egress[d].copy_len[1] = copy_len[1];
      assign egress[d].length_found = length_found;
      assign egress[d].found_length[0] = found_length[0];
      assign egress[d].found_length[1] = found_length[1];
      for (genvar c = 0; c < NumClasses; c++) begin : g_class
        assign egress[d].head[c] = head[c];
      end
    end else begin : g_idle
      assign egress[d].head_valid = '0;
      assign egress[d].reader_idle = 2'b11;
      assign egress[d].copy_end = '0;
      assign egress[d].copy_unknown_len = '0;
      assign egress[d].copy_len = '{default: '0};
      assign egress[d].length_found = '0;
      assign egress[d].found_length = '{default: '0};
      for (genvar c = 0; c < NumClasses; c++) begin : g_class
        assign egress[d].head[c] = '0;
      end
    end
    assign egress[d].out_valid = 1'b0;
    assign egress[d].out_preemptable = 1'b0;
    assign egress[d].out_entry = '0;
    assign egress[d].out_host = '0;
  end

  // Registers

  task automatic reg_access(input logic write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = write;
    regs.addr = SchedBase | 20'(offset);
    regs.wdata = data;
    regs.wstrb = 4'hF;
    for (int k = 0; k < 20 && !regs.ack; k++) @(negedge clk);
    if (!regs.ack) fail($sformatf("no ack for register 0x%04h", offset));
    regs.req = 1'b0;
    rdata = regs.rdata;
    err = regs.err;
    @(negedge clk);
  endtask

  task automatic reg_write(input logic [15:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, offset, data, rdata, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%04h refused", data, offset));
  endtask

  task automatic reg_refused(input logic [15:0] offset, input logic [31:0] data, input string what);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, offset, data, rdata, err);
    if (!err) fail({what, " accepted"});
  endtask

  task automatic reg_expect(input logic [15:0] offset, input logic [31:0] expected,
                            input string what);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b0, offset, '0, rdata, err);
    if (err || rdata !== expected) begin
      $display("%s: read 0x%08h (err %b), expected 0x%08h", what, rdata, err, expected);
      fail(what);
    end
  endtask

  // Two-entry list of a port: entry 0 for interval0, entry 1 for interval1
  longint unsigned list_start[2];
  longint unsigned list_interval0[2];
  longint unsigned list_cycle[2];
  logic [NumClasses-1:0] list_states0[2];
  logic [NumClasses-1:0] list_states1[2];
  logic [1:0] list_operation0[2];
  logic [1:0] list_operation1[2];

  task automatic program_list(input int port, input logic [7:0] states0, input logic [7:0] states1,
                              input longint unsigned interval0, input longint unsigned interval1,
                              input longint unsigned base, input logic [1:0] operation0 = 2'd0,
                              input logic [1:0] operation1 = 2'd0);
    logic [15:0] list;
    logic [15:0] block;
    list  = 16'h8000 + 16'(port * 'h1000);
    block = 16'(port * 'h100);
    reg_write(list + 16'h0, {22'd0, operation0, states0});
    reg_write(list + 16'h4, 32'(interval0));
    reg_write(list + 16'h8, {22'd0, operation1, states1});
    reg_write(list + 16'hC, 32'(interval1));
    reg_expect(list + 16'h8, {22'd0, operation1, states1}, "administrative entry read back");
    reg_write(block + 16'h08, base[31:0]);
    reg_write(block + 16'h0C, base[63:32]);
    reg_write(block + 16'h10, 32'(interval0 + interval1));
    reg_write(block + 16'h18, 32'd2);
    reg_write(block + 16'h04, 32'd1);
    list_start[port] = base;
    list_interval0[port] = interval0;
    list_cycle[port] = interval0 + interval1;
    list_states0[port] = states0;
    list_states1[port] = states1;
    list_operation0[port] = operation0;
    list_operation1[port] = operation1;
  endtask

  function automatic logic [NumClasses-1:0] states_at(input int port, input longint unsigned t);
    longint unsigned offset;
    if (t < list_start[port]) return '1;
    offset = (t - list_start[port]) % list_cycle[port];
    return (offset < list_interval0[port]) ? list_states0[port] : list_states1[port];
  endfunction

  // Lists here either leave hold alone in both entries or hold in entry 0
  // and release in entry 1, so hold follows the entry shown
  function automatic logic hold_at(input int port, input longint unsigned t);
    longint unsigned offset;
    if (t < list_start[port]) return 1'b0;
    offset = (t - list_start[port]) % list_cycle[port];
    return (offset < list_interval0[port]) ? list_operation0[port] == 2'd1 :
        list_operation1[port] == 2'd1;
  endfunction

  // Time from t to the horizon of class c on port 0, saturated
  function automatic longint unsigned horizon_left(input int c, input longint unsigned t);
    longint unsigned start;
    longint unsigned next_at;
    longint unsigned after_at;
    logic [NumClasses-1:0] next_states;
    longint unsigned limit;
    if (t < list_start[0]) begin
      limit = list_start[0];
    end else begin
      start = list_start[0] + ((t - list_start[0]) / list_cycle[0]) * list_cycle[0];
      if (t - start < list_interval0[0]) begin
        next_at = start + list_interval0[0];
        next_states = list_states1[0];
        after_at = start + list_cycle[0];
      end else begin
        next_at = start + list_cycle[0];
        next_states = list_states0[0];
        after_at = next_at + list_interval0[0];
      end
      limit = next_states[c] ? after_at : next_at;
    end
    if (limit <= t) return 0;
    return (limit - t > HorizonMax) ? HorizonMax : limit - t;
  endfunction

  // Queue, reader and selection model of port 0

  typedef struct {
    int len;
    bit known;
    bit vlan_valid;
    bit untag;
    rtag_op_e rtag_op;
    int l2_len;
    tick_t elig;
    int cell_number;
  } frame_t;

  frame_t queue[NumClasses][$];
  int next_cell;
  int busy_left[2];
  int found_left[2];
  int idle_delay[2];
  frame_t in_reader[2];
  bit reader_has[2];

  // Sent length and guard band bytes, as the rules give them
  function automatic int sent_length(input int len, input bit vlan_valid, input bit untag,
                                     input rtag_op_e rtag_op, input int l2_len);
    int sent;
    sent = len;
    if (vlan_valid && untag) sent -= 4;
    if (!vlan_valid && !untag) sent += 4;
    if (rtag_op == RTAG_INSERT) sent += 6;
    if (rtag_op == RTAG_STRIP && l2_len >= 20) sent -= 6;
    return (sent < 60) ? 60 : sent;
  endfunction

  // An express frame on a port with a preemptable class also counts the
  // longest preemptable mPacket that cannot be cut, with its gap
  function automatic int guard_bytes(input frame_t frame, input bit preemptable,
                                     input bit any_preemptable);
    int sent;
    int fragment;
    int rest;
    fragment = 64 * add_frag_size;
    rest = any_preemptable ? 147 + fragment : 0;
    sent = sent_length(frame.len, frame.vlan_valid, frame.untag, frame.rtag_op, frame.l2_len);
    if (!frame.known) return preemptable ? 135 + fragment : MaxFrame + 8 + rest;
    if (preemptable && sent >= 124 + fragment) return 76 + fragment;
    if (preemptable) return sent + 12;
    return sent + 12 + rest;
  endfunction

  function automatic int wire_bytes(input frame_t frame);
    if (!frame.known) return MaxFrame + 20;
    return sent_length(frame.len, frame.vlan_valid, frame.untag, frame.rtag_op, frame.l2_len) + 24;
  endfunction

  // The backlog adds saturate rather than wrap
  function automatic longint add_clamped(input longint value, input longint bytes);
    if (value + bytes <= BacklogMax) return value + bytes;
    saturated_adds++;
    clamped_bytes += value + bytes - BacklogMax;
    return BacklogMax;
  endfunction

  // Model state
  longint backlog_express;
  longint backlog_preemptable;
  longint backlog_all_before;
  longint backlog_express_before;
  logic [7:0] hold_recent;
  longint credit[NumClasses];
  longint sending[NumClasses];
  int slope[NumClasses];
  bit charge_pending[2];
  int charge_class[2];
  frame_t charge_frame[2];
  bit length_open[2];
  frame_t open_frame[2];
  bit trim_pending[2];
  longint trim_amount[2];
  logic [NumClasses-1:0] tracked[3];
  logic [1:0] issued_last;
  bit issued_before;
  bit active_used;
  logic [NumClasses-1:0] express_used;
  // A change that moves a class stops the preemptable context, and the
  // express context from the cycle after the preemptable reader is idle,
  // until the takeover. The MAC side of both contexts is reported idle here.
  bit change_waiting;
  bit express_stopped;
  bit preempt_active;
  logic [NumClasses-1:0] express_class;
  int tolerant_until;
  bit traffic_on;
  bit paced_readers;
  int held_left;
  bit queue_pop[NumClasses];

  // Coverage of the cases the model decides
  int selections;
  int guard_waits;
  int credit_waits;
  int elig_waits;
  int preemptable_picks;
  int unknown_charges;
  int tolerated;
  int hold_cuts;
  int express_cuts;
  int held_waits;
  int discards;
  int trims;
  int saturated_adds;
  longint clamped_bytes;
  bit check_backlog;
  int add_frag_size;
  int picked_class;
  longint unsigned picked_at;

  function automatic int highest(input logic [NumClasses-1:0] mask);
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (mask[c]) return c;
    end
    return -1;
  endfunction

  task automatic drive_heads();
    for (int c = 0; c < NumClasses; c++) begin
      if (queue_pop[c]) begin
        if (queue[c].size() != 0) void'(queue[c].pop_front());
        queue_pop[c] = 0;
      end
      head_valid[c] = queue[c].size() != 0;
      head[c] = '0;
      if (head_valid[c]) begin
        head[c].head = cell_t'(queue[c][0].cell_number);
        head[c].len_valid = queue[c][0].known;
        head[c].len = len_t'(queue[c][0].known ? queue[c][0].len : 0);
        head[c].elig = queue[c][0].elig;
        head[c].vlan_valid = queue[c][0].vlan_valid;
        head[c].untag = queue[c][0].untag;
        head[c].rtag_op = queue[c][0].rtag_op;
        head[c].l2_len = 6'(queue[c][0].l2_len);
      end
    end
  endtask

  task automatic enqueue_random();
    frame_t frame;
    int c;
    c = $urandom_range(0, NumClasses - 1);
    if (queue[c].size() >= 4) return;
    // Lengths around the split point come often
    case ($urandom_range(
        0, 3
    ))
      0: frame.len = $urandom_range(60, 1514);
      1: frame.len = $urandom_range(110, 130) + 64 * add_frag_size;
      default: frame.len = $urandom_range(60, 200);
    endcase
    frame.known = $urandom_range(0, 9) != 0;
    frame.vlan_valid = 1'($urandom);
    frame.untag = 1'($urandom);
    frame.rtag_op = rtag_op_e'($urandom_range(0, 2));
    frame.l2_len = $urandom_range(14, 30);
    frame.elig = ($urandom_range(0, 4) == 0) ? time_base.tick + tick_t'($urandom_range(1, 60)) :
        time_base.tick - tick_t'($urandom_range(0, 100));
    frame.cell_number = next_cell++;
    queue[c].push_back(frame);
  endtask

  // Reader: idle falls two cycles after a request and rises after the copy.
  // A copy without length finds it at a random point, at the latest with
  // its end.
  task automatic drive_readers();
    for (int k = 0; k < 2; k++) begin
      copy_end[k] = 1'b0;
      copy_len[k] = '0;
      length_found[k] = 1'b0;
      found_length[k] = '0;
      if (idle_delay[k] > 0) begin
        idle_delay[k]--;
        reader_idle[k] = 1'b1;
      end else if (busy_left[k] > 0) begin
        reader_idle[k] = 1'b0;
        busy_left[k]--;
        if (busy_left[k] == found_left[k] && reader_has[k] && !in_reader[k].known) begin
          length_found[k] = 1'b1;
          found_length[k] = len_t'(in_reader[k].len);
        end
        if (busy_left[k] == 0 && reader_has[k]) begin
          reader_has[k] = 0;
          if (!in_reader[k].known) begin
            copy_end[k] = 1'b1;
            copy_len[k] = ($urandom_range(0, 9) == 0) ? '0 : len_t'(in_reader[k].len);
          end
        end
      end else begin
        reader_idle[k] = 1'b1;
      end
    end
  endtask

  // One cycle of the model against the device, inputs already driven
  task automatic model_cycle();
    longint unsigned t;
    logic [NumClasses-1:0] gates;
    logic [NumClasses-1:0] preemptable;
    logic [NumClasses-1:0] settled;
    logic [NumClasses-1:0] allowed;
    logic [NumClasses-1:0] mask[2];
    logic [1:0] ready;
    int pick[2];
    bit tolerant;
    int chosen;
    int context_of;
    logic hold_now;
    longint taken;
    longint preemptable_before;
    bit held;

    t = time_base.phc_ns;
    gates = states_at(0, t);
    if (check_backlog && (u_dut.g_dest[0].g_port.u_port.backlog_express !== 16'(backlog_express) ||
                          u_dut.g_dest[0].g_port.u_port.backlog_all !==
                          16'(backlog_express + backlog_preemptable))) begin
      $display("cycle %0d backlog %0d express %0d, model %0d express %0d", cycle,
               u_dut.g_dest[0].g_port.u_port.backlog_all,
               u_dut.g_dest[0].g_port.u_port.backlog_express,
               backlog_express + backlog_preemptable, backlog_express);
      fail("backlog");
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (slope[c] != 0 && longint'($signed(
              u_dut.g_dest[0].g_port.u_port.credit[c]
          )) != credit[c]) begin
        $display("cycle %0d class %0d credit %0d expected %0d", cycle, c,
                 $signed(u_dut.g_dest[0].g_port.u_port.credit[c]), credit[c]);
        fail("credit");
      end
    end

    if (u_dut.gate_states[0] !== gates) begin
      $display("cycle %0d t %0d port 0 gates %h expected %h", cycle, t, u_dut.gate_states[0],
               gates);
      fail("gate states of port 0");
    end
    if (u_dut.gate_states[1] !== states_at(1, t)) fail("gate states of port 1");
    hold_now = hold_at(0, t);
    if (hold[0] !== hold_now) begin
      $display("cycle %0d t %0d port 0 hold %b expected %b", cycle, t, hold[0], hold_now);
      fail("hold of port 0");
    end

    preemptable = active_used ? ~express_used : '0;
    held = pstate.state[0].held_rest;
    settled = tracked[0] & tracked[1] & tracked[2];
    tolerant = cycle < tolerant_until;

    for (int c = 0; c < NumClasses; c++) begin
      bit fits;
      bit shaper_ok;
      bit elig_ok;
      longint unsigned left;
      tick_t since;
      allowed[c] = 1'b0;
      if (head_valid[c] && settled[c] && gates[c]) begin
        left = horizon_left(c, t);
        fits = (preemptable[c] ? backlog_all_before : backlog_express_before) +
            guard_bytes(queue[c][0], preemptable[c], preemptable != '0) <= left + left / 4;
        shaper_ok = slope[c] == 0 || (credit[c] >= 0 && !(charge_pending[0] &&
            charge_class[0] == c) && !(charge_pending[1] && charge_class[1] == c));
        since = time_base.tick - queue[c][0].elig;
        elig_ok = !since[TickW-1];
        allowed[c] = fits && shaper_ok && elig_ok && !(preemptable[c] && held);
        if (fits && shaper_ok && elig_ok && preemptable[c] && held) held_waits++;
        if (!fits) guard_waits++;
        if (!shaper_ok) credit_waits++;
        if (!elig_ok) elig_waits++;
      end
    end

    mask[0] = allowed & ~preemptable;
    mask[1] = allowed & preemptable;
    for (int k = 0; k < 2; k++) begin
      pick[k]  = highest(mask[k]);
      ready[k] = (pick[k] >= 0) && reader_idle[k] && issued_last == 2'b00 &&
          !((k == 1) ? change_waiting : express_stopped);
    end

    chosen = -1;
    context_of = 0;
    if (egress[0].deq_valid) begin
      chosen = egress[0].deq_class;
      context_of = egress[0].deq_preemptable ? 1 : 0;
    end
    if (!tolerant) begin
      if (egress[0].deq_valid !== (|ready)) begin
        $display("cycle %0d t %0d deq_valid %b expected %b allowed %b", cycle, t,
                 egress[0].deq_valid, |ready, allowed);
        $display("class %0d, backlog %0d express %0d, model %0d express %0d, heads %b settled %b gates %b",
                 egress[0].deq_class, u_dut.g_dest[0].g_port.u_port.backlog_all,
                 u_dut.g_dest[0].g_port.u_port.backlog_express, backlog_all_before,
                 backlog_express_before, head_valid, settled, gates);
        $display("model tracked %b %b %b, dut %b %b %b, queue %0d, idle %b",
                 tracked[0], tracked[1], tracked[2], u_dut.g_dest[0].u_select.tracked,
                 u_dut.g_dest[0].g_port.u_port.tracked_1, u_dut.g_dest[0].g_port.u_port.tracked_2,
                 queue[0].size(), reader_idle);
        fail("selection");
      end
      if (|ready && (context_of != (ready[0] ? 0 : 1) || chosen != pick[ready[0]?0 : 1])) begin
        fail("selected class or context");
      end
    end else if (chosen >= 0) begin
      tolerated++;
      if (!allowed[chosen] || !reader_idle[context_of] || issued_last != 2'b00 ||
          preemptable[chosen] != (context_of == 1)) begin
        fail("selection that the rules do not allow");
      end
    end

    // Shaper credits of this cycle
    for (int c = 0; c < NumClasses; c++) begin
      bit charged;
      charged = 0;
      if (slope[c] == 0) begin
        credit[c] = 0;
        continue;
      end
      for (int k = 0; k < 2; k++) begin
        if (charge_pending[k] && charge_class[k] == c && copy_end[k] && copy_len[k] != 0) begin
          credit[c] -= longint'(sent_length(
              copy_len[k],
              charge_frame[k].vlan_valid,
              charge_frame[k].untag,
              charge_frame[k].rtag_op,
              charge_frame[k].l2_len
          ) + 24) * 8 * 65536;
          charged = 1;
          unknown_charges++;
        end
      end
      if (chosen == c && queue[c][0].known) begin
        credit[c] -= longint'(wire_bytes(queue[c][0])) * 8 * 65536;
      end else
      if (charged) begin
      end else
      if (!gates[c]) begin
      end else if (head_valid[c] || sending[c] > 0 || credit[c] < 0) begin
        credit[c] += 32 * slope[c];
        if (credit[c] > 64'sh7FFF_FFFF) credit[c] = 64'sh7FFF_FFFF;
      end else begin
        credit[c] = 0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (copy_end[k]) charge_pending[k] = 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      sending[c] = (sending[c] > 4) ? sending[c] - 4 : 0;
    end
    if (chosen >= 0) begin
      sending[chosen] = (context_of == 1 ? backlog_all_before : backlog_express_before) +
          wire_bytes(queue[chosen][0]) - 4;
    end

    // Preemption state between frames
    // The guard band terms of the next two cycles were formed with the
    // contexts from before a change, so those cycles are only checked to
    // follow the rules
    begin
      logic [NumClasses-1:0] preemptable_next;
      preemptable_next = preempt_active ? ~express_class : '0;
      change_waiting = !(reader_idle == 2'b11 && issued_last == 2'b00 && !issued_before &&
                         !egress[0].deq_valid) && preemptable_next != preemptable;
      express_stopped = change_waiting && reader_idle[1];
    end
    if (reader_idle == 2'b11 && issued_last == 2'b00 && !issued_before && !egress[0].deq_valid) begin
      if (active_used != preempt_active || (preempt_active && express_used != express_class)) begin
        tolerant_until = cycle + 3;
      end
      active_used  = preempt_active;
      express_used = express_class;
    end
    issued_before = |issued_last;
    issued_last = '0;

    // Backlog, tracking and the selection itself
    // The preemptable part takes what the express part leaves of the 4
    // bytes, and nothing while hold is high or was high in the 8 cycles before
    backlog_all_before = backlog_express + backlog_preemptable;
    backlog_express_before = backlog_express;
    preemptable_before = backlog_preemptable;
    taken = (backlog_express > 4) ? 4 : backlog_express;
    backlog_express -= taken;
    if (!hold_now && hold_recent == '0) begin
      backlog_preemptable = (backlog_preemptable > 4 - taken) ? backlog_preemptable - (4 - taken) : 0;
    end
    // A rise of hold and an express selection each cut the preemptable
    // frame on the wire, and one cycle adds the 24 bytes of a cut once
    if (preemptable_before != 0 && ((hold_now && !hold_recent[0]) ||
                                    (chosen >= 0 && context_of == 0 && backlog_express_before == 0 &&
                                     pstate.state[0].tx_active))) begin
      backlog_preemptable = add_clamped(backlog_preemptable, 24);
      if (hold_now && !hold_recent[0]) hold_cuts++;
      else express_cuts++;
    end
    // A found length takes the excess over the maximum frame off its part
    // in the next cycle without a request, express first, down to zero
    if (chosen < 0 && (trim_pending[0] || trim_pending[1])) begin
      if (trim_pending[0]) begin
        backlog_express = (backlog_express > trim_amount[0]) ? backlog_express - trim_amount[0] : 0;
        trim_pending[0] = 0;
      end else begin
        backlog_preemptable = (backlog_preemptable > trim_amount[1]) ?
            backlog_preemptable - trim_amount[1] : 0;
        trim_pending[1] = 0;
      end
      trims++;
    end
    for (int k = 0; k < 2; k++) begin
      if (length_found[k] && length_open[k]) begin
        trim_pending[k] = 1;
        trim_amount[k] = MaxFrame - 4 - sent_length(
            found_length[k],
            open_frame[k].vlan_valid,
            open_frame[k].untag,
            open_frame[k].rtag_op,
            open_frame[k].l2_len
        );
        if (trim_amount[k] < 0) trim_amount[k] = 0;
      end
      if (length_found[k] || copy_end[k]) length_open[k] = 0;
    end

    hold_recent = {hold_recent[6:0], hold_now};
    tracked[2]  = tracked[1];
    tracked[1]  = tracked[0];
    tracked[0]  = tracked[0] | head_valid;
    if (chosen >= 0) begin
      picked_class = chosen;
      picked_at = t;
      selections++;
      if (context_of == 1) preemptable_picks++;
      if (!pstate.state[0].tx_active) begin
        discards++;
      end else if (context_of == 0) begin
        backlog_express = add_clamped(backlog_express, wire_bytes(queue[chosen][0]));
      end else begin
        backlog_preemptable = add_clamped(backlog_preemptable, wire_bytes(queue[chosen][0]));
      end
      if (pstate.state[0].tx_active && !queue[chosen][0].known) begin
        length_open[context_of] = 1;
        open_frame[context_of]  = queue[chosen][0];
      end
      if (!queue[chosen][0].known && slope[chosen] != 0) begin
        charge_pending[context_of] = 1;
        charge_class[context_of]   = chosen;
        charge_frame[context_of]   = queue[chosen][0];
      end
      issued_last[context_of] = 1'b1;
      tracked[0][chosen] = 1'b0;
      in_reader[context_of] = queue[chosen][0];
      reader_has[context_of] = 1;
      idle_delay[context_of] = 1;
      busy_left[context_of] = paced_readers ? (sent_length(
          queue[chosen][0].len,
          queue[chosen][0].vlan_valid,
          queue[chosen][0].untag,
          queue[chosen][0].rtag_op,
          queue[chosen][0].l2_len
      ) + 24) / 4 : $urandom_range(3, 24);
      // Mostly before the end, sometimes with it
      found_left[context_of] = ($urandom_range(0, 9) == 0) ? 0 :
          $urandom_range(1, busy_left[context_of] - 1);
      queue_pop[chosen] = 1;
    end

  endtask

  // CQF steering on port 1, classes 2 and 3

  bit cqf_state;
  tick_t cqf_tick;
  beat_t beats_sent[$];
  int beats_cycle[$];
  int steered[2];
  bit cqf_send;

  task automatic cqf_cycle();
    logic [NumClasses-1:0] states;
    beat_t beat;
    beat_t expected;

    // Pipeline output, seven cycles after its input
    if (beat_out.valid) begin
      if (beats_sent.size() == 0) fail("beat out of nowhere");
      if (cycle - beats_cycle[0] != 7) fail("beat latency");
      expected = beats_sent.pop_front();
      void'(beats_cycle.pop_front());
      if (beat_out.beat.frame.tclass !== expected.frame.tclass) begin
        $display("cycle %0d tclass %h expected %h", cycle, beat_out.beat.frame.tclass,
                 expected.frame.tclass);
        fail("CQF steering");
      end
    end

    beat_in.valid = 1'b0;
    if (cqf_send && cycle % 2 == 0 && $urandom_range(0, 2) == 0) begin
      bit open_then;
      tick_t since;
      beat = '0;
      beat.frame.prio = 3'($urandom_range(0, 7));
      beat.frame.cap.tick = time_base.tick - tick_t'($urandom_range(0, 400));
      expected = beat;
      for (int p = 0; p < NumPorts; p++) expected.frame.tclass[3*p+:3] = beat.frame.prio;
      since = beat.frame.cap.tick - cqf_tick;
      open_then = since[TickW-1] ? !cqf_state : cqf_state;
      if (beat.frame.prio == 3'd2 || beat.frame.prio == 3'd3) begin
        expected.frame.tclass[5:3] = open_then ? 3'd3 : 3'd2;
        steered[open_then]++;
      end
      expected.frame.elig = time_base.tick;
      beat_in.valid = 1'b1;
      beat_in.beat = beat;
      beats_sent.push_back(expected);
      beats_cycle.push_back(cycle);
    end

    // History of gate 2, from the model's own timeline
    states = states_at(1, time_base.phc_ns);
    if (states[2] != cqf_state) begin
      cqf_state = states[2];
      cqf_tick  = time_base.tick;
    end
  endtask

  // Hold on port 0

  // Cycles without the model, while the port settles
  task automatic settle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive_heads();
      drive_readers();
      cqf_cycle();
    end
  endtask

  // PHC times between which the MAC reports a held rest in the directed case
  longint unsigned held_from_ns;
  longint unsigned held_to_ns;

  task automatic model_until(input longint unsigned until_ns);
    while (time_base.phc_ns < until_ns) begin
      @(negedge clk);
      pstate.state[0].held_rest = time_base.phc_ns >= held_from_ns && time_base.phc_ns < held_to_ns;
      drive_heads();
      drive_readers();
      cqf_cycle();
      #1;
      model_cycle();
    end
  endtask

  function automatic frame_t plain_frame(input int len);
    frame_t frame;
    frame.len = len;
    frame.known = 1;
    frame.vlan_valid = 1;
    frame.untag = 0;
    frame.rtag_op = RTAG_KEEP;
    frame.l2_len = 14;
    frame.elig = time_base.tick - tick_t'(10);
    frame.cell_number = next_cell++;
    return frame;
  endfunction

  // Entry 0 holds and opens express class 7 for 2,000 ns, entry 1 releases
  // and opens classes 0 and 1 for 600 ns. A class 0 frame of 1,500 bytes
  // starts when they open and is cut by hold with about 800 bytes to go.
  // A class 1 frame of 1,000 bytes waiting at the release needs 0.8 x
  // (800 + 76) ns, more than the 600 ns of its window, so it may start only
  // in the window after, once the rest has drained. The MAC is made to
  // report the held rest from 40 ns after the first cut until 200 ns into
  // that window, as a rest longer than the backlog would, and the class 1
  // frame must wait for it.
  task automatic hold_case();
    longint unsigned base;
    longint unsigned first_at;

    preempt_active = 1;
    express_class = 8'h80;
    pstate.state[0].preempt_active = 1'b1;
    cfg.port_cfg[0].express_class = 8'h80;
    // Beats kept entering while the random phase was checked, so the
    // pipeline is emptied before its outputs are compared again
    cqf_send = 0;
    beat_in.valid = 1'b0;
    repeat (10) @(negedge clk);
    beats_sent.delete();
    beats_cycle.delete();
    settle(12_000);
    base = time_base.phc_ns + 64'd20_000;
    program_list(0, 8'h80, 8'h03, 2000, 600, base, 2'd1, 2'd2);
    while (time_base.phc_ns < base + 64'd500) settle(1);

    // The port is idle and every credit has settled at zero
    backlog_express = 0;
    backlog_preemptable = 0;
    backlog_all_before = 0;
    backlog_express_before = 0;
    hold_recent = '1;
    for (int c = 0; c < NumClasses; c++) begin
      credit[c]  = 0;
      sending[c] = 0;
    end
    charge_pending = '{0, 0};
    length_open = '{0, 0};
    trim_pending = '{0, 0};
    tracked = '{default: '0};
    issued_last = '0;
    issued_before = 0;
    active_used = 1;
    express_used = 8'h80;
    change_waiting = 0;
    express_stopped = 0;
    tolerant_until = 0;
    picked_class = -1;
    cqf_send = 1;

    held_from_ns = base + 64'd2640;
    held_to_ns = base + 64'd7400;
    queue[0].push_back(plain_frame(1500));
    model_until(base + 64'd2600);
    if (picked_class != 0 || picked_at < base + 64'd2000)
      fail("hold case: class 0 frame not started");
    first_at = picked_at;
    queue[1].push_back(plain_frame(1000));
    model_until(base + 64'd3 * 64'd2600);
    if (picked_class != 1) fail("hold case: class 1 frame never started");
    $display("hold case: class 0 frame at %0d ns, class 1 frame at %0d ns into the list, %0d cuts",
             first_at - base, picked_at - base, hold_cuts);
    if (picked_at < base + 64'd7200)
      fail("hold case: class 1 frame started in the window after the cut");
    if (picked_at < held_to_ns) fail("hold case: class 1 frame started while the MAC held a rest");
    held_from_ns = '1;
    held_to_ns = '0;
    if (hold_cuts == 0) fail("hold case: no cut counted");
    for (int c = 0; c < NumClasses; c++) queue[c].delete();
    head_valid = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reg_expect(16'h0080 + 16'(4 * c), 32'd0, "overrun counter after the hold case");
    end
  endtask

  // Transmit reset of port 0. Entry 0 releases hold and opens every class
  // for 4,000 ns, and entry 1 closes them for 1,000 ns. Class 0 frames of
  // 1,500 bytes wait throughout. The transmit side is down from 100 ns
  // before a cycle to 2,200 ns into it, and the copies selected meanwhile
  // are discarded and add nothing to the backlog. The frame selected after the reset then needs only
  // 0.8 x 1,512 ns of the 1,800 ns left in the window. Had the discards
  // counted, the backlog would hold tens of kilobytes and wrap.
  task automatic tx_reset_case();
    longint unsigned base;
    longint unsigned cycle_at;
    int discards_before;
    int selections_before;

    preempt_active = 0;
    express_class = '1;
    pstate.state[0].preempt_active = 1'b0;
    cfg.port_cfg[0].express_class = '1;
    cqf_send = 0;
    beat_in.valid = 1'b0;
    repeat (10) @(negedge clk);
    beats_sent.delete();
    beats_cycle.delete();
    settle(200);
    base = time_base.phc_ns + 64'd20_000;
    program_list(0, 8'hFF, 8'h00, 4000, 1000, base, 2'd2, 2'd0);
    while (time_base.phc_ns < base + 64'd4500) settle(1);

    backlog_express = 0;
    backlog_preemptable = 0;
    backlog_all_before = 0;
    backlog_express_before = 0;
    hold_recent = '0;
    for (int c = 0; c < NumClasses; c++) begin
      credit[c]  = 0;
      sending[c] = 0;
    end
    charge_pending = '{0, 0};
    length_open = '{0, 0};
    trim_pending = '{0, 0};
    tracked = '{default: '0};
    issued_last = '0;
    issued_before = 0;
    active_used = 0;
    express_used = '1;
    change_waiting = 0;
    express_stopped = 0;
    tolerant_until = 0;
    picked_class = -1;
    cqf_send = 1;

    for (int k = 0; k < 400; k++) queue[0].push_back(plain_frame(1500));
    cycle_at = base + 64'd5000;
    discards_before = discards;
    model_until(cycle_at - 64'd100);
    // The transmit side goes down in the cycle after a selection, so that
    // copy was counted and its bytes drain while the port is down
    selections_before = selections;
    while (selections == selections_before) model_until(time_base.phc_ns + 64'd1);
    if (backlog_express < 1524) fail("transmit reset case: copy selected before the reset not counted");
    pstate.state[0].tx_active = 1'b0;
    model_until(cycle_at + 64'd2200);
    pstate.state[0].tx_active = 1'b1;
    picked_class = -1;
    model_until(cycle_at + 64'd2300);
    $display("transmit reset case: %0d copies discarded, class %0d selected %0d ns into the cycle",
             discards - discards_before, picked_class, picked_at - cycle_at);
    if (discards - discards_before < 30) fail("transmit reset case: too few discards");
    if (picked_class != 0) fail("transmit reset case: no selection after the reset");
    model_until(cycle_at + 64'd12_000);
    for (int c = 0; c < NumClasses; c++) queue[c].delete();
    head_valid = '0;
    settle(4);
    for (int c = 0; c < NumClasses; c++) begin
      reg_expect(16'h0080 + 16'(4 * c), 32'd0, "overrun counter after the transmit reset case");
    end
  endtask

  // Scheduled frame behind cut-through copies. Entry 0 opens a stream class
  // for 3,000 ns and entry 1 opens it and a higher scheduled class for
  // 1,600 ns. The stream class is kept fed with 64 to 200-byte copies of
  // unknown length, and the readers take as long as the wire, as in the
  // bridge. A scheduled frame of 1,500 bytes waits for the window of the
  // third cycle. Each stream copy is trimmed to its own wire bytes once its
  // length is found, so the scheduled frame fits behind the copy in flight.
  // Untrimmed, the copies would hold about 1,300 bytes each and the frame
  // would miss its window. The earlier cases emptied their queues without
  // a dequeue, which leaves the selector's length copy of those heads in
  // place, so the case begins with a reset.
  task automatic cut_through_case();
    longint unsigned base;
    longint unsigned window_at;
    longint unsigned scheduled_at;
    bit queued_scheduled;
    int trims_before;
    int stream_class;
    int scheduled_class;

    preempt_active = 0;
    express_class = '1;
    pstate.state[0].preempt_active = 1'b0;
    cfg.port_cfg[0].express_class = '1;
    cqf_send = 0;
    beat_in.valid = 1'b0;
    repeat (10) @(negedge clk);
    beats_sent.delete();
    beats_cycle.delete();
    settle(200);
    rst = 1'b1;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    while (init_busy) @(negedge clk);
    for (int c = 0; c < NumClasses; c++) slope[c] = 0;
    list_start[1] = '1;
    stream_class = 2;
    scheduled_class = 6;
    base = time_base.phc_ns + 64'd20_000;
    program_list(0, 8'(1 << stream_class), 8'((1 << stream_class) | (1 << scheduled_class)), 3000,
                 1600, base);
    while (time_base.phc_ns < base + 64'd500) settle(1);

    backlog_express = 0;
    backlog_preemptable = 0;
    backlog_all_before = 0;
    backlog_express_before = 0;
    hold_recent = '0;
    for (int c = 0; c < NumClasses; c++) begin
      credit[c]  = 0;
      sending[c] = 0;
    end
    charge_pending = '{0, 0};
    length_open = '{0, 0};
    trim_pending = '{0, 0};
    tracked = '{default: '0};
    issued_last = '0;
    issued_before = 0;
    active_used = 0;
    express_used = '1;
    change_waiting = 0;
    express_stopped = 0;
    tolerant_until = 0;
    picked_class = -1;
    cqf_send = 0;
    paced_readers = 1;
    trims_before = trims;

    window_at = base + 64'd2 * 64'd4600 + 64'd3000;
    queued_scheduled = 0;
    scheduled_at = 0;
    while (time_base.phc_ns < window_at + 64'd2000) begin
      @(negedge clk);
      if (queue[stream_class].size() < 3) begin
        frame_t frame;
        frame = plain_frame($urandom_range(64, 200));
        frame.known = 0;
        queue[stream_class].push_back(frame);
      end
      if (!queued_scheduled && time_base.phc_ns >= window_at - 64'd2000) begin
        queue[scheduled_class].push_back(plain_frame(1500));
        queued_scheduled = 1;
      end
      drive_heads();
      drive_readers();
      cqf_cycle();
      #1;
      model_cycle();
      if (picked_class == scheduled_class && scheduled_at == 0) scheduled_at = picked_at;
    end
    $display("cut-through case: stream class %0d, class %0d selected %0d ns into its window, %0d trims",
             stream_class, scheduled_class, scheduled_at - window_at, trims - trims_before);
    if (scheduled_at < window_at || scheduled_at >= window_at + 64'd1600) begin
      fail("cut-through case: scheduled frame not selected in its window");
    end
    paced_readers = 0;
    for (int c = 0; c < NumClasses; c++) queue[c].delete();
    head_valid = '0;
    settle(400);
    for (int c = 0; c < NumClasses; c++) begin
      reg_expect(16'h0080 + 16'(4 * c), 32'd0, "overrun counter after the cut-through case");
    end
  endtask

  // Backlog saturation. Entry 0 opens classes 2 and 6 for 30,000 ns and
  // entry 1 class 2 alone for 50,000 ns. Class 2 is fed with copies of
  // 1,500-byte frames that ended bad, which their readers discard within a
  // few cycles but which count 1,524 bytes each, so the backlog reaches
  // 65,535 about 2 us into entry 0. Class 2 keeps fitting there, because
  // its horizon is the cycle end. After three adds at the limit the feed
  // stops and a 1,500-byte class 6 frame is queued. A wrapped backlog would
  // hold less than the bytes cut off by the limit and let it start at once.
  // Held at the limit, the backlog drains at the pace of the horizon, so
  // the frame must wait for the next window and start as it opens. The
  // backlog is compared with the model in every cycle.
  task automatic saturation_case();
    longint unsigned base;
    longint unsigned window_at;
    longint unsigned queued_at;
    longint unsigned drained_at;
    longint unsigned left;
    int saturated_before;
    int stream_class;
    int scheduled_class;

    preempt_active = 0;
    express_class = '1;
    pstate.state[0].preempt_active = 1'b0;
    cfg.port_cfg[0].express_class = '1;
    cqf_send = 0;
    beat_in.valid = 1'b0;
    repeat (10) @(negedge clk);
    beats_sent.delete();
    beats_cycle.delete();
    settle(400);
    rst = 1'b1;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    while (init_busy) @(negedge clk);
    list_start[1] = '1;
    stream_class = 2;
    scheduled_class = 6;
    base = time_base.phc_ns + 64'd20_000;
    program_list(0, 8'((1 << stream_class) | (1 << scheduled_class)), 8'(1 << stream_class),
                 30_000, 50_000, base);
    while (time_base.phc_ns < base + 64'd500) settle(1);

    backlog_express = 0;
    backlog_preemptable = 0;
    backlog_all_before = 0;
    backlog_express_before = 0;
    hold_recent = '0;
    for (int c = 0; c < NumClasses; c++) begin
      credit[c]  = 0;
      sending[c] = 0;
    end
    charge_pending = '{0, 0};
    length_open = '{0, 0};
    trim_pending = '{0, 0};
    tracked = '{default: '0};
    issued_last = '0;
    issued_before = 0;
    active_used = 0;
    express_used = '1;
    change_waiting = 0;
    express_stopped = 0;
    tolerant_until = 0;
    picked_class = -1;
    check_backlog = 1;

    // Fill up to the limit
    saturated_before = saturated_adds;
    clamped_bytes = 0;
    while (saturated_adds - saturated_before < 3) begin
      if (time_base.phc_ns > base + 64'd10_000) fail("saturation case: backlog not saturated");
      if (queue[stream_class].size() < 2) queue[stream_class].push_back(plain_frame(1500));
      model_until(time_base.phc_ns + 64'd1);
    end
    while (queue[stream_class].size() != 0) model_until(time_base.phc_ns + 64'd1);

    // Class 6 behind the saturated backlog
    queued_at = time_base.phc_ns;
    left = horizon_left(scheduled_class, queued_at);
    if (backlog_express + 1512 <= left + left / 4) fail("saturation case: class 6 fits at once");
    if (left + left / 4 < clamped_bytes + 1512)
      fail("saturation case: a wrapped backlog would not let class 6 fit");
    queue[scheduled_class].push_back(plain_frame(1500));
    window_at = base + 64'd80_000;
    drained_at = 0;
    picked_class = -1;
    while (picked_class != scheduled_class && time_base.phc_ns < window_at + 64'd2000) begin
      model_until(time_base.phc_ns + 64'd1);
      if (backlog_express == 0 && drained_at == 0) drained_at = time_base.phc_ns;
    end
    $display("saturation case: %0d adds at the limit cut off %0d bytes, drained %0d ns after class 6 was queued, class 6 selected %0d ns into its next window",
             saturated_adds - saturated_before, clamped_bytes, drained_at - queued_at,
             picked_at - window_at);
    if (picked_class != scheduled_class) fail("saturation case: class 6 never selected");
    if (picked_at < window_at) fail("saturation case: class 6 started behind a saturated backlog");
    if (picked_at >= window_at + 64'd100) fail("saturation case: class 6 late in its next window");
    if (drained_at == 0 || drained_at > window_at) fail("saturation case: backlog did not drain");
    check_backlog = 0;
    for (int c = 0; c < NumClasses; c++) queue[c].delete();
    head_valid = '0;
    settle(400);
    for (int c = 0; c < NumClasses; c++) begin
      reg_expect(16'h0080 + 16'(4 * c), 32'd0, "overrun counter after the saturation case");
    end
  endtask

  // Test

  initial begin
    logic [31:0] rdata;
    logic err;
    longint unsigned base;
    logic [7:0] second_states;

    rst = 1'b1;
    ahead_ns = 64'd7_000_000_000;
    ahead_frac = 0;
    step_request = 1'b0;
    beat_in.valid = 1'b0;
    beat_in.beat = '0;
    eof.valid = 1'b0;
    eof.eof = '0;
    cfg.global_cfg = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    preempt_active = 0;
    express_class = '1;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].tx_enable = 1'b1;
      cfg.port_cfg[p].max_frame_len = (LenW + 1)'(MaxFrame);
      cfg.port_cfg[p].express_class = '1;
      pstate.state[p] = '0;
      pstate.state[p].tx_active = 1'b1;
      pstate.state[p].tx_idle = 2'b11;
      list_start[p%2] = '1;
    end
    head_valid = '0;
    reader_idle = 2'b11;
    copy_end = '0;
    copy_len = '{default: '0};
    length_found = '0;
    found_length = '{default: '0};
    for (int c = 0; c < NumClasses; c++) begin
      head[c] = '0;
      credit[c] = 0;
      sending[c] = 0;
      slope[c] = 0;
      queue_pop[c] = 0;
    end
    list_start[0] = '1;
    list_start[1] = '1;
    list_cycle = '{1, 1};
    list_interval0 = '{1, 1};
    backlog_express = 0;
    backlog_preemptable = 0;
    backlog_all_before = 0;
    backlog_express_before = 0;
    hold_recent = '0;
    hold_cuts = 0;
    express_cuts = 0;
    held_waits = 0;
    discards = 0;
    add_frag_size = 0;
    held_left = 0;
    held_from_ns = '1;
    held_to_ns = '0;
    list_operation0 = '{2'd0, 2'd0};
    list_operation1 = '{2'd0, 2'd0};
    charge_pending = '{0, 0};
    length_open = '{0, 0};
    trim_pending = '{0, 0};
    tracked = '{default: '0};
    issued_last = '0;
    issued_before = 0;
    active_used = 0;
    express_used = '1;
    change_waiting = 0;
    express_stopped = 0;
    busy_left = '{0, 0};
    found_left = '{0, 0};
    paced_readers = 0;
    trims = 0;
    saturated_adds = 0;
    clamped_bytes = 0;
    check_backlog = 0;
    idle_delay = '{0, 0};
    reader_has = '{0, 0};
    next_cell = 1;
    tolerant_until = 0;
    cqf_state = 1;
    cqf_tick = '0;
    steered = '{0, 0};
    cqf_send = 1;
    // The time base's delay line fills during reset
    repeat (8) @(negedge clk);
    rst = 1'b0;

    // Reset values and refused writes
    reg_expect(16'h0800, 32'd125_000, "class A interval after reset");
    reg_expect(16'h0804, 32'd250_000, "class B interval after reset");
    reg_expect(16'h0010, 32'd1_000_000, "administrative cycle after reset");
    reg_expect(16'h0018, 32'd1, "administrative length after reset");
    reg_expect(16'h004C, 32'h0000_00FF, "gate status after reset");
    reg_expect(16'h0004, 32'h0, "list control after reset");
    reg_refused(16'h0010, 32'd127, "cycle time below 128");
    reg_refused(16'h0018, 32'd0, "list length 0");
    reg_refused(16'h0018, 32'(Entries + 1), "list length above the list size");
    reg_refused(16'h8000, 32'h0000_0300, "entry operation 3");
    reg_refused(16'h8004, 32'd63, "entry interval below 64");
    reg_refused(16'h8804, 32'd100, "write to the operational list");
    reg_refused(16'h0048, 32'h0000_0221, "CQF pair of one class");
    reg_refused(16'h0040, 32'h0001_0000, "hold advance above 16 bits");
    reg_write(16'h0060, 32'd30_000);
    reg_write(16'h0064, 32'd19_152);
    reg_refused(16'h0068, 32'd1, "idle slopes above 75 %");
    reg_refused(16'h0064, 32'd19_153, "idle slope raised above 75 %");
    reg_write(16'h0060, 32'd0);
    reg_write(16'h0064, 32'd0);

    // Lists: port 0 all open then a set that is random below class 4, port 1
    // alternating CQF gates 2 and 3. The change time is in the future, so it
    // is the base.
    // The second entry of port 0 closes classes 4, 6 and 7 and opens the
    // shaped class 5, with at least one class below 4 open. Otherwise the
    // express classes fill the backlog for the whole cycle while preemption
    // is active, and a draw that leaves them open starves the preemptable
    // context and the unknown-length charges that the run must reach.
    base = time_base.phc_ns + 64'd40_000;
    second_states = 8'h20 | 8'($urandom_range(1, 15));
    program_list(0, 8'hFF, second_states, 2600, 1400, base);
    reg_refused(16'h0004, 32'd1, "arm while pending");
    reg_refused(16'h0010, 32'd4000, "administrative write while pending");
    reg_refused(16'h8004, 32'd100, "list write while pending");
    program_list(1, 8'hFB, 8'hF7, 2000, 2000, base + 64'd1000);
    reg_write(16'h0148, 32'h0000_0321);
    do reg_access(1'b0, 16'h0004, '0, rdata, err); while (!rdata[1]);
    reg_expect(16'h0034, base[31:0], "change time, low word");
    reg_expect(16'h0038, base[63:32], "change time, high word");

    // Shaped classes 5 and 6
    reg_write(16'h0074, 32'd6000);
    slope[5] = 6000;
    reg_write(16'h0078, 32'd20_000);
    slope[6]   = 20_000;

    // Traffic, across the change and on through the cycles
    traffic_on = 1;
    for (int n = 0; n < Cycles; n++) begin
      @(negedge clk);
      if (time_base.phc_ns + 64'd10 >= base && time_base.phc_ns < base + 64'd64 &&
          tolerant_until < cycle) begin
        tolerant_until = cycle + Tolerance;
      end
      if (n == Cycles / 3 || n == 2 * Cycles / 3) begin
        preempt_active = !preempt_active;
        express_class = 8'hF0;
        pstate.state[0].preempt_active = preempt_active;
        cfg.port_cfg[0].express_class = express_class;
      end
      // addFragSize while preemption is active. The guard band bytes follow
      // it two cycles later.
      if (n == Cycles / 3 || n == Cycles / 2 || n == 7 * Cycles / 12 || n == 2 * Cycles / 3) begin
        add_frag_size = (n == Cycles / 3) ? 1 : (n == Cycles / 2) ? 3 : (n == 7 * Cycles / 12) ? 2 : 0;
        cfg.port_cfg[0].add_frag_size = 2'(add_frag_size);
        if (tolerant_until < cycle + 3) tolerant_until = cycle + 3;
      end
      // The MAC holding the rest of a frame cut by hold, at random
      if (held_left > 0) begin
        held_left--;
      end else if (preempt_active && $urandom_range(0, 1999) == 0) begin
        held_left = $urandom_range(20, 400);
      end
      pstate.state[0].held_rest = held_left > 0;
      if ($urandom_range(0, 99) < 35) enqueue_random();
      drive_heads();
      drive_readers();
      cqf_cycle();
      #1;
      model_cycle();
    end

    // Drain, then counters and status
    for (int c = 0; c < NumClasses; c++) queue[c].delete();
    repeat (2) begin
      @(negedge clk);
      drive_heads();
      drive_readers();
      #1;
    end
    head_valid = '0;
    for (int c = 0; c < NumClasses; c++) begin
      reg_expect(16'h0080 + 16'(4 * c), 32'd0, "overrun counter");
    end
    reg_expect(16'h8808, {24'd0, list_states1[0]}, "operational entry read back");
    reg_expect(16'h0030, 32'd2, "operational length");
    reg_expect(16'h0020, base[31:0], "operational base, low word");
    reg_expect(16'h0024, base[63:32], "operational base, high word");

    // Hold and the rest of a cut frame
    hold_case();

    // Discards under a transmit reset
    tx_reset_case();

    // A step while a change is pending counts an error and raises irq
    program_list(0, 8'hFF, 8'h0F, 3000, 1000, time_base.phc_ns + 64'd100_000);
    fork
      begin
        @(negedge clk);
        step_delta   = 64'sd5000;
        step_request = 1'b1;
      end
      begin
        int waited;
        waited = 0;
        while (!irq && waited < 200) begin
          @(posedge clk);
          waited++;
        end
        if (!irq) fail("no interrupt for a step while a change was pending");
      end
    join
    reg_expect(16'h003C, 32'd1, "change error counter");

    // Scheduled frame behind trimmed cut-through copies
    cut_through_case();

    // Saturated backlog ahead of a scheduled frame
    saturation_case();

    $display("%0d selections (%0d preemptable), waits: %0d guard band, %0d credit, %0d eligibility",
             selections, preemptable_picks, guard_waits, credit_waits, elig_waits);
    $display("%0d charges at the end of unknown frames, %0d selections near the change",
             unknown_charges, tolerated);
    $display("%0d backlog trims of copies whose length was found after selection", trims);
    $display("%0d cuts by hold, %0d by express selections, %0d cycles a preemptable head waited for a held rest",
             hold_cuts, express_cuts, held_waits);
    $display("CQF frames steered to class 2: %0d, to class 3: %0d", steered[0], steered[1]);
    if (selections < 1000 || guard_waits < 100 || credit_waits < 100 || elig_waits < 100 ||
        preemptable_picks < 100 || unknown_charges < 10 || steered[0] < 50 || steered[1] < 50 ||
        express_cuts < 20 || held_waits < 100 || trims < 50) begin
      fail("a case of the plan was seldom reached");
    end
    $display("PASS sched_port");
    $finish;
  end

endmodule
