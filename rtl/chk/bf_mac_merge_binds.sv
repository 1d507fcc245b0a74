// Checker binds of the merge sublayer
bind bf_mac_merge_tx bf_mac_merge_tx_chk u_chk (
    .clk       (clk),
    .rst       (rst),
    .count     (count),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .fifo_valid(fifo_valid),
    .fifo_ready(fifo_ready)
);

bind bf_mac_merge_rx bf_mac_merge_rx_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .fifo_valid    (fifo_valid),
    .fifo_ready    (fifo_ready),
    .verify_seen   (verify_seen),
    .respond_seen  (respond_seen),
    .fragment_seen (fragment_seen),
    .assembly_ok   (assembly_ok),
    .assembly_error(assembly_error),
    .smd_error     (smd_error),
    .events_waiting(events_waiting),
    .runt_event    (runt_event),
    .write_req     (write_req)
);
