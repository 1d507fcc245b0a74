// Strobes of the parser's high-water clear against a model of the marks
`timescale 1ns / 1ps
module tb_parse_regs;
  import bf_pkg::*;

  localparam string TestName = "parse_regs";
  localparam int LevelW = 3;
  localparam logic [15:0] AddrHwmClear = 16'h0000;
  localparam logic [15:0] AddrHwmBase = 16'h0100;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, 100_000)

  logic rst;
  logic req;
  logic we;
  logic [RegAddrW-1:0] addr;
  logic [RegDataW-1:0] wdata;
  logic [3:0] wstrb;
  logic ack;
  logic [RegDataW-1:0] rdata;
  logic err;
  logic [LevelW-1:0] level[NumCtx];

  bf_parse_regs #(
      .LEVEL_W(LevelW)
  ) dut (
      .clk  (clk),
      .rst  (rst),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .wstrb(wstrb),
      .ack  (ack),
      .rdata(rdata),
      .err  (err),
      .level(level)
  );

  int mark[NumCtx];

  task automatic access(bit write, logic [15:0] offset, logic [31:0] data, logic [3:0] strobe,
                        output logic [31:0] value, output logic error);
    @(negedge clk);
    req = 1'b1;
    we = write;
    addr = {4'h3, offset};
    wdata = data;
    wstrb = strobe;
    // Sampled just after the edge, where the answer of this cycle shows
    do begin
      @(posedge clk);
      #0.1;
    end while (!ack);
    value = rdata;
    error = err;
    @(negedge clk);
    req = 1'b0;
    @(negedge clk);
  endtask

  // The marks follow the levels every cycle, so the model does the same
  always @(posedge clk) begin
    if (!rst) begin
      for (int c = 0; c < NumCtx; c++) if (int'(level[c]) > mark[c]) mark[c] = int'(level[c]);
    end
  end

  task automatic check_marks(string when);
    logic [31:0] value;
    logic error;
    for (int c = 0; c < NumCtx; c++) begin
      access(1'b0, 16'(AddrHwmBase + 4 * c), '0, 4'hF, value, error);
      if (error || value !== 32'(mark[c]))
        fail($sformatf("%s: mark of context %0d reads %0d, expected %0d", when, c, value, mark[c]));
    end
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    int clears;
    int kept;

    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wstrb = 4'hF;
    for (int c = 0; c < NumCtx; c++) begin
      level[c] = '0;
      mark[c] = 0;
    end
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    clears = 0;
    kept = 0;
    for (int n = 0; n < 200; n++) begin
      logic [31:0] data;
      logic [3:0] strobe;
      bit clear;

      // Raise the marks, then drop the levels below them
      for (int c = 0; c < NumCtx; c++) level[c] = LevelW'($urandom_range(1, 4));
      repeat (2) @(negedge clk);
      for (int c = 0; c < NumCtx; c++) level[c] = LevelW'($urandom_range(0, int'(level[c]) - 1));
      repeat (2) @(negedge clk);

      // Bit 0 set in every other word, any strobes
      data = $urandom;
      if (n % 2 == 0) data[0] = 1'b1;
      strobe = 4'($urandom_range(0, 15));
      clear = strobe[0] && data[0];
      access(1'b1, AddrHwmClear, data, strobe, value, error);
      if (error) fail($sformatf("clear 0x%08h with strobes %h refused", data, strobe));
      if (clear) begin
        for (int c = 0; c < NumCtx; c++) mark[c] = int'(level[c]);
        clears++;
      end else begin
        kept++;
      end
      check_marks($sformatf("write 0x%08h with strobes %h", data, strobe));
    end
    if (clears < 20 || kept < 20) fail($sformatf("%0d clears and %0d kept marks", clears, kept));

    // The command register reads 0
    access(1'b0, AddrHwmClear, '0, 4'hF, value, error);
    if (error || value !== '0) fail("PARSE_HWM_CLEAR does not read 0");

    $display("%0d clears, %0d writes that left the marks", clears, kept);
    pass();
  end

endmodule
