// Checker of the counter merge
bind bf_mac_cnt bf_mac_cnt_chk u_chk (
    .clk    (clk),
    .rst    (rst),
    .add    (add),
    .total  (total),
    .nonzero(nonzero)
);
