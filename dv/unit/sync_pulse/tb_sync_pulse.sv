// Each side of bf_sync_pulse reset alone while the source toggle is high
module tb_sync_pulse;

  logic src_clk;
  logic dst_clk;
  logic src_rst;
  logic dst_rst;
  logic src_pulse;
  logic dst_pulse;
  int sent;
  int seen;
  int errors;

  bf_sync_pulse dut (
      .src_clk  (src_clk),
      .src_rst  (src_rst),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst  (dst_rst),
      .dst_pulse(dst_pulse)
  );

  initial begin
    src_clk = 1'b0;
    forever #3.2 src_clk = ~src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    forever #1.6 dst_clk = ~dst_clk;
  end

  always @(posedge dst_clk) begin
    if (!dst_rst && dst_pulse) seen <= seen + 1;
  end

  task automatic send_one();
    @(posedge src_clk);
    src_pulse <= 1'b1;
    @(posedge src_clk);
    src_pulse <= 1'b0;
    sent++;
    repeat (20) @(posedge src_clk);
  endtask

  task automatic expect_count(input string phase);
    repeat (40) @(posedge dst_clk);
    if (seen != sent) begin
      $display("ERROR %s: %0d source pulses, %0d destination pulses", phase, sent, seen);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    sent = 0;
    seen = 0;
    src_pulse = 1'b0;
    src_rst = 1'b1;
    dst_rst = 1'b1;
    repeat (4) @(posedge src_clk);
    src_rst <= 1'b0;
    @(posedge dst_clk);
    dst_rst <= 1'b0;
    repeat (10) @(posedge src_clk);

    // One pulse leaves the source toggle high
    send_one();
    expect_count("first pulse");

    // Destination reset alone, toggle still high, no source pulse
    @(posedge dst_clk);
    dst_rst <= 1'b1;
    repeat (3) @(posedge dst_clk);
    dst_rst <= 1'b0;
    expect_count("destination reset");

    // Source reset alone with the toggle high, no source pulse
    send_one();
    send_one();
    expect_count("two more pulses");
    @(posedge src_clk);
    src_rst <= 1'b1;
    repeat (3) @(posedge src_clk);
    src_rst <= 1'b0;
    repeat (10) @(posedge src_clk);
    expect_count("source reset");

    // Both sides reset together, then one pulse more
    @(posedge src_clk);
    src_rst <= 1'b1;
    dst_rst <= 1'b1;
    repeat (6) @(posedge src_clk);
    src_rst <= 1'b0;
    dst_rst <= 1'b0;
    repeat (10) @(posedge src_clk);
    expect_count("both reset");
    send_one();
    expect_count("pulse after both reset");

    if (errors == 0) $display("PASS sync_pulse");
    else $display("FAIL sync_pulse: %0d errors", errors);
    $finish;
  end

endmodule
