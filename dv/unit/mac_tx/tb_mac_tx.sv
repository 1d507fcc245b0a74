// Transmit path of one port against an XGMII monitor with its own CRC
`timescale 1ns / 1fs
module tb_mac_tx;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_tx";
  localparam int WatchdogCycles = 400000;
  localparam bit PreemptEnable = 1'b0;
  localparam bit VerifyEnable = 1'b0;
  localparam int VerifyTime = 1;

  `include "bf_unit_tb.svh"

  // Clocks: core 312.5 MHz, transmit 156.25 MHz at -100 ppm
  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.4)
  `BF_UNIT_CLOCK(tx_clk, 6.39936)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  `include "bf_mac_port_tb.svh"

  typedef enum {
    KindGood,
    KindStomp,
    KindUnderrun,
    KindReset
  } kind_e;

  typedef struct {
    kind_e kind;
    byte unsigned payload[$];
    bit ts;
    logic [15:0] tag;
  } expect_t;

  typedef struct {
    byte unsigned bytes[$];
    bit error_char;
    int error_at;
    bit cut;
    longint start_pos;
    longint end_pos;
    tick_t start_tick;
  } wire_t;

  expect_t expected[$];
  wire_t seen[$];
  longint model_count[MacCntCodes];
  longint dut_count[MacCntCodes];
  logic [15:0] cap_tags[$];
  tick_t cap_ticks[$];

  // Source on the core side of the express context
  logic src_valid = 1'b0;
  logic src_sop = 1'b0;
  logic src_eop = 1'b0;
  logic [63:0] src_data = '0;
  logic [3:0] src_nbytes = '0;
  logic src_stomp = 1'b0;
  logic src_ct = 1'b0;
  logic src_ts_request = 1'b0;
  logic [15:0] src_ts_tag = '0;

  assign tx_valid = {1'b0, src_valid};
  assign tx_sop = {1'b0, src_sop};
  assign tx_eop = {1'b0, src_eop};
  assign tx_data = {64'd0, src_data};
  assign tx_nbytes = {4'd0, src_nbytes};
  assign tx_stomp = {1'b0, src_stomp};
  assign tx_ct = {1'b0, src_ct};
  assign tx_ts_request = {1'b0, src_ts_request};
  assign tx_ts_tag = {16'd0, src_ts_tag};

  // The source changes its outputs at the falling edge only. Ready does not
  // depend on valid, so it is sampled there for the next rising edge.
  task automatic send_frame(input byte unsigned payload[$], input bit stomp, input bit ct,
                            input bit ts, input logic [15:0] tag, input int pause_at,
                            input int pause_cycles);
    int words;
    bit taken;
    words = (payload.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [63:0] d;
      int n;
      if (w == pause_at) begin
        @(negedge clk);
        src_valid = 1'b0;
        repeat (pause_cycles) @(posedge clk);
      end
      n = (w == words - 1) ? payload.size() - 8 * w : 8;
      d = '0;
      for (int k = 0; k < n; k++) d[8*k+:8] = payload[8*w+k];
      do begin
        @(negedge clk);
        src_valid = 1'b1;
        src_sop = (w == 0);
        src_eop = (w == words - 1);
        src_data = d;
        src_nbytes = 4'(n);
        src_stomp = stomp && (w == words - 1);
        src_ct = ct;
        src_ts_request = ts;
        src_ts_tag = tag;
        taken = tx_ready[0];
        @(posedge clk);
      end while (!taken);
    end
  endtask

  task automatic source_idle();
    @(negedge clk);
    src_valid = 1'b0;
  endtask

  // XGMII monitor
  typedef enum {
    MonIdle,
    MonPreamble,
    MonData
  } mon_e;
  mon_e mon_state = MonIdle;
  int preamble_count;
  wire_t frame_now;
  longint cycle = 0;
  longint lag_sum[2] = '{0, 0};
  longint lag_count[2] = '{0, 0};
  longint lag_min = 100;
  longint lag_max = -100;
  bit tx_rst_last = 0;

  always @(posedge tx_clk) begin
    if (!tx_rst) begin
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b;
        logic c;
        longint pos;
        b   = txd[8*k+:8];
        c   = txc[k];
        pos = cycle * 8 + k;
        case (mon_state)
          MonIdle: begin
            if (c && b == 8'hFB) begin
              if (k != 0 && k != 4) fail("start off lane 0 and 4");
              frame_now.bytes = {};
              frame_now.error_char = 0;
              frame_now.error_at = -1;
              frame_now.cut = 0;
              frame_now.start_pos = pos;
              frame_now.start_tick = tick;
              preamble_count = 0;
              mon_state = MonPreamble;
            end else if (!(c && b == 8'h07)) begin
              fail($sformatf("unexpected lane %h ctrl %b between frames", b, c));
            end
          end
          MonPreamble: begin
            if (preamble_count < 6) begin
              if (c || b != 8'h55) fail("bad preamble");
              preamble_count++;
            end else begin
              if (c || b != 8'hD5) fail("bad SFD");
              mon_state = MonData;
            end
          end
          MonData: begin
            if (!c) begin
              frame_now.bytes.push_back(b);
            end else if (b == 8'hFE) begin
              frame_now.error_char = 1;
              frame_now.error_at   = frame_now.bytes.size();
              frame_now.bytes.push_back(b);
            end else if (b == 8'hFD) begin
              frame_now.end_pos = pos;
              seen.push_back(frame_now);
              mon_state = MonIdle;
            end else begin
              fail($sformatf("control %h inside a frame", b));
            end
          end
          default: ;
        endcase
      end
    end else if (mon_state != MonIdle) begin
      // Reset cuts the frame on the wire
      frame_now.cut = 1;
      frame_now.end_pos = cycle * 8;
      seen.push_back(frame_now);
      mon_state = MonIdle;
    end
    if (tx_rst && tx_rst_last && (txd != {8{8'h07}} || txc != 8'hFF)) fail("not idle in reset");
    tx_rst_last = tx_rst;
    cycle++;
  end

  // Counters and captures
  always @(posedge clk) begin
    if (!rst) begin
      for (int k = 0; k < MacCntCodes; k++) dut_count[k] += longint'(cnt_add[k]);
      if (cap_valid) begin
        cap_tags.push_back(cap_tag);
        cap_ticks.push_back(cap_value.tick + tick_t'(cap_value.lane4));
      end
    end
  end

  function automatic void make_payload(input int wire_len, output byte unsigned payload[$]);
    payload = {};
    for (int i = 0; i < wire_len - 4; i++) payload.push_back(8'($urandom));
  endfunction

  task automatic queue(input kind_e kind, input int wire_len, input bit ct, input bit ts,
                       input int pause_at, input int pause_cycles);
    expect_t e;
    make_payload(wire_len, e.payload);
    e.kind = kind;
    e.ts   = ts;
    e.tag  = 16'($urandom);
    expected.push_back(e);
    case (kind)
      KindGood, KindStomp: begin
        model_count[CNT_TX_FRAMES] += 1;
        model_count[CNT_TX_BYTES] += wire_len;
        if (kind == KindStomp) model_count[CNT_TX_STOMPED] += 1;
      end
      KindUnderrun: model_count[CNT_TX_UNDERRUN] += 1;
      // The frame cut on the wire by a transmit reset is counted as discarded
      KindReset: model_count[CNT_DROP_TX_RESET] += 1;
      default: ;
    endcase
    send_frame(e.payload, kind == KindStomp, ct, ts, e.tag, pause_at, pause_cycles);
  endtask

  initial begin
    int lengths[5] = '{64, 65, 69, 127, 1518};
    int rate_first;
    int rate_last;
    longint rate_bytes;
    int capture_index;

    void'($urandom(32'd99));
    foreach (model_count[k]) begin
      model_count[k] = 0;
      dut_count[k]   = 0;
    end
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge tx_clk);
    tx_rst <= 1'b0;
    rx_rst <= 1'b0;
    while (!tx_active[0]) @(posedge clk);

    // Line rate, store-and-forward, back to back
    rate_first = 0;
    for (int i = 0; i < 100; i++) begin
      queue(KindGood, lengths[i%5], 1'b0, (i % 7) == 3, -1, 0);
    end
    rate_last = 99;

    // Stomped, cut-through and short cut-through frames
    queue(KindStomp, 200, 1'b0, 1'b0, -1, 0);
    queue(KindGood, 64, 1'b1, 1'b0, -1, 0);
    queue(KindGood, 1000, 1'b1, 1'b1, -1, 0);
    queue(KindStomp, 300, 1'b1, 1'b0, -1, 0);
    queue(KindGood, 72, 1'b1, 1'b0, -1, 0);

    // Underrun in a cut-through frame
    source_idle();
    while (seen.size() < expected.size()) @(posedge clk);
    queue(KindUnderrun, 600, 1'b1, 1'b0, 20, 200);
    queue(KindGood, 100, 1'b0, 1'b0, -1, 0);

    // Transmit reset in mid-frame, then a frame as soon as the port is active
    source_idle();
    while (seen.size() < expected.size()) @(posedge clk);
    fork
      begin
        queue(KindReset, 1500, 1'b0, 1'b0, -1, 0);
        source_idle();
      end
      begin
        while (mon_state != MonData) @(posedge tx_clk);
        repeat (30) @(posedge tx_clk);
        tx_rst <= 1'b1;
        repeat (4) @(posedge tx_clk);
        tx_rst <= 1'b0;
      end
    join
    @(posedge clk);
    while (!tx_active[0]) @(posedge clk);
    queue(KindGood, 64, 1'b0, 1'b1, -1, 0);
    queue(KindGood, 500, 1'b1, 1'b0, -1, 0);
    source_idle();
    while (seen.size() < expected.size()) @(posedge clk);
    repeat (200) @(posedge clk);

    // Frames on the wire
    if (seen.size() != expected.size()) fail("frame count on the wire");
    foreach (expected[i]) begin
      byte unsigned want[$];
      logic [31:0] fcs;
      want = expected[i].payload;
      fcs  = crc32(want);
      case (expected[i].kind)
        KindGood, KindStomp: begin
          if (expected[i].kind == KindStomp) fcs = ~fcs;
          for (int k = 0; k < 4; k++) want.push_back(fcs[8*k+:8]);
          if (seen[i].error_char || seen[i].cut) fail($sformatf("frame %0d damaged", i));
          if (seen[i].bytes.size() != want.size()) fail($sformatf("frame %0d length", i));
          foreach (want[k]) begin
            if (seen[i].bytes[k] != want[k]) fail($sformatf("frame %0d byte %0d", i, k));
          end
        end
        KindUnderrun: begin
          byte unsigned prefix[$];
          logic [31:0] stomped;
          if (!seen[i].error_char) fail("underrun without error character");
          if (seen[i].bytes.size() != seen[i].error_at + 5) fail("underrun tail length");
          for (int k = 0; k < seen[i].error_at; k++) begin
            if (seen[i].bytes[k] != want[k]) fail($sformatf("underrun byte %0d", k));
            prefix.push_back(want[k]);
          end
          stomped = ~crc32(prefix);
          for (int k = 0; k < 4; k++) begin
            if (seen[i].bytes[seen[i].error_at+1+k] != stomped[8*k+:8]) begin
              fail("underrun FCS not stomped");
            end
          end
        end
        KindReset: begin
          if (!seen[i].cut) fail("reset did not cut the frame");
          foreach (seen[i].bytes[k]) begin
            if (seen[i].bytes[k] != want[k]) fail("cut frame byte");
          end
        end
        default: ;
      endcase
    end

    // Rate and gaps over the back-to-back run
    rate_bytes = 0;
    for (int i = rate_first; i < rate_last; i++) begin
      longint gap;
      rate_bytes += expected[i].payload.size() + 4 + 20;
      gap = seen[i+1].start_pos - seen[i].end_pos;
      if (gap < 9 || gap > 15) fail($sformatf("gap %0d after frame %0d", gap, i));
    end
    begin
      real rate;
      rate = real'(rate_bytes) / real'(seen[rate_last].start_pos - seen[rate_first].start_pos);
      $display("line rate over %0d frames: %0.5f of 10 Gb/s", rate_last - rate_first, rate);
      if (rate < 0.999) fail("line rate below 99.9 %");
    end

    // Transmit captures, in frame order
    capture_index = 0;
    foreach (expected[i]) begin
      if (expected[i].ts) begin
        longint lag;
        if (capture_index >= cap_tags.size()) fail("capture missing");
        if (cap_tags[capture_index] != expected[i].tag) fail("capture tag");
        lag = longint'(cap_ticks[capture_index]) - longint'(seen[i].start_tick) -
            ((seen[i].start_pos % 8 == 4) ? 1 : 0);
        if (lag < lag_min) lag_min = lag;
        if (lag > lag_max) lag_max = lag;
        lag_sum[(seen[i].start_pos%8)/4] += lag;
        lag_count[(seen[i].start_pos%8)/4]++;
        if (lag < -9 || lag > -7) fail("capture tick out of range");
        capture_index++;
      end
    end
    if (capture_index != cap_tags.size()) fail("extra captures");
    $display("%0d captures, capture minus wire start tick from %0d to %0d", capture_index, lag_min,
             lag_max);
    // The lane correction must make lane 4 starts line up with lane 0 starts
    begin
      real mean0;
      real mean4;
      if (lag_count[0] < 3 || lag_count[1] < 3) fail("too few captures per lane");
      mean0 = real'(lag_sum[0]) / real'(lag_count[0]);
      mean4 = real'(lag_sum[1]) / real'(lag_count[1]);
      $display("mean capture lag: lane 0 %0.2f, lane 4 %0.2f ticks", mean0, mean4);
      if (mean4 - mean0 > 0.5 || mean0 - mean4 > 0.5) fail("lane 4 capture correction");
    end

    repeat (400) @(posedge clk);
    for (int k = 0; k < MacCntCodes; k++) begin
      if (model_count[k] != dut_count[k]) begin
        fail($sformatf("counter %0d is %0d, expected %0d", k, dut_count[k], model_count[k]));
      end
    end
    pass();
  end

endmodule
