// Checker of the skid buffers in front of the contexts
bind bf_skid bf_skid_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .full     (full)
);
