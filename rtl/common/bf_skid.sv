// Skid buffer with a registered ready. A word passes straight through while
// the buffer is empty, and a word offered while the output stalls is kept in
// the spare register. The output ready therefore never reaches the input
// ready in the same cycle.
module bf_skid #(
    parameter int WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic full;
  logic [WIDTH-1:0] spare;

  assign in_ready  = !rst && !full;
  assign out_valid = !rst && (full || in_valid);
  assign out_data  = full ? spare : in_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      full <= 1'b0;
    end else if (full) begin
      full <= !out_ready;
    end else if (in_valid && !out_ready) begin
      full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!full) begin
      spare <= in_data;
    end
  end

endmodule
