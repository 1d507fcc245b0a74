// Aging visit pace of bf_fdb_learn for intervals across the whole register range
module tb_fdb_age_interval;
  import bf_pkg::*;
  import bf_fdb_pkg::*;

  localparam int Buckets = 16;
  localparam int WindowCycles = 2000;

  logic clk;
  logic rst;
  tick_t tick;
  logic [TickW-1:0] age_interval;
  logic req_valid;
  mgmt_t req_mgmt;
  int visits;
  logic drop_valid;
  logic [StreamW-1:0] drop_index;
  logic [1:0] drop_amount;
  int errors;

  bf_fdb_learn #(
      .MAC_BUCKETS(Buckets)
  ) u_dut (
      .clk         (clk),
      .rst         (rst),
      .rec_valid   (1'b0),
      .rec_ctx     ('0),
      .rec_head    ('0),
      .rec_learn   (1'b0),
      .rec_wait    (1'b0),
      .rec_request ('0),
      .eof_valid   (1'b0),
      .eof         ('0),
      .notice_valid(1'b0),
      .notice      ('0),
      .tick        (tick),
      .age_interval(age_interval),
      .init_busy   (1'b0),
      .req_valid   (req_valid),
      .req_ready   (1'b1),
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

  always @(posedge clk) begin
    if (!rst && req_valid && req_mgmt.table_id == TBL_AGE) visits <= visits + 1;
  end

  // No records are sent, so nothing may be dropped
  always @(posedge clk) begin
    if (!rst && drop_valid) begin
      $display("ERROR learn drop of %0d at index %0d without a record", drop_amount, drop_index);
      errors <= errors + 1;
    end
  end

  // The register is unsigned, so an interval of I ticks allows at most
  // ceil(window / I) + 1 visits in a window (the first may come at once).
  task automatic run_interval(input logic [TickW-1:0] interval);
    longint unsigned limit;
    age_interval = '0;
    repeat (4) @(posedge clk);
    visits = 0;
    age_interval = interval;
    repeat (WindowCycles) @(posedge clk);
    limit = (longint'(WindowCycles) + longint'(interval) - 1) / longint'(interval) + 1;
    if (longint'(visits) > limit) begin
      $display("ERROR interval 0x%08h: %0d aging visits in %0d cycles, at most %0d allowed",
               interval, visits, WindowCycles, limit);
      errors++;
    end else begin
      $display("interval 0x%08h: %0d aging visits in %0d cycles", interval, visits, WindowCycles);
    end
  endtask

  initial begin
    errors = 0;
    age_interval = '0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    run_interval(32'd100);
    run_interval(32'h7FFF_FFFF);
    run_interval(32'h8000_0001);
    run_interval(32'hFFFF_FFFF);
    if (errors == 0) $display("PASS fdb_age_interval");
    else $display("FAIL fdb_age_interval: %0d errors", errors);
    $finish;
  end

endmodule
