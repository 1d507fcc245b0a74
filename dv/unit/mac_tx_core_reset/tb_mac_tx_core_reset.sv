// Short core and transmit resets of one port in mid-traffic
`timescale 1ns / 1fs
module tb_mac_tx_core_reset;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_tx_core_reset";
  localparam int WatchdogCycles = 600000;
  localparam int Rounds = 15;
  localparam bit PreemptEnable = 1'b0;
  localparam bit VerifyEnable = 1'b0;
  localparam int VerifyTime = 1;

  // A pre-reset byte may still reach the wire while the reset crosses the
  // two-stage synchronizer into the transmit domain (two cycles, three when
  // the first edge falls inside its metastability window), plus one for the
  // lane 4 shifter. The monitor sees each word one cycle after it was placed
  // on XGMII, which makes five.
  localparam real TxSyncBound = 5 * 6.4;
  localparam real TxStartBound = 3 * 6.4;

  `include "bf_unit_tb.svh"

  // Clocks: core 312.5 MHz, receive at +100 ppm, transmit at -100 ppm
  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.39936)
  `BF_UNIT_CLOCK(tx_clk, 6.40064)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  `include "bf_mac_port_tb.svh"

  // Every frame starts with a marker that names it: A5, serial, 5A
  function automatic void make_payload(input int serial, input int wire_len,
                                       output byte unsigned payload[$]);
    payload = {8'hA5, 8'(serial), 8'(serial >> 8), 8'h5A};
    for (int i = 4; i < wire_len - 4; i++) payload.push_back(8'($urandom));
  endfunction

  function automatic int marker(input byte unsigned bytes[$]);
    if (bytes.size() < 4 || bytes[0] != 8'hA5 || bytes[3] != 8'h5A) return -1;
    return int'(bytes[1]) | (int'(bytes[2]) << 8);
  endfunction

  // Reset bookkeeping: epoch is the number of core resets asserted so far,
  // and the times are the first core edge with the reset high and the first
  // with it low again
  int epoch = 0;
  realtime reset_start[$];
  realtime reset_end[$];
  realtime rx_open_time[$];
  bit rx_was_active = 0;

  always @(posedge clk) begin
    if (!rst && rx_active[0] && !rx_was_active) rx_open_time.push_back($realtime);
    rx_was_active = rx_active[0] && !rst;
  end

  // Transmit source on the express context
  typedef struct {
    byte unsigned payload[$];
    int epoch;
    bit whole;
    bit accepted;
  } tx_frame_t;

  tx_frame_t tx_frames[int];
  int tx_serial = 0;
  bit src_run = 0;
  int src_after = 0;
  int src_after_sent = 0;
  logic src_valid = 1'b0;
  logic src_sop = 1'b0;
  logic src_eop = 1'b0;
  logic [63:0] src_data = '0;
  logic [3:0] src_nbytes = '0;

  assign tx_valid  = {1'b0, src_valid};
  assign tx_sop    = {1'b0, src_sop};
  assign tx_eop    = {1'b0, src_eop};
  assign tx_data   = {64'd0, src_data};
  assign tx_nbytes = {4'd0, src_nbytes};
  assign {tx_stomp, tx_ct, tx_ts_request, tx_ts_tag} = '0;

  // The source drives at the falling edge. Ready does not depend on valid
  // and the reset only changes after a rising edge, so both are sampled at
  // the falling edge for the next rising edge. A reset abandons the frame.
  task automatic send_one(input int wire_len);
    tx_frame_t f;
    int serial;
    int words;
    bit taken;
    serial = tx_serial++;
    make_payload(serial, wire_len, f.payload);
    f.epoch = epoch;
    f.whole = 0;
    f.accepted = 0;
    tx_frames[serial] = f;
    words = (f.payload.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [63:0] d;
      int n;
      n = (w == words - 1) ? f.payload.size() - 8 * w : 8;
      d = '0;
      for (int k = 0; k < n; k++) d[8*k+:8] = f.payload[8*w+k];
      do begin
        @(negedge clk);
        if (rst) begin
          src_valid = 1'b0;
          return;
        end
        src_valid = 1'b1;
        src_sop = (w == 0);
        src_eop = (w == words - 1);
        src_data = d;
        src_nbytes = 4'(n);
        taken = tx_ready[0];
        @(posedge clk);
      end while (!taken);
      if (w == 0) begin
        tx_frames[serial].epoch = epoch;
        tx_frames[serial].accepted = 1;
      end
    end
    tx_frames[serial].whole = 1;
    @(negedge clk);
    src_valid = 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while (src_run && !rst) send_one(64 + $urandom_range(0, 536));
      while (src_after > 0 && !rst) begin
        send_one(64 + $urandom_range(0, 200));
        src_after--;
        src_after_sent++;
      end
    end
  end

  // XGMII transmit monitor
  typedef struct {
    byte unsigned bytes[$];
    bit error_char;
    int error_at;
    realtime start_time;
    realtime last_data_time;
  } wire_t;

  wire_t seen[$];
  wire_t now_frame;
  int mon_state = 0;
  int preamble_count;
  int tx_reset_cuts = 0;
  bit tx_rst_seen = 1;

  // The lanes at the first edge of a transmit reset still hold the word
  // driven before it. A frame still open after them was cut by the reset.
  always @(posedge tx_clk) begin
    if (!tx_rst || !tx_rst_seen) begin
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b;
        logic c;
        b = txd[8*k+:8];
        c = txc[k];
        case (mon_state)
          0: begin
            if (c && b == 8'hFB) begin
              if (k != 0 && k != 4) fail("start off lane 0 and 4");
              now_frame.bytes = {};
              now_frame.error_char = 0;
              now_frame.error_at = -1;
              now_frame.start_time = $realtime;
              now_frame.last_data_time = $realtime;
              preamble_count = 0;
              mon_state = 1;
            end else if (!(c && b == 8'h07)) begin
              fail($sformatf("lane %h control %b between frames", b, c));
            end
          end
          1: begin
            if (preamble_count < 6) begin
              if (c || b != 8'h55) fail("bad preamble");
              preamble_count++;
            end else begin
              if (c || b != 8'hD5) fail("bad SFD");
              mon_state = 2;
            end
          end
          default: begin
            if (!c) begin
              now_frame.bytes.push_back(b);
              if (!now_frame.error_char) now_frame.last_data_time = $realtime;
            end else if (b == 8'hFE && !now_frame.error_char) begin
              now_frame.error_char = 1;
              now_frame.error_at   = now_frame.bytes.size();
              now_frame.bytes.push_back(b);
            end else if (b == 8'hFD) begin
              seen.push_back(now_frame);
              mon_state = 0;
            end else begin
              fail($sformatf("control %h inside a frame", b));
            end
          end
        endcase
      end
    end
    if (tx_rst && mon_state != 0) begin
      tx_reset_cuts++;
      mon_state = 0;
    end
    tx_rst_seen = tx_rst;
  end

  // Frames the port reports as lost to a transmit reset
  longint reset_drops = 0;
  always @(posedge clk) reset_drops += longint'(cnt_add[CNT_DROP_TX_RESET]);

  // XGMII receive driver: frames of 64 to 300 bytes, back to back, on
  // lane 0 or lane 4, each with the epoch at its start character
  typedef struct {
    byte unsigned payload[$];
    int epoch;
    realtime start_time;
    realtime end_time;
    bit received;
  } rx_frame_t;

  rx_frame_t rx_frames[int];
  int rx_serial = 0;
  bit rx_run = 0;
  logic lane_ctrl[$];
  byte unsigned lane_byte[$];
  int lane_serial[$];
  longint lanes_sent = 0;

  function automatic void push_lane(logic ctrl, byte unsigned value, int tag);
    lane_ctrl.push_back(ctrl);
    lane_byte.push_back(value);
    lane_serial.push_back(tag);
  endfunction

  function automatic void queue_rx_frame();
    rx_frame_t f;
    byte unsigned bytes[$];
    logic [31:0] fcs;
    int serial;
    serial = rx_serial++;
    make_payload(serial, 64 + $urandom_range(0, 236), f.payload);
    f.received = 0;
    rx_frames[serial] = f;
    // Idle up to lane 0 or lane 4, with a gap of at least 12 bytes
    for (int i = 0; i < 12; i++) push_lane(1'b1, 8'h07, -1);
    while ((lanes_sent + lane_ctrl.size()) % 4 != 0) push_lane(1'b1, 8'h07, -1);
    if ($urandom_range(0, 1) == 1) begin
      for (int i = 0; i < 4; i++) push_lane(1'b1, 8'h07, -1);
    end
    push_lane(1'b1, 8'hFB, serial);
    for (int i = 0; i < 6; i++) push_lane(1'b0, 8'h55, -1);
    push_lane(1'b0, 8'hD5, -1);
    bytes = f.payload;
    fcs   = crc32(bytes);
    for (int k = 0; k < 4; k++) bytes.push_back(fcs[8*k+:8]);
    foreach (bytes[i]) push_lane(1'b0, bytes[i], -1);
    push_lane(1'b1, 8'hFD, -2 - serial);
  endfunction

  always @(posedge rx_clk) begin
    if (rx_run && lane_ctrl.size() < 16) queue_rx_frame();
    while (lane_ctrl.size() < 8) push_lane(1'b1, 8'h07, -1);
    for (int k = 0; k < 8; k++) begin
      int tag;
      rxc[k] <= lane_ctrl.pop_front();
      rxd[8*k+:8] <= lane_byte.pop_front();
      tag = lane_serial.pop_front();
      if (tag >= 0) begin
        rx_frames[tag].epoch = epoch;
        rx_frames[tag].start_time = $realtime;
      end else if (tag <= -2) begin
        rx_frames[-2-tag].end_time = $realtime;
      end
    end
    lanes_sent += 8;
  end

  // Receive monitor on rx[0]
  byte unsigned rx_got[$];
  int rx_got_serial = -1;
  int rx_delivered = 0;

  always @(posedge clk) begin
    if (rx_valid[1]) fail("word on the preemptable receive context");
    if (!rst && rx_valid[0]) begin
      if (rx_sop[0]) begin
        rx_got = {};
        rx_got_serial = -1;
      end
      for (int k = 0; k < int'(rx_nbytes[0]); k++) rx_got.push_back(rx_data[0][8*k+:8]);
      if (rx_sop[0]) begin
        rx_got_serial = marker(rx_got);
        if (rx_got_serial < 0 || !rx_frames.exists(rx_got_serial)) begin
          fail("receive frame without a known marker");
        end
      end
      if (rx_got_serial >= 0 && rx_frames[rx_got_serial].epoch != epoch) begin
        fail($sformatf(
             "receive word of frame %0d (start %0.1f ns) after core reset %0d (%0.1f to %0.1f ns)",
             rx_got_serial,
             rx_frames[rx_got_serial].start_time,
             epoch - 1,
             reset_start[epoch-1],
             reset_end[epoch-1]
             ));
      end
      if (rx_eop[0]) begin
        if (rx_status[0] != '0) fail($sformatf("receive frame %0d status", rx_got_serial));
        if (rx_got != rx_frames[rx_got_serial].payload) begin
          fail($sformatf("receive frame %0d bytes", rx_got_serial));
        end
        rx_frames[rx_got_serial].received = 1;
        rx_delivered++;
      end
    end
  end

  // Transmit wire check
  task automatic check_tx_wire();
    int whole_after = 0;
    foreach (seen[i]) begin
      int serial;
      byte unsigned want[$];
      logic [31:0] fcs;
      serial = marker(seen[i].bytes);
      if (serial < 0) begin
        // A frame cut before its marker can only come from a reset
        bit near = 0;
        if (!seen[i].error_char) fail($sformatf("wire frame %0d has no marker", i));
        foreach (reset_start[r]) begin
          if (seen[i].last_data_time <= reset_start[r] + TxSyncBound &&
              seen[i].last_data_time >= reset_start[r] - 2000.0)
            near = 1;
        end
        if (!near) fail($sformatf("short cut frame %0d away from any reset", i));
        continue;
      end
      if (!tx_frames.exists(serial)) fail($sformatf("wire frame %0d with unknown marker", i));

      // Bytes from before reset e must be on the wire before it took effect
      if (tx_frames[serial].epoch < reset_start.size()) begin
        realtime limit;
        limit = reset_start[tx_frames[serial].epoch] + TxSyncBound;
        if (seen[i].start_time > reset_start[tx_frames[serial].epoch] + TxStartBound) begin
          fail($sformatf(
               "frame %0d from before core reset %0d started %0.1f ns after it",
               serial,
               tx_frames[serial].epoch,
               seen[i].start_time - reset_start[tx_frames[serial].epoch]
               ));
        end
        if (seen[i].last_data_time > limit) begin
          fail($sformatf(
               "frame %0d from before core reset %0d on the wire %0.1f ns after it was asserted",
               serial,
               tx_frames[serial].epoch,
               seen[i].last_data_time - reset_start[tx_frames[serial].epoch]
               ));
        end
      end

      want = tx_frames[serial].payload;
      if (!seen[i].error_char) begin
        if (!tx_frames[serial].whole)
          fail($sformatf("frame %0d whole on wire, cut at source", serial));
        fcs = crc32(want);
        for (int k = 0; k < 4; k++) want.push_back(fcs[8*k+:8]);
        if (seen[i].bytes != want) fail($sformatf("frame %0d bytes on the wire", serial));
        if (tx_frames[serial].epoch > 0 &&
            seen[i].start_time > reset_end[tx_frames[serial].epoch-1])
          whole_after++;
      end else begin
        byte unsigned prefix[$];
        logic [31:0] stomped;
        if (seen[i].bytes.size() != seen[i].error_at + 5) fail("cut frame tail length");
        for (int k = 0; k < seen[i].error_at; k++) begin
          if (seen[i].bytes[k] != want[k]) fail($sformatf("cut frame %0d byte %0d", serial, k));
          prefix.push_back(want[k]);
        end
        stomped = ~crc32(prefix);
        for (int k = 0; k < 4; k++) begin
          if (seen[i].bytes[seen[i].error_at+1+k] != stomped[8*k+:8]) fail("cut FCS not stomped");
        end
      end
    end
    if (whole_after < Rounds) fail("too few frames sent after the resets");
  endtask

  // Configuration written throughout, also during the resets. The limits are
  // all above the longest receive frame and preemption stays off, so the
  // traffic does not depend on them, while the port checker asserts that
  // the XGMII-side copies never hold a torn word.
  bit cfg_writing = 1;
  int cfg_writes = 0;
  int limit_pool[6] = '{1522, 2000, 1023, 1024, 767, 768};

  initial begin
    forever begin
      repeat ($urandom_range(30, 300)) @(posedge clk);
      if (cfg_writing) begin
        max_len <= 12'(limit_pool[$urandom_range(0, 5)]);
        verify_time <= ($urandom_range(0, 1) == 1) ? 20'h7FFFF : 20'(20'h80000 + $urandom_range(0, 7));
        cfg_writes++;
      end
    end
  end

  initial begin
    realtime t0;
    void'($urandom(32'd17));
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge tx_clk);
    tx_rst <= 1'b0;
    @(posedge rx_clk);
    rx_rst <= 1'b0;
    while (!tx_active[0] || !rx_active[0]) @(posedge clk);
    rx_run = 1;

    for (int r = 0; r < Rounds; r++) begin
      int length;
      int phase;
      int tx_seen_before;
      length  = 1 + r % 5;
      phase   = r % 3;

      // Line rate stream, then a reset in mid-frame or in the gap
      src_run = 1;
      repeat (300 + 37 * r) @(posedge clk);
      case (phase)
        0: begin
          while (mon_state != 2) @(posedge tx_clk);
          repeat (r % 4) @(posedge tx_clk);
        end
        1: begin
          while (mon_state != 1) @(posedge tx_clk);
        end
        default: begin
          tx_seen_before = seen.size();
          while (seen.size() == tx_seen_before) @(posedge tx_clk);
        end
      endcase
      @(posedge clk);
      repeat (r % 2) @(posedge clk);
      src_run = 0;
      rst   <= 1'b1;
      epoch <= epoch + 1;
      @(posedge clk);
      reset_start.push_back($realtime);
      repeat (length - 1) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      reset_end.push_back($realtime);

      // A few frames once the port is active again
      @(posedge clk);
      while (!tx_active[0]) @(posedge clk);
      src_after_sent = 0;
      src_after = 3;
      t0 = $realtime;
      while (src_after > 0 || src_after_sent < 3) @(posedge clk);
      repeat (400) @(posedge clk);
    end
    // Transmit resets in mid-traffic. Every frame whose first word the port
    // took and that did not reach the wire whole must be counted once.
    begin
      int first_serial;
      int accepted = 0;
      int whole = 0;
      int cut = 0;
      first_serial = tx_serial;
      reset_drops = 0;
      src_run = 1;
      for (int r = 0; r < Rounds; r++) begin
        repeat (200 + 53 * r) @(posedge clk);
        @(posedge tx_clk);
        tx_rst <= 1'b1;
        repeat (1 + r % 5) @(posedge tx_clk);
        tx_rst <= 1'b0;
      end
      src_run = 0;
      repeat (3000) @(posedge clk);
      for (int s = first_serial; s < tx_serial; s++) begin
        if (tx_frames[s].accepted) accepted++;
      end
      foreach (seen[i]) begin
        int serial;
        serial = marker(seen[i].bytes);
        if (serial < first_serial) continue;
        if (seen[i].error_char) cut++;
        else whole++;
      end
      if (cut != 0) fail($sformatf("%0d frames cut with an error character by transmit resets", cut));
      if (reset_drops != longint'(accepted - whole)) begin
        fail($sformatf(
             "%0d frames taken, %0d whole on the wire, %0d cut by the reset, %0d counted as lost",
             accepted,
             whole,
             tx_reset_cuts,
             reset_drops
             ));
      end
      $display("%0d transmit resets: %0d frames taken, %0d whole, %0d cut on the wire, %0d counted",
               Rounds, accepted, whole, tx_reset_cuts, reset_drops);
    end

    rx_run = 0;
    cfg_writing = 0;
    repeat (2000) @(posedge clk);
    if (dut.rx_max_len != max_len || dut.tx_verify_time != verify_time) begin
      fail($sformatf("XGMII copies %0d and %h after the last writes of %0d and %h", dut.rx_max_len,
                     dut.tx_verify_time, max_len, verify_time));
    end
    $display("%0d configuration writes across the resets", cfg_writes);

    check_tx_wire();

    // Every receive frame whose start came after the port was receiving
    // again, and that ended well before the next reset, arrived
    foreach (rx_frames[s]) begin
      int e;
      e = rx_frames[s].epoch;
      if (e < rx_open_time.size() && rx_frames[s].start_time > rx_open_time[e] &&
          (e >= reset_start.size() || rx_frames[s].end_time < reset_start[e] - 200.0) &&
          !rx_frames[s].received) begin
        fail($sformatf("receive frame %0d lost after core reset %0d", s, e - 1));
      end
    end
    if (rx_delivered < 10 * Rounds) fail("too few receive frames delivered");

    $display("%0d core resets, %0d frames on the wire, %0d frames received", Rounds, seen.size(),
             rx_delivered);
    pass();
  end

endmodule
