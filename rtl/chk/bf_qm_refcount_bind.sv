// Checker bind of the reference count pipeline

bind bf_qm_refcount bf_qm_refcount_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .DEC_W      (DecW)
) u_chk (
    .clk                (clk),
    .rst                (rst),
    .ref_valid          (ref_valid),
    .ref_ready          (ref_ready),
    .ref_update         (ref_update),
    .reader_take        (reader_take),
    .reader_into_set    (reader_into_set),
    .reader_into_release(reader_into_release),
    .free_valid         (free_valid),
    .free_ready         (free_ready),
    .free_head          (free_head),
    .queue_level        (queue_level),
    .push_count         (push_count),
    .pop                (pop),
    .stage_valid        (modify_valid),
    .base               (base),
    .stage_dec          (modify_update.dec),
    .reaches_zero       (reaches_zero),
    .free_push          (write_free),
    .free_push_ready    (free_push_ready)
);
