// Assertions for bf_mac_tx
module bf_mac_tx_chk (
    input logic        clk,
    input logic        rst,
    input logic [63:0] txd,
    input logic [ 7:0] txc,
    input logic [ 1:0] state,
    input logic [ 1:0] gap_left,
    input logic        underrun,
    input logic        discarding,
    input logic        start,
    input logic        start_mpacket,
    input logic        enable,
    input logic        cut,
    input logic        preempt_active
);

  logic [7:0] start_lanes;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      start_lanes[k] = txc[k] && (txd[8*k+:8] == 8'hFB);
    end
  end

  a_start_lane :
  assert property (@(posedge clk) disable iff (rst) (start_lanes & 8'b1110_1110) == '0)
  else $error("bf_mac_tx: start character on lane mask %b", start_lanes);

  a_gap_counts :
  assert property (@(posedge clk) disable iff (rst) (state == 2'd2) |-> (gap_left != '0))
  else $error("bf_mac_tx: gap state with no gap left");

  a_no_start_while_discarding :
  assert property (@(posedge clk) disable iff (rst) start |-> !discarding)
  else $error("bf_mac_tx: start while the rest of a frame is discarded");

  // Only verify and respond go out while transmit enable is low
  a_no_frame_start_disabled :
  assert property (@(posedge clk) disable iff (rst) (start && !enable) |-> start_mpacket)
  else $error("bf_mac_tx: frame or continuation started while transmit enable is low");

  // Once preemption is inactive, every frame on the wire goes to its end
  a_no_cut_inactive :
  assert property (@(posedge clk) disable iff (rst) cut |-> preempt_active)
  else $error("bf_mac_tx: fragment cut while preemption is inactive");

  c_underrun :
  cover property (@(posedge clk) disable iff (rst) underrun);

endmodule
