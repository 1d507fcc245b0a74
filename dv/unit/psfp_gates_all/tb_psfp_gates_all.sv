// All 32 stream gates of bf_psfp_gates against the stream gate list model
`timescale 1ns / 1ps
module tb_psfp_gates_all;
  import bf_pkg::*;
  import bf_ref_psfp_pkg::*;

  localparam string TestName = "psfp_gates_all";
  localparam int Gates = 32;
  localparam int Entries = 16;
  localparam int GateW = $clog2(Gates);

  // Shortest entry interval and cycle time that a gate list may have
  localparam longint ShortNs = SgateMinIntervalNs;
  localparam longint ShortCycleNs = SgateMinCycleNs;
  localparam longint ShortTicks = ShortNs * 5 / 16;

  // Frames arrive at most three short entries before their check, well
  // within the views the gates keep
  localparam longint MaxBack = 3 * ShortTicks;

  // The low word of the PHC wraps about 30 us into the first lists
  localparam longint StartNs = 64'h0000_0001_FFFE_8000;
  localparam longint IncNs = 3;
  localparam longint IncFrac = 64'h3333_3333;
  localparam int HistoryMask = 'h1_FFFF;
  localparam int WatchdogCycles = 600_000;
  // SGATE_CHANGE shows the new change time at most this many cycles after
  // an arm or a step
  localparam longint ChangeSettle = 1536;
  localparam int MaxPhaseTicks = int'(16 * ShortNs * 5 / 16) + 1;

  // Register offsets within a gate
  localparam int RegCtrl = 'h00;
  localparam int RegStatus = 'h04;
  localparam int RegBaseLo = 'h08;
  localparam int RegBaseHi = 'h0C;
  localparam int RegCycle = 'h10;
  localparam int RegExtension = 'h14;
  localparam int RegLength = 'h18;
  localparam int RegDrops = 'h1C;
  localparam int RegOperBaseLo = 'h20;
  localparam int RegOperBaseHi = 'h24;
  localparam int RegOperCycle = 'h28;
  localparam int RegOperLength = 'h2C;
  localparam int RegChangeLo = 'h30;
  localparam int RegChangeHi = 'h34;

  // Gates with a latch enabled, and the gates of the later cases
  localparam int InvalidGate = 29;
  localparam int OctetsGate = 31;
  localparam int ExtendGate = 5;
  localparam int CutGate = 6;
  localparam int RefuseGate = 7;
  localparam int LoadGateA = 10;
  localparam int RearmGate = 11;
  localparam int LoadGateB = 14;
  localparam int LateGate = 13;
  localparam int StepPendingGate = 20;
  localparam int StatusGate = 2;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst;
  logic [PhcNsW-1:0] phc_ns;
  logic [PhcNsW-1:0] phc_ahead_ns;
  logic step;
  tick_t tick;
  tick_t probe_tick;
  logic check_valid;
  logic [GateW-1:0] check_gate;
  len_t check_len;
  logic check_drop;
  logic check_ipv_valid;
  logic [2:0] check_ipv;
  logic list_valid;
  logic list_write;
  logic [MgmtIndexW-1:0] list_index;
  logic [MgmtDataW-1:0] list_data;
  logic list_error;
  logic [MgmtDataW-1:0] list_result;
  logic reg_valid;
  logic reg_write;
  logic [15:0] reg_addr;
  logic [31:0] reg_wdata;
  logic [3:0] reg_wstrb;
  logic reg_error;
  logic [31:0] reg_rdata;
  logic irq;

  bf_psfp_gates #(
      .GATES  (Gates),
      .ENTRIES(Entries)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .phc_ns         (phc_ns),
      .phc_ahead_ns   (phc_ahead_ns),
      .step           (step),
      .tick           (tick),
      .probe_tick     (probe_tick),
      .check_valid    (check_valid),
      .check_gate     (check_gate),
      .check_len      (check_len),
      .check_drop     (check_drop),
      .check_ipv_valid(check_ipv_valid),
      .check_ipv      (check_ipv),
      .list_valid     (list_valid),
      .list_write     (list_write),
      .list_index     (list_index),
      .list_data      (list_data),
      .list_error     (list_error),
      .list_result    (list_result),
      .reg_valid      (reg_valid),
      .reg_write      (reg_write),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_wstrb      (reg_wstrb),
      .reg_error      (reg_error),
      .reg_answer     (reg_rdata),
      .irq            (irq)
  );

  bf_ref_sgate_list model[Gates];

  // Time base
  longint cycle = 0;
  longint ahead_ns;
  longint ahead_frac;
  longint phc_of_tick[HistoryMask+1];
  bit step_request = 0;
  longint step_amount = 0;
  longint step_tick = -1;

  // First cycle in which a pending change time is read back
  longint change_settle[Gates];

  // Gates that start a pass in the same core cycle
  int most_starts = 0;
  int crowded_cycles = 0;
  int full_cycles = 0;

  function automatic longint phc_of(longint at_tick);
    return phc_of_tick[at_tick&HistoryMask];
  endfunction

  function automatic void next_ahead();
    ahead_frac += IncFrac;
    ahead_ns += IncNs + (ahead_frac >>> 32);
    ahead_frac &= 64'hFFFF_FFFF;
  endfunction

  // The model runs LookAhead cycles ahead of the gates, on the look-ahead
  // PHC, so that every frame check finds its cycle already modelled
  function automatic void model_cycle(longint at_tick, longint at_ns, bit new_base);
    int starts = 0;
    foreach (model[g]) begin
      model[g].advance(at_tick, at_ns, new_base);
      if (model[g].passes.size() != 0 && model[g].passes[model[g].passes.size()-1].tick == at_tick)
        starts++;
    end
    if (starts > most_starts) most_starts = starts;
    if (starts >= 24) crowded_cycles++;
    if (starts == Gates) full_cycles++;
  endfunction

  initial begin : time_base
    bit new_base;
    foreach (model[g]) model[g] = new;
    ahead_ns   = StartNs;
    ahead_frac = 0;
    for (int k = 0; k <= 4; k++) begin
      if (k != 0) next_ahead();
      phc_of_tick[k] = ahead_ns;
      model_cycle(k, ahead_ns, 1'b0);
    end
    tick = '0;
    phc_ns = phc_of(0);
    phc_ahead_ns = phc_of(4);
    step = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      next_ahead();
      new_base = step_request;
      if (step_request) begin
        ahead_ns += step_amount;
        step_request = 1'b0;
        step_tick = cycle + 4;
        foreach (change_settle[g]) change_settle[g] = step_tick + ChangeSettle;
      end
      phc_of_tick[(cycle+4)&HistoryMask] = ahead_ns;
      tick <= tick_t'(cycle);
      phc_ns <= phc_of(cycle);
      phc_ahead_ns <= ahead_ns;
      step <= new_base;
      model_cycle(cycle + 4, ahead_ns, new_base);
    end
  end

  // Counts
  int frames = 0;
  int dropped = 0;
  int undecided = 0;
  int list_commands = 0;
  int list_reads = 0;
  int list_refused = 0;
  int arms_refused = 0;
  int landings = 0;
  int extension_frames = 0;
  int cut_frames = 0;
  int step_across = 0;
  int held_frames = 0;
  int restart_frames = 0;
  int change_reads = 0;
  int low_wrap_frames = 0;
  int status_polls = 0;

  // Case 1 capture phases, per gate, from the first change of its list
  longint phase_origin[Gates];
  int phase_ticks[Gates];
  bit phase_seen[Gates][MaxPhaseTicks];
  bit phase_active = 1'b0;
  int phases_left = 0;
  int phases_all = 0;
  int phases_undecided = 0;

  // Shown view of a gate in the cycle of a tick, as a string for messages
  function automatic string view_text(sgate_view_t view);
    return $sformatf("running %0d open %0d ipv %0d/%0d", view.running, view.open, view.ipv_valid,
                     view.ipv);
  endfunction

  function automatic logic [MgmtDataW-1:0] pack_entry(gate_entry_t value);
    logic [MgmtDataW-1:0] data = '0;
    data[0] = value.open;
    data[3:1] = value.ipv;
    data[4] = value.ipv_valid;
    data[63:32] = 32'(value.interval_ns);
    data[95:64] = 32'(value.octet_budget);
    return data;
  endfunction

  function automatic gate_entry_t make_entry(bit open, bit ipv_valid, int ipv, longint interval_ns,
                                             longint budget);
    gate_entry_t value;
    value.open = open;
    value.ipv_valid = ipv_valid;
    value.ipv = ipv_valid ? 3'(ipv) : 3'd0;
    value.interval_ns = interval_ns;
    value.octet_budget = budget;
    return value;
  endfunction

  function automatic logic [31:0] ctrl_value(int g);
    return {
      23'd0,
      model[g].admin_open,
      5'd0,
      model[g].octets_latch_enable,
      model[g].invalid_latch_enable,
      model[g].enable
    };
  endfunction

  // Slot signals idle, at the start of every cycle the testbench drives
  function automatic void idle_slot();
    check_valid = 1'b0;
    check_gate = '0;
    check_len = '0;
    list_valid = 1'b0;
    list_write = 1'b0;
    list_index = '0;
    list_data = '0;
    reg_valid = 1'b0;
    reg_write = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    reg_wstrb = 4'hF;
    probe_tick = tick_t'($urandom);
  endfunction

  task automatic idle(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      idle_slot();
    end
  endtask

  // One frame as bf_psfp presents it: the capture tick in cycle 0 and the
  // gate check in cycle 1, answered in the same cycle. The caller has made
  // sure that the outcome is decided.
  task automatic frame_slot(int g, longint arrival, int length);
    bit pass_want;
    bit ipv_valid_want;
    bit [2:0] ipv_want;
    sgate_view_t view;
    bit exact;
    @(negedge clk);
    idle_slot();
    probe_tick = tick_t'(arrival);
    @(negedge clk);
    idle_slot();
    check_valid = 1'b1;
    check_gate = GateW'(g);
    check_len = len_t'(length);
    if (!model[g].decided(arrival, cycle))
      fail($sformatf("testbench sent an undecided frame of gate %0d", g));
    view = model[g].view_at(arrival, cycle, exact);
    pass_want = model[g].check(arrival, cycle, length, ipv_valid_want, ipv_want);
    #0.4;
    if (check_drop !== !pass_want ||
        (pass_want && (check_ipv_valid !== ipv_valid_want || (ipv_valid_want && check_ipv !== ipv_want))))
      fail($sformatf(
           "gate %0d frame of %0d bytes captured at tick %0d, checked at %0d: drop %b ipv %b/%0d, model drop %b ipv %b/%0d (%s, latches %b%b)",
           g,
           length,
           arrival,
           cycle,
           check_drop,
           check_ipv_valid,
           check_ipv,
           !pass_want,
           ipv_valid_want,
           ipv_want,
           view_text(view),
           model[g].invalid_latch,
           model[g].octets_latch
           ));
    frames++;
    if (!pass_want) dropped++;
    if (step_tick >= 0 && arrival < step_tick && cycle >= step_tick) step_across++;
    if (step_tick >= 0 && arrival >= step_tick) begin
      int shown = model[g].pass_index(arrival);
      if (shown >= 0 && model[g].passes[shown].tick < step_tick) held_frames++;
    end
    if (phc_of(arrival) >= 64'h0000_0002_0000_0000 && phc_of(arrival) < 64'h0000_0002_0000_4000)
      low_wrap_frames++;
    if (phase_active && phase_ticks[g] != 0 && arrival >= phase_origin[g]) begin
      int phase = int'((arrival - phase_origin[g]) % phase_ticks[g]);
      if (!phase_seen[g][phase]) begin
        phase_seen[g][phase] = 1'b1;
        phases_left--;
      end
    end
  endtask

  // A frame of a gate at a random arrival within reach, or an idle slot
  // when none of a few tries is decided
  task automatic random_frame(int g, longint back = MaxBack);
    longint check_tick = cycle + 2;
    for (int attempt = 0; attempt < 6; attempt++) begin
      longint arrival = check_tick - 2 - longint'($urandom_range(0, int'(back)));
      if (model[g].decided(arrival, check_tick)) begin
        frame_slot(g, arrival, $urandom_range(64, 1500));
        return;
      end
    end
    undecided++;
    idle(2);
  endtask

  // A frame at exactly this arrival, if its outcome is decided
  task automatic frame_at(int g, longint arrival, output bit sent);
    while (arrival > cycle) idle();
    sent = model[g].decided(arrival, cycle + 2);
    if (sent) frame_slot(g, arrival, $urandom_range(64, 1500));
    else undecided++;
  endtask

  // Case 1: a frame at a capture phase not yet seen, else a random one
  task automatic phase_frame(int g);
    longint check_tick = cycle + 2;
    for (longint back = 0; back <= MaxBack; back++) begin
      longint arrival = check_tick - 2 - back;
      int phase;
      if (arrival < phase_origin[g]) break;
      phase = int'((arrival - phase_origin[g]) % phase_ticks[g]);
      if (phase_seen[g][phase]) continue;

      // A frame is checked two cycles after its capture at the earliest. One
      // that is not decided then is not decided later either, so its phase
      // is counted apart.
      if (!model[g].decided(arrival, arrival + 2)) begin
        phase_seen[g][phase] = 1'b1;
        phases_left--;
        phases_undecided++;
        continue;
      end
      if (model[g].decided(arrival, check_tick)) begin
        frame_slot(g, arrival, $urandom_range(64, 1500));
        return;
      end
    end
    random_frame(g);
  endtask

  // Frames around a tick at which the gate is known to change
  task automatic probe_around(int g, longint at_tick, int early, int late, ref int count);
    bit sent;
    for (longint arrival = at_tick - early; arrival <= at_tick + late; arrival++) begin
      frame_at(g, arrival, sent);
      if (sent) count++;
    end
  endtask

  // List access as a management beat: the command in cycle 1, the answer
  // taken in cycle 6. One command is outstanding at a time.
  bit list_busy = 1'b0;

  task automatic list_command(bit write, int g, int list, int index, gate_entry_t value,
                              bit want_error, bit want_data, gate_entry_t want);
    while (list_busy) idle();
    @(negedge clk);
    idle_slot();
    @(negedge clk);
    idle_slot();
    list_valid = 1'b1;
    list_write = write;
    list_index = MgmtIndexW'(32 * g + 16 * list + index);
    list_data = write ? pack_entry(value) : MgmtDataW'({$urandom, $urandom, $urandom});
    list_busy = 1'b1;
    list_commands++;
    fork
      begin
        automatic bit error_expected = want_error;
        automatic bit data_expected = want_data;
        automatic gate_entry_t expected = want;
        automatic string what = $sformatf("%s of gate %0d list %0d entry %0d", write ? "write" : "read",
                                          g, list, index);
        repeat (5) @(negedge clk);
        #0.4;
        if (list_error !== error_expected)
          fail($sformatf("%s answered error %b, expected %b", what, list_error, error_expected));
        if (data_expected &&
            (list_result[0] !== expected.open || list_result[4] !== expected.ipv_valid ||
             (expected.ipv_valid && list_result[3:1] !== expected.ipv) ||
             list_result[63:32] !== 32'(expected.interval_ns) ||
             list_result[95:64] !== 32'(expected.octet_budget)))
          fail($sformatf("%s returned %h, expected %h", what, list_result[95:0],
                         pack_entry(expected) & 96'hFFFF_FFFF_FFFF_FFFF_0000_001F));
        list_busy = 1'b0;
      end
    join_none
  endtask

  task automatic write_entry(int g, int list, int index, gate_entry_t value);
    bit accepted = model[g].write_entry(list, index, value, ShortNs);
    if (!accepted) list_refused++;
    list_command(1'b1, g, list, index, value, !accepted, 1'b0, value);
  endtask

  // Reads an entry whose value the model knows
  task automatic read_entry(int g, int list, int index);
    gate_entry_t value;
    if (!model[g].read_entry(list, index, value))
      fail($sformatf("testbench reads unknown entry %0d of list %0d of gate %0d", index, list, g));
    list_reads++;
    list_command(1'b0, g, list, index, value, 1'b0, 1'b1, value);
  endtask

  task automatic read_list(int g, int list, int length);
    for (int k = 0; k < length; k++) read_entry(g, list, k);
    while (list_busy) idle();
  endtask

  // Register access: the request in one cycle, the answer in the next
  longint request_tick;

  task automatic reg_access(bit write, int g, int offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(negedge clk);
    idle_slot();
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr = 16'(32'h1000 + 32'h40 * g + offset);
    reg_wdata = wdata;
    request_tick = cycle;
    @(negedge clk);
    idle_slot();
    #0.4;
    rdata = reg_rdata;
    error = reg_error;
  endtask

  task automatic write_reg(int g, int offset, logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, g, offset, wdata, rdata, error);
    if (error !== 1'b0) fail($sformatf("write of gate %0d offset 0x%02h refused", g, offset));
  endtask

  task automatic read_reg(int g, int offset, output logic [31:0] rdata);
    logic error;
    reg_access(1'b0, g, offset, '0, rdata, error);
    if (error !== 1'b0) fail($sformatf("read of gate %0d offset 0x%02h refused", g, offset));
  endtask

  task automatic expect_reg(int g, int offset, longint want, string name);
    logic [31:0] rdata;
    read_reg(g, offset, rdata);
    if (rdata !== 32'(want))
      fail($sformatf("gate %0d %s reads 0x%08h, model 0x%08h", g, name, rdata, 32'(want)));
  endtask

  // Administrative parameters and list of a gate, without arming
  task automatic configure(int g, longint base_ns, longint cycle_ns, longint extension_ns,
                           gate_entry_t entries[$]);
    model[g].admin_base = base_ns;
    model[g].admin_cycle = cycle_ns;
    model[g].admin_extension = extension_ns;
    model[g].admin_length = entries.size();
    write_reg(g, RegBaseLo, 32'(base_ns));
    write_reg(g, RegBaseHi, 32'(base_ns >>> 32));
    write_reg(g, RegCycle, 32'(cycle_ns));
    write_reg(g, RegExtension, 32'(extension_ns));
    write_reg(g, RegLength, 32'(entries.size()));
    foreach (entries[k]) write_entry(g, 0, k, entries[k]);
    while (list_busy) idle();
  endtask

  // Arms a change. The unit may take the arm in its request cycle or in the
  // answer cycle, so we wait for a cycle in which both give the same change
  // time.
  task automatic arm(int g, output bit accepted);
    logic [31:0] rdata;
    logic error;
    forever begin
      longint first = sgate_first_start(model[g].admin_base, model[g].admin_cycle,
                                        phc_of(cycle + 1) + SgateLeadNs);
      longint second = sgate_first_start(model[g].admin_base, model[g].admin_cycle,
                                         phc_of(cycle + 2) + SgateLeadNs);
      if (model[g].pending || model[g].admin_cycle < 1 || first == second) break;
      idle();
    end
    reg_access(1'b1, g, RegCtrl, ctrl_value(g) | 32'h8000_0000, rdata, error);
    if (error !== 1'b0) fail($sformatf("arm write of gate %0d answered error", g));
    accepted = model[g].arm(phc_of(request_tick), ShortCycleNs);
    if (!accepted) arms_refused++;
    else change_settle[g] = request_tick + ChangeSettle;
  endtask

  task automatic arm_accepted(int g);
    bit accepted;
    arm(g, accepted);
    if (!accepted) fail($sformatf("testbench armed gate %0d while refused", g));
  endtask

  // Every register of a gate against the model
  task automatic check_registers(int g, bit skip_error = 1'b0);
    logic [31:0] rdata;
    sgate_view_t now;
    idle(3);
    expect_reg(g, RegCtrl, ctrl_value(g), "SGATE_CTRL");
    read_reg(g, RegStatus, rdata);
    if (rdata[1] !== model[g].invalid_latch || rdata[2] !== model[g].octets_latch ||
        rdata[3] !== model[g].pending || (!skip_error && rdata[4] !== model[g].config_error))
      fail($sformatf("gate %0d SGATE_STATUS reads 0x%02h, model latches %b%b pending %b error %b", g,
                     rdata[4:0], model[g].octets_latch, model[g].invalid_latch, model[g].pending,
                     model[g].config_error));
    now = model[g].view_now(request_tick);
    if (model[g].running && now == model[g].view_now(request_tick - 3) &&
        now == model[g].view_now(request_tick + 3) && rdata[0] !== now.open)
      fail($sformatf("gate %0d SGATE_STATUS open %b, model %b", g, rdata[0], now.open));
    expect_reg(g, RegBaseLo, model[g].admin_base, "SGATE_ADMIN_BASE_LO");
    expect_reg(g, RegBaseHi, model[g].admin_base >>> 32, "SGATE_ADMIN_BASE_HI");
    expect_reg(g, RegCycle, model[g].admin_cycle, "SGATE_ADMIN_CYCLE");
    expect_reg(g, RegExtension, model[g].admin_extension, "SGATE_ADMIN_EXTENSION");
    expect_reg(g, RegLength, model[g].admin_length, "SGATE_ADMIN_LENGTH");
    if (model[g].running) begin
      expect_reg(g, RegOperBaseLo, model[g].oper_base, "SGATE_OPER_BASE_LO");
      expect_reg(g, RegOperBaseHi, model[g].oper_base >>> 32, "SGATE_OPER_BASE_HI");
      expect_reg(g, RegOperCycle, model[g].oper_cycle, "SGATE_OPER_CYCLE");
      expect_reg(g, RegOperLength, model[g].oper_length, "SGATE_OPER_LENGTH");
    end
    if (model[g].ever_armed && !(model[g].pending && cycle < change_settle[g])) begin
      expect_reg(g, RegChangeLo, model[g].change_ns, "SGATE_CHANGE_LO");
      expect_reg(g, RegChangeHi, model[g].change_ns >>> 32, "SGATE_CHANGE_HI");
      change_reads++;
    end
    expect_reg(g, RegDrops, model[g].drops, "SGATE_DROPS");
  endtask

  // SGATE_STATUS of a gate read every other cycle around its next change,
  // the closest the unit allows. Each read must show the state and the
  // pending bit of one cycle, that is the view before the change with the
  // change pending or the view after it without. The model runs four cycles
  // ahead, so we know the change tick before the gate shows it. Parity 0
  // puts a request in the cycle before that tick and parity 1 in the tick
  // itself, so two polls of the same kind of change meet every cycle.
  task automatic poll_status_change(int g, int parity);
    longint last_change = model[g].change_tick;
    longint first;
    logic [31:0] rdata;
    bit open_before;
    bit open_after;
    int reads_before = 0;
    int reads_after = 0;
    if (!model[g].pending) fail($sformatf("gate %0d: no change to poll", g));
    while (model[g].change_tick == last_change) idle();
    open_before = !model[g].enable || model[g].view_now(model[g].change_tick - 1).open;
    open_after = !model[g].enable || model[g].view_now(model[g].change_tick).open;
    first = model[g].change_tick - 3 + parity;
    if (cycle + 1 > first) fail($sformatf("gate %0d: change too close to poll", g));
    while (cycle + 1 < first) idle();
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      idle_slot();
      reg_valid = 1'b1;
      reg_write = 1'b0;
      reg_addr  = 16'(32'h1000 + 32'h40 * g + RegStatus);
      @(negedge clk);
      idle_slot();
      #0.4;
      rdata = reg_rdata;
      if (rdata[3] && rdata[0] == open_before) reads_before++;
      else if (!rdata[3] && rdata[0] == open_after) reads_after++;
      else
        fail($sformatf("gate %0d SGATE_STATUS open %b pending %b across a change from %b to %b",
                       g, rdata[0], rdata[3], open_before, open_after));
    end
    if (reads_before == 0 || reads_after == 0)
      fail($sformatf("gate %0d: status reads missed the change", g));
    status_polls++;
  endtask

  function automatic bit any_flag();
    foreach (model[g])
      if (model[g].invalid_latch || model[g].octets_latch || model[g].config_error) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_irq();
    idle(3);
    if (irq !== any_flag()) fail($sformatf("irq %b, model %b", irq, any_flag()));
  endtask

  // Checks the latch status of the two latching gates and clears it
  task automatic clear_latches();
    logic [31:0] rdata;
    check_irq();
    foreach (model[g]) begin
      if (g != InvalidGate && g != OctetsGate) continue;
      read_reg(g, RegStatus, rdata);
      if (rdata[1] !== model[g].invalid_latch || rdata[2] !== model[g].octets_latch)
        fail($sformatf("gate %0d latches read %b%b, model %b%b", g, rdata[2], rdata[1],
                       model[g].octets_latch, model[g].invalid_latch));
      write_reg(g, RegStatus, 32'h6);
      model[g].invalid_latch = 1'b0;
      model[g].octets_latch  = 1'b0;
    end
    check_irq();
  endtask

  // Random traffic over all gates for a number of cycles
  task automatic traffic(longint cycles);
    longint end_tick = cycle + cycles;
    while (cycle < end_tick) random_frame($urandom_range(0, Gates - 1));
  endtask

  task automatic traffic_until_tick(longint at_tick);
    while (cycle + 4 < at_tick) random_frame($urandom_range(0, Gates - 1));
    while (cycle < at_tick) idle();
  endtask

  // A list of entries of ShortNs each, as long as the cycle needs
  function automatic void short_list(int length, bit budgets, ref gate_entry_t entries[$]);
    entries.delete();
    for (int k = 0; k < length; k++) begin
      bit open = (k == 0) ? 1'b1 : (k == 1) ? 1'b0 : 1'($urandom_range(0, 2) != 0);
      bit ipv_valid = 1'($urandom_range(0, 1));
      longint budget = (budgets && $urandom_range(0, 2) != 0) ? $urandom_range(100, 1600) : 0;
      entries.push_back(make_entry(open, ipv_valid, $urandom_range(0, 7), ShortNs, budget));
    end
  endfunction

  // Entries of several hundred nanoseconds that add up to a given cycle.
  // Entry 0 shows a view that no entry of the running list shows, so that
  // the change can be seen at its tick.
  function automatic void slow_list(int g, longint cycle_ns, int parts, ref gate_entry_t entries[$]);
    longint left = cycle_ns;
    int first = 0;
    for (int view = 0; view < 16; view++) begin
      bit used = 1'b0;
      for (int k = 0; k < model[g].oper_length; k++)
        if (model[g].oper_list[k].open == 1'(view / 8) && model[g].oper_list[k].ipv_valid &&
            model[g].oper_list[k].ipv == 3'(view))
          used = 1'b1;
      if (!used) begin
        first = view;
        break;
      end
    end
    entries.delete();
    for (int k = 0; k < parts; k++) begin
      longint interval = (k == parts - 1) ? left : 16 * longint'($urandom_range(20, 50));
      bit open = (k == 0) ? 1'(first / 8) : 1'((first / 8 + k) % 2);
      left -= interval;
      entries.push_back(make_entry(open, 1'b1, (first + k) % 8, interval, 0));
    end
  endfunction

  // Slow lists keep at least 320 ns per entry
  function automatic longint slow_cycle(int parts);
    return 16 * longint'($urandom_range(60, 70)) * parts;
  endfunction

  // Case 3 needs the change time of a gate to be seen at its tick
  task automatic probe_landing(int g);
    int count = 0;
    longint at_tick = model[g].change_tick;
    sgate_view_t shown_before;
    sgate_view_t shown_after;
    if (at_tick < 0) fail($sformatf("gate %0d has not changed", g));
    shown_before = model[g].view_now(at_tick - 1);
    shown_after = model[g].view_now(at_tick);
    probe_around(g, at_tick, 3, 3, count);
    if (count != 7) fail($sformatf("gate %0d landing: only %0d of 7 frames decided", g, count));
    if (shown_before != shown_after) landings++;
  endtask

  initial begin : stimulus
    gate_entry_t entries[$];
    longint base_ns;
    longint first_change;
    int length[Gates];
    bit change_probed[2];

    idle_slot();
    rst = 1'b1;
    repeat (8) @(negedge clk);
    rst = 1'b0;
    idle(8);

    // Case 1: every gate on entries of the shortest interval, all from one
    // base time, so that every entry start of every gate falls in the same
    // core cycles
    foreach (model[g]) begin
      model[g].enable = 1'b1;
      model[g].admin_open = 1'(g % 3 != 0);
      model[g].invalid_latch_enable = g == InvalidGate;
      model[g].octets_latch_enable = g == OctetsGate;
      write_reg(g, RegCtrl, ctrl_value(g));
    end
    foreach (model[g]) begin
      length[g] = 2 + g % 15;
      while ((ShortNs * length[g] * 5) % 16 != 0) length[g]++;
      short_list(length[g], g % 4 == 0 || g == OctetsGate, entries);

      // The running list's extension decides in case 2
      configure(g, 0, ShortNs * length[g], g == ExtendGate ? ShortNs * length[g] : 0, entries);
    end

    // The base time goes in once all lists are written, a few microseconds
    // past the lead of the last arm
    base_ns = ((phc_of(cycle) + SgateLeadNs + 6000) / 4096 + 1) * 4096;
    foreach (model[g]) begin
      model[g].admin_base = base_ns;
      write_reg(g, RegBaseLo, 32'(base_ns));
      write_reg(g, RegBaseHi, 32'(base_ns >>> 32));
    end
    foreach (model[g]) arm_accepted(g);
    foreach (model[g]) begin
      if (model[g].change_ns != base_ns) fail($sformatf("gate %0d change time off", g));
    end
    check_registers(0);
    check_registers(Gates - 1);

    // Frames before the first change see the admin state
    while (phc_of(cycle + 4) + 160 < base_ns) random_frame($urandom_range(0, Gates - 1));
    poll_status_change(1, 0);
    idle(4);
    first_change = model[0].change_tick;
    foreach (model[g]) begin
      if (model[g].change_tick != first_change) fail("first changes not in one cycle");
      phase_origin[g] = first_change;
      phase_ticks[g] = int'(model[g].oper_cycle * 5 / 16);
      phases_left += phase_ticks[g];
    end
    phases_all = phases_left;
    phase_active = 1'b1;

    // Capture phases, gate by gate in turn
    for (int n = 0; phases_left > 0; n++) begin
      phase_frame($urandom_range(0, Gates - 1));
      if (n % 3000 == 2999) clear_latches();
      if (n % 12000 == 6000) begin
        read_list(n / 12000, 1, length[n/12000]);
        check_registers(n / 12000);
      end
      if (cycle > 260_000) begin
        foreach (phase_seen[g, phase])
          if (phase < phase_ticks[g] && !phase_seen[g][phase])
            $display("gate %0d phase %0d of %0d not reached", g, phase, phase_ticks[g]);
        fail($sformatf("case 1: %0d capture phases not reached", phases_left));
      end
    end
    phase_active = 1'b0;
    $display("case 1: %0d frames at %0d capture phases of 32 gates, %0d phases left out as undecided",
             frames, phases_all - phases_undecided, phases_undecided);
    $display("case 1: %0d gates at most starting an entry in one cycle, %0d cycles with 24 or more, %0d with all 32",
             most_starts, crowded_cycles, full_cycles);
    if (phases_undecided * 10 > phases_all) fail("case 1: too many undecided capture phases");
    if (full_cycles < 100) fail("case 1: entry starts of all gates not in the same cycles");
    if (low_wrap_frames < 100) fail("case 1: no frames across the wrap of the PHC low word");
    clear_latches();

    // Case 2: a new list on one gate with cycle time extension, and on a
    // second one a change that cuts its cycle short, both from base times
    // in the past
    entries = '{
        make_entry(1, 1, 6, 5 * ShortNs, 0),
        make_entry(0, 0, 0, ShortNs, 0),
        make_entry(1, 0, 0, 3 * ShortNs, 900)
    };
    configure(ExtendGate, base_ns + 100, 10 * ShortNs, 0, entries);
    entries = '{make_entry(0, 0, 0, ShortNs * 3 / 2, 0), make_entry(1, 1, 1, ShortNs * 5 / 2, 0)};
    configure(CutGate, base_ns + 36, 4 * ShortNs, 0, entries);

    // The cycle end before the change must come after T0 to be extended,
    // so we arm early in the admin cycle. The old list's extension is its
    // whole cycle.
    while (sgate_first_start(model[ExtendGate].admin_base, model[ExtendGate].admin_cycle,
                             phc_of(cycle + 1) + SgateLeadNs) - phc_of(cycle + 1) - SgateLeadNs <
           model[ExtendGate].oper_cycle + 16)
      idle();
    arm_accepted(ExtendGate);
    arm_accepted(CutGate);
    check_registers(ExtendGate);
    check_registers(CutGate);

    // Refused while pending: a list write and a second arm
    write_entry(ExtendGate, 0, 0, make_entry(1, 0, 0, 1000, 0));
    begin
      automatic bit accepted;
      arm(ExtendGate, accepted);
      if (accepted) fail("second arm while pending taken");
    end
    check_registers(ExtendGate);
    check_irq();
    write_reg(ExtendGate, RegStatus, 32'h10);
    model[ExtendGate].config_error = 1'b0;
    check_irq();
    traffic(ChangeSettle);
    check_registers(ExtendGate);
    check_registers(CutGate);
    if (!model[ExtendGate].pending || !model[CutGate].pending) fail("case 2: changes taken early");

    // Frames of both gates around their changes, one tick apart
    traffic_until_tick(cycle + (model[ExtendGate].change_ns - phc_of(cycle)) * 5 / 16 -
                       model[ExtendGate].oper_cycle * 5 / 16 - 60);
    while (model[ExtendGate].pending || model[CutGate].pending ||
           !change_probed[0] || !change_probed[1])
    begin
      // Inside the extended entry every frame goes to its gate, because the
      // extension can be short
      automatic bit extending = model[ExtendGate].extended_tick >= 0 && model[ExtendGate].pending;
      automatic int g = (frames % 2 == 0 || extending) ? ExtendGate : CutGate;
      automatic longint arrival = cycle - $urandom_range(0, 1);
      automatic bit sent;
      frame_at(g, arrival, sent);
      if (!sent) idle(2);
      if (sent && g == ExtendGate && model[g].extended_tick >= 0 &&
          arrival >= model[g].extended_tick && (model[g].pending || arrival < model[g].change_tick))
        extension_frames++;

      // Every tick around each change, as soon as it is shown
      foreach (change_probed[k]) begin
        automatic int h = k == 0 ? ExtendGate : CutGate;
        if (change_probed[k] || model[h].pending || cycle < model[h].change_tick + 4) continue;
        probe_around(h, model[h].change_tick, 3, 3, cut_frames);
        change_probed[k] = 1'b1;
      end
    end
    if (model[ExtendGate].extended_cycles != 1 || extension_frames < 10)
      fail($sformatf("case 2: %0d extended cycles, %0d frames in the extension",
                     model[ExtendGate].extended_cycles, extension_frames));
    if (model[CutGate].cut_cycles != 1 || cut_frames != 14)
      fail($sformatf("case 2: %0d cut cycles, %0d frames at the changes", model[CutGate].cut_cycles,
                     cut_frames));
    check_registers(ExtendGate);
    check_registers(CutGate);
    read_list(ExtendGate, 1, 3);
    read_list(ExtendGate, 0, length[ExtendGate]);
    read_list(CutGate, 1, 2);
    read_list(CutGate, 0, length[CutGate]);
    $display("case 2: %0d frames in the extension, %0d at the two changes, lists swapped",
             extension_frames, cut_frames);

    // Case 3: changes of neighbouring gates a few cycles apart, a second arm
    // of one gate while another is planned, and a change that lands while a
    // third gate is being planned
    for (int i = 0; i < 6; i++) begin
      automatic int planned = (i % 2 == 0) ? LoadGateA : LoadGateB;
      automatic int gaps[6] = '{2, 3, 4, 6, 10, 20};
      automatic int leads[6] = '{1, 3, 8, 30, 80, 150};
      automatic longint cycle_ns = slow_cycle(3);
      automatic longint past = phc_of(cycle) - 16 * longint'($urandom_range(100, 4000));
      automatic longint due;
      automatic longint late_arm;
      automatic longint planned_arm;
      automatic longint rearm;
      slow_list(planned, cycle_ns, 3, entries);
      configure(planned, past, cycle_ns, 0, entries);
      slow_list(RearmGate, cycle_ns, 3, entries);
      configure(RearmGate, past + 16 * (i % 3), cycle_ns, 0, entries);
      cycle_ns = slow_cycle(2);
      slow_list(LateGate, cycle_ns, 2, entries);
      configure(LateGate, phc_of(cycle) - 16 * longint'($urandom_range(100, 2000)), cycle_ns, 0,
                entries);
      arm_accepted(planned);
      planned_arm = request_tick;
      idle(gaps[i] - 2);
      arm_accepted(RearmGate);
      rearm = request_tick;

      // The late gate is armed so that the change of the rearmed gate comes
      // while it is being planned
      due = cycle + (model[RearmGate].change_ns - phc_of(cycle)) * 5 / 16;
      traffic_until_tick(due - leads[i] - 20);
      while (cycle + 1 < due - leads[i]) idle();
      arm_accepted(LateGate);
      late_arm = request_tick;
      // Each landing is probed six cycles after it, well within the views
      // kept, because the two changes can lie a whole cycle apart
      begin
        automatic bit rearm_probed = 1'b0;
        automatic bit planned_probed = 1'b0;
        while (!rearm_probed || !planned_probed) begin
          if (!rearm_probed && !model[RearmGate].pending &&
              cycle >= model[RearmGate].change_tick + 6) begin
            probe_landing(RearmGate);
            rearm_probed = 1'b1;
          end else if (!planned_probed && !model[planned].pending &&
                       cycle >= model[planned].change_tick + 6) begin
            probe_landing(planned);
            planned_probed = 1'b1;
          end else begin
            idle();
          end
        end
      end
      check_registers(RearmGate);
      traffic_until_tick(cycle + (model[LateGate].change_ns - phc_of(cycle)) * 5 / 16 + 4);
      while (model[LateGate].pending) idle();
      idle(6);
      probe_landing(LateGate);
      check_registers(LateGate);
      check_registers(planned);
      $display("case 3: arms %0d cycles apart, late gate armed %0d cycles before a change",
               rearm - planned_arm, model[RearmGate].change_tick - late_arm);
    end
    if (landings != 18) fail($sformatf("case 3: only %0d changes seen to land", landings));

    // Case 4: a backward and a forward phase step in mid-cycle. A gate with
    // a pending change whose cycle matches its running list gets the same
    // change and restart time, where the change wins.
    for (int direction = 0; direction < 2; direction++) begin
      automatic longint amount = direction == 0 ? -3011 : 5003;
      automatic longint step_at;
      automatic int restarts_before = 0;
      automatic int count;
      automatic int done = 0;
      automatic bit probed[Gates];
      foreach (model[g]) restarts_before += model[g].restarts;
      if (direction == 0) begin
        short_list(length[StepPendingGate], 1'b0, entries);
        configure(StepPendingGate, base_ns, model[StepPendingGate].oper_cycle, 0, entries);
        arm_accepted(StepPendingGate);
        check_registers(StepPendingGate);
        traffic(600);
      end
      traffic(300);
      while (list_busy) idle();
      @(negedge clk);
      idle_slot();
      step_amount = amount;
      step_request = 1'b1;
      idle(1);
      step_at = step_tick;
      traffic_until_tick(step_at + 8);
      for (int g = 0; g < Gates; g++) begin
        count = 0;
        probe_around(g, step_at, 1, 0, count);
      end
      if (direction == 0) begin
        // Which status bit a step that meets a pending change sets is not
        // specified for stream gates, so its error bit is cleared unread
        if (model[StepPendingGate].recomputed != 1) fail("case 4: pending change not recomputed");
        traffic_until_tick(step_at + ChangeSettle);
        if (!model[StepPendingGate].pending) fail("case 4: change taken before the read");
        check_registers(StepPendingGate, 1'b1);
        write_reg(StepPendingGate, RegStatus, 32'h10);
      end

      // Each gate's restart, probed as soon as it has been shown
      probed = '{default: 1'b0};
      while (done < Gates) begin
        automatic bit any = 1'b0;
        foreach (model[g]) begin
          automatic longint at_tick = model[g].restart_tick;
          if (g == StepPendingGate && direction == 0) at_tick = model[g].change_tick;
          if (probed[g] || at_tick < step_at || at_tick + 1 > cycle) continue;
          count = 0;
          probe_around(g, at_tick, 1, 1, count);
          restart_frames += count;
          probed[g] = 1'b1;
          any = 1'b1;
          done++;
        end
        if (!any) random_frame($urandom_range(0, Gates - 1));
        if (cycle > step_at + 20_000) fail("case 4: gates did not restart");
      end
      begin
        automatic int restarts_after = 0;
        foreach (model[g]) restarts_after += model[g].restarts;
        if (restarts_after - restarts_before < Gates - 1)
          fail($sformatf("case 4: %0d restarts after the step", restarts_after - restarts_before));
      end
      traffic(4000);
      check_registers(StepPendingGate);
      check_irq();
      $display("case 4: step of %0d ns, %0d frames across the step, %0d held, %0d at restarts",
               amount, step_across, held_frames, restart_frames);
    end
    if (step_across < 40 || held_frames < 300 || restart_frames < 150)
      fail("case 4: step cases not all seen");

    // Case 5: refused entries and changes on a running gate
    write_entry(RefuseGate, 0, 15, make_entry(1, 0, 0, ShortNs - 1, 0));
    write_entry(RefuseGate, 0, 15, make_entry(1, 1, 3, ShortNs, 77));
    write_entry(RefuseGate, 1, 0, make_entry(1, 0, 0, 1000, 0));
    read_entry(RefuseGate, 0, 15);
    while (list_busy) idle();
    begin
      automatic logic [31:0] rdata;
      automatic logic error;
      automatic bit accepted;
      automatic longint lengths[3] = '{0, 17, length[RefuseGate]};
      automatic longint cycles[3] = '{
          ShortNs * length[RefuseGate], ShortNs * length[RefuseGate], ShortCycleNs - 1
      };
      for (int k = 0; k < 3; k++) begin
        model[RefuseGate].admin_length = int'(lengths[k]);
        model[RefuseGate].admin_cycle  = cycles[k];
        write_reg(RefuseGate, RegLength, 32'(lengths[k]));
        write_reg(RefuseGate, RegCycle, 32'(cycles[k]));
        arm(RefuseGate, accepted);
        if (accepted) fail("case 5: change with a bad length or cycle time taken");
        check_registers(RefuseGate);
        check_irq();
        write_reg(RefuseGate, RegStatus, 32'h10);
        model[RefuseGate].config_error = 1'b0;
        check_irq();
        traffic(200);
      end
      reg_access(1'b1, RefuseGate, RegOperCycle, 32'd500, rdata, error);
      if (error !== 1'b1) fail("case 5: write to an operational register taken");
      model[RefuseGate].admin_length = length[RefuseGate];
      model[RefuseGate].admin_cycle  = ShortNs * length[RefuseGate];
      write_reg(RefuseGate, RegLength, 32'(length[RefuseGate]));
      write_reg(RefuseGate, RegCycle, 32'(model[RefuseGate].admin_cycle));
    end
    if (list_refused != 3 || arms_refused != 4)
      fail($sformatf("case 5: %0d list writes and %0d changes refused", list_refused, arms_refused));
    traffic(3000);

    // All 32 gates armed back to back from a base time long past, and a
    // backward step while their change times are still being worked out.
    // Each new list has the cycle of the running one, so its change time
    // after the step equals the restart time, where the change wins.
    begin
      automatic longint step_at;
      automatic int done = 0;
      automatic int count = 0;
      automatic bit probed[Gates];
      logic [31:0] rdata;
      foreach (model[g]) begin
        // No more entries than the running cycle holds, so that its end cuts
        // none of them short
        automatic int fit = int'(model[g].oper_cycle / ShortNs);
        short_list(length[g] < fit ? length[g] : fit, g % 4 == 0 || g == OctetsGate, entries);
        configure(g, base_ns, model[g].oper_cycle, 0, entries);
      end
      foreach (model[g]) arm_accepted(g);
      idle(200);
      @(negedge clk);
      idle_slot();
      step_amount = -1237;
      step_request = 1'b1;
      idle(1);
      step_at = step_tick;
      traffic_until_tick(step_at + ChangeSettle);
      foreach (model[g]) begin
        if (!model[g].pending || model[g].recomputed == 0)
          fail($sformatf("case 4: change of gate %0d not pending at the step", g));
        expect_reg(g, RegChangeLo, model[g].change_ns, "SGATE_CHANGE_LO");
        expect_reg(g, RegChangeHi, model[g].change_ns >>> 32, "SGATE_CHANGE_HI");
        change_reads++;
      end
      foreach (model[g]) begin
        read_reg(g, RegStatus, rdata);
        if (rdata[3] !== 1'b1) fail($sformatf("case 4: gate %0d not pending after the step", g));
        write_reg(g, RegStatus, 32'h10);
      end

      // Each change probed as soon as it has been shown
      probed = '{default: 1'b0};
      while (done < Gates) begin
        automatic bit any = 1'b0;
        foreach (model[g]) begin
          if (probed[g] || model[g].pending || model[g].change_tick + 1 > cycle) continue;
          probe_around(g, model[g].change_tick, 1, 0, count);
          probed[g] = 1'b1;
          any = 1'b1;
          done++;
        end
        if (!any) random_frame($urandom_range(0, Gates - 1));
        if (cycle > step_at + 20_000) fail("case 4: changes after the step not taken");
      end
      // Frames of the gates with octet budgets that were captured in the held
      // pass are often undecided
      if (count < 3 * Gates / 2)
        fail($sformatf("case 4: %0d of %0d frames at the changes after the step decided", count,
                       2 * Gates));
      $display("case 4: 32 changes pending at a step of -1237 ns, %0d frames at their change ticks",
               count);
      traffic(3000);
    end

    // Case 5: status reads across changes from an arbitrary state to closed,
    // then to open and back twice, at both parities
    for (int n = 0; n < 5; n++) begin
      entries = '{make_entry(n % 2 == 1, 0, 0, 1600, 0)};
      configure(StatusGate, 0, 1600, 0, entries);
      arm_accepted(StatusGate);
      poll_status_change(StatusGate, n / 3);
    end
    if (status_polls != 6) fail("case 5: status reads not across every change");
    $display("case 5: SGATE_STATUS read every other cycle across %0d changes", status_polls);

    // Every gate's registers and drop count at the end
    clear_latches();
    foreach (model[g]) check_registers(g);
    foreach (model[g])
      if (model[g].short_gaps != 0) fail($sformatf("gate %0d list shows changes under %0d ns apart", g,
                                                    SgateMinIntervalNs));
    begin
      automatic int closed = 0;
      automatic int budget = 0;
      automatic int latched = 0;
      automatic int ipv = 0;
      foreach (model[g]) begin
        closed += model[g].closed_drops;
        budget += model[g].budget_drops;
        latched += model[g].latched_drops;
        ipv += model[g].ipv_passes;
      end
      $display("%0d frames, %0d dropped (%0d closed, %0d octets, %0d latched), %0d with IPV, %0d undecided left out",
               frames, dropped, closed, budget, latched, ipv, undecided);
      $display("%0d list commands, %0d list reads, %0d change time reads", list_commands, list_reads,
               change_reads);
      if (closed < 1000 || budget < 100 || latched < 100 || ipv < 1000)
        fail("frame outcomes not all seen");
    end
    pass();
  end

endmodule
