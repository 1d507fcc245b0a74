// Checker binds of the buffer unit

bind bf_buf bf_buf_cells_chk #(
    .CELLS(CELLS)
) u_cells_chk (
    .clk(clk),
    .rst(rst),
    .alloc_grant(alloc_grant),
    .alloc_cell(alloc_cell),
    .cell_we(cell_we),
    .cell_waddr(cell_waddr),
    .write_first(write_first[write_ctx]),
    .write_prev(write_prev[write_ctx]),
    .cell_re(cell_re),
    .cell_raddr(cell_raddr),
    .free_valid(free_in.valid),
    .free_ready(free_in.ready),
    .free_head(free_in.head),
    .splice_push(u_alloc.read_in_flight),
    .splice_head(u_alloc.read_head),
    .splice_cells(u_alloc.freed_cells),
    .retire_valid(retire_valid),
    .drop_valid(drop_take != '0),
    .drop_cell(status_waddr)
);

bind bf_buf_alloc bf_buf_alloc_chk #(
    .CELLS(CELLS)
) u_chk (
    .clk(clk),
    .rst(rst),
    .request(request),
    .grant(grant),
    .fresh_next(fresh_next),
    .list_count0(list_count[0]),
    .list_count1(list_count[1]),
    .pop_in_flight(pop_in_flight),
    .splice_push(read_in_flight),
    .splice_in_ready(splice_in_ready),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .link_re(link_re),
    .link_we(link_we),
    .link_raddr(link_raddr),
    .link_waddr(link_waddr)
);

bind bf_buf_writer bf_buf_writer_chk u_chk (
    .clk(clk),
    .rst(rst),
    .rx_valid(rx_valid),
    .rx_sop(rx_sop),
    .in_frame(in_frame),
    .discarding(discarding),
    .pre_count(pre_count),
    .record_room(room_ok),
    .start_ok(start_ok),
    .word(word),
    .open_violation(open_violation),
    .need_cell(need_cell),
    .grown_len(grown_len),
    .entry_count(entry_count),
    .record_count(record_count),
    .violation(violation),
    .retiring(retiring),
    .record_cellless(record_cellless),
    .retire_slot(retire_slot),
    .retire_tail(retire_tail),
    .sdu_pending(sdu_pending),
    .sdu_ack(sdu_ack),
    .claim_valid(claim_valid),
    .claim_slot(claim_slot),
    .frame_valid(frame_valid),
    .write_take(write_take),
    .write_ready(write_ready),
    .write_last(write_last),
    .own_slot(own_slot),
    .slot_yield(slot_yield),
    .slot_write(slot_write),
    .drop_ready(drop_ready),
    .drop_take(drop_take)
);

bind bf_buf_reader bf_buf_reader_chk #(
    .READ_LATENCY(READ_LATENCY)
) u_chk (
    .clk(clk),
    .rst(rst),
    .take(take),
    .idle(idle),
    .busy(busy),
    .eg_valid(eg_valid),
    .eg_ready(eg_ready),
    .eg_eop(eg_eop),
    .eg_data(eg_data),
    .dec_request(dec_request),
    .dec_grant(dec_grant),
    .read_request(read_request),
    .read_grant(read_grant),
    .read_arrive(read_arrive),
    .carry_valid(carry_valid),
    .buffer_words(buffer_words),
    .buffer_index(buffer_index),
    .started(started),
    .complete(complete),
    .frame_good(frame_good),
    .status_arrive(status_arrive),
    .status_good(status_rdata.good),
    .copy_ct(copy.ct),
    .written(written),
    .ct_start_cells(ct_start_cells)
);

bind bf_buf_stage bf_buf_stage_chk u_chk (
    .clk(clk),
    .rst(rst),
    .beat_valid(beat_valid),
    .beat_mgmt(beat.mgmt_valid),
    .desc_valid(desc_valid),
    .desc_reason(desc.reason),
    .desc_dest(desc.dest),
    .desc_ct(desc.ct),
    .desc_writer_ref(desc.writer_ref),
    .mgmt_valid(mgmt_valid)
);
