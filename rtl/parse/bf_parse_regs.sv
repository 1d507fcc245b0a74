// Register window of bf_parse
module bf_parse_regs
  import bf_pkg::*;
#(
    parameter int LEVEL_W = 3
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                req,
    input  logic                we,
    // The window is decoded by bf_csr and only bit 0 of a write is a command,
    // which acts with its byte strobed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [RegAddrW-1:0] addr,
    input  logic [RegDataW-1:0] wdata,
    input  logic [         3:0] wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                ack,
    output logic [RegDataW-1:0] rdata,
    output logic                err,
    input  logic [ LEVEL_W-1:0] level[NumCtx]
);

  localparam logic [15:0] AddrHwmClear = 16'h0000;
  localparam logic [15:0] AddrHwmBase = 16'h0100;

  logic [LEVEL_W-1:0] high_water[NumCtx];
  logic [15:0] offset;
  logic hwm_hit;
  logic [4:0] hwm_ctx;
  logic clear;

  assign offset = addr[15:0];
  assign hwm_ctx = offset[6:2];
  assign hwm_hit = offset[15:7] == AddrHwmBase[15:7] && offset[1:0] == 2'b00 &&
      hwm_ctx < 5'(NumCtx);
  assign clear = req && !ack && we && offset == AddrHwmClear && wstrb[0] && wdata[0];

  // Record queue high-water marks
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NumCtx; c++) begin
        high_water[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (clear) begin
          high_water[c] <= level[c];
        end else if (level[c] > high_water[c]) begin
          high_water[c] <= level[c];
        end
      end
    end
  end

  // Access
  always_ff @(posedge clk) begin
    if (rst) begin
      ack   <= 1'b0;
      err   <= 1'b0;
      rdata <= '0;
    end else begin
      ack   <= req && !ack;
      err   <= 1'b0;
      rdata <= '0;
      if (req && !ack) begin
        if (offset == AddrHwmClear) begin
          err <= 1'b0;
        end else if (hwm_hit && !we) begin
          rdata <= RegDataW'(high_water[hwm_ctx]);
        end else begin
          err <= 1'b1;
        end
      end
    end
  end

endmodule
