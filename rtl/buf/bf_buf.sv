// Shared cell buffer of the bridge. Receive contexts assemble cells and write
// them on a fixed ten-slot wheel, the allocator hands out cells and splices
// freed frames back, the buffer stage turns pipeline beats into descriptors,
// and seventeen egress readers read the cells of dequeued copies on the same
// wheel. Frame status and the writers' frame records tie the three together.
module bf_buf
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int CELLS = CellsMax
) (
    input logic clk,
    input logic rst,
    bf_rx_if.sink rx[NumCtx],
    bf_ctxhead_if.src ctxhead,
    bf_beat_if.dst beat_in,
    bf_desc_if.src desc_out,
    bf_beat_if.src mgmt_done,
    bf_eof_if.src eof,
    bf_eof_if.src eof_notice,
    bf_ref_if.src ref_out,
    bf_free_if.dst free_in,
    bf_egress_if.reader egress[NumDest],
    bf_eg_if.src eg[NumEgCtx],
    bf_event_if.src sdu_viol,
    bf_cfg_if.dst cfg,
    bf_pstate_if.dst pstate,
    bf_reg_if.dev regs,
    bf_cnt_if.src cnt,
    output logic init_busy
);

  localparam int AddrW = $clog2(CELLS);
  localparam int EofDelay = 4;
  localparam int CtxIndexW = $clog2(NumCtx);
  localparam int CellGroupRows = 16;
  localparam int CellReadLatency = 4;
  localparam int StatusReadLatency = 2;

  // Wheel
  logic [3:0] slot;
  logic [3:0] slot_next;
  logic host_slot;
  logic spare_slot;

  // Writers
  logic [NumCtx-1:0] alloc_request;
  logic [NumCtx-1:0] alloc_urgent;
  logic [NumCtx-1:0] alloc_grant;
  cell_t alloc_cell;
  logic [NumCtx-1:0] cell_taken;
  logic [NumCtx-1:0] no_cell;
  logic [NumCtx-1:0] cut_short;
  logic [NumCtx-1:0] write_ready;
  logic [NumCtx-1:0] write_first;
  logic [NumCtx-1:0] write_last;
  logic [NumCtx-1:0] drop_ready;
  logic [NumCtx-1:0] drop_take;
  cell_t write_addr[NumCtx];
  cell_t write_prev[NumCtx];
  logic [CellWordW-1:0] write_word[NumCtx];
  logic [NumCtx-1:0] write_take;
  logic [NumCtx-1:0] write_slot_next;
  logic [NumCtx-1:0] slot_yield;
  logic [FrameSlots-1:0] frame_valid[NumCtx];
  cell_t frame_head[NumCtx][FrameSlots];
  logic [NumCtx-1:0] progress_valid;
  cell_t progress_head[NumCtx];
  logic [CellCountW-1:0] progress_cells[NumCtx];
  logic [NumCtx-1:0] done_valid;
  cell_t done_head[NumCtx];
  len_t done_len[NumCtx];
  logic [NumCtx-1:0] done_good;
  logic [NumCtx-1:0] retire_valid;
  cell_t retire_head[NumCtx];
  status_t retire_status[NumCtx];
  logic [FrameSlotW-1:0] retire_slot[NumCtx];
  logic [NumCtx-1:0] retire_owed;
  logic [NumCtx-1:0] sdu_pending;
  stream_t sdu_sid[NumCtx];
  logic [NumCtx-1:0] sdu_ack;
  logic [CtxW-1:0] cells_taken;

  // Cell RAM ports
  logic cell_we;
  ctx_t write_ctx;
  // Upper cell bits stay zero in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t cell_waddr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CellWordW-1:0] cell_wdata;
  logic chain_we;
  logic cell_re;
  // Upper cell bits stay zero in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t cell_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CellWordW-1:0] cell_rdata;
  logic [NumEgCtx-1:0] read_request;
  logic [NumEgCtx-1:0] read_grant;
  cell_t read_addr[NumEgCtx];

  // Frame status
  logic status_we;
  cell_t status_waddr;
  status_t status_wdata;
  ctx_t retire_ctx;
  logic stage_status_re;
  // Upper cell bits stay zero in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t stage_status_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic alloc_status_re;
  // Upper cell bits stay zero in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t alloc_status_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  status_t front_status_rdata;
  logic [NumEgCtx-1:0] reader_status_request;
  logic [NumEgCtx-1:0] reader_status_grant;
  cell_t reader_status_addr[NumEgCtx];
  logic reader_status_any;
  logic [CtxIndexW-1:0] reader_status_index;
  status_t reader_status_rdata;

  // Stage
  logic claim_valid;
  ctx_t claim_ctx;
  logic [FrameSlotW-1:0] claim_slot;
  logic claim_sdu_check;
  len_t claim_max_sdu;
  stream_t claim_sid;
  logic [NumPorts-1:0] ct_enable;
  logic stage_sdu_valid;
  stream_t stage_sdu_sid;
  logic bad_frame;
  ctx_t bad_frame_ctx;

  // Releases
  logic [EofDelay-1:0] eof_valid_line;
  eof_t eof_line[EofDelay];

  // Readers
  logic [NumEgCtx-1:0] take;
  entry_t take_entry[NumEgCtx];
  host_entry_t take_host[NumEgCtx];
  logic [NumEgCtx-1:0] tx_active;
  logic [NumEgCtx-1:0] reader_idle;
  logic [NumEgCtx-1:0] dec_request;
  logic [NumEgCtx-1:0] dec_grant;
  cell_t dec_head[NumEgCtx];
  logic dec_any;
  logic [CtxIndexW-1:0] dec_index;
  logic [NumEgCtx-1:0] dec_pick;
  logic [NumEgCtx-1:0] copy_end;
  logic [NumEgCtx-1:0] copy_unknown_len;
  len_t copy_len[NumEgCtx];
  logic [NumEgCtx-1:0] length_found;
  len_t found_length[NumEgCtx];
  logic [NumEgCtx-1:0] tx_discard;

  // Accounting
  logic [CellW:0] cells_in_use;
  logic [CellW:0] cells_high_water;
  logic high_water_clear;
  logic [2:0] ct_start_cells;

  // The allocator keeps no table that needs a sweep after reset
  assign init_busy = 1'b0;

  bf_buf_wheel u_wheel (
      .clk(clk),
      .rst(rst),
      .slot(slot),
      .slot_next(slot_next),
      .host_slot(host_slot),
      .spare_slot(spare_slot)
  );

  // Receive contexts. Each one learns its write slot a cycle ahead and
  // registers it. The preemptable context of a port yields the slot to a
  // ready express context.
  for (genvar ctx = 0; ctx < NumCtx; ctx++) begin : g_writer
    if (ctx == HostCtx) begin : g_host
      assign write_slot_next[ctx] = slot_next == 4'(HostSlot);
      assign slot_yield[ctx] = 1'b0;
    end else if (ctx % 2 == 0) begin : g_express
      assign write_slot_next[ctx] = slot_next == 4'(ctx / 2);
      assign slot_yield[ctx] = 1'b0;
    end else begin : g_preemptable
      assign write_slot_next[ctx] = slot_next == 4'(ctx / 2);
      assign slot_yield[ctx] = write_ready[ctx-1];
    end

    bf_buf_writer #(
        .CTX(ctx)
    ) u_writer (
        .clk(clk),
        .rst(rst),
        .rx_valid(rx[ctx].valid),
        .rx_sop(rx[ctx].sop),
        .rx_eop(rx[ctx].eop),
        .rx_data(rx[ctx].data),
        .rx_nbytes(rx[ctx].nbytes),
        .rx_status(rx[ctx].status),
        .record_room(ctxhead.rec_room[ctx]),
        .head(ctxhead.head[ctx]),
        .head_valid(ctxhead.head_valid[ctx]),
        .no_cell(no_cell[ctx]),
        .cut_short(cut_short[ctx]),
        .alloc_request(alloc_request[ctx]),
        .alloc_urgent(alloc_urgent[ctx]),
        .alloc_grant(alloc_grant[ctx]),
        .alloc_cell(alloc_cell),
        .cell_taken(cell_taken[ctx]),
        .write_slot_next(write_slot_next[ctx]),
        .slot_yield(slot_yield[ctx]),
        .write_ready(write_ready[ctx]),
        .write_first(write_first[ctx]),
        .write_last(write_last[ctx]),
        .write_addr(write_addr[ctx]),
        .write_prev(write_prev[ctx]),
        .write_word(write_word[ctx]),
        .write_take(write_take[ctx]),
        .drop_ready(drop_ready[ctx]),
        .drop_take(drop_take[ctx]),
        .frame_valid(frame_valid[ctx]),
        .frame_head(frame_head[ctx]),
        .progress_valid(progress_valid[ctx]),
        .progress_head(progress_head[ctx]),
        .progress_cells(progress_cells[ctx]),
        .done_valid(done_valid[ctx]),
        .done_head(done_head[ctx]),
        .done_len(done_len[ctx]),
        .done_good(done_good[ctx]),
        .claim_valid(claim_valid && claim_ctx == ctx_t'(ctx)),
        .claim_slot(claim_slot),
        .claim_sdu_check(claim_sdu_check),
        .claim_max_sdu(claim_max_sdu),
        .claim_sid(claim_sid),
        .retire_valid(retire_valid[ctx]),
        .retire_head(retire_head[ctx]),
        .retire_status(retire_status[ctx]),
        .retire_slot(retire_slot[ctx]),
        .retire_owed(retire_owed[ctx]),
        .sdu_pending(sdu_pending[ctx]),
        .sdu_sid(sdu_sid[ctx]),
        .sdu_ack(sdu_ack[ctx])
    );
  end

  always_comb begin
    cells_taken = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      cells_taken = cells_taken + CtxW'(cell_taken[ctx]);
    end
  end

  // Write slot, express context first. A record without a cell retires in
  // its context's slot unless the slot retires a frame of the other context.
  // It never keeps the other context from its write, so the preemptable
  // context loses no slot to express runts.
  logic [NumCtx-1:0] slot_drop;

  always_comb begin
    write_take = '0;
    slot_drop  = '0;
    write_ctx  = '0;
    if (host_slot) begin
      write_take[HostCtx] = write_ready[HostCtx];
      slot_drop[HostCtx]  = drop_ready[HostCtx];
      write_ctx = ctx_t'(HostCtx);
    end else if (!spare_slot) begin
      if (write_ready[2*slot]) begin
        write_take[2*slot] = 1'b1;
        write_ctx = ctx_t'({slot[PortW-1:0], 1'b0});
      end else begin
        write_take[2*slot+1] = write_ready[2*slot+1];
        write_ctx = ctx_t'({slot[PortW-1:0], 1'b1});
        if (!(write_ready[2*slot+1] && write_last[2*slot+1])) begin
          slot_drop[2*slot] = drop_ready[2*slot];
        end
        if (!drop_ready[2*slot]) begin
          slot_drop[2*slot+1] = drop_ready[2*slot+1];
        end
      end
    end
  end

  assign cell_we = write_take != '0;

  // A record without a cell can also retire in any cycle in which the slot
  // retires nothing. The pick among contexts is registered and
  // held until taken, so only the slot's own decision lies in front of the
  // status write.
  logic slot_retire;
  logic [NumCtx-1:0] drop_grant;
  // The one-hot grant is registered whole, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CtxIndexW-1:0] drop_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drop_grant_valid;
  logic [NumCtx-1:0] drop_pick;
  logic drop_load;

  assign slot_retire = (write_take & write_last) != '0 || slot_drop != '0;
  assign drop_take = slot_drop != '0 ? slot_drop : slot_retire ? '0 : drop_pick & drop_ready;
  assign drop_load = (drop_pick & drop_ready) == '0 || drop_take != '0;

  bf_rr_arb #(
      .N(NumCtx)
  ) u_drop_arb (
      .clk(clk),
      .rst(rst),
      .req(drop_ready & ~drop_take),
      .accept(drop_load),
      .grant(drop_grant),
      .grant_index(drop_grant_index),
      .grant_valid(drop_grant_valid)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_pick <= '0;
    end else if (drop_load) begin
      drop_pick <= drop_grant_valid ? drop_grant : '0;
    end
  end

  assign cell_waddr = write_addr[write_ctx];
  assign cell_wdata = write_word[write_ctx];
  assign chain_we = cell_we && !write_first[write_ctx];

  // In the tiled array every group of 16 tile rows has its own register of
  // the write and read inputs, its first mux level is registered, and so is
  // the mux across the groups. A cell reaches its reader four cycles after
  // the slot.
  bf_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CellWordW),
      .READ_LATENCY(CellReadLatency),
      .GROUP_ROWS(CellGroupRows)
  ) u_cells (
      .clk(clk),
      .we(cell_we),
      .waddr(cell_waddr[AddrW-1:0]),
      .wdata(cell_wdata),
      .re(cell_re),
      .raddr(cell_raddr[AddrW-1:0]),
      .rdata(cell_rdata)
  );

  // Read slot, express context first
  always_comb begin
    read_grant = '0;
    if (host_slot) begin
      read_grant[HostCtx] = read_request[HostCtx];
    end else if (!spare_slot) begin
      if (read_request[2*slot]) begin
        read_grant[2*slot] = 1'b1;
      end else begin
        read_grant[2*slot+1] = read_request[2*slot+1];
      end
    end
  end

  assign cell_re = read_grant != '0;
  always_comb begin
    cell_raddr = '0;
    for (int ctx = 0; ctx < NumEgCtx; ctx++) begin
      if (read_grant[ctx]) begin
        cell_raddr = read_addr[ctx];
      end
    end
  end

  // Frees pass a skid buffer, so that free_in.ready is a flop and the stage's
  // status read, which holds the free front, does not reach bf_qm
  logic  free_valid;
  logic  free_ready;
  cell_t free_head;

  bf_skid #(
      .WIDTH(CellW)
  ) u_free_skid (
      .clk(clk),
      .rst(rst),
      .in_valid(free_in.valid),
      .in_ready(free_in.ready),
      .in_data(free_in.head),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data(free_head)
  );

  // Allocator
  bf_buf_alloc #(
      .CELLS(CELLS)
  ) u_alloc (
      .clk(clk),
      .rst(rst),
      .request(alloc_request),
      .urgent(alloc_urgent),
      .grant(alloc_grant),
      .grant_cell(alloc_cell),
      .chain_we(chain_we),
      .chain_addr(write_prev[write_ctx]),
      .chain_data(write_addr[write_ctx]),
      .free_valid(free_valid),
      .free_head(free_head),
      .free_ready(free_ready),
      .status_re(alloc_status_re),
      .status_raddr(alloc_status_raddr),
      .status_grant(!stage_status_re),
      .status_rdata(front_status_rdata),
      .cells_taken(cells_taken),
      .cells_in_use(cells_in_use),
      .cells_high_water(cells_high_water),
      .high_water_clear(high_water_clear)
  );

  // Frame status, one copy for the stage and the frees, one for the readers
  // At most one context retires per cycle, so retire_valid is one-hot or
  // zero and an AND-OR replaces the priority chain and the indexed mux,
  // which were too deep for the core clock in front of the RAM write port.
  always_comb begin
    retire_ctx   = '0;
    status_waddr = '0;
    status_wdata = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      retire_ctx   = retire_ctx | (retire_valid[ctx] ? ctx_t'(ctx) : '0);
      status_waddr = status_waddr | (retire_valid[ctx] ? retire_head[ctx] : '0);
      status_wdata = status_t'(status_wdata | (retire_valid[ctx] ? retire_status[ctx] : '0));
    end
  end
  assign status_we = retire_valid != '0;

  // Output register, so that the SDU compare and the free path start at a flop
  bf_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(status_t)),
      .READ_LATENCY(2)
  ) u_status_front (
      .clk(clk),
      .we(status_we),
      .waddr(status_waddr[AddrW-1:0]),
      .wdata(status_wdata),
      .re(stage_status_re || alloc_status_re),
      .raddr(stage_status_re ? stage_status_raddr[AddrW-1:0] : alloc_status_raddr[AddrW-1:0]),
      .rdata(front_status_rdata)
  );

  bf_rr_arb #(
      .N(NumEgCtx)
  ) u_status_arb (
      .clk(clk),
      .rst(rst),
      .req(reader_status_request),
      .accept(reader_status_any),
      .grant(reader_status_grant),
      .grant_index(reader_status_index),
      .grant_valid(reader_status_any)
  );

  // Output register, so that the 128-row mux of the tiled array does not
  // share a cycle with the readers' result registers
  bf_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(status_t)),
      .READ_LATENCY(StatusReadLatency)
  ) u_status_reader (
      .clk(clk),
      .we(status_we),
      .waddr(status_waddr[AddrW-1:0]),
      .wdata(status_wdata),
      .re(reader_status_any),
      .raddr(reader_status_addr[reader_status_index][AddrW-1:0]),
      .rdata(reader_status_rdata)
  );

  // Buffer stage
  for (genvar port = 0; port < NumPorts; port++) begin : g_ct
    assign ct_enable[port] = cfg.port_cfg[port].ct_enable;
  end

  bf_buf_stage u_stage (
      .clk(clk),
      .rst(rst),
      .beat_valid(beat_in.valid),
      .beat(beat_in.beat),
      .frame_valid(frame_valid),
      .frame_head(frame_head),
      .retire_valid(retire_valid),
      .retire_slot(retire_slot),
      .retire_status(retire_status),
      .claim_valid(claim_valid),
      .claim_ctx(claim_ctx),
      .claim_slot(claim_slot),
      .claim_sdu_check(claim_sdu_check),
      .claim_max_sdu(claim_max_sdu),
      .claim_sid(claim_sid),
      .status_re(stage_status_re),
      .status_raddr(stage_status_raddr),
      .status_rdata(front_status_rdata),
      .ct_enable(ct_enable),
      .desc_valid(desc_out.valid),
      .desc(desc_out.desc),
      .mgmt_valid(mgmt_done.valid),
      .mgmt_beat(mgmt_done.beat),
      .sdu_valid(stage_sdu_valid),
      .sdu_sid(stage_sdu_sid),
      .bad_frame(bad_frame),
      .bad_frame_ctx(bad_frame_ctx),
      .notice_valid(eof_notice.valid),
      .notice(eof_notice.eof)
  );

  // Writer releases trail the descriptor so bf_qm always sees the set first
  always_ff @(posedge clk) begin
    if (rst) begin
      eof_valid_line <= '0;
    end else begin
      eof_valid_line <= {eof_valid_line[EofDelay-2:0], status_we && retire_owed[retire_ctx]};
    end
  end

  always_ff @(posedge clk) begin
    eof_line[0].ctx   <= retire_ctx;
    eof_line[0].head  <= status_waddr;
    eof_line[0].good  <= status_wdata.good;
    eof_line[0].len   <= status_wdata.len;
    eof_line[0].cells <= cells_of(status_wdata.len);
    for (int stage = 1; stage < EofDelay; stage++) begin
      eof_line[stage] <= eof_line[stage-1];
    end
  end

  assign eof.valid = eof_valid_line[EofDelay-1];
  assign eof.eof   = eof_line[EofDelay-1];

  // Late SDU events, the stage first
  logic [NumCtx-1:0] sdu_pick;
  logic [CtxIndexW-1:0] sdu_index;
  logic sdu_any;

  bf_rr_arb #(
      .N(NumCtx)
  ) u_sdu_arb (
      .clk(clk),
      .rst(rst),
      .req(sdu_pending),
      .accept(sdu_any && !stage_sdu_valid),
      .grant(sdu_pick),
      .grant_index(sdu_index),
      .grant_valid(sdu_any)
  );

  assign sdu_ack = stage_sdu_valid ? '0 : sdu_pick;
  assign sdu_viol.valid = stage_sdu_valid || sdu_any;
  assign sdu_viol.index = stage_sdu_valid ? stage_sdu_sid : sdu_sid[sdu_index];

  // Egress readers
  for (genvar ctx = 0; ctx < NumEgCtx; ctx++) begin : g_reader
    localparam int Dest = ctx == HostCtx ? HostDest : ctx / 2;
    localparam int Lane = ctx == HostCtx ? 0 : ctx % 2;

    if (ctx == HostCtx) begin : g_host
      assign take[ctx] = egress[Dest].out_valid;
      assign tx_active[ctx] = 1'b1;
    end else begin : g_port
      logic tx_active_held;

      // A copy is taken in the cycle after its selection, and the scheduler
      // counted its bytes by tx_active of the selection cycle, so the reader
      // judges it by that same value
      always_ff @(posedge clk) begin
        if (rst) begin
          tx_active_held <= 1'b0;
        end else begin
          tx_active_held <= pstate.state[Dest].tx_active;
        end
      end

      assign take[ctx] = egress[Dest].out_valid && egress[Dest].out_preemptable == 1'(Lane);
      assign tx_active[ctx] = tx_active_held;
    end
    assign take_entry[ctx] = egress[Dest].out_entry;
    assign take_host[ctx]  = egress[Dest].out_host;

    bf_buf_reader #(
        .READ_LATENCY  (CellReadLatency),
        .STATUS_LATENCY(StatusReadLatency)
    ) u_reader (
        .clk(clk),
        .rst(rst),
        .take(take[ctx]),
        .take_entry(take_entry[ctx]),
        .take_host(take_host[ctx]),
        .tx_active(tx_active[ctx]),
        .ct_start_cells(ct_start_cells),
        .idle(reader_idle[ctx]),
        .frame_valid(frame_valid),
        .frame_head(frame_head),
        .progress_valid(progress_valid),
        .progress_head(progress_head),
        .progress_cells(progress_cells),
        .done_valid(done_valid),
        .done_head(done_head),
        .done_len(done_len),
        .done_good(done_good),
        .status_request(reader_status_request[ctx]),
        .status_addr(reader_status_addr[ctx]),
        .status_grant(reader_status_grant[ctx]),
        .status_rdata(reader_status_rdata),
        .read_request(read_request[ctx]),
        .read_addr(read_addr[ctx]),
        .read_grant(read_grant[ctx]),
        .read_word(cell_rdata),
        .eg_valid(eg[ctx].valid),
        .eg_sop(eg[ctx].sop),
        .eg_eop(eg[ctx].eop),
        .eg_data(eg[ctx].data),
        .eg_nbytes(eg[ctx].nbytes),
        .eg_meta(eg[ctx].meta),
        .eg_host_rec(eg[ctx].host_rec),
        .eg_stomp(eg[ctx].stomp),
        .eg_ready(eg[ctx].ready),
        .dec_request(dec_request[ctx]),
        .dec_head(dec_head[ctx]),
        .dec_grant(dec_grant[ctx]),
        .copy_end(copy_end[ctx]),
        .copy_unknown_len(copy_unknown_len[ctx]),
        .copy_len(copy_len[ctx]),
        .length_found(length_found[ctx]),
        .found_length(found_length[ctx]),
        .tx_discard(tx_discard[ctx])
    );
  end

  // Reader state towards the scheduler. The host has no second lane.
  for (genvar dest = 0; dest < NumDest; dest++) begin : g_dest
    if (dest == HostDest) begin : g_host
      assign egress[dest].reader_idle = {1'b0, reader_idle[HostCtx]};
      assign egress[dest].copy_end = {1'b0, copy_end[HostCtx]};
      assign egress[dest].copy_unknown_len = {1'b0, copy_unknown_len[HostCtx]};
      assign egress[dest].copy_len = {len_t'(0), copy_len[HostCtx]};
      assign egress[dest].length_found = {1'b0, length_found[HostCtx]};
      assign egress[dest].found_length = {len_t'(0), found_length[HostCtx]};
    end else begin : g_port
      assign egress[dest].reader_idle = reader_idle[2*dest+:2];
      assign egress[dest].copy_end = copy_end[2*dest+:2];
      assign egress[dest].copy_unknown_len = copy_unknown_len[2*dest+:2];
      assign egress[dest].copy_len = {copy_len[2*dest+1], copy_len[2*dest]};
      assign egress[dest].length_found = length_found[2*dest+:2];
      assign egress[dest].found_length = {found_length[2*dest+1], found_length[2*dest]};
    end
  end

  // Reference decrements, one per cycle, held stable while bf_qm is not ready
  logic  ref_valid;
  cell_t ref_head;
  logic  ref_load;

  bf_rr_arb #(
      .N(NumEgCtx)
  ) u_dec_arb (
      .clk(clk),
      .rst(rst),
      .req(dec_request),
      .accept(ref_load),
      .grant(dec_pick),
      .grant_index(dec_index),
      .grant_valid(dec_any)
  );

  assign ref_load  = dec_any && (!ref_valid || ref_out.ready);
  assign dec_grant = ref_load ? dec_pick : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_valid <= 1'b0;
    end else if (ref_load) begin
      ref_valid <= 1'b1;
    end else if (ref_out.ready) begin
      ref_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ref_load) begin
      ref_head <= dec_head[dec_index];
    end
  end

  assign ref_out.valid = ref_valid;
  assign ref_out.update.op = REF_DECREMENT;
  assign ref_out.update.head = ref_head;
  assign ref_out.update.value = RefCountW'(1);

  // Registers and counters
  bf_buf_regs #(
      .CELLS(CELLS)
  ) u_regs (
      .clk(clk),
      .rst(rst),
      .reg_req(regs.req),
      .reg_we(regs.we),
      .reg_addr(regs.addr[15:0]),
      .reg_wdata(regs.wdata),
      .reg_wstrb(regs.wstrb),
      .reg_ack(regs.ack),
      .reg_rdata(regs.rdata),
      .reg_err(regs.err),
      .cells_in_use(cells_in_use),
      .cells_high_water(cells_high_water),
      .high_water_clear(high_water_clear),
      .ct_start_cells(ct_start_cells),
      .no_cell(no_cell),
      .cut_short(cut_short),
      .tx_discard(tx_discard),
      .bad_frame(bad_frame),
      .bad_frame_ctx(bad_frame_ctx),
      .cnt_valid(cnt.valid),
      .cnt_counter(cnt.counter),
      .cnt_index(cnt.index),
      .cnt_amount(cnt.amount)
  );

endmodule
