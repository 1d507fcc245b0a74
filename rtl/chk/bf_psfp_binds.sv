// Checker binds of bf_psfp

bind bf_psfp bf_psfp_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .in_valid    (beat_in.valid),
    .in_beat     (beat_in.beat),
    .out_valid   (beat_out.valid),
    .out_beat    (beat_out.beat),
    .viol_valid  (sdu_viol.valid),
    .viol_ready  (viol_ready),
    .init_busy   (init_busy),
    .write_enable(write_enable),
    .cnt_valid   (cnt.valid),
    .cnt_counter (cnt.counter),
    .reg_req     (regs.req),
    .reg_ack     (regs.ack)
);

bind bf_psfp_gates bf_psfp_gates_chk #(
    .GATES (GATES),
    .WINDOW(ViewTicks),
    .TICK_W(LastTickW)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .tick       (tick),
    .probe_tick (probe_tick),
    .check_valid(check_valid),
    .reg_valid  (reg_valid),
    .view_now   (view_now),
    .last_tick  (last_tick),
    .last_old   (last_old),
    .arrival    (arrival1)
);

bind bf_psfp_gate_planner bf_psfp_gate_planner_chk #(
    .GATES(GATES)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .shown_next (shown_next),
    .change_take(change_take),
    .flush      (flush),
    .in_flight  (in_flight),
    .issue      (issue),
    .issue_gate (issue_gate),
    .push       (push),
    .push_gate  (push_gate)
);

bind bf_psfp_gate_sequencer bf_psfp_gate_sequencer_chk #(
    .GATES(GATES)
) u_chk (
    .clk          (clk),
    .rst          (rst),
    .phc_ahead_ns (phc_ahead_ns),
    .step_now     (step_now),
    .pending      (pending),
    .change_done  (change_done),
    .change_gate  (change_gate),
    .change_time  (change_time),
    .restart_valid(restart_valid),
    .restart_time (restart_time)
);
