// Checker binds for the shared primitives

bind bf_ram_1r1w bf_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

bind bf_ram_1p bf_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind bf_fifo bf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (
    .clk     (clk),
    .rst     (rst),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .level   (level)
);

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

bind bf_cdc_fifo bf_cdc_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_chk (
    .wr_clk   (wr_clk),
    .wr_rst   (wr_rst),
    .wr_valid (wr_valid),
    .wr_ready (wr_ready),
    .wr_level (wr_level),
    .wr_active(wr_active),
    .wr_ptr   (wr_ptr),
    .wr_clear (wr_clear),
    .rd_clk   (rd_clk),
    .rd_rst   (rd_rst),
    .rd_valid (rd_valid),
    .rd_ready (rd_ready),
    .rd_data  (rd_data),
    .rd_level (rd_level),
    .rd_active(rd_active),
    .rd_ptr   (rd_ptr),
    .rd_clear (rd_clear)
);

bind bf_rr_arb bf_rr_arb_chk #(
    .N(N)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .req        (req),
    .accept     (accept),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);

bind bf_arb_2level bf_arb_2level_chk #(
    .N(N)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .req        (req),
    .high       (high),
    .grant      (grant),
    .grant_valid(grant_valid)
);

bind bf_sync_word bf_sync_word_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .src_clk       (src_clk),
    .src_rst       (src_rst),
    .crossing_word (crossing_word),
    .request       (request),
    .answer_at_src (answer_at_src),
    .dst_clk       (dst_clk),
    .dst_rst       (dst_rst),
    .dst_ready     (dst_ready),
    .request_at_dst(request_at_dst),
    .answer        (answer)
);
