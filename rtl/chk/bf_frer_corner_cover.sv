// Corner case of sequence recovery, as a counted cover point
module bf_frer_corner_cover (
    input logic       clk,
    input logic       rst,
    input logic       tagged_drop,
    input logic [3:0] frame_top,
    input logic [3:0] recovery_top
);

  logic frame_high;
  logic frame_low;
  logic recovery_high;
  logic recovery_low;

  assign frame_high = frame_top == 4'hf;
  assign frame_low = frame_top == 4'h0;
  assign recovery_high = recovery_top == 4'hf;
  assign recovery_low = recovery_top == 4'h0;

  // A tagged copy is discarded while it and the recovery number lie on
  // opposite sides of the wrap
  c_duplicate_across_wrap :
  cover property (@(posedge clk) disable iff (rst)
                  tagged_drop && ((frame_high && recovery_low) || (frame_low && recovery_high)));

endmodule

bind bf_frer bf_frer_corner_cover u_corner_cover (
    .clk(clk),
    .rst(rst),
    .tagged_drop (decide_valid && decide_op == OP_FRAME && decide_rec.enable &&
                  decide_beat.frame.rtag_valid && recovery_drop),
    .frame_top(decide_beat.frame.rtag_seq[15:12]),
    .recovery_top(decide_rec.recov_seq[15:12])
);
