// Assertions for bf_mac_merge_tx
module bf_mac_merge_tx_chk (
    input logic       clk,
    input logic       rst,
    input logic [3:0] count,
    input logic       out_valid,
    input logic       out_ready,
    input logic       fifo_valid,
    input logic       fifo_ready
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst) count <= 4'd8)
  else $error("bf_mac_merge_tx: look-ahead holds %0d words", count);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) out_ready |-> out_valid)
  else $error("bf_mac_merge_tx: word taken from an empty look-ahead");

  c_full_refill :
  cover property (@(posedge clk) disable iff (rst) (count == 4'd8) && out_ready && fifo_valid &&
                  fifo_ready);

endmodule
