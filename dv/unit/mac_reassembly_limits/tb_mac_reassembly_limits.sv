// Length limits of reassembled preemptable frames against express frames
`timescale 1ns / 1fs
module tb_mac_reassembly_limits;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_reassembly_limits";
  localparam int WatchdogCycles = 3000000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.39936)
  `BF_UNIT_CLOCK(tx_clk, 6.40064)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst = 1'b1;
  logic rx_rst = 1'b1;
  logic tx_rst = 1'b1;
  logic [63:0] rxd = {8{8'h07}};
  logic [7:0] rxc = 8'hFF;
  tick_t tick = '0;
  tick_t tick_gray;
  always @(posedge clk) tick <= tick + 1'b1;
  assign tick_gray = tick ^ (tick >> 1);

  logic [LenW:0] max_frame_len = (LenW + 1)'(1522);
  logic [1:0] rx_valid;
  logic [1:0] rx_sop;
  logic [1:0] rx_eop;
  logic [1:0][63:0] rx_data;
  logic [1:0][3:0] rx_nbytes;
  rx_status_t [1:0] rx_status;
  logic [1:0] rx_active;
  logic [MacCntCodes-1:0][CntAddW-1:0] cnt_add;

  // Outputs the test does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic held_rest;
  logic preempt_active;
  logic [1:0] verify_status;
  logic verify_changed;
  cap_t [1:0] rx_cap;
  logic [1:0] tx_ready;
  logic [1:0] tx_active;
  logic [63:0] txd;
  logic [7:0] txc;
  logic cap_valid;
  logic [15:0] cap_tag;
  cap_t cap_value;
  logic link_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_mac_port dut (
      .clk           (clk),
      .rst           (rst),
      .rx_clk        (rx_clk),
      .rx_rst        (rx_rst),
      .rxd           (rxd),
      .rxc           (rxc),
      .tx_clk        (tx_clk),
      .tx_rst        (tx_rst),
      .txd           (txd),
      .txc           (txc),
      .tick_gray     (tick_gray),
      .max_frame_len (max_frame_len),
      .rx_enable     (1'b1),
      .tx_enable     (1'b1),
      .preempt_enable(1'b0),
      .verify_enable (1'b0),
      .add_frag_size (2'd0),
      .verify_time   (20'd8),
      .hold          (1'b0),
      .held_rest     (held_rest),
      .preempt_active(preempt_active),
      .verify_status (verify_status),
      .verify_changed(verify_changed),
      .rx_valid      (rx_valid),
      .rx_sop        (rx_sop),
      .rx_eop        (rx_eop),
      .rx_data       (rx_data),
      .rx_nbytes     (rx_nbytes),
      .rx_status     (rx_status),
      .rx_cap        (rx_cap),
      .rx_active     (rx_active),
      .tx_valid      (2'b00),
      .tx_ready      (tx_ready),
      .tx_sop        (2'b00),
      .tx_eop        (2'b00),
      .tx_data       ('0),
      .tx_nbytes     ('0),
      .tx_stomp      (2'b00),
      .tx_ct         (2'b00),
      .tx_ts_request (2'b00),
      .tx_ts_tag     ('0),
      .tx_busy       (2'b00),
      .tx_active     (tx_active),
      .tx_idle       (),
      .cap_valid     (cap_valid),
      .cap_ready     (1'b1),
      .cap_tag       (cap_tag),
      .cap_value     (cap_value),
      .link_seen     (link_seen),
      .cnt_add       (cnt_add)
  );

  // 802.3br codes, written out from the standard's table
  localparam byte unsigned SmdE = 8'hD5;
  byte unsigned smd_s[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};
  byte unsigned smd_c[4] = '{8'h61, 8'h52, 8'h9E, 8'h2A};
  byte unsigned frag_code[4] = '{8'hE6, 8'h4C, 8'h7F, 8'hB3};

  typedef byte unsigned bytes_t[$];

  // What the core must see of a frame of a given length: the bytes passed
  // on, whether any are, and the status. Written from the length rules of
  // the XGMII and Frame preemption sections of the Interface document and
  // the cut position of the receive MAC.
  typedef struct {
    bytes_t bytes;
    bit delivered;
    bit any_bytes;
    rx_status_t status;
  } outcome_t;

  function automatic outcome_t model(input bytes_t frame, input int limit);
    outcome_t result;
    int wire_bytes;
    int cut;
    wire_bytes = frame.size() + 4;
    cut = 8 * (limit / 8);
    result.status = '0;
    result.delivered = 1;
    result.any_bytes = 0;
    result.bytes = frame;
    if (wire_bytes > limit) begin
      result.status.oversize = 1'b1;
      if (frame.size() >= cut + 4) result.bytes = frame[0:cut-1];
    end else if (wire_bytes < 64) begin
      result.status.runt = 1'b1;
      if (frame.size() == 0) result.delivered = 0;
    end
    return result;
  endfunction

  // Partner transmitter, eight lanes per receive cycle
  logic lane_ctrl[$];
  byte unsigned lane_byte[$];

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

  // With errors_after set, the lanes after the terminate in its word carry
  // error characters, which are not part of the mPacket
  function automatic void queue_raw(input byte unsigned header[$], input byte unsigned body[$],
                                    input int error_at = -1, input bit errors_after = 0);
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
      lane_ctrl.push_back(i == error_at);
      lane_byte.push_back((i == error_at) ? 8'hFE : body[i]);
    end
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFD);
    while (errors_after && lane_ctrl.size() % 8 != 0) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'hFE);
    end
  endfunction

  function automatic void append_crc(inout byte unsigned bytes[$], input byte unsigned over[$],
                                     input bit mcrc);
    logic [31:0] value;
    value = crc32(over);
    if (mcrc) value = value ^ 32'hFFFF_0000;
    for (int k = 0; k < 4; k++) bytes.push_back(value[8*k+:8]);
  endfunction

  function automatic bytes_t make_frame(input int ctx, input int serial, input int length);
    bytes_t frame;
    for (int i = 0; i < length; i++) frame.push_back(8'($urandom));
    if (length >= 4) begin
      frame[0] = 8'hA5;
      frame[1] = 8'(ctx);
      frame[2] = 8'(serial);
      frame[3] = 8'(serial >> 8);
    end
    return frame;
  endfunction

  // Expected outcomes and counters
  outcome_t expected[2][$];
  longint model_count[MacCntCodes];
  int current_limit = 1522;
  int frame_number = 0;
  int serial = 0;

  function automatic void count_outcome(input outcome_t result, input int length);
    if (result.status.oversize) model_count[int'(CNT_RX_OVERSIZE)]++;
    else if (result.status.runt) model_count[int'(CNT_RX_RUNT)]++;
    else begin
      model_count[int'(CNT_RX_FRAMES)]++;
      model_count[int'(CNT_RX_BYTES)] += length + 4;
    end
  endfunction

  function automatic void send_express(input int length, input bit errors_after = 0);
    bytes_t   frame;
    bytes_t   body;
    outcome_t result;
    frame = make_frame(0, serial++, length);
    body  = frame;
    append_crc(body, frame, 0);
    queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, SmdE}, body, -1, errors_after);
    result = model(frame, current_limit);
    if (result.delivered) expected[0].push_back(result);
    count_outcome(result, length);
  endfunction

  // A preemptable frame in the given fragments, with express frames between
  // some of them. A continuation is taken into the frame while the frame
  // has not been cut before it starts.
  function automatic void send_preemptable(input int length, input int sizes[$],
                                           input bit express_between, input bit errors_after = 0);
    bytes_t frame;
    bytes_t sent;
    outcome_t result;
    int position;
    int cut;
    bit cut_early;
    frame = make_frame(1, serial++, length);
    result = model(frame, current_limit);
    cut = 8 * (current_limit / 8);
    cut_early = result.status.oversize && length >= cut + 4;
    position = 0;
    foreach (sizes[f]) begin
      bytes_t body;
      bit last;
      last = f == sizes.size() - 1;
      body = {};
      for (int k = 0; k < sizes[f]; k++) begin
        body.push_back(frame[position+k]);
        sent.push_back(frame[position+k]);
      end
      append_crc(body, sent, !last);
      if (f == 0) begin
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[frame_number%4]}, body, -1,
                  errors_after);
      end else begin
        queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_c[frame_number%4], frag_code[(f-1)%4]},
                  body, -1, errors_after);
        if (!(cut_early && position > cut + 3)) model_count[int'(CNT_RX_FRAGMENTS)]++;
      end
      position += sizes[f];
      if (!last && express_between) send_express(64 + $urandom_range(0, 60));
    end
    frame_number++;
    if (result.delivered) expected[1].push_back(result);
    count_outcome(result, length);
    if (sizes.size() > 1 && !result.status.oversize) model_count[int'(CNT_RX_ASSEMBLY_OK)]++;
  endfunction

  // An oversize frame with an error character at frame byte error_at. The
  // port judges it on the bytes up to the word that ends it, which holds
  // bytes cut to cut + 7. An error there counts first, as an XGMII error on
  // the express context and as an assembly error on the preemptable one,
  // where a discarded frame is closed with a truncated eop. An error behind
  // that word is not seen.
  function automatic void send_express_error(input int length, input int error_at);
    bytes_t   frame;
    bytes_t   body;
    outcome_t result;
    int       cut;
    frame = make_frame(0, serial++, length);
    body  = frame;
    append_crc(body, frame, 0);
    queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, SmdE}, body, error_at);
    cut = 8 * (current_limit / 8);
    result = model(frame, current_limit);
    if (error_at < cut) result.bytes[error_at] = 8'hFE;
    if (error_at < cut + 8) begin
      result.status.xgmii_error = 1'b1;
      model_count[int'(CNT_RX_XGMII_ERROR)]++;
    end else begin
      model_count[int'(CNT_RX_OVERSIZE)]++;
    end
    expected[0].push_back(result);
  endfunction

  function automatic void send_preemptable_error(input int length, input int error_at);
    bytes_t   frame;
    bytes_t   body;
    outcome_t result;
    int       cut;
    frame = make_frame(1, serial++, length);
    body  = frame;
    append_crc(body, frame, 0);
    queue_raw({8'h55, 8'h55, 8'h55, 8'h55, 8'h55, 8'h55, smd_s[frame_number%4]}, body, error_at);
    frame_number++;
    cut = 8 * (current_limit / 8);
    result = model(frame, current_limit);
    if (error_at < cut + 8) begin
      result.status = '0;
      result.status.truncated = 1'b1;
      result.any_bytes = 1;
      model_count[int'(CNT_RX_ASSEMBLY_ERR)]++;
    end else begin
      model_count[int'(CNT_RX_OVERSIZE)]++;
    end
    expected[1].push_back(result);
  endfunction

  // Random fragment sizes of at least one byte, the last one holding the rest
  function automatic void random_sizes(input int length, input int pieces, output int sizes[$]);
    int left;
    sizes = {};
    left  = length;
    for (int p = 0; p < pieces - 1 && left > 1; p++) begin
      int size;
      size = $urandom_range(1, (left - 1 < 400) ? left - 1 : 400);
      if ($urandom_range(0, 3) == 0) size = 60 + $urandom_range(0, 8) * 8;
      if (size > left - 1) size = left - 1;
      sizes.push_back(size);
      left -= size;
    end
    sizes.push_back(left);
  endfunction

  // Receive monitor, both contexts
  bytes_t rx_now[2];
  int rx_frames[2] = '{0, 0};

  for (genvar c = 0; c < 2; c++) begin : g_rx_monitor
    always @(posedge clk) begin
      if (!rst && rx_valid[c]) begin
        if (rx_sop[c]) rx_now[c] = {};
        for (int k = 0; k < int'(rx_nbytes[c]); k++) rx_now[c].push_back(rx_data[c][8*k+:8]);
        if (rx_eop[c]) begin
          outcome_t want;
          if (expected[c].size() == 0) fail($sformatf("unexpected frame on context %0d", c));
          want = expected[c].pop_front();
          if (rx_status[c] != want.status) begin
            fail($sformatf(
                 "context %0d frame %0d: status %b, expected %b (%0d bytes)",
                 c,
                 rx_frames[c],
                 rx_status[c],
                 want.status,
                 rx_now[c].size()
                 ));
          end
          if (!want.any_bytes && rx_now[c] != want.bytes) begin
            fail($sformatf(
                 "context %0d frame %0d: %0d bytes passed on, expected %0d",
                 c,
                 rx_frames[c],
                 rx_now[c].size(),
                 want.bytes.size()
                 ));
          end
          rx_frames[c]++;
        end
      end
    end
  end

  longint dut_count[MacCntCodes];
  always @(posedge clk) begin
    if (!rst) for (int k = 0; k < MacCntCodes; k++) dut_count[k] += longint'(cnt_add[k]);
  end

  task automatic drain(input string what);
    int guard;
    guard = 0;
    while (lane_ctrl.size() > 0) @(posedge rx_clk);
    while (expected[0].size() != 0 || expected[1].size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) begin
        fail($sformatf(
             "%s: %0d express and %0d preemptable frames not passed on",
             what,
             expected[0].size(),
             expected[1].size()
             ));
      end
    end
    repeat (800) @(posedge clk);
    foreach (model_count[k]) begin
      if (dut_count[k] != model_count[k]) begin
        fail($sformatf(
             "%s: counter code %0d is %0d, expected %0d", what, k, dut_count[k], model_count[k]));
      end
    end
  endtask

  task automatic set_limit(input int limit);
    while (lane_ctrl.size() > 0) @(posedge rx_clk);
    repeat (20) @(posedge rx_clk);
    @(posedge clk);
    max_frame_len <= (LenW + 1)'(limit);
    current_limit = limit;
    repeat (100) @(posedge rx_clk);
  endtask

  // Lengths around the cut point and the limit, both ways and in fragments
  task automatic sweep(input int limit);
    int cut;
    int sizes[$];
    cut = 8 * (limit / 8);
    set_limit(limit);
    for (int length = cut - 12; length <= limit + 12; length++) begin
      if (length < 1 || length > MaxFrameLenLimit + 40) continue;
      send_express(length);
      send_preemptable(length, {length}, 0);
      random_sizes(length, 2 + $urandom_range(0, 2), sizes);
      send_preemptable(length, sizes, $urandom_range(0, 1));
      while (lane_ctrl.size() > 4000) @(posedge rx_clk);
    end
    // Fragment ends right around the byte that decides the cut
    for (int i = 0; i < 8; i++) begin
      int edge_at;
      int offsets [8];
      offsets = '{-5, -4, -1, 0, 3, 4, 5, 11};
      edge_at = cut + offsets[i];
      if (edge_at < 1) continue;
      send_preemptable(cut + 40, {edge_at, cut + 40 - edge_at}, 0);
      send_preemptable(cut + 40, {edge_at / 2, edge_at - edge_at / 2, 20, cut + 20 - edge_at}, 1);
    end
    drain($sformatf("limit %0d", limit));
    $display("limit %0d: %0d express and %0d preemptable frames so far", limit, rx_frames[0],
             rx_frames[1]);
  endtask

  initial begin
    int sizes[$];
    void'($urandom(32'd57));
    foreach (model_count[k]) model_count[k] = 0;
    foreach (dut_count[k]) dut_count[k] = 0;

    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge tx_clk);
    tx_rst <= 1'b0;
    @(posedge rx_clk);
    rx_rst <= 1'b0;
    while (!rx_active[0] || !rx_active[1]) @(posedge clk);

    // Oversize at several limits, including multiples of eight and the
    // smallest and largest allowed
    sweep(1522);
    sweep(1520);
    sweep(64);
    sweep(100);
    sweep(MaxFrameLenLimit);

    // Long babbling frames in many fragments, far past the limit
    set_limit(1522);
    for (int i = 0; i < 12; i++) begin
      int length;
      length = 1600 + $urandom_range(0, 600);
      random_sizes(length, 2 + $urandom_range(0, 5), sizes);
      send_preemptable(length, sizes, $urandom_range(0, 1));
      send_express(length);
    end
    drain("long frames");

    // Runts of every length, whole and in two or three fragments
    for (int length = 0; length < 64; length++) begin
      send_express(length);
      send_preemptable(length, {length}, 0);
      if (length >= 1) begin
        int first;
        first = $urandom_range(0, length - 1);
        send_preemptable(length, {first, length - first}, 1);
      end
      if (length >= 2) send_preemptable(length, {1, length - 2, 1}, 0);
    end
    drain("runts");

    // Random lengths and fragments, with a good frame between, so that a
    // cut or short frame leaves no trace in the next one
    for (int i = 0; i < 150; i++) begin
      int length;
      length = (i % 3 == 0) ? $urandom_range(0, 80) : $urandom_range(60, 2100);
      random_sizes((length == 0) ? 1 : length, 1 + $urandom_range(0, 4), sizes);
      if (length == 0) sizes = {0};
      send_preemptable(length, sizes, $urandom_range(0, 1));
      send_preemptable(200, {100, 100}, 0);
      while (lane_ctrl.size() > 4000) @(posedge rx_clk);
    end
    drain("random");

    if (dut_count[int'(CNT_RX_ASSEMBLY_ERR)] != 0 || dut_count[int'(CNT_RX_SMD_ERROR)] != 0) begin
      fail("assembly or SMD errors counted");
    end
    $display("%0d express and %0d preemptable frames, %0d oversize, %0d runts", rx_frames[0],
             rx_frames[1], dut_count[int'(CNT_RX_OVERSIZE)], dut_count[int'(CNT_RX_RUNT)]);

    // Error characters in oversize frames, ahead of the word that ends them
    // and behind it, and a frame of 1,600 bytes with byte 100 an error
    set_limit(1522);
    for (int i = 0; i < 24; i++) begin
      int length;
      int cut;
      int error_at;
      length = 1600 + $urandom_range(0, 400);
      cut = 8 * (current_limit / 8);
      case (i % 3)
        0: error_at = $urandom_range(24, cut - 1);
        1: error_at = $urandom_range(cut, cut + 7);
        default: error_at = $urandom_range(cut + 8, length - 1);
      endcase
      send_express_error(length, error_at);
      send_preemptable_error(length, error_at);
      send_preemptable(200, {100, 100}, 0);
    end
    send_express_error(1596, 100);
    drain("error characters");

    // Error characters in the lanes after the terminate, on every lane the
    // terminate can take, whole and in fragments. Each frame is good.
    for (int i = 0; i < 64; i++) begin
      int length;
      length = 64 + i;
      send_express(length, 1);
      send_preemptable(length, {length}, 0, 1);
      send_preemptable(length + 64, {57 + i % 8, length + 7 - i % 8}, i % 2, 1);
      send_preemptable(length + 128, {60 + i % 5, 68 - i % 5, length}, 0, 1);
      while (lane_ctrl.size() > 4000) @(posedge rx_clk);
    end
    drain("error characters after the terminate");
    pass();
  end

endmodule
