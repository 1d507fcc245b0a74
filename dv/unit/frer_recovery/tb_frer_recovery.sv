// Sequence recovery of bf_frer against a model of both algorithms
module tb_frer_recovery;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  parameter int Streams = 1024;
  localparam longint Latency = 4;
  localparam int WatchdogCycles = 3000000;
  localparam int UnitCycles = 4096;
  localparam logic [19:0] RegBase = 20'h60000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  `include "bf_frer_tb.svh"

  // Model state, as the Interface document gives it
  typedef struct {
    bit enable;
    bit match;
    bit take_no_seq;
    bit strip;
    bit latent;
    bit take_any;
    bit [15:0] recov;
    bit [31:0] history;
    int difference;
    int latent_errors;
    bit [19:0] last;
    int depth;
  } instance_t;

  typedef struct {
    int counter;
    int index;
    int amount;
  } event_t;

  instance_t model[Streams];
  bit gen_enable[Streams];
  bit [15:0] gen_next[Streams];

  int cfg_history = 32;
  int cfg_timeout = 76294;
  int cfg_paths = 2;
  int cfg_limit = 16;
  int cfg_test_period = 152588;
  int cfg_reset_period = 2288818;
  int model_latent_total = 0;
  int model_latent_handle = 0;
  bit model_irq_status = 0;

  // Stimulus: beats in order with the gap in cycles before each
  beat_t send_queue[$];
  int gap_queue[$];
  beat_t sent_beat[$];
  longint sent_cycle[$];

  event_t expected_events[$];
  longint cycle = 0;
  longint tick = 0;
  longint tick_at[64];
  longint units_at_request = 0;
  int checked = 0;
  int events_checked = 0;
  bit scan_open = 1'b1;
  int scan_test_rounds = 0;
  int scan_reset_rounds = 0;
  longint last_test_unit = 0;
  longint last_reset_unit = 0;
  longint units_seen = 0;
  int last_scan_index = -1;
  bit round_test = 0;
  bit round_reset = 0;

  // Tallies that show the corner cases were reached
  int count_passed = 0;
  int count_discarded = 0;
  int count_rogue = 0;
  int count_lost = 0;
  int count_out_of_order = 0;
  int count_resets = 0;
  int count_tagless = 0;
  int count_latent = 0;
  int count_wraps = 0;

  task automatic fail(string reason);
    $display("FAIL frer_recovery: %s", reason);
    $fatal(1);
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("cycle watchdog expired");
  end

  // Saturating latent difference
  function automatic int saturate(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic bit [31:0] below(int count);
    if (count >= 32) return 32'hFFFF_FFFF;
    return (32'd1 << count) - 32'd1;
  endfunction

  function automatic bit expired(int h, bit [19:0] now);
    bit [19:0] elapsed;
    elapsed = now - model[h].last;
    return !model[h].take_any && cfg_timeout != 0 && int'(elapsed) >= cfg_timeout;
  endfunction

  function automatic void expect_event(int counter, int index, int amount);
    event_t e;
    e.counter = counter;
    e.index   = index;
    e.amount  = amount;
    expected_events.push_back(e);
  endfunction

  function automatic void take_new(int h, bit [15:0] s, bit [19:0] now);
    model[h].take_any   = 0;
    model[h].recov      = s;
    model[h].history    = 32'd1;
    model[h].depth      = 1;
    model[h].last       = now;
    model[h].difference = saturate(model[h].difference + cfg_paths - 1);
  endfunction

  // One frame through recovery and generation
  function automatic beat_t model_frame(beat_t beat, bit [19:0] now);
    beat_t want;
    int h;
    bit drop;
    want = beat;
    h    = int'(beat.frame.sid);
    drop = 0;
    if (!beat.frame.sid_valid || h >= Streams || beat.frame.drop != DROP_NONE ||
        (beat.frame.at_eof && !beat.frame.good))
      return want;
    if (model[h].enable) begin
      bit [15:0] s;
      bit [15:0] d;
      bit [15:0] back;
      bit passed;
      s = beat.frame.rtag_seq;
      d = s - model[h].recov;
      back = model[h].recov - s;
      passed = 0;
      if (!beat.frame.rtag_valid) begin
        expect_event(CNT_FRER_TAGLESS, h, 1);
        count_tagless++;
        drop = !model[h].take_no_seq;
      end else if (model[h].take_any || expired(h, now)) begin
        if (!model[h].take_any) begin
          expect_event(CNT_FRER_RESETS, h, 1);
          count_resets++;
        end
        take_new(h, s, now);
        expect_event(CNT_FRER_PASSED, h, 1);
        passed = 1;
      end else if (model[h].match) begin
        if (d == 0) begin
          drop = 1;
          model[h].difference = saturate(model[h].difference - 1);
          expect_event(CNT_FRER_DISCARDED, h, 1);
          count_discarded++;
        end else begin
          model[h].recov = s;
          model[h].history = 32'd1;
          model[h].depth = 1;
          model[h].last = now;
          model[h].difference = saturate(model[h].difference + cfg_paths - 1);
          expect_event(CNT_FRER_PASSED, h, 1);
          passed = 1;
          if (d[15]) begin
            expect_event(CNT_FRER_OUT_OF_ORDER, h, 1);
            count_out_of_order++;
          end
        end
      end else if (d == 0 || (back < 16'(cfg_history) && model[h].history[back[4:0]])) begin
        drop = 1;
        model[h].difference = saturate(model[h].difference - 1);
        expect_event(CNT_FRER_DISCARDED, h, 1);
        count_discarded++;
      end else if (back < 16'(cfg_history)) begin
        model[h].history[back[4:0]] = 1'b1;
        model[h].last = now;
        model[h].difference = saturate(model[h].difference + cfg_paths - 1);
        expect_event(CNT_FRER_PASSED, h, 1);
        expect_event(CNT_FRER_OUT_OF_ORDER, h, 1);
        count_out_of_order++;
        passed = 1;
      end else if (d < 16'(cfg_history)) begin
        int lost;
        lost = 0;
        // Positions L - d to L - 1 below the depth leave the window
        for (int p = cfg_history - int'(d); p < cfg_history; p++) begin
          if (p < model[h].depth && !model[h].history[p]) lost++;
        end
        model[h].history = ((model[h].history << d) | 32'd1) & below(cfg_history);
        model[h].depth = (model[h].depth + int'(d) < cfg_history) ? model[h].depth + int'(d) :
            cfg_history;
        if (s < model[h].recov) count_wraps++;
        model[h].recov = s;
        model[h].last = now;
        model[h].difference = saturate(model[h].difference + cfg_paths - 1);
        expect_event(CNT_FRER_PASSED, h, 1);
        passed = 1;
        if (lost != 0) begin
          expect_event(CNT_FRER_LOST, h, lost);
          count_lost += lost;
        end
      end else begin
        drop = 1;
        expect_event(CNT_FRER_ROGUE, h, 1);
        count_rogue++;
      end
      if (passed) count_passed++;
      if (drop) begin
        want.frame.drop = DROP_FRER_DUP;
        want.frame.dest = '0;
      end else if (beat.frame.rtag_valid && model[h].strip) begin
        want.frame.rtag_op = RTAG_STRIP;
      end
    end
    if (gen_enable[h] && !beat.frame.rtag_valid && !drop) begin
      want.frame.seq = gen_next[h];
      want.frame.rtag_op = RTAG_INSERT;
      gen_next[h] = gen_next[h] + 16'd1;
    end
    return want;
  endfunction

  function automatic logic [MgmtDataW-1:0] rec_data(int h);
    logic [MgmtDataW-1:0] data;
    data = '0;
    data[0] = model[h].enable;
    data[1] = model[h].match;
    data[2] = model[h].take_no_seq;
    data[3] = model[h].strip;
    data[4] = model[h].latent;
    data[5] = model[h].take_any;
    data[31:16] = model[h].recov;
    data[63:32] = model[h].history;
    data[79:64] = 16'(model[h].difference);
    data[95:80] = 16'(model[h].latent_errors);
    data[115:96] = model[h].last;
    data[121:116] = 6'(model[h].depth);
    return data;
  endfunction

  function automatic beat_t model_mgmt(beat_t beat, bit [19:0] now);
    beat_t want;
    int h;
    want = beat;
    h = int'(beat.mgmt.index);
    unique case (beat.mgmt.table_id)
      TBL_FRER_REC: begin
        if (h >= Streams || !(beat.mgmt.op inside {MGMT_READ, MGMT_WRITE})) begin
          want.mgmt.error = 1'b1;
        end else if (beat.mgmt.op == MGMT_WRITE) begin
          model[h].enable        = beat.mgmt.data[0];
          model[h].match         = beat.mgmt.data[1];
          model[h].take_no_seq   = beat.mgmt.data[2];
          model[h].strip         = beat.mgmt.data[3];
          model[h].latent        = beat.mgmt.data[4];
          model[h].take_any      = beat.mgmt.data[5];
          model[h].recov         = beat.mgmt.data[31:16];
          model[h].history       = beat.mgmt.data[63:32];
          model[h].difference    = int'($signed(beat.mgmt.data[79:64]));
          model[h].latent_errors = int'(beat.mgmt.data[95:80]);
          model[h].last          = now;
          model[h].depth         = int'(beat.mgmt.data[121:116]);
          want.mgmt.done         = 1'b1;
        end else begin
          want.mgmt.data = rec_data(h);
          want.mgmt.done = 1'b1;
        end
      end
      TBL_FRER_GEN: begin
        if (h >= Streams || !(beat.mgmt.op inside {MGMT_READ, MGMT_WRITE})) begin
          want.mgmt.error = 1'b1;
        end else if (beat.mgmt.op == MGMT_WRITE) begin
          gen_enable[h] = beat.mgmt.data[0];
          gen_next[h] = beat.mgmt.data[31:16];
          want.mgmt.done = 1'b1;
        end else begin
          want.mgmt.data = '0;
          want.mgmt.data[0] = gen_enable[h];
          want.mgmt.data[31:16] = gen_next[h];
          want.mgmt.done = 1'b1;
        end
      end
      TBL_FRER_TIMER: begin
        if (h >= Streams || beat.mgmt.op != MGMT_SCAN) begin
          want.mgmt.error = 1'b1;
        end else if (model[h].enable) begin
          bit timed_out;
          want.mgmt.done = 1'b1;
          timed_out = expired(h, now);
          if (timed_out) begin
            model[h].take_any = 1;
            expect_event(CNT_FRER_RESETS, h, 1);
            count_resets++;
          end
          if (beat.mgmt.data[0] && model[h].latent &&
              (model[h].difference > cfg_limit || model[h].difference < -cfg_limit)) begin
            if (model[h].latent_errors < 65535) model[h].latent_errors++;
            model_latent_total++;
            model_latent_handle = h;
            model_irq_status = 1;
            count_latent++;
          end
          if (beat.mgmt.data[1] && model[h].latent) begin
            model[h].difference = 0;
            expect_event(CNT_FRER_LATENT_RESET, h, 1);
          end
        end else begin
          want.mgmt.done = 1'b1;
        end
      end
      default: ;
    endcase
    return want;
  endfunction

  // Driver: stimulus beats first, a scan beat when the queue is empty or
  // has waited for sixteen beats, like the pipeline arbiter
  int beats_since_scan = 0;
  longint last_send = -100;

  always @(negedge clk) begin
    beat_in.valid = 1'b0;
    mgmt_req.ready = 1'b0;
    if (!rst && !init_busy && cycle >= last_send + 2) begin
      if (mgmt_req.valid && scan_open && (send_queue.size() == 0 || beats_since_scan >= 16)) begin
        beat_t beat;
        beat = '0;
        beat.mgmt_valid = 1'b1;
        beat.mgmt = mgmt_req.mgmt;
        beat.frame.sid = stream_t'($urandom);
        check_scan(mgmt_req.mgmt);
        beat_in.valid = 1'b1;
        beat_in.beat = beat;
        mgmt_req.ready = 1'b1;
        sent_beat.push_back(beat);
        sent_cycle.push_back(cycle);
        beats_since_scan = 0;
        last_send = cycle;
      end else if (send_queue.size() != 0 && cycle >= last_send + gap_queue[0]) begin
        void'(gap_queue.pop_front());
        beat_in.valid = 1'b1;
        beat_in.beat = send_queue.pop_front();
        sent_beat.push_back(beat_in.beat);
        sent_cycle.push_back(cycle);
        beats_since_scan++;
        last_send = cycle;
      end
    end
  end

  // Time: one tick per cycle, plus whole units on request
  int unit_jumps = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (unit_jumps > 0) begin
      tick = tick + UnitCycles;
      unit_jumps--;
    end else begin
      tick = tick + 1;
    end
    time_base.tick = tick_t'(tick);
    units_seen = tick / UnitCycles;
    tick_at[cycle%64] = tick;
  end

  // Output and counter checks
  event_t pending_check;

  always @(negedge clk) begin
    if (!rst && beat_out.valid) begin
      beat_t  beat;
      beat_t  want;
      longint when;
      bit [19:0] now;
      if (sent_beat.size() == 0) fail("unexpected output beat");
      beat = sent_beat.pop_front();
      when = sent_cycle.pop_front();
      if (cycle != when + Latency)
        fail($sformatf("beat out at cycle %0d, expected %0d", cycle, when + Latency));
      // The stage reads the tick in the cycle after it takes the beat
      now = 20'(tick_at[(when+1)%64] >> 12);
      if (beat.mgmt_valid) want = model_mgmt(beat, now);
      else want = model_frame(beat, now);
      if (beat_out.beat !== want) begin
        fail($sformatf(
             "beat %0d mismatch: drop %0d op %0d seq %h done %b error %b data %h, expected drop %0d op %0d seq %h done %b error %b data %h",
             checked, beat_out.beat.frame.drop, beat_out.beat.frame.rtag_op,
             beat_out.beat.frame.seq, beat_out.beat.mgmt.done, beat_out.beat.mgmt.error,
             beat_out.beat.mgmt.data[127:0], want.frame.drop, want.frame.rtag_op,
             want.frame.seq, want.mgmt.done, want.mgmt.error, want.mgmt.data[127:0]));
      end
      checked++;
    end
    if (!rst && cnt.valid) begin
      event_t e;
      if (expected_events.size() == 0)
        fail($sformatf("unexpected counter event %0d index %0d", cnt.counter, cnt.index));
      e = expected_events.pop_front();
      if (int'(cnt.counter) != e.counter || int'(cnt.index) != e.index ||
          int'(cnt.amount) != e.amount)
        fail($sformatf("counter event %0d/%0d amount %0d, expected %0d/%0d amount %0d",
                       cnt.counter, cnt.index, cnt.amount, e.counter, e.index, e.amount));
      events_checked++;
    end
  end

  logic request_before = 1'b0;

  always @(negedge clk) begin
    if (mgmt_req.valid && !request_before) units_at_request = units_seen;
    request_before = mgmt_req.valid;
  end

  // Scan requests: instances in turn, flags fixed for a round and set by the
  // period rule to within two units. Called by the driver at each grant.
  task automatic check_scan(mgmt_t request);
    int index;
    index = int'(request.index);
    if (request.table_id != TBL_FRER_TIMER || request.op != MGMT_SCAN)
      fail("scan request of another table");
    if (index != (last_scan_index + 1) % Streams)
      fail($sformatf("scan of instance %0d after %0d", index, last_scan_index));
    last_scan_index = index;
    if (index == 0) begin
      round_test  = request.data[0];
      round_reset = request.data[1];
      if (round_test) begin
        if (cfg_test_period == 0 || units_at_request - last_test_unit < cfg_test_period - 2)
          fail("latent test round before its period");
        last_test_unit = units_at_request;
        scan_test_rounds++;
      end else if (cfg_test_period != 0 &&
                   units_at_request - last_test_unit > cfg_test_period + 2) begin
        fail("latent test round missed");
      end
      if (round_reset) begin
        if (cfg_reset_period == 0 || units_at_request - last_reset_unit < cfg_reset_period - 2)
          fail("latent reset round before its period");
        last_reset_unit = units_at_request;
        scan_reset_rounds++;
      end else if (cfg_reset_period != 0 &&
                   units_at_request - last_reset_unit > cfg_reset_period + 2) begin
        fail("latent reset round missed");
      end
    end else if (request.data[0] != round_test || request.data[1] != round_reset) begin
      fail("latent flags changed within a round");
    end
  endtask


  // Register access
  task automatic reg_access(bit write, int offset, logic [31:0] wdata, output logic [31:0] rdata,
                            output logic err);
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = write;
    regs.addr  = RegBase + 20'(offset);
    regs.wdata = wdata;
    regs.wstrb = 4'hF;
    do @(negedge clk); while (!regs.ack);
    rdata = regs.rdata;
    err = regs.err;
    // The request is held through the acknowledge cycle
    @(negedge clk);
    regs.req = 1'b0;
    regs.we  = 1'b0;
  endtask

  task automatic reg_write(int offset, logic [31:0] value, logic want_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, offset, value, rdata, err);
    if (err !== want_err) fail($sformatf("write of %h to register %h: err %b", value, offset, err));
  endtask

  task automatic reg_expect(int offset, logic [31:0] value);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b0, offset, '0, rdata, err);
    if (err || rdata !== value)
      fail($sformatf("register %h reads %h (err %b), expected %h", offset, rdata, err, value));
  endtask

  // Configuration changes wait for an idle pipeline, so the model's copy
  // holds for every beat in flight
  task automatic settle();
    while (send_queue.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  task automatic set_history(int length);
    settle();
    reg_write(32'h04, length);
    cfg_history = length;
  endtask

  task automatic set_timeout(int units);
    settle();
    reg_write(32'h08, units);
    cfg_timeout = units;
  endtask

  // Stimulus helpers
  function automatic beat_t frame(int h, bit rtag_valid, bit [15:0] s);
    beat_t beat;
    beat = '0;
    beat.frame.sid_valid = 1'b1;
    beat.frame.sid = stream_t'(h);
    beat.frame.good = 1'b1;
    beat.frame.at_eof = 1'b1;
    beat.frame.len_valid = 1'b1;
    beat.frame.len = len_t'(64 + $urandom_range(0, 1400));
    beat.frame.rtag_valid = rtag_valid;
    beat.frame.rtag_seq = s;
    beat.frame.seq = seq_t'($urandom);
    beat.frame.rtag_op = RTAG_KEEP;
    beat.frame.dest = dest_t'($urandom_range(1, 511));
    return beat;
  endfunction

  task automatic push(beat_t beat, int gap = 2);
    send_queue.push_back(beat);
    gap_queue.push_back(gap);
  endtask

  task automatic send_seq(int h, bit [15:0] s, int gap = 2);
    push(frame(h, 1'b1, s), gap);
  endtask

  task automatic write_rec(int h, bit match, bit take_no_seq = 0, bit strip = 0,
                           bit latent = 0);
    beat_t beat;
    beat = mgmt_request(TBL_FRER_REC, MGMT_WRITE, h, '0);
    beat.mgmt.data[0] = 1'b1;
    beat.mgmt.data[1] = match;
    beat.mgmt.data[2] = take_no_seq;
    beat.mgmt.data[3] = strip;
    beat.mgmt.data[4] = latent;
    beat.mgmt.data[5] = 1'b1;
    push(beat, 2);
  endtask

  task automatic table_beat(table_e table_id, mgmt_op_e op, int h, logic [MgmtDataW-1:0] data);
    push(mgmt_request(table_id, op, h, data), 2);
  endtask

  // Copies of numbers first to last over several paths, each path with its
  // own delay and jitter, merged in arrival order. A cut path stops at cut.
  typedef struct {
    longint arrival;
    bit [15:0] s;
  } copy_t;

  task automatic send_paths(int h, bit [15:0] first, int count, int paths, int jitter,
                            int cut_path = -1, int cut_at = 0, int dup_percent = 0);
    copy_t copies[$];
    for (int i = 0; i < count; i++) begin
      for (int p = 0; p < paths; p++) begin
        copy_t c;
        if (p == cut_path && i >= cut_at) continue;
        c.arrival = longint'(i) * 8 + p * 3 + $urandom_range(0, jitter);
        c.s = first + 16'(i);
        copies.push_back(c);
        if ($urandom_range(0, 99) < dup_percent) begin
          c.arrival += $urandom_range(0, 4);
          copies.push_back(c);
        end
      end
    end
    copies.sort with (item.arrival);
    foreach (copies[k]) send_seq(h, copies[k].s, $urandom_range(2, 4));
  endtask

  // Delivered numbers of one instance in a run, from the beats leaving
  int delivered[int];
  int watch_instance = -1;

  always @(negedge clk) begin
    if (!rst && beat_out.valid && !beat_out.beat.mgmt_valid && watch_instance >= 0 &&
        int'(beat_out.beat.frame.sid) == watch_instance && beat_out.beat.frame.rtag_valid &&
        beat_out.beat.frame.drop == DROP_NONE)
    begin
      int s;
      s = int'(beat_out.beat.frame.rtag_seq);
      delivered[s] = delivered.exists(s) ? delivered[s] + 1 : 1;
    end
  end

  task automatic check_delivered(bit [15:0] first, int count, string what);
    settle();
    for (int i = 0; i < count; i++) begin
      int s;
      s = int'(16'(first + 16'(i)));
      if (!delivered.exists(s) || delivered[s] != 1)
        fail($sformatf("%s: number %0d delivered %0d times", what, s,
                       delivered.exists(s) ? delivered[s] : 0));
    end
    if (delivered.size() != count) fail($sformatf("%s: numbers outside the run delivered", what));
    delivered.delete();
  endtask

  initial begin
    idle_inputs();
    for (int h = 0; h < Streams; h++) begin
      model[h] = '{default: 0};
      gen_enable[h] = 0;
      gen_next[h] = '0;
    end
    void'($urandom(32'd7));

    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (!init_busy) fail("init_busy low right after reset");
    while (init_busy) @(negedge clk);

    // Reset values and refused writes
    reg_expect(32'h04, 32);
    reg_expect(32'h08, 76294);
    reg_expect(32'h0C, 64);
    reg_expect(32'h10, 152588);
    reg_expect(32'h14, 2288818);
    reg_expect(32'h18, 2);
    reg_expect(32'h1C, 16);
    reg_write(32'h04, 0, 1'b1);
    reg_write(32'h04, 33, 1'b1);
    reg_write(32'h0C, 15, 1'b1);
    reg_write(32'h18, 9, 1'b1);
    reg_write(32'h08, 32'h80000, 1'b1);
    reg_write(32'h00, 0, 1'b1);
    reg_write(32'h30, 0, 1'b1);
    reg_expect(32'h04, 32);

    // Slow scan during the directed cases, so that pairs stay two cycles apart
    reg_write(32'h0C, 65535);
    set_timeout(0);

    // Wrap amid duplicates: two paths, copies back to back and three cycles
    // apart, reordered within the window, across 65,535 to 0
    write_rec(1, 0);
    watch_instance = 1;
    for (int i = 0; i < 40; i++) begin
      bit [15:0] s;
      s = 16'hFFEC + 16'(i);
      send_seq(1, s, 2);
      send_seq(1, s, (i % 2 == 0) ? 2 : 3);
    end
    check_delivered(16'hFFEC, 40, "wrap with copies two and three cycles apart");
    write_rec(1, 0);
    send_paths(1, 16'hFFF0, 100, 3, 12, -1, 0, 10);
    check_delivered(16'hFFF0, 100, "wrap amid duplicates on three paths");
    watch_instance = -1;

    $display("frer_recovery: %0d: short history", cycle);
    // Short history: rogue numbers, late numbers and lost numbers
    set_history(8);
    write_rec(2, 0);
    send_seq(2, 100);
    send_seq(2, 103);
    send_seq(2, 101);
    send_seq(2, 101);
    send_seq(2, 110);
    send_seq(2, 102);
    send_seq(2, 95);
    send_seq(2, 100 + 30000);
    send_seq(2, 100 - 30000);
    send_seq(2, 118);
    send_seq(2, 117);
    send_seq(2, 125);

    $display("frer_recovery: %0d: vector and match on the same", cycle);
    // Vector and match on the same traffic
    write_rec(3, 0);
    write_rec(4, 1);
    begin
      bit [15:0] order[$];
      for (int i = 0; i < 60; i++) begin
        order.push_back(16'hFFE0 + 16'(i));
        if (i % 5 == 0) order.push_back(16'hFFE0 + 16'(i));
      end
      for (int k = 0; k < 20; k++) begin
        int a;
        a = $urandom_range(1, order.size() - 2);
        {order[a], order[a+1]} = {order[a+1], order[a]};
      end
      foreach (order[k]) begin
        send_seq(3, order[k]);
        send_seq(4, order[k]);
      end
    end
    set_history(32);

    $display("frer_recovery: %0d: tagless frames", cycle);
    // Tagless frames, strip and generation on the same handle
    write_rec(5, 0, 1, 1);
    write_rec(6, 0, 0, 0);
    table_beat(TBL_FRER_GEN, MGMT_WRITE, 5, {368'd0, 16'hFFFE, 16'd1});
    table_beat(TBL_FRER_GEN, MGMT_WRITE, 6, {368'd0, 16'h0010, 16'd1});
    for (int i = 0; i < 6; i++) begin
      push(frame(5, 1'b0, 0));
      push(frame(6, 1'b0, 0));
      send_seq(5, 16'(i));
      send_seq(6, 16'(i));
    end

    $display("frer_recovery: %0d: reset timeout between", cycle);
    // Reset timeout between two copies of one number. With the scan slow the
    // frame finds the timeout itself, then a scan finds it
    set_timeout(3);
    write_rec(7, 0);
    send_seq(7, 500);
    send_seq(7, 501);
    settle();
    unit_jumps = 5;
    repeat (8) @(negedge clk);
    send_seq(7, 501);
    send_seq(7, 502);
    send_seq(7, 501);
    settle();
    reg_write(32'h0C, 16);
    unit_jumps = 5;
    repeat (8) @(negedge clk);
    begin
      int rounds;
      rounds = 0;
      while (last_scan_index != 7 || rounds < 1) begin
        @(negedge clk);
        if (last_scan_index == 0) rounds = 1;
      end
    end
    repeat (20) @(negedge clk);
    send_seq(7, 40000);
    send_seq(7, 502);
    settle();
    reg_write(32'h0C, 65535);
    set_timeout(0);

    $display("frer_recovery: %0d: latent error raised", cycle);
    // Latent error raised by a silent path, then reset
    settle();
    reg_write(32'h10, 2);
    cfg_test_period = 2;
    reg_write(32'h14, 6);
    cfg_reset_period = 6;
    reg_write(32'h1C, 10);
    cfg_limit = 10;
    reg_write(32'h24, 1);
    write_rec(8, 0, 0, 0, 1);
    write_rec(9, 0, 0, 0, 1);
    send_paths(8, 16'd0, 30, 2, 6, 1, 10);
    send_paths(9, 16'd0, 30, 2, 6);
    settle();
    if (irq) fail("interrupt before the latent test");
    reg_write(32'h0C, 16);
    begin
      int waited;
      waited = 0;
      while (!irq && waited < 400000) begin
        @(negedge clk);
        if (waited % 2048 == 0) unit_jumps = 1;
        waited++;
      end
      if (!irq) fail("no latent error interrupt from the silent path");
    end
    // Let a reset round pass as well
    begin
      int waited;
      waited = 0;
      while (scan_reset_rounds == 0 && waited < 800000) begin
        @(negedge clk);
        if (waited % 2048 == 0) unit_jumps = 1;
        waited++;
      end
      if (scan_reset_rounds == 0) fail("no latent reset round");
    end
    reg_write(32'h0C, 65535);
    settle();
    repeat (2000) @(negedge clk);
    reg_expect(32'h20, 1);
    reg_expect(32'h28, model_latent_handle);
    reg_expect(32'h2C, model_latent_total);
    reg_write(32'h20, 1);
    reg_expect(32'h20, 0);
    if (irq) fail("interrupt still high after clearing");
    reg_write(32'h10, 0);
    cfg_test_period = 0;
    reg_write(32'h14, 0);
    cfg_reset_period = 0;

    $display("frer_recovery: %0d: random", cycle);
    // Random: many instances at full size, two to four paths, reordering,
    // duplicates, cut paths, table writes and reads, with a faster scan
    reg_write(32'h0C, 200);
    set_timeout(6);
    for (int run = 0; run < 60; run++) begin
      int h;
      int paths;
      int count;
      bit watched;
      bit [15:0] first;
      h = $urandom_range(10, Streams - 1);
      paths = $urandom_range(2, 4);
      count = $urandom_range(20, 80);
      first = 16'($urandom);
      if (run % 3 == 0) first = 16'hFFFF - 16'($urandom_range(0, 40));
      // Every fourth run is a vector instance whose deliveries are counted
      watched = (run % 4 == 1);
      write_rec(h, !watched && $urandom_range(0, 3) == 0, $urandom_range(0, 1),
                $urandom_range(0, 1));
      if (watched) watch_instance = h;
      send_paths(h, first, count, paths, 10,
                 ($urandom_range(0, 1) != 0) ? $urandom_range(0, paths - 1) : -1,
                 $urandom_range(0, 40), 5);
      if ($urandom_range(0, 4) == 0) push(frame(h, 1'b0, 0));
      if ($urandom_range(0, 5) == 0) send_seq(h, first + 16'($urandom_range(100, 60000)));
      if ($urandom_range(0, 3) == 0) table_beat(TBL_FRER_REC, MGMT_READ, h, '0);
      settle();
      if (watched) begin
        check_delivered(first, count, $sformatf("run %0d on %0d paths", run, paths));
        watch_instance = -1;
      end
      if (run % 10 == 9) begin
        unit_jumps = 8;
        repeat (4000) @(negedge clk);
      end
    end

    $display("frer_recovery: %0d: random interleaving", cycle);
    // Random interleaving of instances with copies two cycles apart
    for (int k = 0; k < 8; k++) write_rec(20 + k, k % 3 == 0);
    for (int k = 0; k < 4000; k++) begin
      int h;
      h = 20 + $urandom_range(0, 7);
      send_seq(h, 16'($urandom_range(0, 40)) + 16'hFFF0, $urandom_range(2, 3));
    end
    settle();

    $display("frer_recovery: %0d: final contents", cycle);
    // Final contents of every instance
    reg_write(32'h0C, 65535);
    scan_open = 1'b0;
    settle();
    for (int h = 0; h < Streams; h++) table_beat(TBL_FRER_REC, MGMT_READ, h, '0);
    table_beat(TBL_FRER_REC, MGMT_READ, Streams, '0);
    table_beat(TBL_FRER_TIMER, MGMT_READ, 3, '0);
    settle();
    repeat (10) @(negedge clk);
    if (expected_events.size() != 0)
      fail($sformatf("%0d counter events missing", expected_events.size()));

    if (count_discarded < 100 || count_rogue < 3 || count_lost < 10 || count_out_of_order < 20 ||
        count_resets < 3 || count_tagless < 10 || count_latent < 1 || count_wraps < 10)
      fail($sformatf(
           "corner cases not reached: discarded %0d rogue %0d lost %0d out of order %0d resets %0d tagless %0d latent %0d wraps %0d",
           count_discarded, count_rogue, count_lost, count_out_of_order, count_resets,
           count_tagless, count_latent, count_wraps));

    $display(
        "frer_recovery: %0d beats, %0d events; passed %0d discarded %0d rogue %0d lost %0d out of order %0d resets %0d tagless %0d latent %0d wraps %0d; %0d test and %0d reset rounds",
        checked, events_checked, count_passed, count_discarded, count_rogue, count_lost,
        count_out_of_order, count_resets, count_tagless, count_latent, count_wraps,
        scan_test_rounds, scan_reset_rounds);
    $display("PASS frer_recovery");
    $finish;
  end

endmodule
