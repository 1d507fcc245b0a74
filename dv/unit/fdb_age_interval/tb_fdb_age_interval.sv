// Aging visit pace of bf_fdb_learn across the register range, and learning
// beside aging that asks for every beat
module tb_fdb_age_interval;
  import bf_pkg::*;
  import bf_fdb_pkg::*;

  localparam int Buckets = 16;
  localparam int WindowCycles = 2000;
  localparam int Requests = 12;

  logic clk;
  logic rst;
  tick_t tick;
  logic [TickW-1:0] age_interval;
  logic req_valid;
  logic req_ready;
  mgmt_t req_mgmt;
  int visits;
  int learn_beats;
  int ready_every;
  int ready_count;
  logic rec_valid;
  learn_req_t rec_request;
  logic drop_valid;
  logic [StreamW-1:0] drop_index;
  logic [1:0] drop_amount;
  int errors;

  bf_fdb_learn #(
      .MAC_BUCKETS(Buckets)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .rec_valid   (rec_valid),
      .rec_ctx     ('0),
      .rec_head    ('0),
      .rec_learn   (1'b1),
      .rec_wait    (1'b0),
      .rec_request (rec_request),
      .eof_valid   (1'b0),
      .eof         ('0),
      .notice_valid(1'b0),
      .notice      ('0),
      .tick        (tick),
      .age_interval(age_interval),
      .init_busy   (1'b0),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_mgmt    (req_mgmt),
      .drop_valid  (drop_valid),
      .drop_index  (drop_index),
      .drop_amount (drop_amount)
  );

  initial begin
    clk = 1'b0;
    forever #1.6 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    if (rst) tick <= '0;
    else tick <= tick + 1'b1;
  end

  // The pipeline takes a management beat once in ready_every cycles
  always_ff @(posedge clk) begin
    if (rst || ready_count >= ready_every - 1) ready_count <= 0;
    else ready_count <= ready_count + 1;
  end

  assign req_ready = ready_count == 0;

  // Learn beats must leave in the order of their records
  always @(posedge clk) begin
    if (!rst && req_valid && req_ready) begin
      if (req_mgmt.table_id == TBL_AGE) begin
        visits <= visits + 1;
      end else begin
        if (data_to_learn(req_mgmt.data).mac != 48'(learn_beats)) begin
          $display("ERROR learn beat for %h, expected %h", data_to_learn(req_mgmt.data).mac,
                   48'(learn_beats));
          errors <= errors + 1;
        end
        learn_beats <= learn_beats + 1;
      end
    end
  end

  // Records come far apart, so the queue never fills and nothing is dropped
  always @(posedge clk) begin
    if (!rst && drop_valid) begin
      $display("ERROR learn drop of %0d at index %0d without a record", drop_amount, drop_index);
      errors <= errors + 1;
    end
  end

  // The register is unsigned, so an interval of I ticks allows at most
  // ceil(window / I) + 1 visits in a window (the first may come at once).
  // A visit takes two ticks at least, also at an interval of 1.
  task automatic run_interval(input logic [TickW-1:0] interval);
    longint unsigned limit;
    longint unsigned spacing;
    age_interval = '0;
    repeat (4) @(posedge clk);
    visits = 0;
    age_interval = interval;
    repeat (WindowCycles) @(posedge clk);
    spacing = interval < 2 ? 2 : longint'(interval);
    limit = (longint'(WindowCycles) + spacing - 1) / spacing + 1;
    if (longint'(visits) > limit) begin
      $display("ERROR interval 0x%08h: %0d aging visits in %0d cycles, at most %0d allowed",
               interval, visits, WindowCycles, limit);
      errors++;
    end else begin
      $display("interval 0x%08h: %0d aging visits in %0d cycles", interval, visits, WindowCycles);
    end
  endtask

  // Learn requests beside aging that is due at every beat. Each of the
  // requests, sent one every 40 cycles, must leave in turn with the aging
  // visits, and aging must go on between them.
  task automatic run_learning(input logic [TickW-1:0] interval, input int every);
    int waited;
    int limit;
    age_interval = '0;
    ready_every = every;
    repeat (4) @(posedge clk);
    age_interval = interval;
    repeat (40) @(posedge clk);
    visits = 0;
    learn_beats = 0;
    for (int i = 0; i < Requests; i++) begin
      rec_request <= '{port: 4'(i % 9), fid: 12'd1, mac: 48'(i)};
      rec_valid   <= 1'b1;
      @(posedge clk);
      rec_valid <= 1'b0;
      repeat (39) @(posedge clk);
    end
    // Two beats per request at most once the last is queued
    limit   = (2 * Requests + 4) * every;
    waited  = 0;
    while (learn_beats != Requests && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (learn_beats != Requests) begin
      $display("ERROR interval %0d, one beat in %0d cycles: %0d of %0d learn requests left",
               interval, every, learn_beats, Requests);
      errors++;
    end else if (visits < Requests - 1) begin
      $display("ERROR interval %0d, one beat in %0d cycles: %0d aging visits beside %0d learns",
               interval, every, visits, Requests);
      errors++;
    end else begin
      $display("interval %0d, one beat in %0d cycles: %0d learns, %0d aging visits", interval,
               every, learn_beats, visits);
    end
    age_interval = '0;
    ready_every  = 1;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    errors = 0;
    age_interval = '0;
    ready_every = 1;
    rec_valid = 1'b0;
    rec_request = '0;
    learn_beats = 0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    run_interval(32'd1);
    run_interval(32'd2);
    run_interval(32'd100);
    run_interval(32'h7FFF_FFFF);
    run_interval(32'h8000_0001);
    run_interval(32'hFFFF_FFFF);
    for (int interval = 1; interval <= 4; interval++) begin
      run_learning(32'(interval), 1);
      run_learning(32'(interval), 2);
      run_learning(32'(interval), 16);
    end
    run_learning(32'd20, 32);
    if (errors == 0) $display("PASS fdb_age_interval");
    else $display("FAIL fdb_age_interval: %0d errors", errors);
    $finish;
  end

endmodule
