// Checker binds for the MAC

bind bf_mac_rx bf_mac_rx_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .fifo_valid (fifo_valid),
    .fifo_ready (fifo_ready),
    .fifo_active(fifo_active),
    .write_req  (write_req),
    .start_word (start_word),
    .state      (state)
);

bind bf_mac_rx_core bf_mac_rx_core_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .fifo_valid(fifo_valid),
    .fifo_data (fifo_data),
    .valid     (valid),
    .sop       (sop),
    .eop       (eop),
    .nbytes    (nbytes),
    .status    (status),
    .active    (active),
    .in_frame  (in_frame)
);

bind bf_mac_tx bf_mac_tx_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .txd           (txd),
    .txc           (txc),
    .state         (state),
    .gap_left      (gap_left),
    .underrun      (underrun),
    .discarding    (discarding),
    .start         (start),
    .start_mpacket (start_mpacket),
    .enable        (enable),
    .cut           (cut),
    .preempt_active(preempt_active)
);

bind bf_mac_tx_core bf_mac_tx_core_chk #(
    .LEVEL_W    (LEVEL_W),
    .AHEAD_LIMIT(AHEAD_LIMIT)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .valid      (valid),
    .ready      (ready),
    .fifo_active(fifo_active),
    .fifo_valid (fifo_valid),
    .fifo_ready (fifo_ready),
    .fifo_level (fifo_level)
);

bind bf_mac_port bf_mac_port_chk u_chk (
    .clk              (clk),
    .rst              (rst),
    .rx_clk           (rx_clk),
    .rx_rst           (rx_rst),
    .tx_clk           (tx_clk),
    .tx_rst           (tx_rst),
    .event_wr_valid   (event_wr_valid),
    .event_wr_ready   (event_wr_ready),
    .event_wr_active  (event_wr_active),
    .event_wr_data    (event_wr_data),
    .event_rd_active  (event_rd_active),
    .tx_wr_active     (tx_wr_active),
    .tx_frame_done    (tx_frame_done),
    .max_frame_len    (max_frame_len),
    .tx_enable        (tx_enable),
    .preempt_enable   (preempt_enable),
    .verify_enable    (verify_enable),
    .add_frag_size    (add_frag_size),
    .verify_time      (verify_time),
    .rx_max_len       (rx_max_len),
    .tx_enable_copy   (tx_enable_copy),
    .tx_preempt_enable(tx_preempt_enable),
    .tx_verify_enable (tx_verify_enable),
    .tx_add_frag_size (tx_add_frag_size),
    .tx_verify_time   (tx_verify_time)
);

bind bf_mac_cnt bf_mac_cnt_chk u_chk (
    .clk    (clk),
    .rst    (rst),
    .add    (add),
    .total  (total),
    .nonzero(nonzero)
);

bind bf_mac_host_rx bf_mac_host_rx_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .valid        (valid),
    .eop          (eop),
    .nbytes       (nbytes)
);

bind bf_mac_host_tx bf_mac_host_tx_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready)
);
