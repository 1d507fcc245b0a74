// Assertions for bf_sync_word
module bf_sync_word_chk #(
    parameter int WIDTH = 8
) (
    input logic             src_clk,
    input logic             src_rst,
    input logic [WIDTH-1:0] crossing_word,
    input logic             request,
    input logic             answer_at_src,
    input logic             dst_clk,
    input logic             dst_rst,
    input logic             dst_ready,
    input logic             request_at_dst,
    input logic             answer
);

  logic request_open;
  logic load_due;

  assign request_open = request != answer_at_src;
  assign load_due = dst_ready && (request_at_dst != answer);

  // The holding register moves only with a new request, after the answer
  a_held_stable :
  assert property (@(posedge src_clk) disable iff (src_rst) request_open |=> $stable(crossing_word))
  else $error("bf_sync_word: holding register changed while a request was open");

  a_one_request :
  assert property (@(posedge src_clk) disable iff (src_rst) request_open |=> $stable(request))
  else $error("bf_sync_word: second request before the answer");

  // The destination loads only from a settled side
  a_no_load_in_reset :
  assert property (@(posedge dst_clk) dst_rst |=> !dst_ready)
  else $error("bf_sync_word: destination ready in reset");

  a_answer_follows :
  assert property (@(posedge dst_clk) disable iff (dst_rst) load_due |=> $changed(answer))
  else $error("bf_sync_word: request not answered");

endmodule
