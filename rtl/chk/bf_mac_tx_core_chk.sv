// Assertions for bf_mac_tx_core
module bf_mac_tx_core_chk #(
    parameter int LEVEL_W     = 7,
    parameter int AHEAD_LIMIT = 0
) (
    input logic               clk,
    input logic               rst,
    input logic               valid,
    input logic               ready,
    input logic               fifo_active,
    input logic               fifo_valid,
    input logic               fifo_ready,
    input logic [LEVEL_W-1:0] fifo_level
);

  a_drop_while_inactive :
  assert property (@(posedge clk) disable iff (rst) (!fifo_active && valid) |-> ready)
  else $error("bf_mac_tx_core: stalled while the FIFO is inactive");

  a_write_accepted :
  assert property (@(posedge clk) disable iff (rst) (fifo_valid && ready) |-> fifo_ready)
  else $error("bf_mac_tx_core: word taken but not written");

  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !ready)
  else $error("bf_mac_tx_core: ready in reset");

  // The limit leaves read slots to the other context of the port
  if (AHEAD_LIMIT != 0) begin : g_limit
    a_ahead_limit :
    assert property (@(posedge clk) disable iff (rst)
        (fifo_valid && fifo_ready) |-> (fifo_level < LEVEL_W'(AHEAD_LIMIT)))
    else $error("bf_mac_tx_core: FIFO written beyond its limit");

    c_at_limit :
    cover property (@(posedge clk) disable iff (rst)
        valid && !ready && fifo_active && fifo_level == LEVEL_W'(AHEAD_LIMIT));
  end

endmodule
