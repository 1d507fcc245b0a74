// Checker binds for the edit unit

bind bf_edit_align bf_edit_align_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_sop        (in_sop),
    .in_splice_none(in_splice == bf_edit_pkg::SPLICE_NONE),
    .in_splice_at  (in_splice_at),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_sop       (out_sop),
    .out_eop       (out_eop),
    .out_nbytes    (out_nbytes),
    .held_valid    (held_valid),
    .held_eop      (held_eop),
    .skip          (skip),
    .emit          (emit)
);

bind bf_edit_ctx bf_edit_ctx_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_sop       (in_sop),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_eop      (out_eop),
    .word_valid   (word_valid),
    .mid_valid    (mid_valid),
    .frames_inside(frames_inside),
    .busy         (busy)
);
