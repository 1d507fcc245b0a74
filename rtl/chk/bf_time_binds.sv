// Checker binds of the time unit

bind bf_time_phc bf_time_phc_chk #(
    .LOOK_AHEAD(LOOK_AHEAD),
    .INC_NS_W  (INC_NS_W)
) u_chk (
    .clk          (clk),
    .rst          (rst),
    .busy         (busy),
    .phc_ns       (phc_ns),
    .phc_frac     (phc_frac),
    .phc_ahead_ns (phc_ahead_ns),
    .tick         (tick),
    .tick_gray    (tick_gray),
    .step         (step),
    .inc_ns_used  (inc_ns_used),
    .inc_frac_used(inc_frac_used)
);

bind bf_time_log bf_time_log_chk #(
    .SLOTS   (SLOTS),
    .INC_NS_W(INC_NS_W)
) u_chk (
    .clk       (clk),
    .rst       (rst),
    .phc_ns    (phc_ns),
    .phc_frac  (phc_frac),
    .landing   (landing),
    .now_phc   (now_phc),
    .now_inc   (now_inc),
    .slot_valid(slot_valid)
);

bind bf_time_map bf_time_map_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .req_valid  (req_valid),
    .rsp_valid  (rsp_valid),
    .rsp_clamped(rsp_clamped)
);

bind bf_time_pps bf_time_pps_chk u_chk (
    .clk    (clk),
    .rst    (rst),
    .pps_out(pps_out),
    .enable (enable),
    .rise   (rise)
);

bind bf_time_regs bf_time_regs_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .req       (regs.req),
    .ack       (regs.ack),
    .busy      (busy),
    .inc_write (inc_write),
    .step_write(step_write),
    .set_write (set_write)
);

bind bf_time_txts bf_time_txts_chk #(
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .in_valid      (in_valid),
    .in_port       (in_port),
    .in_tag        (in_tag),
    .in_ts         (in_ts),
    .txts_valid    (txts.valid),
    .txts_ready    (txts.ready),
    .txts_record   (txts.txts),
    .level         (level),
    .drop          (drop),
    .queue_push    (queue_push),
    .queue_wr_ready(queue_wr_ready),
    .queue_valid   (queue_valid),
    .queue_pop     (queue_pop),
    .queue_level   (queue_level),
    .accept        (accept),
    .order_wr_ready(order_wr_ready),
    .order_valid   (order_valid),
    .order_pop     (order_pop),
    .order_port    (order_port),
    .order_level   (order_level),
    .head_valid    (head_valid),
    .head_port     (head_port)
);
