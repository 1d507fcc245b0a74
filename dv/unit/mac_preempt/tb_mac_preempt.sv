// Merge sublayer of one port against an XGMII link partner in the testbench
`timescale 1ns / 1fs
module tb_mac_preempt;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_preempt";
  localparam int WatchdogCycles = 2000000;
  localparam bit PreemptEnable = 1'b1;
  localparam bit VerifyEnable = 1'b1;
  // Verify time in units of 64 transmit cycles, about 3.3 us
  localparam int VerifyTime = 8;

  `include "bf_unit_tb.svh"

  // Clocks: core 312.5 MHz, receive at +100 ppm, transmit at -100 ppm
  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.39936)
  `BF_UNIT_CLOCK(tx_clk, 6.40064)

  `include "bf_mac_port_tb.svh"

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf(
         "watchdog (queued %0d/%0d, SMD-S %0d, SMD-C %0d, reassembling %0d, active %0d)",
         expected[0].size(),
         expected[1].size(),
         smd_s_seen,
         smd_c_seen,
         assembling,
         preempt_active
         ));
  end

  // 802.3br codes, written out from the standard's table
  localparam byte unsigned SmdE = 8'hD5;
  localparam byte unsigned SmdV = 8'h07;
  localparam byte unsigned SmdR = 8'h19;
  byte unsigned smd_s[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  byte unsigned smd_c[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  byte unsigned frag_code[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  // The mCRC is the CRC of the bytes so far with x15 to x0 inverted, which
  // are the last two of the four bytes on the wire.
  function automatic bit crc_matches(input byte unsigned data[$], input byte unsigned tail[$],
                                     input bit mcrc);
    logic [31:0] value;
    value = crc32(data);
    if (mcrc) value = value ^ 32'hFFFF_0000;
    for (int k = 0; k < 4; k++) begin
      if (tail[k] != value[8*k+:8]) return 0;
    end
    return 1;
  endfunction

  // Frames carry a marker: A5, context, serial
  function automatic void make_payload(input int ctx, input int serial, input int wire_len,
                                       output byte unsigned payload[$]);
    payload = {8'hA5, 8'(ctx), 8'(serial), 8'(serial >> 8)};
    for (int i = 4; i < wire_len - 4; i++) payload.push_back(8'($urandom));
  endfunction

  // Core-side sources, one per context
  logic [1:0] src_valid = '0;
  logic [1:0] src_sop = '0;
  logic [1:0] src_eop = '0;
  logic [1:0][63:0] src_data = '0;
  logic [1:0][3:0] src_nbytes = '0;
  assign tx_valid  = src_valid;
  assign tx_sop    = src_sop;
  assign tx_eop    = src_eop;
  assign tx_data   = src_data;
  assign tx_nbytes = src_nbytes;
  assign {tx_stomp, tx_ct, tx_ts_request, tx_ts_tag} = '0;

  typedef byte unsigned frame_t[$];
  frame_t to_send[2][$];
  frame_t expected[2][$];
  int serial[2] = '{0, 0};
  int frames_queued[2] = '{0, 0};

  task automatic queue_frame(input int ctx, input int wire_len);
    byte unsigned payload[$];
    make_payload(ctx, serial[ctx]++, wire_len, payload);
    to_send[ctx].push_back(payload);
    expected[ctx].push_back(payload);
    frames_queued[ctx]++;
  endtask

  task automatic send_frame(input int ctx, input byte unsigned payload[$]);
    int words;
    bit taken;
    words = (payload.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [63:0] d;
      int n;
      n = (w == words - 1) ? payload.size() - 8 * w : 8;
      d = '0;
      for (int k = 0; k < n; k++) d[8*k+:8] = payload[8*w+k];
      do begin
        @(negedge clk);
        src_valid[ctx] = 1'b1;
        src_sop[ctx] = (w == 0);
        src_eop[ctx] = (w == words - 1);
        src_data[ctx] = d;
        src_nbytes[ctx] = 4'(n);
        taken = tx_ready[ctx];
        @(posedge clk);
      end while (!taken);
    end
    @(negedge clk);
    src_valid[ctx] = 1'b0;
  endtask

  for (genvar c = 0; c < 2; c++) begin : g_source
    initial begin
      forever begin
        @(posedge clk);
        while (to_send[c].size() > 0) send_frame(c, to_send[c].pop_front());
      end
    end
  end

  // Additional fragment size written under traffic. A frame keeps the value
  // it started with: the one in force TakeEffect before its SMD-S is on the
  // wire, or one written after that and before the SMD-S.
  localparam realtime TakeEffect = 16 * 6.4;

  typedef struct {
    realtime at;
    int value;
  } write_t;

  write_t frag_writes[$];
  bit frag_writing = 0;
  int frag_settled_initial;

  initial begin
    forever begin
      @(posedge clk);
      if (frag_writing) begin
        int value;
        repeat ($urandom_range(30, 400)) @(posedge clk);
        // Mostly 1 and 2, which differ in both bits
        value = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : (add_frag_size == 2'd1 ? 2 : 1);
        if (frag_writing) begin
          add_frag_size <= 2'(value);
          frag_writes.push_back('{at: $realtime, value: value});
        end
      end
    end
  end

  // Smallest frame bytes allowed before an mCRC, over the values the frame
  // may have started with
  function automatic int frag_minimum(input realtime start);
    int settled;
    int smallest;
    settled = frag_settled_initial;
    smallest = 4;
    foreach (frag_writes[i]) begin
      if (frag_writes[i].at <= start - TakeEffect) settled = frag_writes[i].value;
      else if (frag_writes[i].at <= start && frag_writes[i].value < smallest) begin
        smallest = frag_writes[i].value;
      end
    end
    if (settled < smallest) smallest = settled;
    return 60 + 64 * smallest;
  endfunction

  // Partner receiver on the transmit side of the port
  int min_fragment;
  int frame_min_fragment;
  bit partner_responded = 0;
  realtime respond_done_time = 0;
  bit check_verified = 1;
  int verifies_seen = 0;
  int responds_seen = 0;
  int drop_verifies = 0;
  bit answer_verifies = 1;
  realtime respond_delay = 200.0;
  int fragments_seen = 0;
  int frames_seen[2] = '{0, 0};
  int split_frames = 0;
  bit assembling = 0;
  byte unsigned assembled[$];
  int assembly_frame;
  int next_fragment;
  int last_frame_count = -1;
  int fragment_sizes[$];
  int smd_s_seen = 0;
  int smd_c_seen = 0;
  int smd_c_counts[$];
  realtime last_smd_c_time = 0;
  realtime last_fragment_end = 0;
  int respond_requests = 0;
  bit count_restarted = 0;

  task automatic deliver(input int ctx, input byte unsigned frame[$]);
    byte unsigned want[$];
    if (frame.size() < 4 || frame[0] != 8'hA5 || frame[1] != 8'(ctx)) begin
      fail($sformatf("frame without the marker of context %0d", ctx));
    end
    if (expected[ctx].size() == 0) fail($sformatf("unexpected frame on context %0d", ctx));
    want = expected[ctx].pop_front();
    if (frame != want) begin
      fail($sformatf(
           "context %0d frame %0d differs (%0d bytes, expected %0d)",
           ctx,
           frames_seen[ctx],
           frame.size(),
           want.size()
           ));
    end
    frames_seen[ctx]++;
  endtask

  task automatic mpacket(input byte unsigned pkt[$]);
    byte unsigned body[$];
    byte unsigned data[$];
    byte unsigned tail[$];
    bit cont;
    byte unsigned smd;
    int count;
    if (pkt.size() < 7 + 4) fail("mPacket too short");
    cont = 0;
    for (int k = 0; k < 5; k++) if (pkt[k] != 8'h55) fail("bad preamble");
    if (pkt[5] != 8'h55) begin
      cont = 1;
      smd  = pkt[5];
    end else begin
      smd = pkt[6];
    end
    body = pkt[7:$];
    data = body[0:body.size()-5];
    tail = body[body.size()-4:$];

    if (!cont && (smd == SmdV || smd == SmdR)) begin
      if (body.size() != 64) fail("verify or respond length");
      for (int k = 0; k < 60; k++) if (body[k] != 0) fail("verify or respond data not zero");
      if (!crc_matches(data, tail, 1)) fail("verify or respond mCRC");
      if (smd == SmdR) begin
        responds_seen++;
      end else begin
        verifies_seen++;
        if (drop_verifies > 0) drop_verifies--;
        else if (answer_verifies) respond_requests++;
      end
      return;
    end

    if (!cont && smd == SmdE) begin
      if (!crc_matches(data, tail, 0)) fail("express FCS");
      if (data.size() + 4 < 64) fail("short frame");
      deliver(data[1] == 8'd1 ? 1 : 0, data);
      return;
    end

    // Preemptable mPackets
    if (check_verified && !partner_responded) fail("SMD-S or SMD-C before the respond");
    if (!cont) begin
      count = -1;
      foreach (smd_s[k]) if (smd == smd_s[k]) count = k;
      if (count < 0) fail($sformatf("unknown SMD %h", smd));
      if (assembling) fail("SMD-S while a frame is being reassembled");
      if (last_frame_count >= 0 && count != (last_frame_count + 1) % 4) begin
        fail($sformatf("frame count %0d after %0d", count, last_frame_count));
      end
      if (count_restarted && count != 0) begin
        fail($sformatf("frame count %0d first after a transmit reset", count));
      end
      count_restarted  = 0;
      last_frame_count = count;
      smd_s_seen++;
      assembled = data;
      assembly_frame = count;
      next_fragment = 0;
      fragment_sizes = {data.size()};
      frame_min_fragment = frag_writing ? frag_minimum(pkt_start) : min_fragment;
    end else begin
      count = -1;
      foreach (smd_c[k]) if (smd == smd_c[k]) count = k;
      if (count < 0) fail($sformatf("unknown continuation SMD %h", smd));
      if (!assembling) fail("SMD-C without a frame being reassembled");
      if (count != assembly_frame) fail("continuation of another frame");
      if (pkt[6] != frag_code[next_fragment]) begin
        fail($sformatf("fragment count %h, expected code of %0d", pkt[6], next_fragment));
      end
      smd_c_counts.push_back(next_fragment);
      next_fragment = (next_fragment + 1) % 4;
      smd_c_seen++;
      last_smd_c_time = $realtime;
      foreach (data[k]) assembled.push_back(data[k]);
      fragment_sizes.push_back(data.size());
    end

    if (crc_matches(assembled, tail, 0)) begin
      // Final fragment, or a whole frame
      if (data.size() + 4 < 64) fail($sformatf("final fragment of %0d bytes", data.size() + 4));
      if (assembling || cont) begin
        fragments_seen += fragment_sizes.size();
        split_frames++;
      end
      assembling = 0;
      deliver(1, assembled);
    end else if (crc_matches(assembled, tail, 1)) begin
      if (data.size() < frame_min_fragment) begin
        fail($sformatf(
             "fragment of %0d bytes below the minimum %0d", data.size() + 4, frame_min_fragment + 4));
      end
      assembling = 1;
      last_fragment_end = $realtime;
    end else begin
      fail("fragment ends with neither FCS nor mCRC");
    end
  endtask

  // XGMII monitor
  int mon_state = 0;
  int s_started = 0;
  int c_started = 0;
  byte unsigned pkt_now[$];
  realtime pkt_start;

  always @(posedge tx_clk) begin
    if (tx_rst) begin
      mon_state = 0;
      assembling = 0;
      last_frame_count = -1;
      count_restarted = 1;
    end else begin
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b;
        logic c;
        b = txd[8*k+:8];
        c = txc[k];
        if (mon_state == 0) begin
          if (c && b == 8'hFB) begin
            if (k != 0 && k != 4) fail("start off lane 0 and 4");
            pkt_now   = {};
            pkt_start = $realtime;
            mon_state = 1;
          end else if (!(c && b == 8'h07)) begin
            fail($sformatf("lane %h control %b between mPackets", b, c));
          end
        end else if (!c) begin
          pkt_now.push_back(b);
          if (pkt_now.size() == 7) begin
            foreach (smd_s[n]) if (pkt_now[5] == 8'h55 && pkt_now[6] == smd_s[n]) s_started++;
            foreach (smd_c[n]) if (pkt_now[5] == smd_c[n]) c_started++;
          end
        end else if (b == 8'hFD) begin
          mpacket(pkt_now);
          mon_state = 0;
        end else begin
          fail($sformatf("control %h inside an mPacket", b));
        end
      end
    end
  end

  // Partner transmitter on the receive side of the port: verify and respond
  // mPackets built from the standard's format with the reference CRC
  logic lane_ctrl[$];
  byte unsigned lane_byte[$];
  int verifies_to_send = 0;
  int dut_responds_expected = 0;

  function automatic void queue_mpacket(input byte unsigned smd);
    byte unsigned zeros[$];
    logic [31:0] mcrc;
    for (int i = 0; i < 16; i++) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
    while (lane_ctrl.size() % 8 != 0) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFB);
    for (int i = 0; i < 6; i++) begin
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(8'h55);
    end
    lane_ctrl.push_back(1'b0);
    lane_byte.push_back(smd);
    for (int i = 0; i < 60; i++) begin
      zeros.push_back(8'h00);
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(8'h00);
    end
    mcrc = crc32(zeros) ^ 32'hFFFF_0000;
    for (int k = 0; k < 4; k++) begin
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(mcrc[8*k+:8]);
    end
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFD);
  endfunction

  // Responds go out after the partner's delay
  initial begin
    forever begin
      @(posedge rx_clk);
      if (respond_requests > 0) begin
        respond_requests--;
        #(respond_delay);
        @(posedge rx_clk);
        queue_mpacket(SmdR);
        while (lane_ctrl.size() > 0) @(posedge rx_clk);
        respond_done_time = $realtime;
        partner_responded = 1;
      end
      if (verifies_to_send > 0) begin
        verifies_to_send--;
        queue_mpacket(SmdV);
      end
    end
  end

  always @(posedge rx_clk) begin
    for (int k = 0; k < 8; k++) begin
      if (lane_ctrl.size() > 0) begin
        rxc[k] <= lane_ctrl.pop_front();
        rxd[8*k+:8] <= lane_byte.pop_front();
      end else begin
        rxc[k] <= 1'b1;
        rxd[8*k+:8] <= 8'h07;
      end
    end
  end

  // Partner mPackets toward the port. Header is the seven bytes after the
  // start character.
  function automatic void queue_raw(input byte unsigned header[$], input byte unsigned body[$]);
    for (int i = 0; i < 12; i++) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
    while (lane_ctrl.size() % 4 != 0) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFB);
    foreach (header[i]) begin
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(header[i]);
    end
    foreach (body[i]) begin
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(body[i]);
    end
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFD);
  endfunction

  function automatic void append_crc(inout byte unsigned bytes[$], input byte unsigned over[$],
                                     input bit mcrc);
    logic [31:0] value;
    value = crc32(over);
    if (mcrc) value = value ^ 32'hFFFF_0000;
    for (int k = 0; k < 4; k++) bytes.push_back(value[8*k+:8]);
  endfunction

  function automatic void send_express_rx(input byte unsigned frame[$]);
    byte unsigned body[$];
    body = frame;
    append_crc(body, frame, 0);
    queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, SmdE}, body);
  endfunction

  // Receive monitor, both contexts
  frame_t rx_expected[2][$];
  byte unsigned rx_now[2][$];
  int rx_good[2] = '{0, 0};
  int rx_bad[2] = '{0, 0};

  for (genvar c = 0; c < 2; c++) begin : g_rx_monitor
    always @(posedge clk) begin
      if (!rst && rx_valid[c]) begin
        if (rx_sop[c]) rx_now[c] = {};
        for (int k = 0; k < int'(rx_nbytes[c]); k++) rx_now[c].push_back(rx_data[c][8*k+:8]);
        if (rx_eop[c]) begin
          if (rx_status[c] != '0) begin
            rx_bad[c]++;
          end else begin
            byte unsigned want[$];
            if (rx_expected[c].size() == 0) fail($sformatf("unexpected receive frame on %0d", c));
            want = rx_expected[c].pop_front();
            if (rx_now[c] != want) begin
              fail($sformatf(
                   "receive context %0d frame %0d differs (%0d bytes, expected %0d)",
                   c,
                   rx_good[c],
                   rx_now[c].size(),
                   want.size()
                   ));
            end
            rx_good[c]++;
          end
        end
      end
    end
  end

  // Verify status after each reported change, and rises of hold
  int status_seen[$];
  int hold_rises = 0;
  logic hold_before = 1'b0;
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.verify_changed) status_seen.push_back(int'(verify_status));
      if (hold && !hold_before) hold_rises++;
      hold_before <= hold;
    end
  end

  // Counters
  longint dut_count[MacCntCodes];
  always @(posedge clk) begin
    if (!rst) for (int k = 0; k < MacCntCodes; k++) dut_count[k] += longint'(cnt_add[k]);
  end

  task automatic wait_sent();
    int guard = 0;
    while (expected[0].size() > 0 || expected[1].size() > 0 || assembling) begin
      @(posedge clk);
      guard++;
      if (guard > 400000) fail("frames not sent");
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic wait_active(input bit value);
    int guard = 0;
    while (preempt_active !== value) begin
      @(posedge clk);
      guard++;
      if (guard > 100000)
        fail($sformatf(
             "preempt_active did not become %0d (verifies %0d, responds sent %0d, status %0d)",
             value,
             verifies_seen,
             respond_requests,
             verify_status
             ));
    end
  endtask

  // Waits for the start of the next SMD-S or SMD-C mPackets
  task automatic wait_monitor(input int kind_s, input int kind_c);
    int s0;
    int c0;
    s0 = s_started;
    c0 = c_started;
    while (s_started < s0 + kind_s || c_started < c0 + kind_c) @(posedge tx_clk);
  endtask

  task automatic link_fault();
    @(posedge tx_clk);
    tx_rst <= 1'b1;
    repeat (4) @(posedge tx_clk);
    tx_rst <= 1'b0;
    partner_responded = 0;
    @(posedge clk);
    while (!tx_active[0] || !tx_active[1]) @(posedge clk);
  endtask

  initial begin
    int split_before;
    int fragments_before;
    int verifies_before;
    void'($urandom(32'd23));
    foreach (dut_count[k]) dut_count[k] = 0;
    min_fragment  = 60;
    respond_delay = 1500.0;

    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge tx_clk);
    tx_rst <= 1'b0;
    @(posedge rx_clk);
    rx_rst <= 1'b0;

    // Case 7: traffic from reset, partner slow to respond. Preemptable
    // frames go whole with the express SFD until the respond has arrived.
    while (!tx_active[0] || !tx_active[1]) @(posedge clk);
    for (int i = 0; i < 12; i++) begin
      queue_frame(1, 200 + 97 * i);
      if (i % 3 == 0) queue_frame(0, 64 + 11 * i);
    end
    wait_active(1'b1);
    if (verifies_seen != 1) fail($sformatf("%0d verifies before the respond", verifies_seen));
    if (smd_s_seen != 0 || smd_c_seen != 0) fail("fragments before verification");
    wait_sent();
    $display("case 7: %0d preemptable frames whole before the respond, verify status %0d",
             frames_seen[1], verify_status);
    if (verify_status != 2'd2) fail("verify status after the respond");

    // Case 6: one preemptable frame cut by two express frames
    split_before = split_frames;
    queue_frame(1, 1200);
    wait_monitor(1, 0);
    queue_frame(0, 100);
    wait_monitor(0, 1);
    queue_frame(0, 80);
    wait_sent();
    if (split_frames != split_before + 1 || fragment_sizes.size() != 3) begin
      fail($sformatf("case 6: %0d fragments", fragment_sizes.size()));
    end
    if (smd_c_counts.size() != 2 || smd_c_counts[0] != 0 || smd_c_counts[1] != 1) begin
      fail("case 6: fragment counts");
    end
    $display("case 6: fragments with %0d, %0d and %0d frame bytes, fragment counts 0 and 1",
             fragment_sizes[0], fragment_sizes[1], fragment_sizes[2]);

    // Minimum fragment corner. A 127-byte frame leaves 59 bytes after the
    // first 64, so the express frame waits. A 128-byte frame leaves 60 and is
    // cut after 64 bytes.
    split_before = split_frames;
    queue_frame(1, 127);
    wait_monitor(1, 0);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before) fail("127-byte preemptable frame was cut");
    queue_frame(1, 128);
    wait_monitor(1, 0);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before + 1 || fragment_sizes[0] != 64 || fragment_sizes[1] != 60)
      fail("128-byte preemptable frame not cut into 64 and 60 bytes");
    $display("corner: 127 bytes whole, 128 bytes cut after 64 frame bytes");

    // Remainder sweep: the express frame waits from the start of the
    // preemptable one, so the first allowed cut would leave 52 to 72 frame
    // bytes. Only a remainder of at least 60 may be cut off.
    for (int frame_bytes = 116; frame_bytes <= 136; frame_bytes++) begin
      split_before = split_frames;
      queue_frame(1, frame_bytes + 4);
      wait_monitor(1, 0);
      queue_frame(0, 64);
      wait_sent();
      if (frame_bytes - 64 >= 60) begin
        if (split_frames != split_before + 1 || fragment_sizes.size() != 2 ||
            fragment_sizes[0] != 64)
          fail($sformatf("%0d frame bytes not cut after 64", frame_bytes));
      end else if (split_frames != split_before) begin
        fail($sformatf("%0d frame bytes cut with %0d left", frame_bytes, frame_bytes - 64));
      end
    end
    $display("sweep: remainders of 52 to 72 frame bytes, cut only from 60");

    // Saturated preemptable traffic with express frames at random points
    fragments_before = fragments_seen;
    for (int i = 0; i < 40; i++) queue_frame(1, 64 + $urandom_range(0, 1454));
    for (int i = 0; i < 60; i++) begin
      repeat ($urandom_range(20, 300)) @(posedge clk);
      queue_frame(0, 64 + $urandom_range(0, 200));
    end
    wait_sent();
    $display("mixed: %0d fragments in %0d split frames so far", fragments_seen, split_frames);
    if (fragments_seen - fragments_before < 20) fail("too few fragments in the mixed run");

    // Additional fragment size 1: every non-final fragment at least 128 bytes
    add_frag_size = 2'd1;
    min_fragment  = 124;
    repeat (20) @(posedge clk);
    for (int i = 0; i < 10; i++) queue_frame(1, 300 + 100 * i);
    for (int i = 0; i < 20; i++) begin
      repeat ($urandom_range(20, 200)) @(posedge clk);
      queue_frame(0, 64);
    end
    wait_sent();

    // Additional fragment size written while frames run. Every fragment
    // must meet the minimum of a value the frame may have started with,
    // and a word torn between 1 and 2 would allow 60-byte fragments.
    begin
      int split_start;
      int fragments_start;
      split_start = split_frames;
      fragments_start = fragments_seen;
      frag_settled_initial = 1;
      frag_writing = 1;
      for (int i = 0; i < 60; i++) queue_frame(1, 400 + $urandom_range(0, 1118));
      for (int i = 0; i < 120; i++) begin
        repeat ($urandom_range(20, 300)) @(posedge clk);
        queue_frame(0, 64 + $urandom_range(0, 100));
      end
      wait_sent();
      frag_writing = 0;
      @(posedge clk);
      add_frag_size <= 2'd0;
      $display("fragment size writes: %0d writes, %0d fragments in %0d split frames",
               frag_writes.size(), fragments_seen - fragments_start, split_frames - split_start);
      if (frag_writes.size() < 20 || split_frames - split_start < 20) begin
        fail("fragment size writes: too few writes or split frames");
      end
    end
    add_frag_size = 2'd0;
    min_fragment  = 60;
    repeat (20) @(posedge clk);

    // Hold ends the fragment at the next allowed point and keeps the rest
    // back until release
    queue_frame(1, 1500);
    wait_monitor(1, 0);
    hold <= 1'b1;
    repeat (300) @(posedge clk);
    if (!assembling) fail("hold did not cut the preemptable frame");
    begin
      int c0;
      c0 = smd_c_seen;
      repeat (300) @(posedge clk);
      if (smd_c_seen != c0) fail("continuation during hold");
    end
    queue_frame(0, 200);
    repeat (200) @(posedge clk);
    if (expected[0].size() != 0) fail("express frame held back by hold");
    hold <= 1'b0;
    wait_sent();
    $display("hold: fragment ended, express sent during hold, frame completed after release");

    // Preemption disabled while a preemptable frame is on the wire. The frame
    // is sent to its end although an express frame waits, and the context
    // reports itself busy to the scheduler until the frame has left.
    begin
      int c0;
      split_before = split_frames;
      queue_frame(1, 1500);
      wait_monitor(1, 0);
      repeat (20) @(posedge clk);
      if (tx_idle[1]) fail("preemptable context idle with a frame on the wire");
      preempt_enable <= 1'b0;
      wait_active(1'b0);
      queue_frame(0, 64);
      repeat (50) @(posedge clk);
      if (tx_idle[1]) fail("preemptable context idle before its frame has ended");
      wait_sent();
      if (split_frames != split_before) fail("frame cut after preemption became inactive");
      if (tx_idle != 2'b11) fail($sformatf("contexts not idle after the frames left (%b)", tx_idle));

      // A rest cut by hold is still sent once preemption is inactive, with
      // one continuation that is not cut again for a waiting express frame
      preempt_enable <= 1'b1;
      wait_active(1'b1);
      split_before = split_frames;
      queue_frame(1, 1500);
      wait_monitor(1, 0);
      hold <= 1'b1;
      repeat (300) @(posedge clk);
      if (!assembling) fail("hold did not cut the frame before preemption was disabled");
      if (tx_idle[1]) fail("preemptable context idle with a held rest");
      c0 = smd_c_seen;
      preempt_enable <= 1'b0;
      wait_monitor(0, 1);
      queue_frame(0, 64);
      repeat (50) @(posedge clk);
      if (tx_idle[1]) fail("preemptable context idle while its rest is sent");
      wait_sent();
      if (split_frames != split_before + 1 || smd_c_seen != c0 + 1) begin
        fail($sformatf("rest after preemption became inactive: %0d continuations",
                       smd_c_seen - c0));
      end
      if (tx_idle != 2'b11) fail("contexts not idle after the rest left");
      hold <= 1'b0;
      preempt_enable <= 1'b1;
      wait_active(1'b1);
      $display("preemption inactive: frame on the wire not cut, held rest completed whole");
    end

    // Transmit reset while a preemptable frame waits between fragments. Its
    // rest is never sent, and the frame count restarts at 0.
    queue_frame(1, 1500);
    wait_monitor(1, 0);
    hold <= 1'b1;
    repeat (300) @(posedge clk);
    if (!assembling) fail("hold did not cut the preemptable frame before the reset");
    link_fault();
    void'(expected[1].pop_front());
    hold <= 1'b0;
    wait_active(1'b1);
    split_before = split_frames;
    queue_frame(1, 700);
    wait_monitor(1, 0);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before + 1) fail("no preemption after a reset between fragments");
    $display("transmit reset between fragments: frame dropped, frame count restarted");

    // Transmit reset in the middle of a preemptable fragment on the wire
    queue_frame(1, 1500);
    wait_monitor(1, 0);
    repeat (20) @(posedge tx_clk);
    link_fault();
    void'(expected[1].pop_front());
    wait_active(1'b1);
    queue_frame(1, 300);
    queue_frame(0, 64);
    wait_sent();
    $display("transmit reset in a fragment: frame dropped, later frames whole");

    // The port answers a verify from the partner
    begin
      int r0;
      r0 = responds_seen;
      verifies_to_send = 1;
      repeat (1000) @(posedge clk);
      if (responds_seen != r0 + 1) fail("no respond to the partner's verify");
    end

    // Case 8: a link fault, then the first verify is lost
    verifies_before = verifies_seen;
    drop_verifies   = 1;
    respond_delay   = 300.0;
    link_fault();
    if (preempt_active) begin
      repeat (10) @(posedge clk);
      if (preempt_active) fail("preemption still active after the link fault");
    end
    wait_active(1'b1);
    if (verifies_seen != verifies_before + 2) begin
      fail($sformatf("case 8: %0d verifies after the fault", verifies_seen - verifies_before));
    end
    split_before = split_frames;
    queue_frame(1, 1000);
    wait_monitor(1, 0);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before + 1) fail("case 8: no preemption after verification");
    $display("case 8: lost verify repeated, verified after %0d verifies",
             verifies_seen - verifies_before);

    // Partner never answers: three verifies, then failed and no fragments
    verifies_before = verifies_seen;
    answer_verifies = 0;
    link_fault();
    repeat (2 * 4 * VerifyTime * 64 * 2) @(posedge clk);
    if (verifies_seen != verifies_before + 3) begin
      fail($sformatf("%0d verifies without an answer", verifies_seen - verifies_before));
    end
    if (verify_status != 2'd3 || preempt_active) fail("verify not failed after three attempts");
    split_before = split_frames;
    queue_frame(1, 800);
    repeat (60) @(posedge clk);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before) fail("fragments after a failed verification");
    $display("verify failed after 3 attempts, preemptable frames whole");

    // Reassembly: the partner cuts preemptable frames at any byte with at
    // least 60 bytes on each side and sends express frames between fragments
    begin
      int rx_frame_number;
      int rx_fragments_model;
      int rx_errors_model;
      int rx_ok_model;
      int rx_smd_model;
      int rx_truncated_model;
      int guard;
      rx_frame_number = 0;
      rx_fragments_model = 0;
      rx_errors_model = 0;
      rx_ok_model = 0;
      rx_smd_model = 0;
      rx_truncated_model = 0;
      while (!rx_active[0] || !rx_active[1]) @(posedge clk);
      for (int i = 0; i < 36; i++) begin
        byte unsigned frame[$];
        byte unsigned sent[$];
        int length;
        int pieces;
        int position;
        int fragment;
        int fault;
        // Block variables here are static, so each one is cleared first
        sent   = {};
        length = 64 + $urandom_range(0, 1454);
        make_payload(1, 1000 + i, length, frame);
        fault  = (i % 9 == 8) ? (i / 9) % 3 + 1 : 0;
        pieces = 1 + $urandom_range(0, 4);
        if ((length - 4) / 60 < pieces) pieces = (length - 4) / 60;
        if (fault != 0 && pieces < 2) pieces = 2;
        if (fault != 0 && length < 200) begin
          frame.delete();
          length = 400;
          make_payload(1, 1000 + i, length, frame);
        end
        position = 0;
        for (fragment = 0; fragment < pieces; fragment++) begin
          byte unsigned header[$];
          byte unsigned body[$];
          int size;
          int room;
          bit last;
          header = {};
          body   = {};
          last   = fragment == pieces - 1;
          if (last) begin
            size = frame.size() - position;
          end else begin
            room = frame.size() - position - 60 * (pieces - fragment);
            size = 60 + $urandom_range(0, (room > 240) ? 240 : room);
          end
          for (int k = 0; k < size; k++) begin
            body.push_back(frame[position+k]);
            sent.push_back(frame[position+k]);
          end
          position += size;
          append_crc(body, sent, !last);
          if (fault == 2 && fragment == 0) body[body.size()-1] ^= 8'h01;
          if (fragment == 0) begin
            header = {8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]};
          end else begin
            header = {
              8'h55,
              8'h55,
              8'h55,
              8'h55,
              8'h55,
              smd_c[(fault==3)?(rx_frame_number+1)%4 : rx_frame_number%4],
              frag_code[(fault==1)?fragment%4 : (fragment-1)%4]
            };
          end
          queue_raw(header, body);
          // Continuations taken into the open frame count
          if (fault == 0 && fragment > 0) rx_fragments_model++;
          if (!last && $urandom_range(0, 1) == 1) begin
            byte unsigned express[$];
            express = {};
            make_payload(0, 2000 + 10 * i + fragment, 64 + $urandom_range(0, 100), express);
            rx_expected[0].push_back(express);
            send_express_rx(express);
          end
          if (fault != 0 && fragment == 1) break;
        end
        if (fault == 0) rx_expected[1].push_back(frame);
        else rx_errors_model++;
        if (fault == 0 && pieces > 1) rx_ok_model++;
        rx_frame_number++;
        guard = 0;
        while (lane_ctrl.size() > 0) begin
          @(posedge rx_clk);
          guard++;
        end
      end
      repeat (500) @(posedge clk);
      if (rx_expected[0].size() != 0 || rx_expected[1].size() != 0) begin
        fail($sformatf(
             "frames not received: %0d express, %0d preemptable",
             rx_expected[0].size(),
             rx_expected[1].size()
             ));
      end
      repeat (400) @(posedge clk);

      // Directed receive cases, each from a quiet link
      begin
        byte unsigned frame[$];
        byte unsigned first[$];
        byte unsigned rest[$];
        byte unsigned body[$];
        byte unsigned header_s[$];
        byte unsigned header_c[$];
        int pieces;
        int position;

        // A continuation with no open frame
        make_payload(1, 3000, 200, frame);
        body = frame[0:99];
        append_crc(body, frame[0:99], 1);
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_c[0], frag_code[0]}, body);
        rx_smd_model++;

        // Unknown SMDs after six and after five preamble bytes
        body = {};
        for (int k = 0; k < 64; k++) body.push_back(8'(k));
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h33}, body);
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h11, 8'h22}, body);
        rx_smd_model += 2;

        // A new SMD-S while a frame is open loses the open one
        frame = {};
        make_payload(1, 3001, 300, frame);
        body = frame[0:119];
        append_crc(body, frame[0:119], 1);
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]}, body);
        rx_frame_number++;
        rx_errors_model++;
        frame = {};
        make_payload(1, 3002, 150, frame);
        body = frame;
        append_crc(body, frame, 0);
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]}, body);
        rx_frame_number++;
        rx_expected[1].push_back(frame);

        // Seven mPackets, so the fragment count wraps past 3
        frame = {};
        make_payload(1, 3003, 600, frame);
        pieces = 7;
        position = 0;
        rest = {};
        for (int fragment = 0; fragment < pieces; fragment++) begin
          int size;
          size = (fragment == pieces - 1) ? frame.size() - position : 64 + 8 * fragment;
          body = {};
          for (int k = 0; k < size; k++) begin
            body.push_back(frame[position+k]);
            rest.push_back(frame[position+k]);
          end
          position += size;
          append_crc(body, rest, fragment != pieces - 1);
          if (fragment == 0) begin
            queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]}, body);
          end else begin
            queue_raw({
                      8'h55,
                      8'h55,
                      8'h55,
                      8'h55,
                      8'h55,
                      smd_c[rx_frame_number%4],
                      frag_code[(fragment-1)%4]
                      }, body);
            rx_fragments_model++;
          end
        end
        rx_frame_number++;
        rx_ok_model++;
        rx_expected[1].push_back(frame);
        while (lane_ctrl.size() > 0) @(posedge rx_clk);
        repeat (200) @(posedge clk);

        // Receive reset between fragments, then the continuation
        frame = {};
        make_payload(1, 3004, 400, frame);
        first = frame[0:199];
        header_s = {8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]};
        header_c = {8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_c[rx_frame_number%4], frag_code[0]};
        body = first;
        append_crc(body, first, 1);
        queue_raw(header_s, body);
        while (lane_ctrl.size() > 0) @(posedge rx_clk);
        repeat (20) @(posedge rx_clk);
        rx_rst <= 1'b1;
        repeat (4) @(posedge rx_clk);
        rx_rst <= 1'b0;
        rx_truncated_model++;
        repeat (2) @(posedge clk);
        while (!rx_active[0] || !rx_active[1]) @(posedge clk);
        body = frame[200:$];
        append_crc(body, frame, 0);
        queue_raw(header_c, body);
        rx_smd_model++;
        rx_frame_number++;
        while (lane_ctrl.size() > 0) @(posedge rx_clk);

        // Receive reset in the middle of a fragment
        frame = {};
        make_payload(1, 3005, 600, frame);
        first = frame[0:299];
        header_s = {8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[rx_frame_number%4]};
        header_c = {8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_c[rx_frame_number%4], frag_code[0]};
        body = first;
        append_crc(body, first, 1);
        queue_raw(header_s, body);
        while (lane_ctrl.size() > 150) @(posedge rx_clk);
        rx_rst <= 1'b1;
        repeat (4) @(posedge rx_clk);
        rx_rst <= 1'b0;
        rx_truncated_model++;
        while (lane_ctrl.size() > 0) @(posedge rx_clk);
        repeat (2) @(posedge clk);
        while (!rx_active[0] || !rx_active[1]) @(posedge clk);
        body = frame[300:$];
        append_crc(body, frame, 0);
        queue_raw(header_c, body);
        rx_smd_model++;
        rx_frame_number++;
        while (lane_ctrl.size() > 0) @(posedge rx_clk);
        repeat (300) @(posedge clk);
        if (rx_expected[1].size() != 0) begin
          fail($sformatf("%0d directed preemptable frames not received", rx_expected[1].size()));
        end
      end

      repeat (700) @(posedge clk);
      if (dut_count[int'(CNT_RX_SMD_ERROR)] != longint'(rx_smd_model)) begin
        fail($sformatf(
             "CNT_RX_SMD_ERROR %0d, expected %0d", dut_count[int'(CNT_RX_SMD_ERROR)], rx_smd_model
             ));
      end
      if (dut_count[int'(CNT_RX_ASSEMBLY_OK)] != longint'(rx_ok_model)) begin
        fail(
            $sformatf(
            "CNT_RX_ASSEMBLY_OK %0d, expected %0d", dut_count[int'(CNT_RX_ASSEMBLY_OK)], rx_ok_model
            ));
      end
      if (dut_count[int'(CNT_RX_TRUNCATED)] != longint'(rx_truncated_model)) begin
        fail($sformatf(
             "CNT_RX_TRUNCATED %0d, expected %0d",
             dut_count[int'(CNT_RX_TRUNCATED)],
             rx_truncated_model
             ));
      end
      if (dut_count[int'(CNT_RX_XGMII_ERROR)] != 0) fail("mPackets counted as XGMII errors");
      if (dut_count[int'(CNT_RX_FRAGMENTS)] != longint'(rx_fragments_model)) begin
        fail($sformatf(
             "CNT_RX_FRAGMENTS %0d, expected %0d",
             dut_count[int'(CNT_RX_FRAGMENTS)],
             rx_fragments_model
             ));
      end
      if (dut_count[int'(CNT_RX_ASSEMBLY_ERR)] != longint'(rx_errors_model)) begin
        fail($sformatf(
             "CNT_RX_ASSEMBLY_ERR %0d, expected %0d",
             dut_count[int'(CNT_RX_ASSEMBLY_ERR)],
             rx_errors_model
             ));
      end
      $display(
          "reassembly: %0d preemptable and %0d express frames, %0d continuations, %0d reassembled, %0d assembly and %0d SMD errors",
          rx_good[1], rx_good[0], rx_fragments_model, rx_ok_model, rx_errors_model, rx_smd_model);
    end

    // Verification disabled: active at once
    verify_enable  = 1'b0;
    check_verified = 0;
    wait_active(1'b1);
    split_before = split_frames;
    queue_frame(1, 900);
    wait_monitor(1, 0);
    queue_frame(0, 64);
    wait_sent();
    if (split_frames != split_before + 1) fail("no preemption with verification disabled");

    // Counters against the partner
    repeat (600) @(posedge clk);
    if (dut_count[int'(CNT_TX_FRAGMENTS)] != longint'(smd_c_seen)) begin
      fail($sformatf(
           "CNT_TX_FRAGMENTS %0d, partner saw %0d continuations",
           dut_count[int'(CNT_TX_FRAGMENTS)],
           smd_c_seen
           ));
    end
    if (dut_count[int'(CNT_TX_HOLD)] != longint'(hold_rises)) begin
      fail($sformatf(
           "CNT_TX_HOLD %0d, hold rose %0d times", dut_count[int'(CNT_TX_HOLD)], hold_rises));
    end
    if (dut_count[int'(CNT_TX_UNDERRUN)] != 0) fail("underrun");

    // Verify status changes: verified from reset, two disables of
    // preemption, three resets that verify again, one that fails, a receive
    // reset that restarts verification, then verification disabled
    begin
      int status_want[$];
      status_want = {1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 2, 0, 1, 3, 1, 0};
      if (status_seen != status_want) begin
        string seen_text;
        seen_text = "";
        foreach (status_seen[i]) seen_text = {seen_text, $sformatf(" %0d", status_seen[i])};
        fail($sformatf("verify status changes:%s", seen_text));
      end
    end
    if (dut_count[int'(CNT_TX_FRAMES)] != longint'(frames_seen[0] + frames_seen[1])) begin
      fail($sformatf(
           "CNT_TX_FRAMES %0d, partner saw %0d",
           dut_count[int'(CNT_TX_FRAMES)],
           frames_seen[0] + frames_seen[1]
           ));
    end
    $display("%0d express and %0d preemptable frames, %0d continuations, %0d verifies",
             frames_seen[0], frames_seen[1], smd_c_seen, verifies_seen);
    pass();
  end

endmodule
