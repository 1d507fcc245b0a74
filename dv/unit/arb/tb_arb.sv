// Random and fairness test of bf_rr_arb and bf_arb_2level against pointer models
module tb_arb;

  localparam string TestName = "arb";
  localparam int RoundN = 5;
  localparam int LevelN = 17;
  localparam int Cycles = 40000;
  localparam int WatchdogCycles = Cycles + 1000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst;

  // Round robin
  logic [        RoundN-1:0] round_req;
  logic                      round_accept;
  logic [        RoundN-1:0] round_grant;
  logic [$clog2(RoundN)-1:0] round_index;
  logic                      round_valid;

  bf_rr_arb #(
      .N(RoundN)
  ) u_round (
      .clk        (clk),
      .rst        (rst),
      .req        (round_req),
      .accept     (round_accept),
      .grant      (round_grant),
      .grant_index(round_index),
      .grant_valid(round_valid)
  );

  // Two levels
  logic [        LevelN-1:0] level_req;
  logic [        LevelN-1:0] level_high;
  logic                      level_accept;
  logic [        LevelN-1:0] level_grant;
  logic [$clog2(LevelN)-1:0] level_index;
  logic                      level_valid;

  bf_arb_2level #(
      .N(LevelN)
  ) u_level (
      .clk        (clk),
      .rst        (rst),
      .req        (level_req),
      .high       (level_high),
      .accept     (level_accept),
      .grant      (level_grant),
      .grant_index(level_index),
      .grant_valid(level_valid)
  );

  // First requester at or after the pointer, -1 if none
  function automatic int model_pick(input logic [31:0] requests, input int count,
                                    input int pointer);
    for (int offset = 0; offset < count; offset++) begin
      int candidate = (pointer + offset) % count;
      if (requests[candidate]) return candidate;
    end
    return -1;
  endfunction

  initial begin
    int round_pointer;
    int high_pointer;
    int low_pointer;
    int expect_round;
    int expect_high;
    int expect_low;
    int expect_level;
    int round_window[RoundN];
    int level_window[LevelN];
    int round_window_accepts;
    int level_window_accepts;
    int level_window_size;
    int fairness_windows;
    int high_over_low;
    logic all_request;

    void'($urandom(32'd20261222));
    rst = 1'b1;
    round_req = '0;
    round_accept = 1'b0;
    level_req = '0;
    level_high = '0;
    level_accept = 1'b0;
    repeat (3) @(posedge clk);
    round_pointer = 0;
    high_pointer = 0;
    low_pointer = 0;
    fairness_windows = 0;
    high_over_low = 0;
    round_window_accepts = 0;
    level_window_accepts = 0;
    level_window_size = LevelN;
    foreach (round_window[i]) round_window[i] = 0;
    foreach (level_window[i]) level_window[i] = 0;

    for (int step = 0; step < Cycles; step++) begin
      @(negedge clk);
      rst = 1'b0;

      // Every 4,000 cycles a stretch with every requester asking and every
      // grant taken, for the fairness count
      all_request = (step % 4000) < 1000;
      if (all_request) begin
        round_req = '1;
        round_accept = 1'b1;
        level_req = '1;
        level_high = (step % 8000) < 4000 ? '0 : LevelN'(32'h1_5555);
        level_accept = 1'b1;
      end else begin
        round_req = RoundN'($urandom);
        round_accept = ($urandom % 3) != 0;
        level_req = LevelN'($urandom) & LevelN'($urandom);
        level_high = LevelN'($urandom) & LevelN'($urandom);
        level_accept = ($urandom % 3) != 0;
      end
      #1;

      // Round robin against its model
      expect_round = model_pick(32'(round_req), RoundN, round_pointer);
      if (round_valid != (expect_round >= 0))
        fail($sformatf("rr grant_valid %0b, req %b", round_valid, round_req));
      if (expect_round >= 0) begin
        if (round_grant != RoundN'(1 << expect_round) || int'(round_index) != expect_round) begin
          fail($sformatf(
               "rr granted %b (%0d), model %0d, req %b",
               round_grant,
               round_index,
               expect_round,
               round_req
               ));
        end
      end else if (round_grant != '0) begin
        fail("rr grant without request");
      end

      // Two levels against their models
      expect_high  = model_pick(32'(level_req & level_high), LevelN, high_pointer);
      expect_low   = model_pick(32'(LevelN'(level_req & ~level_high)), LevelN, low_pointer);
      expect_level = (expect_high >= 0) ? expect_high : expect_low;
      if (level_valid != (expect_level >= 0)) fail("2level grant_valid");
      if (expect_level >= 0) begin
        if (level_grant != LevelN'(1 << expect_level) || int'(level_index) != expect_level) begin
          fail($sformatf(
               "2level granted %0d, model %0d, req %b, high %b",
               level_index,
               expect_level,
               level_req,
               level_high
               ));
        end
        if (expect_high >= 0 && expect_low >= 0) high_over_low++;
      end

      @(posedge clk);

      // Pointer models
      if (round_accept && expect_round >= 0) round_pointer = (expect_round + 1) % RoundN;
      if (level_accept && expect_level >= 0) begin
        if (expect_high >= 0) high_pointer = (expect_high + 1) % LevelN;
        else low_pointer = (expect_low + 1) % LevelN;
      end

      // Fairness: with everyone asking and every grant taken, each requester
      // of the winning level is granted exactly once in every window of as
      // many accepts as that level has requesters
      if (all_request) begin
        round_window[round_index]++;
        round_window_accepts++;
        if (round_window_accepts == RoundN) begin
          foreach (round_window[i]) begin
            if (round_window[i] != 1)
              fail($sformatf(
                   "rr requester %0d granted %0d times in %0d accepts", i, round_window[i], RoundN
                   ));
            round_window[i] = 0;
          end
          round_window_accepts = 0;
          fairness_windows++;
        end
        level_window_size = (level_high != '0) ? $countones(level_high) : LevelN;
        level_window[level_index]++;
        level_window_accepts++;
        if (level_window_accepts == level_window_size) begin
          foreach (level_window[i]) begin
            if (level_window[i] != ((level_high == '0 || level_high[i]) ? 1 : 0)) begin
              fail($sformatf(
                   "2level requester %0d granted %0d times in %0d accepts",
                   i,
                   level_window[i],
                   level_window_size
                   ));
            end
            level_window[i] = 0;
          end
          level_window_accepts = 0;
          fairness_windows++;
        end
      end else begin
        foreach (round_window[i]) round_window[i] = 0;
        foreach (level_window[i]) level_window[i] = 0;
        round_window_accepts = 0;
        level_window_accepts = 0;
      end
    end

    if (high_over_low < 1000)
      fail($sformatf("only %0d cycles with high and low competing", high_over_low));
    if (fairness_windows < 1000) fail($sformatf("only %0d fairness windows", fairness_windows));
    $display("arb: %0d cycles with high and low requests competing, %0d fairness windows",
             high_over_low, fairness_windows);
    pass();
  end

endmodule
