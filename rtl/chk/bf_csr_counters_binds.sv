// Checker binds of bf_csr_counters and its merge registers

bind bf_csr_counters bf_csr_counters_chk u_counters_chk (
    .clk        (clk),
    .rst        (rst),
    .event_lost (event_lost),
    .event_valid(event_valid),
    .event_data (event_data),
    .event_legal(event_legal),
    .event_merged(event_merged),
    .queue_valid(queue_valid),
    .queue_pop  (queue_pop),
    .host_valid (host_valid),
    .host_held  (host_held)
);

bind bf_csr_cnt_merge bf_csr_cnt_merge_chk u_merge_chk (
    .clk        (clk),
    .rst        (rst),
    .merge_value(merge_value),
    .merge_add  (merge_add),
    .merge_taken(merge_taken),
    .scan_slot  (scan_slot)
);
