// Gate list engine against a timeline model, checked in every cycle
module tb_sched_gate;
  import bf_pkg::*;

  localparam int Entries = 16;
  localparam int IndexW = 4;
  localparam int Gates = 8;
  localparam int Changes = 40;
  localparam int WatchdogCycles = 3_000_000;
  localparam longint unsigned Margin = 8192;
  localparam longint unsigned HorizonMax = (1 << GateHorizonW) - 1;
  localparam int SettleCycles = 300;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL sched_gate: %s", reason);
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

  // Time base: look-ahead accumulator and a four-cycle delay to the PHC

  longint unsigned ahead_ns;
  int unsigned ahead_frac;
  longint unsigned inc_ns;
  int unsigned inc_frac;
  bit step_request;
  longint step_delta;
  logic [63:0] phc_ahead_ns;
  logic [63:0] phc_line[4];
  logic [63:0] phc_ns;
  logic step;
  tick_t tick;

  assign phc_ns = phc_line[3];

  always @(posedge clk) begin
    longint unsigned sum;
    if (rst) begin
      step <= 1'b0;
    end else begin
      sum = longint'(ahead_frac) + longint'(inc_frac);
      ahead_frac = sum[31:0];
      ahead_ns = ahead_ns + inc_ns + longint'(sum[32]);
      step <= 1'b0;
      if (step_request) begin
        ahead_ns = ahead_ns + step_delta;
        step_request = 1'b0;
        step <= 1'b1;
      end
    end
    phc_ahead_ns <= ahead_ns;
    phc_line[0]  <= phc_ahead_ns;
    for (int k = 1; k < 4; k++) phc_line[k] <= phc_line[k-1];
    tick <= rst ? '0 : tick + 1'b1;
  end

  // Device under test

  logic [63:0] admin_base;
  logic [31:0] admin_cycle;
  logic [31:0] admin_extension;
  logic [IndexW:0] admin_length;
  logic [15:0] hold_advance;
  logic [15:0] release_advance;
  logic arm;
  logic list_write;
  logic [IndexW-1:0] list_write_index;
  logic [Gates-1:0] list_write_states;
  logic [1:0] list_write_operation;
  logic [31:0] list_write_interval;
  logic list_read;
  logic list_read_oper;
  logic [IndexW-1:0] list_read_index;
  logic list_read_done;
  logic [Gates-1:0] list_read_states;
  logic [1:0] list_read_operation;
  logic [31:0] list_read_interval;
  logic pending;
  logic time_valid;
  logic running;
  logic step_hold;
  logic [63:0] change_time;
  logic [63:0] oper_base;
  logic [31:0] oper_cycle;
  logic [31:0] oper_extension;
  logic [IndexW:0] oper_length;
  logic change_error;
  logic [IndexW-1:0] entry_index;
  logic [Gates-1:0] gates;
  logic hold;
  logic [Gates-1:0] prev_gates;
  tick_t change_tick;
  tick_t entry_tick;
  logic [GateHorizonW-1:0] horizon[Gates];

  bf_gate_engine #(
      .ENTRIES(Entries),
      .GATES  (Gates)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .phc_ns              (phc_ns),
      .phc_ahead_ns        (phc_ahead_ns),
      .step                (step),
      .tick                (tick),
      .admin_base          (admin_base),
      .admin_cycle         (admin_cycle),
      .admin_extension     (admin_extension),
      .admin_length        (admin_length),
      .hold_advance        (hold_advance),
      .release_advance     (release_advance),
      .arm                 (arm),
      .list_write          (list_write),
      .list_write_index    (list_write_index),
      .list_write_states   (list_write_states),
      .list_write_operation(list_write_operation),
      .list_write_interval (list_write_interval),
      .list_read           (list_read),
      .list_read_oper      (list_read_oper),
      .list_read_index     (list_read_index),
      .list_read_done      (list_read_done),
      .list_read_states    (list_read_states),
      .list_read_operation (list_read_operation),
      .list_read_interval  (list_read_interval),
      .pending             (pending),
      .time_valid          (time_valid),
      .running             (running),
      .step_hold           (step_hold),
      .change_time         (change_time),
      .oper_base           (oper_base),
      .oper_cycle          (oper_cycle),
      .oper_extension      (oper_extension),
      .oper_length         (oper_length),
      .change_error        (change_error),
      .entry_index         (entry_index),
      .gates               (gates),
      .hold                (hold),
      .prev_gates          (prev_gates),
      .change_tick         (change_tick),
      .entry_tick          (entry_tick),
      .horizon             (horizon)
  );

  // Timeline model

  typedef struct {
    bit [Gates-1:0] states;
    bit [1:0] operation;
    longint unsigned interval;
  } model_entry_t;

  model_entry_t admin_list[Entries];
  model_entry_t oper_list[Entries];
  model_entry_t armed_list[Entries];
  int armed_length;
  longint unsigned armed_base;
  longint unsigned armed_cycle;
  longint unsigned armed_extension;
  int oper_count;
  longint unsigned model_oper_base;
  longint unsigned model_oper_cycle;
  longint unsigned model_oper_extension;

  bit m_running;
  bit m_pending;
  bit m_holding;
  bit m_extended;
  longint unsigned m_change;
  longint unsigned m_bound;
  longint unsigned m_start;
  longint unsigned m_end;
  int m_index;
  longint unsigned m_cycle_id;
  longint unsigned m_shown_cycle;
  bit [Gates-1:0] m_states;
  bit m_hold;
  bit [Gates-1:0] m_prev;
  tick_t m_change_tick;
  tick_t m_entry_tick;
  int m_errors;
  int dut_errors;
  int settle;
  bit check_hold;
  bit arm_now;
  int changes_done;
  int steps_seen;
  int steps_pending;
  int extensions;
  int cut_cycles;
  int restarts;
  int change_target;
  int cut_target;
  int extended_open_checks;
  longint unsigned horizon_seen[2][Gates];
  bit horizon_seen_valid[2];

  function automatic longint unsigned next_start(longint unsigned base, longint unsigned period,
                                                 longint unsigned at);
    longint unsigned count;
    if (at <= base) return base;
    count = (at - base + period - 1) / period;
    return base + count * period;
  endfunction

  function automatic longint unsigned bound_of(longint unsigned change, longint unsigned extension,
                                               longint unsigned t0);
    if (extension > change) return t0;
    return (change - extension > t0) ? change - extension : t0;
  endfunction

  // Entry shown at an offset into a cycle of the given length
  function automatic int entry_at(longint unsigned offset, longint unsigned length);
    longint unsigned start;
    int index;
    start = 0;
    index = 0;
    for (int i = 0; i < oper_count; i++) begin
      if (start <= offset && start < length) index = i;
      start += oper_list[i].interval;
    end
    return index;
  endfunction

  function automatic bit hold_after(bit [1:0] operation, bit current);
    if (operation == GATE_OP_HOLD) return 1'b1;
    if (operation == GATE_OP_RELEASE) return 1'b0;
    return current;
  endfunction

  task automatic model_reset();
    m_running = 0;
    m_pending = 0;
    m_holding = 0;
    m_extended = 0;
    m_states = '1;
    m_prev = '1;
    m_change_tick = '0;
    m_entry_tick = '0;
    m_hold = 0;
    m_index = 0;
    m_cycle_id = 0;
    m_shown_cycle = 0;
    settle = 0;
    oper_count = 0;
    model_oper_extension = 0;
    horizon_seen_valid = '{0, 0};
  endtask

  // Next two list changes after the time t, for the horizon. A cycle end
  // counts, also one that is then extended. Nothing is shown after an
  // extended end until C, so C is the change after it.
  task automatic next_changes(input longint unsigned t, output longint unsigned at[2],
                              output bit [Gates-1:0] states[2], output bit extended_first);
    longint unsigned start;
    longint unsigned finish;
    longint unsigned entry_start;
    int found;
    found = 0;
    extended_first = 0;
    start = m_holding ? m_end : m_start;
    finish = m_holding ? m_end + model_oper_cycle : m_end;
    while (found < 2) begin
      if (start > t && m_pending && start >= m_bound && start < m_change) begin
        extended_first = found == 0;
        at[found] = start;
        states[found] = oper_list[0].states;
        found++;
        if (found < 2) begin
          at[found] = m_change;
          states[found] = armed_list[0].states;
          found++;
        end
        break;
      end
      entry_start = start;
      for (int i = 0; i < oper_count && found < 2; i++) begin
        if (entry_start >= finish) break;
        if (entry_start > t) begin
          at[found] = entry_start;
          states[found] = oper_list[i].states;
          found++;
        end
        entry_start += oper_list[i].interval;
      end
      start  = finish;
      finish = finish + model_oper_cycle;
    end
  endtask

  function automatic longint unsigned left_of(longint unsigned at, longint unsigned t);
    if (at <= t) return 0;
    if (at - t > HorizonMax) return HorizonMax;
    return at - t;
  endfunction

  // One model step for the cycle whose PHC is t
  task automatic model_cycle(input longint unsigned t, input bit step_cycle, input tick_t now);
    bit [Gates-1:0] shown_before;
    int index;
    shown_before = m_states;

    if (step_cycle) begin
      steps_seen++;
      if (m_running) begin
        m_holding = 1;
        m_extended = 0;
        m_end = next_start(model_oper_base, model_oper_cycle, t + Margin);
      end
      if (m_pending) begin
        m_errors++;
        steps_pending++;
        m_change = next_start(armed_base, armed_cycle, t + Margin);
        m_bound  = bound_of(m_change, model_oper_extension, t + Margin);
      end
      settle = 0;
    end

    if (arm_now) begin
      m_change = next_start(armed_base, armed_cycle, t + Margin);
      m_bound = bound_of(m_change, model_oper_extension, t + Margin);
      m_pending = 1;
      settle = 0;
    end

    forever begin
      if (m_pending && t >= m_change) begin
        if (m_running && !m_extended && !m_holding && m_change > m_start) cut_cycles++;
        oper_list = armed_list;
        oper_count = armed_length;
        model_oper_base = armed_base;
        model_oper_cycle = armed_cycle;
        model_oper_extension = armed_extension;
        m_start = m_change;
        m_end = m_change + armed_cycle;
        m_running = 1;
        m_pending = 0;
        m_holding = 0;
        m_extended = 0;
        m_cycle_id++;
        m_index = 0;
        m_shown_cycle = m_cycle_id;
        m_entry_tick = now;
        m_states = oper_list[0].states;
        m_hold = hold_after(oper_list[0].operation, m_hold);
        settle = 0;
        changes_done++;
      end else if (m_running && !m_extended && t >= m_end) begin
        if (m_pending && m_end >= m_bound && m_end < m_change) begin
          m_extended = 1;
          extensions++;
        end else begin
          m_start = m_end;
          m_end   = m_start + model_oper_cycle;
          if (m_holding) restarts++;
          m_holding = 0;
          m_cycle_id++;
        end
      end else begin
        break;
      end
    end

    if (m_running && !m_extended && !m_holding) begin
      index = entry_at(t - m_start, m_end - m_start);
      if (index != m_index || m_cycle_id != m_shown_cycle) begin
        m_index = index;
        m_shown_cycle = m_cycle_id;
        m_entry_tick = now;
        m_states = oper_list[index].states;
        m_hold = hold_after(oper_list[index].operation, m_hold);
      end
    end

    if (m_states != shown_before) begin
      m_prev = shown_before;
      m_change_tick = now;
    end
  endtask

  // Expected horizon of cycle n, compared with the output of cycle n-2
  task automatic check_horizon(input longint unsigned t);
    longint unsigned at[2];
    bit [Gates-1:0] states[2];
    longint unsigned expected;
    longint unsigned limit;
    bit extended_first;
    for (int g = 0; g < Gates; g++) begin
      extended_first = 0;
      if (!m_running && !m_pending) begin
        expected = HorizonMax;
      end else if (!m_running || m_extended) begin
        expected = left_of(m_change, t);
      end else begin
        next_changes(t, at, states, extended_first);
        limit = states[0][g] ? at[1] : at[0];
        if (m_pending && m_change < limit) limit = m_change;
        expected = left_of(limit, t);
      end
      if (settle >= SettleCycles && extended_first && states[0][g]) extended_open_checks++;
      if (horizon_seen[0][g] > expected) begin
        $display("cycle %0d gate %0d horizon %0d expected at most %0d (t %0d)", cycle, g,
                 horizon_seen[0][g], expected, t);
        fail("horizon beyond the next close");
      end
      if (settle >= SettleCycles && horizon_seen[0][g] != expected) begin
        $display("cycle %0d gate %0d horizon %0d expected %0d (t %0d)", cycle, g,
                 horizon_seen[0][g], expected, t);
        $display("  running %b pending %b extended %b holding %b C %0d S %0d E %0d", m_running,
                 m_pending, m_extended, m_holding, m_change, m_start, m_end);
        $display("  dut pending %b time_valid %b change_time %0d seq %0d", pending, time_valid,
                 change_time, u_dut.u_sequencer.seq_state);
        fail("horizon");
      end
    end
  endtask

  // Checks at the falling edge, on the values of the cycle
  bit [3:0] step_line;
  bit model_on;
  longint unsigned checked_cycles;

  always @(negedge clk) begin
    if (rst || !model_on) begin
      step_line = '0;
      horizon_seen_valid = '{0, 0};
    end else begin
      model_cycle(phc_ns, step_line[3], tick);
      step_line = {step_line[2:0], step};
      arm_now   = 0;
      if (settle < SettleCycles) settle++;

      if (gates !== m_states) begin
        $display("cycle %0d t %0d gates %h expected %h", cycle, phc_ns, gates, m_states);
        fail("gate states");
      end
      if (check_hold && hold !== m_hold) begin
        $display(
            "cycle %0d t %0d hold %b expected %b index %0d ext %b holding %b pending %b C %0d S %0d E %0d count %0d",
            cycle, phc_ns, hold, m_hold, m_index, m_extended, m_holding, m_pending, m_change,
            m_start, m_end, oper_count);
        for (int k = 0; k < 3; k++)
        $display(
            "  queue %0d valid %b at %0d hold_at %0d op %0d index %0d boundary %b",
            k,
            u_dut.u_executor.queue_valid[k],
            u_dut.u_executor.queue[k].at,
            u_dut.u_executor.queue[k].hold_at,
            u_dut.u_executor.queue[k].operation,
            u_dut.u_executor.queue[k].index,
            u_dut.u_executor.queue[k].boundary
        );
        for (int i = 0; i < oper_count; i++)
        $display(
            "  entry %0d states %h op %0d interval %0d",
            i,
            oper_list[i].states,
            oper_list[i].operation,
            oper_list[i].interval
        );
        fail("hold");
      end
      if (entry_index !== IndexW'(m_index)) begin
        $display("cycle %0d t %0d entry %0d expected %0d, gates %h", cycle, phc_ns, entry_index,
                 m_index, gates);
        fail("entry index");
      end
      if (prev_gates !== m_prev || change_tick !== m_change_tick) fail("gate history");
      if (entry_tick !== m_entry_tick) begin
        $display("cycle %0d t %0d entry tick %0d expected %0d", cycle, phc_ns, entry_tick,
                 m_entry_tick);
        fail("entry start tick");
      end
      if (settle > 200 && time_valid && m_pending && change_time !== m_change) begin
        $display("cycle %0d change time %0d expected %0d", cycle, change_time, m_change);
        fail("change time");
      end
      if (change_error) dut_errors++;

      // The output of the arm cycle and the one before cannot know the arm
      if (horizon_seen_valid[0] && settle >= 3) check_horizon(phc_ns);
      horizon_seen[0] = horizon_seen[1];
      horizon_seen_valid[0] = horizon_seen_valid[1];
      for (int g = 0; g < Gates; g++) horizon_seen[1][g] = horizon[g];
      horizon_seen_valid[1] = 1;
      checked_cycles++;
    end
  end

  // Stimulus

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_entry(input int index, input model_entry_t entry);
    @(posedge clk);
    list_write <= 1'b1;
    list_write_index <= IndexW'(index);
    list_write_states <= entry.states;
    list_write_operation <= entry.operation;
    list_write_interval <= 32'(entry.interval);
    @(posedge clk);
    list_write <= 1'b0;
  endtask

  task automatic read_entry(input bit oper, input int index, output model_entry_t entry);
    @(posedge clk);
    list_read <= 1'b1;
    list_read_oper <= oper;
    list_read_index <= IndexW'(index);
    do @(posedge clk); while (!list_read_done);
    entry.states = list_read_states;
    entry.operation = list_read_operation;
    entry.interval = list_read_interval;
    list_read <= 1'b0;
  endtask

  // A random list whose changes are at least 64 ns apart
  task automatic random_list(output int length, output longint unsigned period,
                             input int max_interval);
    longint unsigned sum;
    longint unsigned start;
    length = 1 + $urandom_range(0, Entries - 1);
    sum = 0;
    for (int i = 0; i < length; i++) begin
      admin_list[i].states = 8'($urandom);
      admin_list[i].operation = 2'($urandom_range(0, 2));
      admin_list[i].interval = ($urandom_range(0, 3) == 0) ? 64 : $urandom_range(64, max_interval);
      sum += admin_list[i].interval;
    end
    // Powers of two make the remainder meet the cycle time exactly
    case ($urandom_range(
        0, 3
    ))
      0: period = sum;
      1: period = sum + $urandom_range(64, 800);
      2: period = 64'd1 << $urandom_range(8, 14);
      default: period = $urandom_range(128, 32'(sum + 200));
    endcase
    if (period < 128) period = 128;
    start = 0;
    for (int i = 0; i < length; i++) begin
      if (start < period && period - start < 64) period = start + 64;
      start += admin_list[i].interval;
    end
  endtask

  task automatic program_and_arm(input int length, input longint unsigned period,
                                 input longint unsigned base, input longint unsigned extension);
    model_entry_t readback;
    for (int i = 0; i < length; i++) write_entry(i, admin_list[i]);
    for (int i = 0; i < length; i++) begin
      read_entry(1'b0, i, readback);
      if (readback != admin_list[i]) fail("administrative list read back");
    end
    @(posedge clk);
    admin_base <= base;
    admin_cycle <= 32'(period);
    admin_extension <= 32'(extension);
    admin_length <= (IndexW + 1)'(length);
    @(posedge clk);
    arm <= 1'b1;
    armed_list = admin_list;
    armed_length = length;
    armed_base = base;
    armed_cycle = period;
    armed_extension = extension;
    arm_now = 1;
    change_target = changes_done + 1;
    @(posedge clk);
    arm <= 1'b0;
  endtask

  // A base time for the next change, of one of several kinds
  function automatic longint unsigned pick_base(input longint unsigned now,
                                                output longint unsigned extension);
    longint unsigned boundary;
    extension = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 3000);
    boundary  = m_running ? next_start(model_oper_base, model_oper_cycle, now + 3000) : now + 3000;
    case ($urandom_range(
        0, 5
    ))
      0: return now - $urandom_range(0, 200_000);
      // A difference of one high bit and a long run of zeros
      5: return now - (64'd1 << 40) - $urandom_range(0, 100_000);
      1: return now + $urandom_range(2000, 40_000);
      2: return boundary;
      3: return boundary + $urandom_range(0, 32'(extension));
      default: return boundary + model_oper_cycle + $urandom_range(0, 3000);
    endcase
  endfunction

  task automatic wait_change(input int limit);
    int waited;
    waited = 0;
    while (changes_done < change_target) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $display("change %0d pending %b C %0d t %0d base %0d cycle %0d", changes_done, m_pending,
                 m_change, phc_ns, armed_base, armed_cycle);
        fail("configuration change never came");
      end
    end
  endtask

  task automatic request_step(input longint delta);
    @(posedge clk);
    step_delta   = delta;
    step_request = 1'b1;
  endtask

  task automatic random_trim();
    inc_ns   = 3;
    inc_frac = $urandom_range(32'h0A3D_70A3, 32'h5C28_F5C2);
  endtask

  initial begin
    int length;
    longint unsigned period;
    longint unsigned base;
    longint unsigned extension;
    model_entry_t readback;

    rst = 1'b1;
    ahead_ns = 64'd5_000_000_000_000;
    ahead_frac = 0;
    inc_ns = 3;
    inc_frac = 32'h3333_3333;
    step_request = 1'b0;
    arm = 1'b0;
    list_write = 1'b0;
    list_read = 1'b0;
    list_read_oper = 1'b0;
    list_read_index = '0;
    hold_advance = '0;
    release_advance = '0;
    admin_base = '0;
    admin_cycle = 32'd1000;
    admin_extension = '0;
    admin_length = 1;
    model_on = 0;
    check_hold = 1;
    changes_done = 0;
    checked_cycles = 0;
    arm_now = 0;
    model_reset();
    steps_seen = 0;
    steps_pending = 0;
    m_errors = 0;
    dut_errors = 0;
    extensions = 0;
    extended_open_checks = 0;
    cut_cycles = 0;
    restarts = 0;
    wait_cycles(5);
    rst <= 1'b0;
    @(posedge clk);
    model_on = 1;
    wait_cycles(200);

    // Changes inside a running cycle of a full list, with a cycle end of
    // the running list between the arm and max(C - extension, T0). That end
    // must start a cycle as usual, which is then cut short at C. The arm
    // offset moves that end from before T0 to after it.
    for (int round = 0; round < 6; round++) begin
      longint unsigned cycle_start;
      longint unsigned arm_offset;
      arm_offset = 1000 + 2700 * round;
      for (int i = 0; i < Entries; i++) begin
        admin_list[i].states = 8'(8'h10 + 16 * (round % 2) + i);
        admin_list[i].operation = GATE_OP_SET;
        admin_list[i].interval = 900 + 25 * i;
      end
      program_and_arm(Entries, 15_446, phc_ns + 9000, 4120);
      wait_change(200_000);
      wait_cycles(2000);

      while ((phc_ns - m_start) < arm_offset || (phc_ns - m_start) > arm_offset + 100) begin
        @(posedge clk);
      end
      cycle_start = m_start;
      for (int i = 0; i < Entries; i++) begin
        admin_list[i].states = 8'(8'h52 + 3 * i);
        admin_list[i].operation = GATE_OP_SET;
        admin_list[i].interval = i == 1 ? 2000 : 102 + 70 * i;
      end
      program_and_arm(Entries, 18_303, cycle_start + 15_446 + 12_443, 3000);
      if (m_bound <= cycle_start + 15_446)
        fail("directed change has no cycle end before the bound");
      cut_target = cut_cycles + 1;
      wait_change(200_000);
      wait_cycles(4000);
      if (cut_cycles != cut_target) fail("directed change did not cut a cycle short");
    end

    // A cycle end extended to C, where the last entry, entry 0 and entry 1
    // keep gate 3 open and entry 0 closes gate 0. Before that end the
    // horizon of gate 3 is C and that of gate 0 the end itself, although
    // the planner has already queued entry 1 of a cycle that never starts.
    begin
      longint unsigned cycle_end;
      int checks_before;
      admin_list[0] = '{states: 8'h2e, operation: GATE_OP_SET, interval: 74};
      admin_list[1] = '{states: 8'h39, operation: GATE_OP_SET, interval: 103};
      admin_list[2] = '{states: 8'h56, operation: GATE_OP_SET, interval: 500};
      admin_list[3] = '{states: 8'hbe, operation: GATE_OP_SET, interval: 1323};
      program_and_arm(4, 2000, phc_ns + 9000, 1500);
      wait_change(200_000);
      wait_cycles(1000);

      checks_before = extended_open_checks;
      cycle_end = next_start(model_oper_base, model_oper_cycle, phc_ns + 12_000);
      for (int i = 0; i < 3; i++) begin
        admin_list[i] = '{states: 8'(8'h81 << i), operation: GATE_OP_SET, interval: 300};
      end
      program_and_arm(3, 900, cycle_end + 1000, 0);
      if (m_bound > cycle_end || m_change != cycle_end + 1000) begin
        fail("directed extension has no extended cycle end");
      end
      wait_change(200_000);
      wait_cycles(1000);
      if (extended_open_checks == checks_before) begin
        fail("directed extension never checked an open gate before the extended end");
      end
      $display("%0d horizon checks of an open gate before an extended cycle end",
               extended_open_checks - checks_before);
    end

    // Changes of every kind, with rate trims and steps between them. The
    // first one has a power-of-two cycle and a base time 2^40 ns back, so
    // that the remainder meets the cycle time exactly on the way.
    for (int change = 0; change < Changes; change++) begin
      random_list(length, period, change < Changes / 2 ? 400 : 1500);
      base = pick_base(phc_ns, extension);
      if (change == 0) begin
        length = 2;
        admin_list[0].interval = 500;
        admin_list[1].interval = 500;
        period = 1024;
        base = phc_ns - (64'd1 << 40) - 12_345;
      end
      program_and_arm(length, period, base, extension);

      case ($urandom_range(
          0, 5
      ))
        0: begin
          wait_cycles($urandom_range(50, 3000));
          random_trim();
        end
        1: begin
          wait_cycles($urandom_range(100, 3000));
          request_step($urandom_range(0, 1) ? longint'($urandom_range(0, 60_000
                       )) : -longint'($urandom_range(0, 60_000)));
        end
        default: ;
      endcase
      wait_change(2_000_000);

      for (int i = 0; i < length; i++) begin
        read_entry(1'b1, i, readback);
        if (readback != admin_list[i]) fail("operational list read back");
      end

      // Run on, with a step in mid-cycle now and then
      wait_cycles($urandom_range(500, 8000));
      if ($urandom_range(0, 2) == 0) begin
        request_step($urandom_range(0, 1) ? longint'($urandom_range(0, 20_000
                     )) : -longint'($urandom_range(0, 20_000)));
        wait_cycles($urandom_range(2000, 12_000));
      end
      if ($urandom_range(0, 2) == 0) random_trim();
    end

    // Hold advance on long entries, without changes or steps nearby
    begin
      longint unsigned start_time;
      int hold_ok;
      for (int i = 0; i < 4; i++) begin
        admin_list[i].states   = 8'($urandom);
        admin_list[i].interval = 2000;
      end
      admin_list[0].operation = GATE_OP_HOLD;
      admin_list[1].operation = GATE_OP_SET;
      admin_list[2].operation = GATE_OP_RELEASE;
      admin_list[3].operation = GATE_OP_HOLD;
      check_hold = 0;
      hold_advance = 16'd300;
      release_advance = 16'd500;
      program_and_arm(4, 8000, pick_base(phc_ns, extension), 0);
      wait_change(2_000_000);
      wait_cycles(3000);
      // hold rises 300 ns before entries 0 and 3 and falls 500 ns before entry 2
      hold_ok = 0;
      start_time = m_start;
      repeat (4000) begin
        @(negedge clk);
        begin
          longint unsigned offset;
          bit expected;
          offset = (phc_ns - model_oper_base) % 8000;
          if (offset >= 6000 - 300 || offset < 4000 - 500) expected = 1;
          else expected = 0;
          if (hold !== expected) begin
            $display("t %0d offset %0d hold %b expected %b", phc_ns, offset, hold, expected);
            fail("hold advance");
          end
          hold_ok++;
        end
      end
      if (start_time == 0) fail("hold phase never started");

      // A step while hold is low keeps it low until the restart, where
      // entry 0 raises it without the advance
      begin
        int held_cycles;
        int after_cycles;
        int steps_before;
        held_cycles  = 0;
        after_cycles = 0;
        steps_before = steps_seen;
        while ((phc_ns - model_oper_base) % 8000 < 3600 || (phc_ns - model_oper_base) % 8000 > 3700) begin
          @(negedge clk);
        end
        request_step(longint'(20_000));
        repeat (6000) begin
          longint unsigned offset;
          bit expected;
          @(negedge clk);
          #1;
          if (steps_seen == steps_before) continue;
          offset   = (phc_ns - model_oper_base) % 8000;
          expected = m_holding ? 1'b0 : (offset >= 6000 - 300 || offset < 4000 - 500);
          if (hold !== expected) begin
            $display("t %0d offset %0d holding %b hold %b expected %b", phc_ns, offset, m_holding,
                     hold, expected);
            fail("hold across a step");
          end
          if (m_holding) held_cycles++;
          else after_cycles++;
        end
        if (held_cycles < 2000 || after_cycles == 0) fail("step with hold advance not reached");
      end
      hold_advance = '0;
      release_advance = '0;
    end

    // A step that lands just before the low word of the PHC wraps, so the
    // restart time is found from T1 = t(s) + 8,192 ns with a carry into the
    // high word
    begin
      longint unsigned wrap;
      int restarts_before;
      wrap = ((phc_ns >> 32) + 2) << 32;
      restarts_before = restarts;
      request_step(longint'(wrap - 5000 - phc_ns));
      wait_cycles(20_000);
      if (restarts == restarts_before || phc_ns < wrap)
        fail("step across the word wrap not reached");
    end

    // Core reset in mid-cycle, then idle states and a fresh change
    @(posedge clk);
    rst <= 1'b1;
    model_on = 0;
    wait_cycles(3);
    rst <= 1'b0;
    model_reset();
    check_hold = 1;
    @(posedge clk);
    model_on = 1;
    wait_cycles(100);
    random_list(length, period, 400);
    program_and_arm(length, period, phc_ns + 5000, 0);
    wait_change(200_000);
    wait_cycles(5000);

    if (m_errors != dut_errors) begin
      $display("change errors %0d expected %0d", dut_errors, m_errors);
      fail("change error count");
    end
    $display("checked %0d cycles, %0d changes, %0d steps (%0d while pending), %0d restarts",
             checked_cycles, changes_done, steps_seen, steps_pending, restarts);
    $display("%0d change errors", m_errors);
    $display("%0d extended cycles, %0d cycles cut short by a change", extensions, cut_cycles);
    $display("%0d horizon checks of an open gate before an extended cycle end in all",
             extended_open_checks);
    if (steps_pending == 0 || restarts == 0 || extensions == 0 || cut_cycles == 0) begin
      fail("a case of the plan was never reached");
    end
    $display("PASS sched_gate");
    $finish;
  end

endmodule
