// Assertions for bf_edit_align
module bf_edit_align_chk (
    input logic       clk,
    input logic       rst,
    input logic       in_valid,
    input logic       in_ready,
    input logic       in_sop,
    input logic       in_splice_none,
    input logic [5:0] in_splice_at,
    input logic       out_valid,
    input logic       out_ready,
    input logic       out_sop,
    input logic       out_eop,
    input logic [3:0] out_nbytes,
    input logic       held_valid,
    input logic       held_eop,
    input logic       skip,
    input logic       emit
);

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (rst)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_nbytes
  )))
  else $error("bf_edit_align: output word changed while stalled");

  a_nbytes :
  assert property (@(posedge clk) disable iff (rst)
      out_valid |-> (out_nbytes >= 4'd1 && out_nbytes <= 4'd8 && (out_eop || out_nbytes == 4'd8)))
  else $error("bf_edit_align: nbytes %0d", out_nbytes);

  // The first output word is always the first input word unchanged
  a_splice_behind_first_word :
  assert property (@(posedge clk) disable iff (rst)
      (in_valid && in_ready && !held_valid && !in_splice_none) |-> in_splice_at >= 6'd8)
  else $error("bf_edit_align: splice at byte %0d", in_splice_at);

  a_sop_starts_frame :
  assert property (@(posedge clk) disable iff (rst)
      (in_valid && in_ready) |-> (in_sop == !held_valid))
  else $error("bf_edit_align: sop out of place");

  // The side fields are registered only with the first output word
  a_first_word_with_sop :
  assert property (@(posedge clk) disable iff (rst) (in_valid && in_ready && !held_valid) |-> emit)
  else $error("bf_edit_align: sop word taken without its output word");

  a_no_input_while_draining :
  assert property (@(posedge clk) disable iff (rst) held_eop |-> !in_ready)
  else $error("bf_edit_align: input taken behind the end of the frame");

  c_skip :
  cover property (@(posedge clk) disable iff (rst) skip && in_valid);

  c_drain :
  cover property (@(posedge clk) disable iff (rst) held_eop && out_valid && out_ready);

endmodule
