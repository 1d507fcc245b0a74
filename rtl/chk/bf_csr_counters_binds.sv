// Checker binds of bf_csr_counters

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
