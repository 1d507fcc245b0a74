// Register file macro for the gate-level run: every line starts unknown
module bf_regfile_model #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] lines[DEPTH];

  // An unknown enable or address spoils what it could have touched, so that
  // the netlist gets no credit for a write that a real macro might have done
  always @(posedge rclk) begin
    if ($isunknown(ren_in)) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= lines[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || $isunknown(waddr_in)) begin
        for (int line = 0; line < DEPTH; line++) begin
          if ($isunknown(waddr_in) || waddr_in == line) begin
            lines[line] <= (lines[line] & ~wmask_in) | ('x & wmask_in);
          end
        end
      end else begin
        lines[waddr_in] <= (lines[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

endmodule
