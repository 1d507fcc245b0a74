// Random test of the scheduler's selection and its pipeline stage against models
module tb_sched_select;
  import bf_pkg::*;

  localparam int Cycles = 40000;
  localparam int WatchdogCycles = Cycles + 5000;
  localparam int Stages = 7;
  localparam logic [19:0] SchedBase = 20'h90000;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL sched_select: %s", reason);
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

  // Device under test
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

  bf_sched u_dut (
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

  logic [NumClasses-1:0] head_valid[NumDest];
  logic [1:0] reader_idle[NumDest];
  // Transmit side of each port context: frames given to it that have not
  // yet left the wire. The testbench keeps a count and a random drain time.
  int in_flight[NumPorts][2];
  int drain_at[NumPorts][2];
  logic [NumDest-1:0] deq_valid;
  class_t deq_class[NumDest];
  logic [NumDest-1:0] deq_preemptable;

  for (genvar d = 0; d < NumDest; d++) begin : g_egress
    assign egress[d].head_valid = head_valid[d];
    assign egress[d].reader_idle = reader_idle[d];
    assign egress[d].copy_end = '0;
    assign egress[d].copy_unknown_len = '0;
    assign egress[d].copy_len = '{default: '0};
    assign egress[d].length_found = '0;
    assign egress[d].found_length = '{default: '0};
    assign egress[d].out_valid = 1'b0;
    assign egress[d].out_preemptable = 1'b0;
    assign egress[d].out_entry = '0;
    assign egress[d].out_host = '0;
    assign deq_valid[d] = egress[d].deq_valid;
    assign deq_class[d] = egress[d].deq_class;
    assign deq_preemptable[d] = egress[d].deq_preemptable;
    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      assign egress[d].head[c] = entry_t'({cell_t'(d * 8 + c), ($bits(entry_t) - CellW)'(0)});
    end
  end

  // Register access
  task automatic reg_access(input logic write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = write;
    regs.addr = SchedBase | 20'(offset);
    regs.wdata = data;
    regs.wstrb = 4'hF;
    @(negedge clk);
    regs.req = 1'b0;
    for (int k = 0; k < 10 && !regs.ack; k++) @(negedge clk);
    if (!regs.ack) fail($sformatf("no ack for register 0x%04h", offset));
    rdata = regs.rdata;
    err   = regs.err;
  endtask

  // Model of the class map
  logic [2:0] class_of[NumPorts][NumClasses];

  // Model of selection state. A port's head may start once its length copy
  // has been held for three cycles, and the preemption state is taken over
  // only while both readers and both transmit sides are idle. A takeover
  // that moves a class to the other context is followed by two cycles
  // without a request. While a change that moves a class waits, the
  // preemptable context makes no request, and the express context none from
  // the cycle after the preemptable one is idle.
  logic [1:0] issued_last[NumDest];
  int settle[NumDest];
  logic issued_before[NumDest];
  logic [NumClasses-1:0] tracked[NumDest][3];
  logic active_used[NumPorts];
  logic [NumClasses-1:0] express_used[NumPorts];
  int busy_until[NumDest][2];
  int picks[NumDest][2][NumClasses];
  int idle_blocked;
  int settled_takeovers;
  int waited_cycles;
  int express_while_waiting;
  int longest_wait;
  int wait_start[NumPorts];
  logic waiting[NumPorts];
  logic express_stopped[NumPorts];
  int resets;
  // Ports select only from their 65th cycle out of a core reset, because
  // the MAC copy of tx_enable is not known before (Transmit enable)
  int ports_run_from;
  int reset_read_wait;
  int popped[NumDest];
  int both_ready;

  // Reference pick: highest class among the context's own heads
  function automatic int highest(input logic [NumClasses-1:0] mask);
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (mask[c]) return c;
    end
    return -1;
  endfunction

  // Pipeline model
  beat_t sent[$];
  int sent_cycle[$];
  int beats_checked;

  initial begin
    logic [31:0] rdata;
    logic err;
    logic [31:0] map_word;

    rst = 1'b1;
    beat_in.valid = 1'b0;
    beat_in.beat = '0;
    eof.valid = 1'b0;
    eof.eof = '0;
    time_base.phc_ns = '0;
    time_base.phc_frac = '0;
    time_base.phc_ahead_ns = '0;
    time_base.tick = '0;
    time_base.tick_gray = '0;
    time_base.step = 1'b0;
    cfg.global_cfg = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].tx_enable = 1'b1;
      pstate.state[p] = '0;
      pstate.state[p].tx_idle = 2'b11;
      active_used[p]  = 1'b0;
      express_used[p] = '1;
      waiting[p] = 1'b0;
      express_stopped[p] = 1'b0;
      wait_start[p] = 0;
      in_flight[p] = '{0, 0};
      drain_at[p] = '{0, 0};
    end
    for (int d = 0; d < NumDest; d++) begin
      head_valid[d] = '0;
      reader_idle[d] = 2'b11;
      issued_last[d] = '0;
      issued_before[d] = 1'b0;
      settle[d] = 0;
      tracked[d] = '{default: '0};
      popped[d] = -1;
      busy_until[d][0] = 0;
      busy_until[d][1] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        picks[d][0][c] = 0;
        picks[d][1][c] = 0;
      end
    end
    idle_blocked = 0;
    settled_takeovers = 0;
    waited_cycles = 0;
    express_while_waiting = 0;
    longest_wait = 0;
    resets = 0;
    ports_run_from = 0;
    both_ready = 0;
    beats_checked = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;

    // Identity map after reset, refused accesses, then random maps
    for (int p = 0; p < NumPorts; p++) begin
      reg_access(1'b0, 16'(p * 256), '0, rdata, err);
      if (err || rdata != 32'hFAC688)
        fail($sformatf("port %0d map reads 0x%08h after reset", p, rdata));
    end
    reg_access(1'b1, 16'h0000, 32'h0100_0000, rdata, err);
    if (!err) fail("map write with reserved bits accepted");
    reg_access(1'b0, 16'h0050, '0, rdata, err);
    if (!err) fail("read of an unmapped offset accepted");
    reg_access(1'b0, 16'h0900, '0, rdata, err);
    if (!err) fail("read of an unmapped block accepted");
    for (int p = 0; p < NumPorts; p++) begin
      map_word = '0;
      for (int k = 0; k < NumClasses; k++) begin
        class_of[p][k]   = 3'($urandom_range(NumClasses - 1));
        map_word[3*k+:3] = class_of[p][k];
      end
      reg_access(1'b1, 16'(p * 256), map_word, rdata, err);
      if (err) fail($sformatf("map write of port %0d refused", p));
      reg_access(1'b0, 16'(p * 256), '0, rdata, err);
      if (err || rdata != map_word) fail($sformatf("port %0d map reads 0x%08h", p, rdata));
    end
    while (init_busy) @(negedge clk);
    if (hold != '0 || irq) fail("hold or irq raised");

    for (int t = 0; t < Cycles; t++) begin
      @(negedge clk);

      // Reset in mid-traffic, and a map read in the first cycle after it
      if (t == Cycles / 2) begin
        rst = 1'b1;
        beat_in.valid = 1'b0;
        sent.delete();
        sent_cycle.delete();
        for (int d = 0; d < NumDest; d++) begin
          issued_last[d] = '0;
          issued_before[d] = 1'b0;
          settle[d] = 0;
          tracked[d] = '{default: '0};
          popped[d] = -1;
          busy_until[d][0] = 0;
          busy_until[d][1] = 0;
        end
        for (int p = 0; p < NumPorts; p++) begin
          for (int k = 0; k < NumClasses; k++) class_of[p][k] = 3'(k);
          active_used[p]  = 1'b0;
          express_used[p] = '1;
          waiting[p] = 1'b0;
          express_stopped[p] = 1'b0;
          in_flight[p] = '{0, 0};
        end
        repeat (3) @(negedge clk);
        rst = 1'b0;
        ports_run_from = cycle + 1 + 64;
        #1;
        regs.req  = 1'b1;
        regs.we   = 1'b0;
        regs.addr = SchedBase | 20'h0700;
        resets++;
        reset_read_wait = 0;
      end else if (regs.req && !regs.ack && reset_read_wait < 4) begin
        reset_read_wait++;
      end else if (regs.req) begin
        regs.req = 1'b0;
        if (!regs.ack || regs.err || regs.rdata != 32'hFAC688) begin
          fail("map read in the first cycle after reset");
        end
      end
      time_base.tick = tick_t'(cycle);

      // Pipeline output, seven cycles after its input
      if (beat_out.valid) begin
        beat_t expected;
        if (sent.size() == 0) fail("beat out of nowhere");
        if (cycle - sent_cycle[0] != Stages) begin
          fail($sformatf("beat took %0d cycles", cycle - sent_cycle[0]));
        end
        expected = sent.pop_front();
        void'(sent_cycle.pop_front());
        if (beat_out.beat !== expected) fail("beat differs from the model");
        beats_checked++;
      end

      // New beat every other cycle at most
      beat_in.valid = 1'b0;
      if (cycle % 2 == 0 && $urandom_range(99) < 70) begin
        beat_t beat;
        beat_t expected;
        for (int b = 0; b < $bits(beat_t); b++) beat[b] = 1'($urandom);
        beat.frame.drop = ($urandom_range(3) == 0) ? DROP_METER : DROP_NONE;
        beat.mgmt.table_id = TBL_VLAN;
        beat.mgmt.op = MGMT_READ;
        beat.frame.rtag_op = RTAG_KEEP;
        beat.mgmt_valid = ($urandom_range(4) == 0);
        expected = beat;
        if (!beat.mgmt_valid && beat.frame.drop == DROP_NONE) begin
          for (int p = 0; p < NumPorts; p++) begin
            expected.frame.tclass[3*p+:3] = class_of[p][beat.frame.ipv_valid ? beat.frame.ipv : beat.frame.prio];
          end
          expected.frame.elig = tick_t'(cycle);
        end
        beat_in.valid = 1'b1;
        beat_in.beat  = beat;
        sent.push_back(expected);
        sent_cycle.push_back(cycle);
      end

      // Selection inputs
      if (t % 500 == 0) begin
        for (int p = 0; p < NumPorts; p++) begin
          cfg.port_cfg[p].express_class  = NumClasses'($urandom);
          pstate.state[p].preempt_active = 1'($urandom_range(1));
        end
      end
      for (int d = 0; d < NumDest; d++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if ($urandom_range(99) < 10) head_valid[d][c] = !head_valid[d][c];
        end
        // A popped head is often gone in the next cycle
        if (popped[d] >= 0 && $urandom_range(1) == 0) head_valid[d][popped[d]] = 1'b0;
        for (int k = 0; k < 2; k++) begin
          // The reader's idle bit falls two cycles after a request
          reader_idle[d][k] = (cycle >= busy_until[d][k]) || ($urandom_range(99) < 3);
        end
      end
      // A frame handed on leaves the transmit side after a random time, and
      // the idle bit follows the count
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < 2; k++) begin
          if (in_flight[p][k] > 0 && cycle >= drain_at[p][k]) begin
            in_flight[p][k]--;
            drain_at[p][k] = cycle + $urandom_range(1, 8);
          end
          pstate.state[p].tx_idle[k] = in_flight[p][k] == 0;
        end
      end
      #1;

      // Model selection
      for (int d = 0; d < NumDest; d++) begin
        logic [NumClasses-1:0] preemptable;
        logic [NumClasses-1:0] settled;
        logic [NumClasses-1:0] mask[2];
        logic [1:0] ready;
        int pick[2];
        preemptable = (d < NumPorts && active_used[d]) ? ~express_used[d] : '0;
        settled = (d == HostDest) ? '1 : tracked[d][0] & tracked[d][1] & tracked[d][2];
        if (d < NumPorts && cycle < ports_run_from) settled = '0;
        mask[0] = head_valid[d] & settled & ~preemptable;
        mask[1] = head_valid[d] & settled & preemptable;
        for (int k = 0; k < 2; k++) begin
          bit stopped;
          stopped = 0;
          if (d < NumPorts) stopped = (k == 1) ? waiting[d] : express_stopped[d];
          pick[k] = highest(mask[k]);
          ready[k] = (pick[k] >= 0) && reader_idle[d][k] && issued_last[d] == 2'b00 &&
              settle[d] == 0 && !stopped;
          if (pick[k] >= 0 && !reader_idle[d][k]) idle_blocked++;
        end
        if (d < NumPorts && waiting[d]) begin
          waited_cycles++;
          if (ready[0]) express_while_waiting++;
        end
        if (ready == 2'b11) both_ready++;
        if (deq_valid[d] !== (|ready)) begin
          fail($sformatf(
               "dest %0d cycle %0d: deq_valid %0b, model %0b", d, cycle, deq_valid[d], |ready));
        end
        if (d < NumPorts) begin
          logic [NumClasses-1:0] preemptable_next;
          bit takeover;
          preemptable_next = pstate.state[d].preempt_active ? ~cfg.port_cfg[d].express_class : '0;
          takeover = reader_idle[d] == 2'b11 && pstate.state[d].tx_idle == 2'b11 &&
              issued_last[d] == 2'b00 && !issued_before[d] && !(|ready);
          if (waiting[d] && takeover && cycle - wait_start[d] > longest_wait) begin
            longest_wait = cycle - wait_start[d];
          end
          if (!waiting[d] && !takeover && preemptable_next != preemptable) wait_start[d] = cycle;
          waiting[d] = !takeover && preemptable_next != preemptable;
          express_stopped[d] = waiting[d] && reader_idle[d][1] && pstate.state[d].tx_idle[1];
        end
        if (d < NumPorts && reader_idle[d] == 2'b11 && pstate.state[d].tx_idle == 2'b11 &&
            issued_last[d] == 2'b00 && !issued_before[d] && !(|ready)) begin
          logic [NumClasses-1:0] preemptable_next;
          preemptable_next = pstate.state[d].preempt_active ? ~cfg.port_cfg[d].express_class : '0;
          if (preemptable_next != preemptable) begin
            settle[d] = 2;
            settled_takeovers++;
          end else if (settle[d] > 0) begin
            settle[d]--;
          end
          active_used[d]  = pstate.state[d].preempt_active;
          express_used[d] = cfg.port_cfg[d].express_class;
        end else if (settle[d] > 0) begin
          settle[d]--;
        end
        issued_before[d] = |issued_last[d];
        tracked[d][2] = tracked[d][1];
        tracked[d][1] = tracked[d][0];
        tracked[d][0] = tracked[d][0] | head_valid[d];
        issued_last[d] = '0;
        popped[d] = -1;
        if (|ready) begin
          int k;
          k = ready[0] ? 0 : 1;
          if (deq_preemptable[d] !== (k == 1)) fail($sformatf("dest %0d: wrong context", d));
          if (int'(deq_class[d]) != pick[k]) begin
            fail($sformatf("dest %0d: class %0d, model %0d", d, deq_class[d], pick[k]));
          end
          issued_last[d][k] = 1'b1;
          picks[d][k][pick[k]]++;
          busy_until[d][k] = cycle + 2 + $urandom_range(8);
          if (d < NumPorts) begin
            // The frame reaches the transmit side while the reader is busy
            if (in_flight[d][k] == 0) drain_at[d][k] = cycle + $urandom_range(3, 30);
            in_flight[d][k]++;
          end
          popped[d] = pick[k];
          tracked[d][0][pick[k]] = 1'b0;
        end
      end
    end

    for (int d = 0; d < NumDest; d++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (picks[d][0][c] == 0)
          fail($sformatf("dest %0d class %0d never picked as express", d, c));
        if (d < NumPorts && picks[d][1][c] == 0) begin
          fail($sformatf("dest %0d class %0d never picked as preemptable", d, c));
        end
        if (d == HostDest && picks[d][1][c] != 0) fail("host picked a preemptable class");
      end
    end
    if (beats_checked < Cycles / 4) fail($sformatf("only %0d beats checked", beats_checked));
    if (both_ready < 100) fail("express and preemptable seldom ready together");
    if (resets != 1) fail("the reset in mid-traffic did not happen");
    if (settled_takeovers < 20) fail("classes seldom moved between contexts");
    if (express_while_waiting < 20) fail("express context seldom served while a change waited");
    // A wait lasts as long as the frames already given to the two contexts
    if (longest_wait > 2000) fail($sformatf("a change waited %0d cycles", longest_wait));
    $display("sched_select: %0d beats, %0d waits for an idle reader, %0d express-first choices",
             beats_checked, idle_blocked, both_ready);
    $display("sched_select: %0d takeovers that moved a class", settled_takeovers);
    $display("sched_select: %0d cycles of waiting changes, %0d express requests meanwhile, longest wait %0d cycles",
             waited_cycles, express_while_waiting, longest_wait);
    $display("PASS sched_select");
    $finish;
  end

endmodule
