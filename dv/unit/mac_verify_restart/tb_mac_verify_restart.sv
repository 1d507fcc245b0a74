// Verification restarts after receive resets and link faults
`timescale 1ns / 1fs
module tb_mac_verify_restart;
  import bf_pkg::*;
  import bf_mac_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_verify_restart";
  localparam int WatchdogCycles = 1000000;
  // Verify time in units of 64 transmit cycles, about 1.6 us
  localparam int VerifyUnits = 4;
  localparam realtime RxPeriod = 6.39936;

  // Bounds of the Interface document, Frame preemption, plus the 8 core
  // cycles in which a status change reaches the registers
  localparam realtime StatusDelay = 8 * 3.2;
  localparam realtime ResetBound = 32.0 + StatusDelay;
  localparam realtime FaultBound = 64.0 + StatusDelay;
  localparam realtime VerifyBound = 160.0;
  localparam int FaultGapWords = 64;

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

  logic preempt_enable = 1'b1;
  logic verify_enable = 1'b1;
  logic preempt_active;
  logic [1:0] verify_status;
  logic [1:0] rx_active;
  logic [1:0] tx_active;
  logic [63:0] txd;
  logic [7:0] txc;
  logic [MacCntCodes-1:0][CntAddW-1:0] cnt_add;

  // Outputs the test does not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic held_rest;
  logic verify_changed;
  logic [1:0] rx_valid;
  logic [1:0] rx_sop;
  logic [1:0] rx_eop;
  logic [1:0][63:0] rx_data;
  logic [1:0][3:0] rx_nbytes;
  rx_status_t [1:0] rx_status;
  cap_t [1:0] rx_cap;
  logic [1:0] tx_ready;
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
      .max_frame_len (12'd1522),
      .rx_enable     (1'b1),
      .tx_enable     (1'b1),
      .preempt_enable(preempt_enable),
      .verify_enable (verify_enable),
      .add_frag_size (2'd0),
      .verify_time   (20'(VerifyUnits)),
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

  localparam byte unsigned SmdV = 8'h07;
  localparam byte unsigned SmdR = 8'h19;

  // Partner receiver: start time of every verify, and responds asked for
  realtime verify_starts[$];
  int responds_seen = 0;
  int other_seen = 0;
  int respond_requests = 0;
  bit answer_verifies = 1;
  realtime respond_delay = 300.0;

  int mon_state = 0;
  byte unsigned pkt_now[$];
  realtime pkt_start;

  task automatic mpacket(input byte unsigned pkt[$], input realtime start);
    byte unsigned body[$];
    byte unsigned zeros[$];
    logic [31:0] mcrc;
    if (pkt.size() != 7 + 64) begin
      other_seen++;
      return;
    end
    for (int k = 0; k < 6; k++) if (pkt[k] != 8'h55) fail("bad preamble on transmit");
    body = pkt[7:$];
    for (int k = 0; k < 60; k++) begin
      if (body[k] != 0) fail("verify or respond data not zero");
      zeros.push_back(8'h00);
    end
    mcrc = crc32(zeros) ^ 32'hFFFF_0000;
    for (int k = 0; k < 4; k++) if (body[60+k] != mcrc[8*k+:8]) fail("verify or respond mCRC");
    if (pkt[6] == SmdV) begin
      verify_starts.push_back(start);
      if (answer_verifies) respond_requests++;
    end else if (pkt[6] == SmdR) begin
      responds_seen++;
    end else begin
      other_seen++;
    end
  endtask

  always @(posedge tx_clk) begin
    if (tx_rst) begin
      mon_state = 0;
    end else begin
      for (int k = 0; k < 8; k++) begin
        logic [7:0] b;
        logic c;
        b = txd[8*k+:8];
        c = txc[k];
        if (mon_state == 0) begin
          if (c && b == 8'hFB) begin
            pkt_now   = {};
            pkt_start = $realtime;
            mon_state = 1;
          end else if (!(c && b == 8'h07)) begin
            fail($sformatf("lane %h control %b between mPackets", b, c));
          end
        end else if (!c) begin
          pkt_now.push_back(b);
        end else if (b == 8'hFD) begin
          mpacket(pkt_now, pkt_start);
          mon_state = 0;
        end else begin
          fail($sformatf("control %h inside an mPacket", b));
        end
      end
    end
  end

  // Partner transmitter: lanes go out eight per receive cycle
  logic lane_ctrl[$];
  byte unsigned lane_byte[$];

  function automatic void pad_word();
    while (lane_ctrl.size() % 8 != 0) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
  endfunction

  function automatic void idle_words(input int words);
    pad_word();
    for (int i = 0; i < 8 * words; i++) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
  endfunction

  function automatic void queue_respond();
    byte unsigned zeros[$];
    logic [31:0] mcrc;
    idle_words(2);
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'hFB);
    for (int i = 0; i < 6; i++) begin
      lane_ctrl.push_back(1'b0);
      lane_byte.push_back(8'h55);
    end
    lane_ctrl.push_back(1'b0);
    lane_byte.push_back(SmdR);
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

  // One word with a fault ordered set on lane 0, lane 4 or both. Code 1 is a
  // local fault and 2 a remote fault.
  function automatic void fault_word(input bit lane0, input bit lane4, input byte unsigned code);
    pad_word();
    for (int h = 0; h < 2; h++) begin
      bit set;
      set = (h == 0) ? lane0 : lane4;
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(set ? 8'h9C : 8'h07);
      for (int k = 1; k < 4; k++) begin
        lane_ctrl.push_back(!set);
        lane_byte.push_back(set ? ((k == 3) ? code : 8'h00) : 8'h07);
      end
    end
  endfunction

  // A sequence ordered set that is no fault, which must be ignored
  function automatic void other_sequence_word();
    pad_word();
    lane_ctrl.push_back(1'b1);
    lane_byte.push_back(8'h9C);
    lane_ctrl.push_back(1'b0);
    lane_byte.push_back(8'h00);
    lane_ctrl.push_back(1'b0);
    lane_byte.push_back(8'h00);
    lane_ctrl.push_back(1'b0);
    lane_byte.push_back(8'h03);
    for (int k = 4; k < 8; k++) begin
      lane_ctrl.push_back(1'b1);
      lane_byte.push_back(8'h07);
    end
  endfunction

  initial begin
    forever begin
      @(posedge rx_clk);
      if (respond_requests > 0) begin
        respond_requests--;
        #(respond_delay);
        @(posedge rx_clk);
        queue_respond();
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

  // Receive edges at which the port samples a fault set, and the count of
  // sets so far
  int fault_sets_sampled = 0;
  realtime fault_set_times[$];
  always @(posedge rx_clk) begin
    for (int h = 0; h < 2; h++) begin
      if (rxc[4*h] && rxd[32*h+:8] == 8'h9C && rxc[4*h+1+:3] == 3'b000 &&
          rxd[32*h+8+:16] == 16'h0000 && (rxd[32*h+24+:8] == 8'h01 || rxd[32*h+24+:8] == 8'h02))
      begin
        fault_sets_sampled++;
        fault_set_times.push_back($realtime);
      end
    end
  end

  // Verify status after every reported change, with its time
  int status_seen[$];
  realtime status_times[$];
  always @(posedge clk) begin
    if (!rst && verify_changed) begin
      status_seen.push_back(int'(verify_status));
      status_times.push_back($realtime);
    end
  end

  function automatic string list_text(input int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  task automatic wait_status(input int value, input string what);
    int guard;
    guard = 0;
    while (verify_status != 2'(value)) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        fail($sformatf("%s: verify status %0d, expected %0d", what, verify_status, value));
      end
    end
    // Without verification preemption is active as soon as it is enabled
    if (preempt_active != (verify_enable ? (value == 2) : preempt_enable)) begin
      fail($sformatf("%s: preemption active %0d with status %0d", what, preempt_active, value));
    end
    // The change is recorded one cycle after the status shows it
    repeat (2) @(posedge clk);
    #1;
  endtask

  // Waits for a number of status changes after a mark, then for status 2
  task automatic wait_changes(input int mark, input int changes, input string what);
    int guard;
    guard = 0;
    while (status_seen.size() < mark + changes) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        fail($sformatf(
             "%s: %0d status changes, expected %0d", what, status_seen.size() - mark, changes));
      end
    end
    wait_status(2, what);
  endtask

  task automatic wait_link_quiet();
    while (lane_ctrl.size() > 0 || respond_requests > 0) @(posedge rx_clk);
    repeat (4) @(posedge rx_clk);
  endtask

  // The status events since a mark must be exactly these
  task automatic expect_events(input int mark, input int want[$], input string what);
    int got[$];
    for (int i = mark; i < status_seen.size(); i++) got.push_back(status_seen[i]);
    if (got != want) begin
      fail($sformatf(
           "%s: verify status changes%s, expected%s", what, list_text(got), list_text(want)));
    end
  endtask

  // Receive reset of a number of receive cycles. Returns the first edge at
  // which the reset is high and the first at which it is low again.
  task automatic receive_reset(input int cycles, output realtime first_edge,
                               output realtime end_edge);
    @(posedge rx_clk);
    rx_rst <= 1'b1;
    @(posedge rx_clk);
    first_edge = $realtime;
    repeat (cycles - 1) @(posedge rx_clk);
    rx_rst <= 1'b0;
    @(posedge rx_clk);
    end_edge = $realtime;
  endtask

  // One restart: the status falls to 1 by the bound, no verify goes out
  // before the link is back, and one verify afterwards succeeds
  task automatic check_restart(input string what, input realtime from, input realtime bound,
                               input realtime link_back, input int mark, input int verifies_mark);
    if (status_seen.size() <= mark || status_seen[mark] != 1) begin
      fail($sformatf("%s: no change to status 1", what));
    end
    if (status_times[mark] - from > bound) begin
      fail($sformatf(
           "%s: status 1 after %.1f ns, bound %.1f ns", what, status_times[mark] - from, bound));
    end
    if (verify_starts.size() != verifies_mark + 1) begin
      fail($sformatf(
           "%s: %0d verifies after the restart", what, verify_starts.size() - verifies_mark));
    end
    if (verify_starts[verifies_mark] < link_back) begin
      fail($sformatf(
           "%s: verify at %.1f ns, before the link was back at %.1f ns",
           what,
           verify_starts[verifies_mark],
           link_back
           ));
    end
    if (verify_starts[verifies_mark] - link_back > VerifyBound) begin
      fail($sformatf(
           "%s: verify %.1f ns after the link was back, bound %.1f ns",
           what,
           verify_starts[verifies_mark] - link_back,
           VerifyBound
           ));
    end
    expect_events(mark, {1, 2}, what);
    $display("%s: status 1 after %.1f ns, verify %.1f ns after the link was back", what,
             status_times[mark] - from, verify_starts[verifies_mark] - link_back);
  endtask

  initial begin
    realtime first_edge;
    realtime end_edge;
    int mark;
    int verifies_mark;
    void'($urandom(32'd41));

    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge tx_clk);
    tx_rst <= 1'b0;
    @(posedge rx_clk);
    rx_rst <= 1'b0;
    while (!tx_active[0] || !rx_active[0]) @(posedge clk);

    wait_status(2, "verification from reset");
    wait_link_quiet();
    if (verify_starts.size() != 1) fail($sformatf("%0d verifies from reset", verify_starts.size()));

    // Receive resets of one cycle and of 300 cycles
    for (int i = 0; i < 2; i++) begin
      int cycles;
      cycles = (i == 0) ? 1 : 300;
      mark = status_seen.size();
      verifies_mark = verify_starts.size();
      receive_reset(cycles, first_edge, end_edge);
      wait_changes(mark, 2, $sformatf("receive reset of %0d cycles", cycles));
      wait_link_quiet();
      check_restart($sformatf("receive reset of %0d cycles", cycles), first_edge, ResetBound,
                    end_edge, mark, verifies_mark);
    end

    // Local fault on both lanes for 200 words
    for (int i = 0; i < 2; i++) begin
      int sets_before;
      realtime fourth;
      realtime last;
      sets_before = fault_sets_sampled;
      mark = status_seen.size();
      verifies_mark = verify_starts.size();
      if (i == 0) begin
        for (int w = 0; w < 200; w++) fault_word(1, 1, 8'h01);
      end else begin
        // Remote fault on lane 4 only, with idle between
        for (int w = 0; w < 40; w++) begin
          fault_word(0, 1, 8'h02);
          idle_words(3);
        end
      end
      // The last word is sampled one edge after it leaves the queue
      while (lane_ctrl.size() > 0) @(posedge rx_clk);
      repeat (2) @(posedge rx_clk);
      fourth = fault_set_times[sets_before+3];
      last   = fault_set_times[fault_set_times.size()-1];
      wait_changes(mark, 2, (i == 0) ? "local fault" : "remote fault");
      wait_link_quiet();
      check_restart((i == 0) ? "local fault" : "remote fault", fourth, FaultBound,
                    last + FaultGapWords * RxPeriod, mark, verifies_mark);
    end

    // Sets at 64 words from each other are one fault, and at 65 words none.
    // Three sets alone, on one lane or two, and other sequence ordered sets
    // are no fault either.
    mark = status_seen.size();
    verifies_mark = verify_starts.size();
    for (int w = 0; w < 3; w++) begin
      fault_word(1, 0, 8'h01);
      idle_words(2);
    end
    idle_words(80);
    fault_word(1, 1, 8'h01);
    idle_words(5);
    fault_word(0, 1, 8'h02);
    idle_words(80);
    for (int w = 0; w < 8; w++) begin
      fault_word(1, 0, 8'h02);
      idle_words(FaultGapWords);
    end
    for (int w = 0; w < 40; w++) other_sequence_word();
    wait_link_quiet();
    repeat (400) @(posedge clk);
    if (status_seen.size() != mark || verify_starts.size() != verifies_mark) begin
      fail("fault sets 65 words apart, three sets or other sequences restarted verification");
    end
    begin
      realtime fourth;
      int sets_before;
      sets_before = fault_sets_sampled;
      for (int w = 0; w < 4; w++) begin
        fault_word(1, 0, 8'h01);
        if (w < 3) idle_words(FaultGapWords - 1);
      end
      // The last word is sampled one edge after it leaves the queue
      while (lane_ctrl.size() > 0) @(posedge rx_clk);
      repeat (2) @(posedge rx_clk);
      fourth = fault_set_times[sets_before+3];
      wait_changes(mark, 2, "four sets 64 words apart");
      wait_link_quiet();
      check_restart("four sets 64 words apart", fourth, FaultBound,
                    fourth + FaultGapWords * RxPeriod, mark, verifies_mark);
    end

    // Two words with a set on both lanes are four sets
    begin
      realtime fourth;
      int sets_before;
      mark = status_seen.size();
      verifies_mark = verify_starts.size();
      sets_before = fault_sets_sampled;
      fault_word(1, 1, 8'h02);
      idle_words(10);
      fault_word(1, 1, 8'h01);
      while (lane_ctrl.size() > 0) @(posedge rx_clk);
      repeat (2) @(posedge rx_clk);
      fourth = fault_set_times[sets_before+3];
      wait_changes(mark, 2, "two words of two sets");
      wait_link_quiet();
      check_restart("two words of two sets", fourth, FaultBound, fourth + FaultGapWords * RxPeriod,
                    mark, verifies_mark);
    end

    // A receive reset while a verify waits for its respond sends another
    // verify once the reset is over. The late respond to the first then
    // completes verification, and the one to the second is ignored.
    respond_delay = 1200.0;
    verify_enable = 1'b0;
    wait_status(0, "verification disabled");
    mark = status_seen.size();
    verifies_mark = verify_starts.size();
    verify_enable = 1'b1;
    while (verify_starts.size() == verifies_mark) @(posedge clk);
    #(300.0);
    receive_reset(4, first_edge, end_edge);
    wait_changes(mark, 2, "receive reset while a verify waits");
    wait_link_quiet();
    repeat (1000) @(posedge clk);
    if (verify_starts.size() != verifies_mark + 2 || verify_starts[verifies_mark+1] < end_edge) begin
      fail($sformatf(
           "receive reset while a verify waits: %0d verifies", verify_starts.size() - verifies_mark
           ));
    end
    expect_events(mark, {1, 2}, "receive reset while a verify waits");
    respond_delay   = 300.0;

    // A failed verification restarts too
    answer_verifies = 1'b0;
    verify_enable   = 1'b0;
    wait_status(0, "verification disabled");
    verify_enable = 1'b1;
    wait_status(3, "silent partner");
    answer_verifies = 1'b1;
    mark = status_seen.size();
    verifies_mark = verify_starts.size();
    receive_reset(4, first_edge, end_edge);
    wait_changes(mark, 2, "receive reset after failure");
    wait_link_quiet();
    check_restart("receive reset after failure", first_edge, ResetBound, end_edge, mark,
                  verifies_mark);

    // Without verification a reset or fault changes nothing
    verify_enable = 1'b0;
    wait_status(0, "verification disabled");
    mark = status_seen.size();
    verifies_mark = verify_starts.size();
    receive_reset(8, first_edge, end_edge);
    for (int w = 0; w < 100; w++) fault_word(1, 1, 8'h01);
    while (lane_ctrl.size() > 0) begin
      @(posedge clk);
      if (!preempt_active) fail("preemption inactive during a fault without verification");
    end
    repeat (400) @(posedge clk);
    if (status_seen.size() != mark || verify_starts.size() != verifies_mark || !preempt_active) begin
      fail("verification disabled: a receive reset or fault changed the status");
    end
    verify_enable = 1'b1;
    wait_status(2, "verification enabled again");
    wait_link_quiet();

    // A core reset keeps the verified state and sends no verify
    mark = status_seen.size();
    verifies_mark = verify_starts.size();
    @(posedge clk);
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3000) @(posedge clk);
    if (verify_starts.size() != verifies_mark) fail("a core reset restarted verification");
    wait_status(2, "after a core reset");

    if (other_seen != 0 || responds_seen != 0) begin
      fail($sformatf("%0d unexpected mPackets on transmit", other_seen + responds_seen));
    end
    $display("%0d verifies, status changes%s", verify_starts.size(), list_text(status_seen));
    pass();
  end

endmodule
