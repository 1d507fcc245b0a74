// Checker binds of the scheduler

bind bf_sched_select bf_sched_select_chk #(
    .HOST(HOST)
) u_chk (
    .clk                (clk),
    .rst                (rst),
    .head_valid         (head_valid),
    .may_start          (may_start),
    .gates              (gates),
    .held_rest          (held_rest),
    .length_tracked     (length_tracked),
    .preemptable_classes(preemptable_classes),
    .reader_idle        (reader_idle),
    .tx_idle            (tx_idle),
    .waiting            (waiting),
    .express_stopped    (express_stopped),
    .deq_valid          (deq_valid),
    .deq_class          (deq_class),
    .deq_preemptable    (deq_preemptable)
);

bind bf_sched_port bf_sched_trim_chk u_trim_chk (
    .clk         (clk),
    .rst         (rst),
    .deq_valid   (deq_valid),
    .length_found(length_found),
    .length_open (length_open),
    .trim_valid  (trim_valid),
    .trim_now    (trim_now),
    .trim_express(trim_express),
    .trim_part   (trim_part),
    .trim_amount (trim_amount)
);

bind bf_gate_engine bf_gate_engine_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .arm           (arm),
    .pending       (pending),
    .list_read     (list_read),
    .list_read_done(list_read_done)
);

bind bf_gate_executor bf_gate_executor_chk #(
    .GATES(GATES)
) u_chk (
    .clk              (clk),
    .rst              (rst),
    .queue_valid      (queue_valid),
    .queue_first_at   (queue[0].at),
    .queue_second_at  (queue[1].at),
    .queue_third_at   (queue[2].at),
    .push             (push),
    .queue_count_after(queue_count_after),
    .pop              (pop),
    .change_take      (change_take),
    .gates            (gates)
);

// The PHC comes from the enclosing scheduler, which owns the time base
bind bf_sched_port bf_sched_port_chk u_chk (
    .clk                (clk),
    .rst                (rst),
    .overrun            (overrun),
    .shaped             (shaped_held),
    .deq_valid          (deq_valid),
    .deq_class          (deq_class),
    .charge_blocked     (charge_blocked),
    .phc_ns             (bf_sched.time_base.phc_ns),
    .phc_frac           (bf_sched.time_base.phc_frac),
    .step               (bf_sched.time_base.step),
    .backlog_all        (backlog_all),
    .backlog_express    (backlog_express),
    .backlog_preemptable(backlog_preemptable),
    .preemptable_classes(preemptable_classes),
    .guard              (guard),
    .horizon_held       (horizon_held),
    .running            (running)
);

bind bf_sched_regs bf_sched_regs_chk u_chk (
    .clk        (clk),
    .rst        (rst),
    .access     (access),
    .read_wait  (read_wait),
    .port_access(port_access),
    .list_read  (list_read)
);

bind bf_sched_regs_port bf_sched_regs_port_chk #(
    .CLASSES  (NumClasses),
    .SLOPE_W  (SlopeW),
    .SUM_W    (SlopeSumW),
    .SUM_LIMIT(SlopeSumLimit)
) u_chk (
    .clk       (clk),
    .rst       (rst),
    .idle_slope(cfg.idle_slope),
    .slope_sum (slope_sum)
);
