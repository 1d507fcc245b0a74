// Receive path of one port against a byte-level model of the frames sent
`timescale 1ns / 1fs
module tb_mac_rx;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam int MaxLen = 1522;
  localparam string TestName = "mac_rx";
  localparam int WatchdogCycles = 400000;
  localparam bit PreemptEnable = 1'b0;
  localparam bit VerifyEnable = 1'b0;
  localparam int VerifyTime = 1;

  `include "bf_unit_tb.svh"

  // Clocks: core 312.5 MHz, receive 156.25 MHz at -100 ppm
  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.39936)
  `BF_UNIT_CLOCK(tx_clk, 6.4)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  `include "bf_mac_port_tb.svh"

  // The transmit side stays idle
  assign {tx_valid, tx_sop, tx_eop, tx_data, tx_nbytes} = '0;
  assign {tx_stomp, tx_ct, tx_ts_request, tx_ts_tag} = '0;

  typedef enum {
    KindGood,
    KindFcs,
    KindErrorChar,
    KindRunt,
    KindOversize,
    KindOversizeError,
    KindOversizeLate,
    KindPreamble,
    KindReset,
    KindMaybe
  } kind_e;

  typedef struct {
    kind_e kind;
    byte unsigned payload[$];
    int wire_len;
    tick_t start_tick;
    int lane;
  } expect_t;

  typedef struct {
    byte unsigned payload[$];
    rx_status_t status;
    cap_t cap;
  } got_t;

  expect_t expected[$];
  got_t received[$];
  longint lag_sum[2] = '{0, 0};
  longint lag_count[2] = '{0, 0};
  longint lag_min = 100;
  longint lag_max = -100;
  longint model_count[MacCntCodes];
  longint dut_count[MacCntCodes];

  // Lane queue toward XGMII
  logic [8:0] lanes[$];

  function automatic void push_lane(logic ctrl, byte unsigned value);
    lanes.push_back({ctrl, value});
  endfunction

  task automatic send_word();
    logic [63:0] d;
    logic [ 7:0] c;
    for (int k = 0; k < 8; k++) begin
      logic [8:0] lane_value;
      lane_value = (lanes.size() > 0) ? lanes.pop_front() : 9'h107;
      c[k] = lane_value[8];
      d[8*k+:8] = lane_value[7:0];
    end
    rxd <= d;
    rxc <= c;
    @(posedge rx_clk);
  endtask

  // Builds one frame into the lane queue, after at least gap idle bytes
  task automatic queue_frame(input kind_e kind, input int wire_len, input int lane, input int gap,
                             output expect_t entry);
    byte unsigned frame[$];
    logic [31:0] fcs;
    int error_at;
    frame = {};
    for (int i = 0; i < wire_len - 4; i++) frame.push_back(8'($urandom));
    fcs = crc32(frame);
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
    if (kind == KindFcs) frame[wire_len-2] ^= 8'h5A;
    // Oversize frames with an error character ahead of the cut, which ends
    // the frame after 8 * floor(MaxLen / 8) + 8 bytes, or behind it
    case (kind)
      KindErrorChar: error_at = 14 + int'($urandom_range(0, wire_len - 20));
      KindOversizeError: error_at = int'($urandom_range(14, 8 * (MaxLen / 8) + 7));
      KindOversizeLate: error_at = int'($urandom_range(8 * (MaxLen / 8) + 8, wire_len - 5));
      default: error_at = -1;
    endcase
    for (int i = 0; i < gap; i++) push_lane(1'b1, 8'h07);
    while ((lanes.size() % 8) != lane) push_lane(1'b1, 8'h07);
    push_lane(1'b1, 8'hFB);
    for (int i = 0; i < 6; i++) push_lane(1'b0, (kind == KindPreamble && i == 3) ? 8'h57 : 8'h55);
    push_lane(1'b0, 8'hD5);
    foreach (frame[i]) begin
      if (i == error_at) push_lane(1'b1, 8'hFE);
      else push_lane(1'b0, frame[i]);
    end
    push_lane(1'b1, 8'hFD);
    // The MAC passes the error character on as a byte
    if (error_at >= 0) frame[error_at] = 8'hFE;
    entry.kind = kind;
    entry.payload = frame[0:wire_len-5];
    entry.wire_len = wire_len;
    entry.lane = lane;
    entry.start_tick = '0;
  endtask

  // Sends the lane queue; the word holding the start records the tick
  task automatic drain(inout expect_t entry, input int stop_after);
    int sent;
    bit start_seen;
    sent = 0;
    start_seen = 0;
    while (lanes.size() > 0 && (stop_after < 0 || sent < stop_after)) begin
      if (!start_seen) begin
        for (int k = 0; k < 8 && k < lanes.size(); k++) begin
          if (lanes[k] == 9'h1FB) begin
            start_seen = 1;
            entry.start_tick = tick;
          end
        end
      end
      send_word();
      sent++;
    end
  endtask

  // Monitor of the express context
  got_t current;
  bit   in_frame = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (rx_valid[1]) fail("preemptable context carried a word");
      if (rx_valid[0]) begin
        if (rx_sop[0]) begin
          if (in_frame) fail("sop inside a frame");
          if (!rx_active[0]) fail("sop while inactive");
          current.payload = {};
          current.cap = rx_cap[0];
          in_frame = 1;
        end else if (!in_frame) fail("word outside a frame");
        if (!rx_eop[0] && rx_nbytes[0] != 4'd8) fail("short word before eop");
        if (rx_nbytes[0] < 1 || rx_nbytes[0] > 8) fail($sformatf("nbytes %0d", rx_nbytes[0]));
        for (int k = 0; k < int'(rx_nbytes[0]); k++) current.payload.push_back(rx_data[0][8*k+:8]);
        if (rx_eop[0]) begin
          current.status = rx_status[0];
          received.push_back(current);
          in_frame = 0;
        end
      end
      for (int k = 0; k < MacCntCodes; k++) dut_count[k] += longint'(cnt_add[k]);
    end
  end

  function automatic void count(input cnt_e code, input longint amount);
    model_count[code] += amount;
  endfunction

  // Compares one received frame with its expectation
  function automatic void check_frame(input expect_t e, input got_t g, input int n);
    rx_status_t want;
    bit prefix_only;
    want = '0;
    prefix_only = 0;
    case (e.kind)
      KindFcs:  want.fcs_bad = 1;
      KindErrorChar: begin
        // The error character replaces a byte, so the FCS fails as well
        want.xgmii_error = 1;
        want.fcs_bad = 1;
      end
      KindRunt: want.runt = 1;
      KindOversize, KindOversizeLate: begin
        want.oversize = 1;
        prefix_only   = 1;
      end
      KindOversizeError: begin
        want.xgmii_error = 1;
        want.oversize = 1;
        prefix_only = 1;
      end
      KindReset: begin
        want.truncated = 1;
        prefix_only = 1;
      end
      default:  ;
    endcase
    if (g.status !== want) fail($sformatf("frame %0d status %b, expected %b", n, g.status, want));
    if (prefix_only) begin
      if (g.payload.size() > e.payload.size() + 1) fail($sformatf("frame %0d cut frame too long", n));
      if (e.kind inside {KindOversize, KindOversizeError, KindOversizeLate} &&
          g.payload.size() > MaxLen)
        fail($sformatf("frame %0d oversize frame longer than the limit", n));
      // The closing word of a truncated frame carries one filler byte
      for (int i = 0; i < g.payload.size() - ((e.kind == KindReset) ? 1 : 0); i++) begin
        if (g.payload[i] != e.payload[i]) fail($sformatf("frame %0d byte %0d differs", n, i));
      end
    end else begin
      if (g.payload.size() != e.payload.size()) fail($sformatf("frame %0d length %0d, expected %0d", n, g.payload.size(), e.payload.size()));
      foreach (e.payload[i]) begin
        if (g.payload[i] != e.payload[i]) fail($sformatf("frame %0d byte %0d is %h, expected %h", n, i, g.payload[i], e.payload[i]));
      end
      // Capture: sampled tick, plus one tick where the lane 4 flag is set,
      // behind the drive time by the synchronizer and input registers
      if (e.kind == KindGood) begin
        longint lag;
        if (g.cap.lane4 != (e.lane == 4)) fail($sformatf("frame %0d lane 4 flag %0d", n, g.cap.lane4));
        lag = longint'(g.cap.tick) + (g.cap.lane4 ? 1 : 0) - longint'(e.start_tick) -
            ((e.lane == 4) ? 1 : 0);
        if (lag < lag_min) lag_min = lag;
        if (lag > lag_max) lag_max = lag;
        lag_sum[e.lane/4] += lag;
        lag_count[e.lane/4]++;
        if (g.cap.frac != 0 || lag < -3 || lag > -1) fail($sformatf("frame %0d capture lag %0d ticks", n, lag));
      end
    end
  endfunction

  // Limit changes under traffic. A frame is checked against one value of the
  // limit for its whole length: the value in force TakeEffect before its
  // start character is driven, or one written after that and before the MAC
  // decodes the start character a few cycles later.
  localparam realtime TakeEffect = 16 * 6.4;
  localparam realtime DecodeLate = 4 * 6.4;

  typedef struct {
    realtime at;
    int value;
  } write_t;

  write_t limit_writes[$];
  bit limit_writing = 0;
  int limit_pool[8] = '{1535, 1536, 1023, 1024, 767, 768, 2000, 1200};

  initial begin
    forever begin
      @(posedge clk);
      if (limit_writing) begin
        int value;
        repeat ($urandom_range(40, 300)) @(posedge clk);
        value = limit_pool[$urandom_range(0, 7)];
        max_len <= (LenW + 1)'(value);
        limit_writes.push_back('{at: $realtime, value: value});
      end
    end
  end

  function automatic void limit_candidates(input realtime start, output int values[$]);
    int settled;
    settled = MaxLen;
    values = {};
    foreach (limit_writes[i]) begin
      if (limit_writes[i].at <= start - TakeEffect) settled = limit_writes[i].value;
      else if (limit_writes[i].at <= start + DecodeLate) values.push_back(limit_writes[i].value);
    end
    values.push_back(settled);
  endfunction

  typedef struct {
    expect_t entry;
    realtime start;
  } timed_t;

  task automatic limit_phase();
    timed_t sent[$];
    expect_t entry;
    int frames_good;
    int frames_cut;
    int frames_either;
    rx_status_t only_oversize;

    only_oversize = '0;
    only_oversize.oversize = 1'b1;
    received = {};
    limit_writing = 1;
    for (int i = 0; i < 160; i++) begin
      int length;
      timed_t item;
      // Around a limit of the pool, or anywhere
      if ($urandom_range(0, 3) == 0) length = $urandom_range(64, 2000);
      else length = limit_pool[$urandom_range(0, 7)] + $urandom_range(0, 4) - 2;
      if (length > 2000) length = 2000;
      queue_frame(KindGood, length, ($urandom_range(0, 1) == 1) ? 4 : 0, $urandom_range(5, 16),
                  entry);
      // The gap goes out first, so the start time is that of the start word
      foreach (lanes[k]) begin
        if (lanes[k] == 9'h1FB) begin
          repeat (k / 8) send_word();
          break;
        end
      end
      item.start = $realtime;
      drain(entry, -1);
      item.entry = entry;
      sent.push_back(item);

      // Receive reset between frames, with writes going on
      if (i == 80) begin
        repeat (40) @(posedge rx_clk);
        rx_rst <= 1'b1;
        repeat (3) @(posedge rx_clk);
        rx_rst <= 1'b0;
        repeat (100) @(posedge rx_clk);
        while (!rx_active[0]) @(posedge rx_clk);
      end
    end
    limit_writing = 0;
    repeat (600) @(posedge rx_clk);

    if (received.size() != sent.size()) begin
      fail($sformatf("limit phase: %0d frames received, %0d sent", received.size(), sent.size()));
    end
    frames_good = 0;
    frames_cut = 0;
    frames_either = 0;
    foreach (sent[i]) begin
      int values[$];
      bit may_pass;
      bit may_cut;
      got_t g;
      expect_t e;
      e = sent[i].entry;
      g = received[i];
      limit_candidates(sent[i].start, values);
      may_pass = 0;
      may_cut  = 0;
      foreach (values[k]) begin
        if (e.wire_len > values[k]) may_cut = 1;
        else may_pass = 1;
      end
      if (may_pass && may_cut) frames_either++;
      if (g.status == '0 && may_pass) begin
        if (g.payload != e.payload) fail($sformatf("limit phase frame %0d differs", i));
        count(CNT_RX_FRAMES, 1);
        count(CNT_RX_BYTES, longint'(e.wire_len));
        frames_good++;
      end else if (g.status == only_oversize && may_cut) begin
        count(CNT_RX_OVERSIZE, 1);
        frames_cut++;
      end else begin
        fail($sformatf(
             "limit phase frame %0d of %0d bytes has status %b, limit candidates %p",
             i,
             e.wire_len,
             g.status,
             values
             ));
      end
    end
    $display("limit phase: %0d writes, %0d frames passed, %0d oversize, %0d with two outcomes",
             limit_writes.size(), frames_good, frames_cut, frames_either);
    if (limit_writes.size() < 20 || frames_good < 20 || frames_cut < 20) begin
      fail("limit phase: too few writes or outcomes");
    end
  endtask

  initial begin
    expect_t entry;
    int gaps[4] = '{5, 8, 12, 16};
    int lengths[$];
    kind_e kinds[$];
    int sent_frames;

    void'($urandom(32'd1234));
    foreach (model_count[k]) begin
      model_count[k] = 0;
      dut_count[k]   = 0;
    end

    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge rx_clk);
    rx_rst <= 1'b0;
    tx_rst <= 1'b0;
    while (!rx_active[0]) @(posedge rx_clk);

    // Frame mix
    for (int i = 0; i < 60; i++) begin
      kinds.push_back(KindGood);
      lengths.push_back($urandom_range(64, MaxLen));
    end
    lengths[0] = 64;
    lengths[1] = 65;
    lengths[2] = MaxLen;
    lengths[3] = 68;
    lengths[4] = 69;
    for (int i = 0; i < 4; i++) begin
      kinds.push_back(KindFcs);
      lengths.push_back($urandom_range(64, 300));
      kinds.push_back(KindErrorChar);
      lengths.push_back($urandom_range(64, 300));
      kinds.push_back(KindRunt);
      lengths.push_back($urandom_range(24, 63));
    end
    kinds.push_back(KindOversize);
    lengths.push_back(MaxLen + 1);
    kinds.push_back(KindOversize);
    lengths.push_back(1700);
    for (int i = 0; i < 3; i++) begin
      kinds.push_back(KindOversizeError);
      lengths.push_back($urandom_range(MaxLen + 8, 2000));
      kinds.push_back(KindOversizeLate);
      lengths.push_back($urandom_range(MaxLen + 16, 2000));
    end
    kinds.push_back(KindOversizeError);
    lengths.push_back(1600);
    kinds.push_back(KindPreamble);
    lengths.push_back(100);
    // Shuffle all but the first five
    for (int i = kinds.size() - 1; i > 5; i--) begin
      int j;
      kind_e kt;
      int lt;
      j = $urandom_range(5, i);
      kt = kinds[i];
      lt = lengths[i];
      kinds[i] = kinds[j];
      lengths[i] = lengths[j];
      kinds[j] = kt;
      lengths[j] = lt;
    end

    sent_frames = 0;
    foreach (kinds[i]) begin
      queue_frame(kinds[i], lengths[i], ($urandom_range(0, 1) == 1) ? 4 : 0, gaps[$urandom_range(
                  0, 3)], entry);
      drain(entry, -1);
      if (kinds[i] != KindPreamble) expected.push_back(entry);
      case (kinds[i])
        KindGood: begin
          count(CNT_RX_FRAMES, 1);
          count(CNT_RX_BYTES, longint'(lengths[i]));
        end
        KindFcs: count(CNT_RX_FCS_ERROR, 1);
        KindErrorChar, KindPreamble, KindOversizeError: count(CNT_RX_XGMII_ERROR, 1);
        KindRunt: count(CNT_RX_RUNT, 1);
        KindOversize, KindOversizeLate: count(CNT_RX_OVERSIZE, 1);
        default: ;
      endcase
      sent_frames++;
    end

    // Receive reset in mid-frame, then a frame in the first cycle after it
    queue_frame(KindReset, 800, 0, 12, entry);
    drain(entry, 40);
    expected.push_back(entry);
    lanes = {};
    rx_rst <= 1'b1;
    rxd <= {8{8'h07}};
    rxc <= 8'hFF;
    repeat (4) @(posedge rx_clk);
    rx_rst <= 1'b0;

    // A frame that starts while the FIFO handshake after the reset is still
    // running is dropped, so this one may be absent, but never damaged.
    queue_frame(KindMaybe, 64, 0, 0, entry);
    drain(entry, -1);
    expected.push_back(entry);
    while (!rx_active[0]) @(posedge rx_clk);
    for (int i = 0; i < 6; i++) begin
      queue_frame(KindGood, $urandom_range(64, 400), ($urandom_range(0, 1) == 1) ? 4 : 0, 12,
                  entry);
      drain(entry, -1);
      expected.push_back(entry);
      count(CNT_RX_FRAMES, 1);
      count(CNT_RX_BYTES, longint'(entry.wire_len));
    end
    repeat (300) @(posedge rx_clk);

    // Compare, allowing the reset frame to be absent
    begin
      int g;
      g = 0;
      foreach (expected[i]) begin
        if (expected[i].kind == KindMaybe) begin
          if (g < received.size() && received[g].payload.size() == expected[i].payload.size() &&
              received[g].status == '0) begin
            expected[i].kind = KindGood;
            check_frame(expected[i], received[g], i);
            count(CNT_RX_FRAMES, 1);
            count(CNT_RX_BYTES, longint'(expected[i].wire_len));
            $display("frame in the first cycle after the receive reset arrived");
            g++;
          end else begin
            $display("frame in the first cycle after the receive reset was dropped");
          end
          continue;
        end
        if (expected[i].kind == KindReset) begin
          if (g < received.size() && received[g].status.truncated) begin
            check_frame(expected[i], received[g], i);
            count(CNT_RX_TRUNCATED, 1);
            $display("frame cut by the receive reset arrived truncated");
            g++;
          end
          continue;
        end
        if (g >= received.size()) fail($sformatf("frame %0d missing", i));
        check_frame(expected[i], received[g], i);
        g++;
      end
      if (g != received.size()) fail("extra frames received");
    end
    limit_phase();
    repeat (300) @(posedge clk);
    for (int k = 0; k < MacCntCodes; k++) begin
      if (model_count[k] != dut_count[k]) begin
        fail($sformatf("counter %0d is %0d, expected %0d", k, dut_count[k], model_count[k]));
      end
    end
    if (!link_seen) fail("link not seen");
    $display("checked %0d frames, capture minus drive tick from %0d to %0d", expected.size(),
             lag_min, lag_max);
    // The lane correction must make lane 4 starts line up with lane 0 starts
    begin
      real mean0;
      real mean4;
      mean0 = real'(lag_sum[0]) / real'(lag_count[0]);
      mean4 = real'(lag_sum[1]) / real'(lag_count[1]);
      $display("mean capture lag: lane 0 %0.2f, lane 4 %0.2f ticks", mean0, mean4);
      if (lag_count[0] < 5 || lag_count[1] < 5) fail("too few frames per lane");
      if (mean4 - mean0 > 0.5 || mean0 - mean4 > 0.5) fail("lane 4 capture correction");
    end
    pass();
  end

endmodule
