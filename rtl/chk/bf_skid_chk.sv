// Assertions for bf_skid, with a shadow of the word held back
module bf_skid_chk #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             rst,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             full
);

  logic shadow_valid;
  logic [WIDTH-1:0] shadow;

  // Word taken at the input but not yet at the output
  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_valid <= 1'b0;
    end else if (in_valid && in_ready && !out_ready) begin
      shadow_valid <= 1'b1;
      shadow       <= in_data;
    end else if (out_valid && out_ready) begin
      shadow_valid <= 1'b0;
    end
  end

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !in_ready && !out_valid)
  else $error("bf_skid: transfer offered during reset");

  a_ready_is_empty :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> in_ready == !full)
  else $error("bf_skid: in_ready %0b while full %0b", in_ready, full);

  a_held_word :
  assert property (@(posedge clk) disable iff (rst) full == shadow_valid)
  else $error("bf_skid: full %0b, shadow says %0b", full, shadow_valid);

  a_held_data :
  assert property (@(posedge clk) disable iff (rst) full |-> out_valid && out_data == shadow)
  else $error("bf_skid: held word lost or changed");

  a_pass_through :
  assert property (@(posedge clk) disable iff (rst) !full |-> out_valid == (in_valid && in_ready) &&
      (!out_valid || out_data == in_data))
  else $error("bf_skid: word not passed through while empty");

  a_stall_holds :
  assert property (@(posedge clk) disable iff (rst) full && !out_ready |=> full && $stable(
      out_data
  ))
  else $error("bf_skid: output changed while stalled");

endmodule
