// Random test of bf_fifo against queue models, with resets in mid-traffic
module tb_fifo;

  localparam string TestName = "fifo";
  localparam int Width = 16;
  localparam int Cycles = 60000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int Depths[2] = '{5, 8};

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst;

  // Two depths, one of them not a power of two
  logic [      1:0] wr_valid;
  logic [      1:0] wr_ready;
  logic [Width-1:0] wr_data  [2];
  logic [      1:0] rd_valid;
  logic [      1:0] rd_ready;
  logic [Width-1:0] rd_data  [2];
  logic [      2:0] level_5;
  logic [      3:0] level_8;
  int               level    [2];

  bf_fifo #(
      .WIDTH(Width),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wr_valid[0]),
      .wr_ready(wr_ready[0]),
      .wr_data (wr_data[0]),
      .rd_valid(rd_valid[0]),
      .rd_ready(rd_ready[0]),
      .rd_data (rd_data[0]),
      .level   (level_5)
  );

  bf_fifo #(
      .WIDTH(Width),
      .DEPTH(8)
  ) u_fifo_8 (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(wr_valid[1]),
      .wr_ready(wr_ready[1]),
      .wr_data (wr_data[1]),
      .rd_valid(rd_valid[1]),
      .rd_ready(rd_ready[1]),
      .rd_data (rd_data[1]),
      .level   (level_8)
  );

  assign level[0] = int'(level_5);
  assign level[1] = int'(level_8);

  initial begin
    logic [Width-1:0] model[2][$];
    int write_percent;
    int read_percent;
    int pushes[2];
    int pops[2];
    int full_cycles[2];
    int resets;
    logic reset_now;
    logic first_after_reset;

    void'($urandom(32'd20261221));
    rst = 1'b1;
    wr_valid = '0;
    rd_ready = '0;
    wr_data[0] = '0;
    wr_data[1] = '0;
    repeat (3) @(posedge clk);
    resets = 0;
    first_after_reset = 1'b1;
    write_percent = 50;
    read_percent = 50;
    for (int f = 0; f < 2; f++) begin
      pushes[f] = 0;
      pops[f] = 0;
      full_cycles[f] = 0;
    end

    for (int step = 0; step < Cycles; step++) begin
      // Traffic phases from mostly-write to mostly-read
      if (step % 500 == 0) begin
        write_percent = 10 + int'($urandom % 90);
        read_percent  = 10 + int'($urandom % 90);
      end
      reset_now = (step % 7919) == 7000;

      @(negedge clk);
      rst = reset_now;
      for (int f = 0; f < 2; f++) begin
        // A write is always tried in the first cycle after a reset
        wr_valid[f] = first_after_reset || (int'($urandom % 100) < write_percent);
        wr_data[f]  = Width'($urandom);
        rd_ready[f] = int'($urandom % 100) < read_percent;
      end
      #1;

      // Compare with the models before the clock edge
      for (int f = 0; f < 2; f++) begin
        if (reset_now) begin
          if (wr_ready[f] || rd_valid[f])
            fail($sformatf("depth %0d offers a transfer in reset", Depths[f]));
        end else begin
          if (level[f] != model[f].size()) begin
            fail($sformatf("depth %0d: level %0d, model %0d", Depths[f], level[f], model[f].size()
                 ));
          end
          if (wr_ready[f] != (model[f].size() < Depths[f])) begin
            fail($sformatf(
                 "depth %0d: wr_ready %0b with %0d entries", Depths[f], wr_ready[f], model[f].size()
                 ));
          end
          if (rd_valid[f] != (model[f].size() != 0)) begin
            fail($sformatf(
                 "depth %0d: rd_valid %0b with %0d entries", Depths[f], rd_valid[f], model[f].size()
                 ));
          end
          if (rd_valid[f] && rd_data[f] !== model[f][0]) begin
            fail($sformatf("depth %0d: head %h, model %h", Depths[f], rd_data[f], model[f][0]));
          end
          if (first_after_reset && !wr_ready[f]) begin
            fail($sformatf("depth %0d: not ready in the first cycle after reset", Depths[f]));
          end
        end
      end

      @(posedge clk);

      // Update the models with what the clock edge took
      for (int f = 0; f < 2; f++) begin
        if (reset_now) begin
          model[f].delete();
        end else begin
          if (rd_valid[f] && rd_ready[f]) begin
            void'(model[f].pop_front());
            pops[f]++;
          end
          if (wr_valid[f] && wr_ready[f]) begin
            model[f].push_back(wr_data[f]);
            pushes[f]++;
          end
          if (model[f].size() == Depths[f]) full_cycles[f]++;
        end
      end
      if (reset_now) resets++;
      first_after_reset = reset_now;
    end

    for (int f = 0; f < 2; f++) begin
      if (pops[f] < Cycles / 5 || full_cycles[f] < Cycles / 50) begin
        fail($sformatf(
             "depth %0d: too little traffic (%0d reads, %0d full cycles)",
             Depths[f],
             pops[f],
             full_cycles[f]
             ));
      end
      $display("fifo: depth %0d, %0d writes, %0d reads, %0d full cycles", Depths[f], pushes[f],
               pops[f], full_cycles[f]);
    end
    if (resets < 5) fail("too few resets");
    pass();
  end

endmodule
