// Corner case of the egress reader, as a counted cover point
module bf_buf_reader_corner_cover (
    input logic clk,
    input logic rst,
    input logic word_out,
    input logic stomp,
    input logic cut_through
);

  // A cut-through copy already on its way out ends with a stomped FCS
  // because its frame turned out bad
  c_cut_through_stomp :
  cover property (@(posedge clk) disable iff (rst) word_out && stomp && cut_through);

endmodule

bind bf_buf_reader bf_buf_reader_corner_cover u_corner_cover (
    .clk        (clk),
    .rst        (rst),
    .word_out   (word_out),
    .stomp      (eg_stomp),
    .cut_through(copy.ct)
);
