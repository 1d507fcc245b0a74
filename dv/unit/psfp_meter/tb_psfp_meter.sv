// Flow meters of bf_psfp against a model of the metering rules
module tb_psfp_meter;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  localparam int Streams = 64;
  localparam int Filters = 16;
  localparam int Meters = 6;
  localparam longint Latency = 7;
  localparam longint WatchdogCycles = 2000000;
  localparam longint TickStart = (longint'(1) << 32) - 30000;

  logic clk = 1'b0;
  logic rst;

  always #1.6 clk = ~clk;

  `include "bf_psfp_tb.svh"

  // Meter model, token amounts in 2^-14 bytes, ticks as true 64-bit counts
  typedef struct {
    longint cir;
    longint cbs;
    longint eir;
    longint ebs;
    bit coupling;
    bit color_aware;
    bit drop_yellow;
    bit red_enable;
    bit all_red;
    longint committed;
    longint excess;
    longint last;
  } meter_m;

  typedef struct {
    bit valid;
    bit blocked;
    int max_sdu;
    bit meter_enable;
    int meter;
  } filter_m;

  typedef enum {
    GREEN,
    YELLOW,
    RED
  } color_e;

  meter_m meters[Meters];
  filter_m filters[Filters];

  longint cycle;
  longint tick64;
  longint tick_offset;
  int errors;
  int checked;
  int colors[3];
  int dropped_yellow;
  int capped_refills;
  int late_frames;
  int unknown_length;
  int filtered;

  `include "bf_beat_tb.svh"

  int expected_count_code[$];
  int expected_count_index[$];
  int expected_yellow_index[$];

  function automatic void fail(string text);
    $display("FAIL psfp_meter: %s", text);
    errors++;
    $finish;
  endfunction

  // Management data layouts of the Interface document
  function automatic logic [MgmtDataW-1:0] pack_meter(meter_m m);
    logic [MgmtDataW-1:0] data;
    data         = '0;
    data[17:0]   = 18'(m.cir);
    data[46:32]  = 15'(m.cbs);
    data[81:64]  = 18'(m.eir);
    data[110:96] = 15'(m.ebs);
    data[128]    = m.coupling;
    data[129]    = m.color_aware;
    data[130]    = m.drop_yellow;
    data[131]    = m.red_enable;
    data[132]    = m.all_red;
    return data;
  endfunction

  function automatic logic [MgmtDataW-1:0] pack_filter(filter_m f);
    logic [MgmtDataW-1:0] data;
    data        = '0;
    data[0]     = f.valid;
    data[2]     = f.blocked;
    data[26:16] = 11'(f.max_sdu);
    data[41:32] = 10'(f.meter);
    data[47]    = f.meter_enable;
    return data;
  endfunction

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // One frame through its meter
  function automatic color_e meter_frame(int index, longint arrival, int len, bit dei);
    meter_m m;
    longint dt;
    longint fill_c;
    longint fill_e;
    longint overflow;
    longint charge;
    color_e color;
    m  = meters[index];
    dt = arrival - m.last;
    if (dt < 0) begin
      dt = 0;
      late_frames++;
    end
    if (dt > (longint'(1) << 28)) begin
      dt = longint'(1) << 28;
      capped_refills++;
    end
    fill_c   = m.committed + m.cir * dt;
    fill_e   = m.excess + m.eir * dt;
    overflow = 0;
    if (m.coupling && fill_c > (m.cbs << 14)) overflow = fill_c - (m.cbs << 14);
    m.committed = min2(m.cbs << 14, fill_c);
    m.excess = min2(m.ebs << 14, fill_e + overflow);
    if (arrival > m.last) m.last = arrival;

    charge = longint'(len) << 14;
    if (m.all_red) begin
      color = RED;
    end else if (!(m.color_aware && dei) && charge <= m.committed) begin
      color = GREEN;
      m.committed -= charge;
    end else if (charge <= m.excess) begin
      color = YELLOW;
      m.excess -= charge;
    end else begin
      color = RED;
    end
    if (color == RED && m.red_enable) m.all_red = 1'b1;
    meters[index] = m;
    return color;
  endfunction

  function automatic void expect_count(cnt_e code, int index);
    expected_count_code.push_back(int'(code));
    expected_count_index.push_back(index);
  endfunction

  function automatic beat_t model_beat(beat_t beat);
    beat_t want;
    want = beat;
    if (beat.mgmt_valid) begin
      int index;
      index = int'(beat.mgmt.index);
      want.mgmt.done = 1'b1;
      if (beat.mgmt.table_id == TBL_FILTER) begin
        filters[index].valid        = beat.mgmt.data[0];
        filters[index].blocked      = beat.mgmt.data[2];
        filters[index].max_sdu      = int'(beat.mgmt.data[26:16]);
        filters[index].meter        = int'(beat.mgmt.data[41:32]);
        filters[index].meter_enable = beat.mgmt.data[47];
      end else if (beat.mgmt.op == MGMT_WRITE) begin
        meter_m m;
        m.cir         = longint'(beat.mgmt.data[17:0]);
        m.cbs         = longint'(beat.mgmt.data[46:32]);
        m.eir         = longint'(beat.mgmt.data[81:64]);
        m.ebs         = longint'(beat.mgmt.data[110:96]);
        m.coupling    = beat.mgmt.data[128];
        m.color_aware = beat.mgmt.data[129];
        m.drop_yellow = beat.mgmt.data[130];
        m.red_enable  = beat.mgmt.data[131];
        m.all_red     = beat.mgmt.data[132];
        m.committed   = m.cbs << 14;
        m.excess      = m.ebs << 14;
        // The write takes the tick of the stage's cycle 1 (bf_psfp document)
        m.last        = tick64 + 1;
        meters[index] = m;
      end else begin
        meter_m m;
        m = meters[index];
        want.mgmt.data = pack_meter(m);
        want.mgmt.data[188:160] = 29'(m.committed);
        want.mgmt.data[220:192] = 29'(m.excess);
        want.mgmt.data[255:224] = 32'(m.last);
      end
    end else begin
      int stream;
      filter_m f;
      stream = int'(beat.frame.sid);
      f = filters[stream];
      if (f.valid) begin
        if (f.blocked) begin
          want.frame.drop = DROP_FILTER;
          want.frame.dest = '0;
          expect_count(CNT_STREAM_FILTER, stream);
          filtered++;
        end else if (beat.frame.len_valid && int'(beat.frame.len) > f.max_sdu) begin
          want.frame.drop = DROP_SDU;
          want.frame.dest = '0;
          expect_count(CNT_STREAM_SDU, stream);
          filtered++;
        end else begin
          color_e color;
          int len;
          color = GREEN;
          if (!beat.frame.len_valid) begin
            want.frame.sdu_check = 1'b1;
            want.frame.max_sdu   = len_t'(f.max_sdu);
            len                  = f.max_sdu;
            unknown_length++;
          end else begin
            len = int'(beat.frame.len);
          end
          if (f.meter_enable) begin
            longint arrival;
            tick_t age;
            // The capture tick is the low word of a tick at most 64 behind
            age = 32'(tick64) - beat.frame.cap.tick;
            arrival = tick64 - longint'(age);
            color   = meter_frame(f.meter, arrival, len, beat.frame.dei);
            colors[color]++;
          end
          if (color == RED || (color == YELLOW && meters[f.meter].drop_yellow)) begin
            want.frame.drop = DROP_METER;
            want.frame.dest = '0;
            expect_count(CNT_STREAM_METER, stream);
            if (color == YELLOW) dropped_yellow++;
          end else begin
            expect_count(CNT_STREAM_PASS, stream);
            if (color == YELLOW) begin
              want.frame.yellow = 1'b1;
              expected_yellow_index.push_back(stream);
            end
          end
        end
      end
    end
    return want;
  endfunction

  // Output checkers
  always @(negedge clk) begin
    if (!rst && beat_out.valid) begin
      beat_t want;
      take_expected(cycle, want);
      if (beat_out.beat !== want) begin
        fail($sformatf(
             "beat mismatch at cycle %0d: sid %0d drop %0d/%0d yellow %b/%b mgmt %b data %h/%h",
             cycle,
             want.frame.sid,
             beat_out.beat.frame.drop,
             want.frame.drop,
             beat_out.beat.frame.yellow,
             want.frame.yellow,
             want.mgmt_valid,
             beat_out.beat.mgmt.data[255:0],
             want.mgmt.data[255:0]
             ));
      end
      checked++;
    end
    if (!rst && cnt.valid) begin
      if (expected_count_code.size() == 0) fail("unexpected counter event");
      if (int'(cnt.counter) != expected_count_code[0] ||
          int'(cnt.index) != expected_count_index[0] || cnt.amount != 16'd1) begin
        fail($sformatf(
             "counter event %0d index %0d, expected %0d index %0d",
             cnt.counter,
             cnt.index,
             expected_count_code[0],
             expected_count_index[0]
             ));
      end
      void'(expected_count_code.pop_front());
      void'(expected_count_index.pop_front());
    end
    if (!rst && cnt_color.valid) begin
      if (expected_yellow_index.size() == 0) fail("unexpected yellow event");
      if (cnt_color.counter != CNT_STREAM_YELLOW || int'(cnt_color.index) != expected_yellow_index[0] ||
          cnt_color.amount != 16'd1) begin
        fail($sformatf("yellow event %0d index %0d", cnt_color.counter, cnt_color.index));
      end
      void'(expected_yellow_index.pop_front());
    end
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // Time and cycle count. A jump of tick_offset stands for a long idle time.
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign tick64 = TickStart + cycle + tick_offset;

  assign time_base.tick = 32'(tick64);
  assign time_base.tick_gray = '0;
  assign time_base.phc_ns = '0;
  assign time_base.phc_frac = '0;
  assign time_base.phc_ahead_ns = '0;
  assign time_base.step = 1'b0;

  // Stimulus
  task automatic drive(logic valid, beat_t beat);
    @(negedge clk);
    beat_in.valid = valid;
    beat_in.beat  = valid ? beat : '0;
    if (valid) begin
      expect_beat(model_beat(beat), cycle + Latency);
    end
  endtask

  // Every beat is followed by at least one idle cycle
  task automatic send(beat_t beat, int gap);
    drive(1'b1, beat);
    repeat (gap) drive(1'b0, '0);
  endtask

  function automatic beat_t frame(int stream, int len, bit len_valid, bit dei, int age);
    beat_t beat;
    beat                 = '0;
    beat.frame.sid_valid = 1'b1;
    beat.frame.sid       = stream_t'(stream);
    beat.frame.dest      = dest_t'($urandom_range(1, 511));
    beat.frame.prio      = 3'($urandom);
    beat.frame.len_valid = len_valid;
    beat.frame.at_eof    = len_valid;
    beat.frame.good      = 1'b1;
    beat.frame.len       = len_t'(len);
    beat.frame.dei       = dei;
    // The frame is driven in the next cycle
    beat.frame.cap.tick  = 32'(tick64 + 1 - age);
    return beat;
  endfunction

  function automatic beat_t frame_at(int stream, int len, longint arrival);
    beat_t beat;
    beat = frame(stream, len, 1'b1, 1'b0, 0);
    beat.frame.cap.tick = 32'(arrival);
    return beat;
  endfunction

  function automatic meter_m random_meter();
    meter_m m;
    m.cir = $urandom_range(0, 3) == 0 ? $urandom_range(0, 262143) : $urandom_range(200, 40000);
    m.eir = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(100, 30000);
    m.cbs = $urandom_range(0, 4) == 0 ? $urandom_range(0, 32767) : $urandom_range(60, 3000);
    m.ebs = $urandom_range(0, 4) == 0 ? $urandom_range(0, 32767) : $urandom_range(0, 3000);
    m.coupling = $urandom_range(0, 1);
    m.color_aware = $urandom_range(0, 1);
    m.drop_yellow = $urandom_range(0, 4) == 0;
    m.red_enable = $urandom_range(0, 9) == 0;
    m.all_red = 1'b0;
    m.committed = 0;
    m.excess = 0;
    m.last = 0;
    return m;
  endfunction

  task automatic write_meter(int index, meter_m m);
    send(mgmt_request(TBL_METER, MGMT_WRITE, index, pack_meter(m)), 1);
  endtask

  task automatic write_filter(int index, filter_m f);
    send(mgmt_request(TBL_FILTER, MGMT_WRITE, index, pack_filter(f)), 1);
  endtask

  task automatic random_frame(int gap);
    int stream;
    int len;
    bit len_valid;
    stream = $urandom_range(0, Filters - 1);
    len_valid = $urandom_range(0, 3) != 0;
    len = $urandom_range(60, filters[stream].max_sdu + 20);
    send(frame(stream, len, len_valid, $urandom_range(0, 1), $urandom_range(0, 40)), gap);
  endtask

  initial begin
    cycle          = 0;
    tick_offset    = 0;
    errors         = 0;
    checked        = 0;
    colors         = '{0, 0, 0};
    dropped_yellow = 0;
    capped_refills = 0;
    late_frames    = 0;
    unknown_length = 0;
    filtered       = 0;
    idle_inputs();
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (init_busy) @(negedge clk);

    // Tables
    for (int m = 0; m < Meters; m++) begin
      meters[m] = random_meter();
      write_meter(m, meters[m]);
    end
    for (int s = 0; s < Filters; s++) begin
      filter_m f;
      f.valid        = 1'b1;
      f.blocked      = (s == 15);
      f.max_sdu      = $urandom_range(100, 1600);
      f.meter_enable = (s != 14);
      f.meter        = s % Meters;
      write_filter(s, f);
    end

    // Worked example: 1 Gb/s, CBS 1,600, green, red, then green after 3,500 ticks
    begin
      meter_m  m;
      filter_m f;
      longint  first;
      m = '{cir: 6554, cbs: 1600, eir: 0, ebs: 0, default: 0};
      write_meter(5, m);
      f = '{valid: 1'b1, blocked: 1'b0, max_sdu: 1600, meter_enable: 1'b1, meter: 5};
      write_filter(13, f);
      repeat (4) drive(1'b0, '0);
      first = tick64 + 1;
      send(frame_at(13, 1500, first), 1);
      send(frame_at(13, 1500, first + 2), 1);
      repeat (3500) drive(1'b0, '0);
      send(frame_at(13, 1500, first + 3499), 1);
      if (colors[GREEN] != 1 || colors[RED] != 2) fail("worked example, 3,499 ticks");
      send(frame_at(13, 1500, first + 3500), 1);
      if (colors[GREEN] != 2) fail("worked example, 3,500 ticks");
      write_meter(5, random_meter());
    end

    // Random frames, beats two cycles apart on six meters
    for (int n = 0; n < 30000; n++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 85) begin
        random_frame($urandom_range(0, 19) == 0 ? $urandom_range(1, 400) : 1);
      end else if (choice < 90) begin
        int m;
        m = $urandom_range(0, Meters - 1);
        send(mgmt_request(TBL_METER, MGMT_READ, m, MgmtDataW'($urandom)), 1);
      end else if (choice < 92) begin
        int m;
        m = $urandom_range(0, Meters - 1);
        meters[m] = random_meter();
        write_meter(m, meters[m]);
      end else if (choice < 93) begin
        // A latched meter is cleared by writing it with its latch clear
        int m;
        m = $urandom_range(0, Meters - 1);
        if (meters[m].all_red) begin
          meter_m fresh;
          fresh = meters[m];
          fresh.all_red = 1'b0;
          write_meter(m, fresh);
        end
      end else begin
        repeat ($urandom_range(1, 300)) drive(1'b0, '0);
      end
    end

    // Long idle times: the refresh keeps every meter exact across tick wraps
    for (int jump = 0; jump < 5; jump++) begin
      repeat (Streams * 256 + 600) drive(1'b0, '0);
      @(negedge clk);
      tick_offset = tick_offset + (longint'(1) << 30) + $urandom_range(0, 100000);
      repeat (Streams * 256 + 600) drive(1'b0, '0);
      for (int n = 0; n < 200; n++) random_frame(1);
      for (int m = 0; m < Meters; m++) send(mgmt_request(TBL_METER, MGMT_READ, m, '0), 1);
    end

    repeat (20) drive(1'b0, '0);
    if (expected_beat.size() != 0) fail("beats missing at the end");
    if (expected_count_code.size() != 0) fail("counter events missing at the end");
    if (expected_yellow_index.size() != 0) fail("yellow events missing at the end");
    if (colors[GREEN] < 1000 || colors[YELLOW] < 1000 || colors[RED] < 1000)
      fail("colors not all seen");
    if (capped_refills < 5 || late_frames < 100 || dropped_yellow < 10 || unknown_length < 1000)
      fail("cases not all seen");
    $display(
        "green %0d yellow %0d red %0d, yellow dropped %0d, capped %0d, late %0d, unknown length %0d, filtered %0d, beats %0d",
        colors[GREEN], colors[YELLOW], colors[RED], dropped_yellow, capped_refills, late_frames,
        unknown_length, filtered, checked);
    if (errors == 0) $display("PASS psfp_meter");
    $finish;
  end

endmodule
