// Send and load pairing of bf_sync_word across a reset of both sides
module bf_sync_word_send_chk (
    input logic src_clk,
    input logic src_clear,
    input logic send,
    input logic dst_clk,
    input logic dst_load
);

  // Set by a send, cleared where a reset of both sides clears the request
  logic sent;

  always_ff @(posedge src_clk) begin
    if (src_clear) begin
      sent <= 1'b0;
    end else if (send) begin
      sent <= 1'b1;
    end
  end

  // The destination never loads a word that was not sent since the last
  // reset of both sides, such as a cleared toggle taken for a request
  a_load_follows_send :
  assert property (@(posedge dst_clk) dst_load |-> sent)
  else $error("bf_sync_word: destination loads without a send since the reset");

endmodule

bind bf_sync_word bf_sync_word_send_chk u_send_chk (
    .src_clk  (src_clk),
    .src_clear(src_rst && dst_rst_at_src),
    .send     (send),
    .dst_clk  (dst_clk),
    .dst_load (!dst_rst && dst_ready && (request_at_dst != answer))
);
