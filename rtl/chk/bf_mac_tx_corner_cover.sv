// Corner case of the transmit MAC, as a counted cover point
module bf_mac_tx_corner_cover (
    input logic clk,
    input logic rst,
    input logic preemptable_data,
    input logic express_waiting,
    input logic fragment_long_enough,
    input logic remainder_cut_ok
);

  // An express frame waits while the preemptable remainder is just under
  // the minimum fragment, so the frame must not be cut
  c_express_at_short_remainder :
  cover property (@(posedge clk) disable iff (rst)
                  preemptable_data && express_waiting && fragment_long_enough && !remainder_cut_ok);

endmodule

bind bf_mac_tx bf_mac_tx_corner_cover u_corner_cover (
    .clk                 (clk),
    .rst                 (rst),
    .preemptable_data    ((state == TxData) && (source == SrcPreempt) && pre_cuttable),
    .express_waiting     (can_start),
    .fragment_long_enough(fragment_bytes >= pre_min_fragment),
    .remainder_cut_ok    (pre_cut_ok)
);
