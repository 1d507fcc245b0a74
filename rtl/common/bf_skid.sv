// Skid buffer with a registered ready. A word passes straight through while
// the buffer is empty, and a word offered while the output stalls is kept in
// the spare register. The input ready is a flop of its own, so neither the
// output ready nor the reset reaches it in the same cycle.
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
  logic full_next;
  logic ready;
  logic [WIDTH-1:0] spare;

  assign in_ready  = ready;
  assign out_valid = full || (in_valid && ready);
  assign out_data  = full ? spare : in_data;
  assign full_next = full ? !out_ready : in_valid && ready && !out_ready;

  // Ready stays low for the first cycle after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      full  <= 1'b0;
      ready <= 1'b0;
    end else begin
      full  <= full_next;
      ready <= !full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!full) begin
      spare <= in_data;
    end
  end

endmodule
