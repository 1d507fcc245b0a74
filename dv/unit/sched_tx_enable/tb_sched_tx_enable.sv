// Transmit enable in the scheduler: a stopped port selects nothing, and its
// backlog and shaper credits stand still until it runs again
module tb_sched_tx_enable;
  import bf_pkg::*;

  localparam string TestName = "sched_tx_enable";
  localparam int WatchdogCycles = 200_000;
  localparam logic [19:0] SchedBase = 20'h90000;
  // Interface figures, counted from the core cycle w of the write: stopped
  // from w after a write of 0, running again from w + 64 after a write of 1,
  // and running from the 65th cycle out of reset
  localparam int ResumeAfterWrite = 64;
  localparam int ResumeAfterReset = 64;
  localparam int ShapedClass = 2;
  localparam int PlainClass = 1;
  localparam int IdleSlope = 3277;
  localparam int ShapedLength = 1500;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", TestName, reason);
    $fatal(1);
  endfunction

  int cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
    end
  end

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
      .GCL_ENTRIES(16)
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

  // Time base at 3.2 ns a cycle
  longint unsigned phc;

  always @(posedge clk) begin
    phc <= phc + 3;
    time_base.phc_ns <= phc;
    time_base.phc_ahead_ns <= phc + 16;
    time_base.phc_frac <= '0;
    time_base.step <= 1'b0;
    time_base.tick <= rst ? '0 : time_base.tick + 1'b1;
  end

  assign time_base.tick_gray = '0;

  // Port 0 has a shaped class and a plain class with endless queues of
  // express frames of known length
  logic [NumClasses-1:0] head_valid;
  entry_t head[NumClasses];
  logic [1:0] reader_idle;
  int next_cell;

  for (genvar d = 0; d < NumDest; d++) begin : g_egress
    if (d == 0) begin : g_traffic
      assign egress[d].head_valid  = head_valid;
      assign egress[d].reader_idle = reader_idle;
      for (genvar c = 0; c < NumClasses; c++) begin : g_class
        assign egress[d].head[c] = head[c];
      end
    end else begin : g_idle
      assign egress[d].head_valid  = '0;
      assign egress[d].reader_idle = 2'b11;
      for (genvar c = 0; c < NumClasses; c++) begin : g_class
        assign egress[d].head[c] = '0;
      end
    end
    assign egress[d].copy_end = '0;
    assign egress[d].copy_unknown_len = '0;
    assign egress[d].copy_len = '{default: '0};
    assign egress[d].out_valid = 1'b0;
    assign egress[d].out_preemptable = 1'b0;
    assign egress[d].out_entry = '0;
    assign egress[d].out_host = '0;
  end

  function automatic entry_t new_head(input int len);
    entry_t entry;
    entry = '0;
    entry.head = cell_t'(next_cell);
    entry.len_valid = 1'b1;
    entry.len = len_t'(len);
    // A tagged frame that keeps its tag goes out at its own length
    entry.vlan_valid = 1'b1;
    entry.l2_len = 6'd18;
    next_cell++;
    return entry;
  endfunction

  // Registers
  task automatic reg_write(input logic [15:0] offset, input logic [31:0] data);
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = 1'b1;
    regs.addr = SchedBase | 20'(offset);
    regs.wdata = data;
    regs.wstrb = 4'hF;
    for (int k = 0; k < 20 && !regs.ack; k++) @(negedge clk);
    if (!regs.ack || regs.err) fail($sformatf("write of 0x%08h to 0x%04h", data, offset));
    regs.req = 1'b0;
  endtask

  // Probes of the port's backlog and credits, and the selection of the
  // cycle as seen before the next edge
  logic [15:0] backlog;
  logic signed [31:0] shaped_credit;
  logic deq_valid;
  class_t deq_class;

  logic [15:0] remaining;
  logic [15:0] sending;

  assign backlog = u_dut.g_dest[0].g_port.u_port.backlog_all;
  assign remaining = u_dut.g_dest[0].g_port.u_port.remaining[PlainClass];
  assign sending = u_dut.g_dest[0].g_port.u_port.sending[PlainClass];
  assign shaped_credit = $signed(u_dut.g_dest[0].g_port.u_port.credit[ShapedClass]);
  assign deq_valid = egress[0].deq_valid;
  assign deq_class = egress[0].deq_class;

  // Per-cycle record, sampled late in each cycle
  int first_deq = -1;
  int deq_cycles[$];
  int deq_lengths[$];
  int busy_left;
  logic [15:0] backlog_at[int];
  logic [31:0] spans_at[int];
  logic signed [31:0] credit_at[int];

  always @(negedge clk) begin
    if (!rst) begin
      #1;
      backlog_at[cycle] = backlog;
      spans_at[cycle]   = {remaining, sending};
      credit_at[cycle]  = shaped_credit;
      if (deq_valid) begin
        if (first_deq < 0) first_deq = cycle;
        deq_cycles.push_back(cycle);
        deq_lengths.push_back(int'(head[deq_class].len));
      end
    end
  end

  // Readers: busy for a while after each selection, then a new head
  always @(posedge clk) begin
    if (rst) begin
      reader_idle <= 2'b11;
      busy_left = 0;
    end else begin
      if (deq_valid) begin
        head[deq_class] <= new_head(deq_class == class_t'(ShapedClass) ? ShapedLength : 200);
        busy_left = 12;
        reader_idle <= 2'b10;
      end else if (busy_left > 0) begin
        busy_left--;
        if (busy_left == 0) reader_idle <= 2'b11;
      end
    end
  end

  function automatic bit selected_in(input int from, input int to);
    foreach (deq_cycles[k]) if (deq_cycles[k] >= from && deq_cycles[k] <= to) return 1;
    return 0;
  endfunction

  // The enable is driven in the middle of cycle c, which the port sees as
  // the register does in the cycle before a write placed at c + 1
  task automatic set_enable(input logic value, output int write_cycle);
    @(negedge clk);
    cfg.port_cfg[0].tx_enable = value;
    write_cycle = cycle + 1;
  endtask

  // One stop: no selection from w to w' + 63, backlog and credit standing
  // still over the same span and one cycle more, selection at w' + 64, and
  // after it the backlog takes 4 bytes off and adds the frame again
  task automatic stop_and_run(input string what, input int low_cycles);
    int stop_write;
    int run_write;
    int resume;
    int deq_count;
    int length;
    set_enable(1'b0, stop_write);
    repeat (low_cycles) @(negedge clk);
    set_enable(1'b1, run_write);
    resume = run_write + ResumeAfterWrite;
    while (cycle < resume + 4) @(negedge clk);
    #2;

    if (selected_in(stop_write, resume - 1)) fail({what, ": selection while stopped"});
    if (!selected_in(resume, resume)) begin
      fail($sformatf(
           "%s: no selection in the first cycle after the stop (w + %0d)", what, ResumeAfterWrite));
    end
    for (int n = stop_write + 1; n <= resume; n++) begin
      if (backlog_at[n] !== backlog_at[stop_write]) begin
        fail($sformatf(
             "%s: backlog %0d in cycle w + %0d, %0d at w",
             what,
             backlog_at[n],
             n - stop_write,
             backlog_at[stop_write]
             ));
      end
      if (spans_at[n] !== spans_at[stop_write]) begin
        fail($sformatf(
             "%s: class %0d sending span moved in cycle w + %0d of the stop",
             what,
             PlainClass,
             n - stop_write
             ));
      end
      if (credit_at[n] !== credit_at[stop_write]) begin
        fail($sformatf("%s: credit moved in cycle w + %0d of the stop", what, n - stop_write));
      end
    end
    if (backlog_at[stop_write] == 0) fail({what, ": empty backlog at the stop"});
    if (spans_at[stop_write][15:0] == 0) fail({what, ": no class 1 frame being sent at the stop"});
    if (credit_at[stop_write] >= 0) fail({what, ": shaped credit not negative at the stop"});

    // The selection at w' + 64 adds S + 24, and the cycle takes 4 off
    deq_count = 0;
    length = 0;
    foreach (deq_cycles[k]) if (deq_cycles[k] == resume) length = deq_lengths[k];
    if (backlog_at[resume+1] !== backlog_at[resume] - 16'd4 + 16'(length + 24)) begin
      fail($sformatf(
           "%s: backlog %0d after the resume, %0d before, frame of %0d",
           what,
           backlog_at[resume+1],
           backlog_at[resume],
           length
           ));
    end
    if (credit_at[resume+1] !== credit_at[resume] + 32 * IdleSlope) begin
      fail($sformatf("%s: credit did not rise after the resume", what));
    end
  endtask

  initial begin
    int reset_end;
    int write_cycle;
    rst = 1'b1;
    phc = 64'd5_000_000;
    next_cell = 1;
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
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].tx_enable = 1'b1;
      cfg.port_cfg[p].max_frame_len = (LenW + 1)'(1522);
      cfg.port_cfg[p].express_class = '1;
      pstate.state[p] = '0;
      pstate.state[p].tx_active = 1'b1;
    end
    head_valid = '0;
    for (int c = 0; c < NumClasses; c++) head[c] = '0;
    head[PlainClass] = new_head(200);
    head_valid[PlainClass] = 1'b1;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    reset_end = cycle + 1;

    // Out of reset the port waits for the MAC's copy of the enable
    while (first_deq < 0) @(negedge clk);
    if (first_deq != reset_end + ResumeAfterReset) begin
      fail($sformatf(
           "first selection %0d cycles after the reset, expected %0d",
           first_deq - reset_end,
           ResumeAfterReset
           ));
    end

    // Class 2 is shaped and goes first, then waits on its negative credit
    // while class 1 fills the backlog
    reg_write(16'h0060 + 16'(4 * ShapedClass), 32'(IdleSlope));
    head[ShapedClass] <= new_head(ShapedLength);
    head_valid[ShapedClass] <= 1'b1;
    repeat (300) @(negedge clk);
    stop_and_run("long stop", 700);
    repeat (200) @(negedge clk);
    stop_and_run("one cycle low", 0);
    repeat (100) @(negedge clk);

    // A write of 1 while running changes nothing
    set_enable(1'b1, write_cycle);
    repeat (40) @(negedge clk);
    if (!selected_in(write_cycle, write_cycle + 39)) fail("a write of 1 stopped the port");

    $display("first selection %0d cycles after reset, %0d selections", first_deq - reset_end,
             deq_cycles.size());
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
