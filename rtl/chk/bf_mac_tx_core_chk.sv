// Assertions for bf_mac_tx_core
module bf_mac_tx_core_chk #(
    parameter int LEVEL_W     = 7,
    parameter int AHEAD_LIMIT = 0
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               valid,
    input logic                               ready,
    input logic                               fifo_active,
    input logic                               fifo_valid,
    input logic                               fifo_ready,
    input logic                 [LEVEL_W-1:0] fifo_level,
    input bf_mac_pkg::tx_word_t               fifo_data
);

  // Ready is a flop, so it follows the FIFO's active flag and the reset one
  // cycle late
  a_drop_while_inactive :
  assert property (@(posedge clk) disable iff (rst) (!fifo_active && !$past(
      fifo_active
  ) && !$past(
      rst
  ) && valid) |-> ready)
  else $error("bf_mac_tx_core: stalled while the FIFO is inactive");

  a_word_held :
  assert property (@(posedge clk) disable iff (rst)
      (fifo_valid && !fifo_ready && fifo_active) |=> fifo_valid && $stable(
      fifo_data
  ))
  else $error("bf_mac_tx_core: word withdrawn before the FIFO took it");

  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |=> !ready && !fifo_valid)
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
