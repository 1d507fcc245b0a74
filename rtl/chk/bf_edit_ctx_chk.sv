// Assertions for bf_edit_ctx
module bf_edit_ctx_chk (
    input logic       clk,
    input logic       rst,
    input logic       in_valid,
    input logic       in_ready,
    input logic       in_sop,
    input logic       out_valid,
    input logic       out_ready,
    input logic       out_eop,
    input logic       word_valid,
    input logic       mid_valid,
    input logic [1:0] frames_inside,
    input logic       busy
);

  a_frames_inside_bound :
  assert property (@(posedge clk) disable iff (rst)
      (frames_inside == 2'd3) |-> !(in_valid && in_ready && in_sop && !(out_valid && out_ready && out_eop)))
  else $error("bf_edit_ctx: frame count wraps");

  // The scheduler relies on busy to see every word between reader and MAC.
  // A sop passes the skid buffer in the cycle it is taken, before the count.
  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (rst)
      (!busy && !(in_valid && in_ready && in_sop)) |-> !word_valid && !mid_valid && !out_valid)
  else $error("bf_edit_ctx: a word inside while the context reports no frame");

endmodule
