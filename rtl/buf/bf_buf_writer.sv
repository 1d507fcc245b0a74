// Cell assembly of one receive context. Words are gathered into up to three
// staging cells, and a cell becomes ready for its wheel slot once the pointer
// to the next cell is known (at the first word of that next cell) or it is the
// last cell of its frame. Each frame keeps a record from sop until its last
// cell is written, and the retirement of that record publishes the frame
// status. A bad frame that ends in its first cell gives its staging cell back
// at once and keeps a record without a cell, which retires without a write as
// the oldest or the newest record, so runts never wait behind a good frame.
module bf_buf_writer
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int CTX = 0
) (
    input logic clk,
    input logic rst,

    // Receive stream
    input logic rx_valid,
    input logic rx_sop,
    input logic rx_eop,
    input logic [63:0] rx_data,
    input logic [3:0] rx_nbytes,
    input rx_status_t rx_status,

    // Head cell at sop, refused while the parser has no room for its record
    input  logic  record_room,
    output cell_t head,
    output logic  head_valid,
    output logic  no_cell,
    output logic  cut_short,

    // Pre-allocation
    output logic  alloc_request,
    output logic  alloc_urgent,
    input  logic  alloc_grant,
    input  cell_t alloc_cell,
    output logic  cell_taken,

    // Cell write in the wheel slot
    input logic write_slot_next,
    input logic slot_yield,
    output logic write_ready,
    output logic write_first,
    output logic write_last,
    output cell_t write_addr,
    output cell_t write_prev,
    output logic [CellWordW-1:0] write_word,
    input logic write_take,

    // Retirement of a record without a cell
    output logic drop_ready,
    input  logic drop_take,

    // Frame records and progress
    output logic [FrameSlots-1:0] frame_valid,
    output cell_t frame_head[FrameSlots],
    output logic progress_valid,
    output cell_t progress_head,
    output logic [CellCountW-1:0] progress_cells,
    output logic done_valid,
    output cell_t done_head,
    output len_t done_len,
    output logic done_good,

    // Claim from the buffer stage
    input logic claim_valid,
    input logic [FrameSlotW-1:0] claim_slot,
    input logic claim_sdu_check,
    input len_t claim_max_sdu,
    input stream_t claim_sid,

    // End of frame
    output logic retire_valid,
    output cell_t retire_head,
    output status_t retire_status,
    output logic [FrameSlotW-1:0] retire_slot,
    output logic retire_owed,

    // Late maximum SDU violation
    output logic sdu_pending,
    output stream_t sdu_sid,
    input logic sdu_ack
);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic next_known;
    logic [WordCountW-1:0] words;
    cell_t addr;
    cell_t next;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic open;
    logic staged;
    cell_t head;
    len_t len;
    logic good;
    logic truncated;
    logic oversize;
    logic owed;
    logic sdu_check;
    len_t sdu_limit;
    stream_t sid;
  } record_t;

  entry_t entry[StageCells];
  logic [CellBits-1:0] entry_data[StageCells];
  logic [StageW-1:0] entry_read;
  logic [StageW-1:0] entry_write;
  logic [StageW:0] entry_count;
  logic [StageW-1:0] entry_current;

  record_t record[FrameSlots];
  logic [FrameSlotW-1:0] record_read;
  logic [FrameSlotW-1:0] record_write;
  logic [FrameSlotW:0] record_count;
  logic [FrameSlotW-1:0] record_open;
  logic [FrameSlotW-1:0] record_last;
  logic [FrameSlotW-1:0] record_push;
  logic [FrameSlots-1:0] record_cellless;

  cell_t pre_cell[2];
  logic [1:0] pre_count;

  logic in_frame;
  logic discarding;
  logic starved;
  cell_t last_written;

  logic record_room_q;
  logic started_q;
  logic room_ok;
  logic word;
  logic start_ok;
  logic continue_ok;
  logic need_cell;
  logic cell_short;
  logic open_violation;
  logic [FrameSlots-1:0] violation;
  logic take_pre;
  len_t open_len;
  logic [LenW:0] grown_len;
  logic [FrameSlots-1:0] claim_hit;
  logic retiring;
  logic starve_now;
  logic end_good;
  logic own_slot;
  logic slot_write;
  logic stage_full;
  logic head_cellless;
  logic last_due;
  logic retire_tail;
  logic tail_pop;
  logic started;
  logic [FrameSlotW-1:0] retire_index;
  logic ends_bad;
  logic end_bad_first;

  function automatic logic [StageW-1:0] stage_inc(logic [StageW-1:0] index);
    return index == StageW'(StageCells - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [FrameSlotW-1:0] slot_inc(logic [FrameSlotW-1:0] index);
    return index == FrameSlotW'(FrameSlots - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [FrameSlotW-1:0] slot_dec(logic [FrameSlotW-1:0] index);
    return index == '0 ? FrameSlotW'(FrameSlots - 1) : index - 1'b1;
  endfunction

  // Exports
  for (genvar slot = 0; slot < FrameSlots; slot++) begin : g_export
    assign frame_valid[slot] = record[slot].valid;
    assign frame_head[slot] = record[slot].head;
    assign claim_hit[slot] = claim_valid && claim_slot == FrameSlotW'(slot);
    assign record_cellless[slot] = record[slot].valid && !record[slot].staged;
    assign violation[slot] = record[slot].valid && record[slot].sdu_check &&
        !record[slot].oversize && record[slot].len > record[slot].sdu_limit;
  end

  // Record room, registered so that no path runs from the parser's queue to
  // head_valid. The parser's room covers the frame before and one starting
  // now, so it holds one cycle later too unless a frame started in between.
  // The parser's queue is empty after the shared reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      record_room_q <= 1'b1;
      started_q <= 1'b0;
    end else begin
      record_room_q <= record_room;
      started_q <= rx_valid && rx_sop && start_ok;
    end
  end

  assign room_ok = record_room_q && !started_q;

  // Own write slot, registered from the wheel, which is reset on the same
  // edge. A cell written in this cycle frees its staging cell for a start or
  // a new cell in the same cycle. The express context of the port has the
  // slot first (slot_yield).
  always_ff @(posedge clk) begin
    own_slot <= write_slot_next;
  end

  assign slot_write = own_slot && write_ready && !slot_yield;
  assign stage_full = entry_count == (StageW + 1)'(StageCells) && !slot_write;

  assign head = pre_cell[0];
  assign start_ok = pre_count != '0 && !stage_full &&
      record_count != (FrameSlotW + 1)'(FrameSlots) && room_ok;
  assign head_valid = start_ok;
  assign alloc_request = pre_count != 2'd2;
  assign alloc_urgent = pre_count == 2'd0;

  // Assembly decisions
  assign word = rx_valid && !rx_sop && in_frame && !discarding;
  assign open_len = record[record_open].len;
  assign open_violation = in_frame && violation[record_open];
  assign grown_len = {1'b0, open_len} + (LenW + 1)'(rx_nbytes);
  assign need_cell = entry[entry_current].words == WordCountW'(WordsPerCell);
  assign cell_short = pre_count == '0 || stage_full;
  assign continue_ok = !cell_short && grown_len <= (LenW + 1)'(MaxFrameLenLimit);
  assign started = rx_valid && rx_sop && !in_frame && !discarding && start_ok;
  assign take_pre = started || (word && !open_violation && need_cell && continue_ok);
  assign cell_taken = take_pre;
  assign no_cell = rx_valid && rx_sop && !in_frame && !discarding && !start_ok;

  // A frame cut for want of a cell counts once its wire end shows it good. A
  // frame that ends bad is counted by the MAC under its own error instead,
  // so no frame counts twice among the receive errors.
  assign starve_now = word && !open_violation && need_cell && cell_short;
  assign end_good = rx_valid && !rx_sop && rx_eop && rx_good(rx_status);
  assign cut_short = end_good && (starve_now || (discarding && starved));

  // A bad frame that ends in its only cell, which is the newest staging cell,
  // gives that staging cell back in this cycle
  assign ends_bad = rx_eop && !rx_good(rx_status);
  assign end_bad_first = word && !open_violation && entry[entry_current].first &&
      (need_cell ? !continue_ok : ends_bad);

  // Write side. Cells wait while the oldest record has none, because a last
  // cell retires the oldest record.
  assign record_last = slot_dec(record_write);
  assign head_cellless = record_cellless[record_read];
  assign write_ready = entry[entry_read].valid && !head_cellless &&
      (entry[entry_read].last || entry[entry_read].next_known);
  assign write_first = entry[entry_read].first;
  assign write_last = entry[entry_read].last;
  assign write_addr = entry[entry_read].addr;
  assign write_prev = last_written;
  assign write_word = {entry[entry_read].next, entry_data[entry_read]};

  // Records without a cell retire as the oldest or as the newest record. The
  // newest is not offered in the own slot while a last cell is ready there,
  // so that the retirement port is chosen from registered state and never
  // needs write_take.
  assign last_due = own_slot && write_ready && entry[entry_read].last;
  assign retire_tail = !head_cellless && record_cellless[record_last] && !last_due;
  assign drop_ready = head_cellless || retire_tail;
  assign retire_index = retire_tail ? record_last : record_read;
  assign retiring = (write_take && entry[entry_read].last) || drop_take;
  assign tail_pop = drop_take && retire_tail;
  assign record_push = tail_pop ? record_last : record_write;

  assign retire_valid = retiring;
  assign retire_head = record[retire_index].head;
  assign retire_slot = retire_index;
  assign retire_owed = record[retire_index].owed;
  always_comb begin
    retire_status = '0;
    retire_status.len = record[retire_index].len;
    retire_status.tail = record[retire_index].staged ? entry[entry_read].addr :
        record[retire_index].head;
    retire_status.truncated = record[retire_index].truncated;
    retire_status.oversize = record[retire_index].oversize || violation[retire_index];
    retire_status.good = record[retire_index].good && !retire_status.oversize;
  end

  // Pre-allocated cells. Reset hands every context two cells of its own, so a
  // frame can start in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      pre_count   <= 2'd2;
      pre_cell[0] <= cell_t'(2 * CTX);
      pre_cell[1] <= cell_t'(2 * CTX + 1);
    end else begin
      pre_count <= pre_count + 2'(alloc_grant) - 2'(take_pre);
      if (take_pre) begin
        pre_cell[0] <= pre_count == 2'd2 ? pre_cell[1] : alloc_cell;
      end else if (alloc_grant && pre_count == 2'd0) begin
        pre_cell[0] <= alloc_cell;
      end
      if (alloc_grant && (pre_count - 2'(take_pre)) == 2'd1) begin
        pre_cell[1] <= alloc_cell;
      end
    end
  end

  // Staging cells and frame records. Writes and retirements come first, so
  // that a start or a new cell can take the staging cell or record slot that
  // they free in the same cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_read <= '0;
      entry_write <= '0;
      entry_count <= '0;
      entry_current <= '0;
      record_read <= '0;
      record_write <= '0;
      record_count <= '0;
      record_open <= '0;
      in_frame <= 1'b0;
      discarding <= 1'b0;
      starved <= 1'b0;
      sdu_pending <= 1'b0;
      progress_valid <= 1'b0;
      done_valid <= 1'b0;
      for (int index = 0; index < StageCells; index++) begin
        entry[index].valid <= 1'b0;
      end
      for (int slot = 0; slot < FrameSlots; slot++) begin
        record[slot].valid <= 1'b0;
      end
    end else begin
      logic [StageW:0] entries_added;
      logic [StageW:0] entries_removed;
      entries_added   = '0;
      entries_removed = '0;

      // Claims from the buffer stage
      for (int slot = 0; slot < FrameSlots; slot++) begin
        if (claim_hit[slot]) begin
          record[slot].owed <= 1'b1;
          record[slot].sdu_check <= claim_sdu_check;
          record[slot].sdu_limit <= claim_max_sdu;
          record[slot].sid <= claim_sid;
        end
      end

      // Late SDU violations
      if (sdu_ack) begin
        sdu_pending <= 1'b0;
      end
      for (int slot = 0; slot < FrameSlots; slot++) begin
        if (violation[slot]) begin
          record[slot].oversize <= 1'b1;
          sdu_pending <= 1'b1;
          sdu_sid <= record[slot].sid;
        end
      end

      // Cell write
      if (write_take) begin
        last_written <= entry[entry_read].addr;
        if (entry[entry_read].first) begin
          progress_valid <= 1'b1;
          progress_head  <= entry[entry_read].addr;
          progress_cells <= CellCountW'(1);
        end else begin
          progress_cells <= progress_cells + 1'b1;
        end
        if (entry[entry_read].last) begin
          progress_valid <= 1'b0;
        end
        entry[entry_read].valid <= 1'b0;
        entry_read <= stage_inc(entry_read);
        entries_removed = entries_removed + 1'b1;
      end

      // Retirement
      if (retiring) begin
        done_valid <= 1'b1;
        done_head <= record[retire_index].head;
        done_len <= record[retire_index].len;
        done_good <= retire_status.good;
        record[retire_index].valid <= 1'b0;
        if (!retire_tail) begin
          record_read <= slot_inc(record_read);
        end
      end
      if (tail_pop && !started) begin
        record_write <= record_last;
      end else if (started && !tail_pop) begin
        record_write <= slot_inc(record_write);
      end

      // Start of frame. A bad one-word frame never takes a staging cell.
      if (rx_valid && rx_sop && !in_frame && !discarding) begin
        if (start_ok) begin
          if (!rx_eop || rx_good(rx_status)) begin
            entry[entry_write].valid <= 1'b1;
            entry[entry_write].first <= 1'b1;
            entry[entry_write].last <= rx_eop;
            entry[entry_write].next_known <= 1'b0;
            entry[entry_write].words <= WordCountW'(1);
            entry[entry_write].addr <= pre_cell[0];
            entry_data[entry_write][63:0] <= rx_data;
            entry_current <= entry_write;
            entry_write <= stage_inc(entry_write);
            entries_added = 1;
          end

          record[record_push].valid <= 1'b1;
          record[record_push].open <= !rx_eop;
          record[record_push].staged <= !rx_eop || rx_good(rx_status);
          record[record_push].head <= pre_cell[0];
          record[record_push].len <= len_t'(rx_nbytes);
          record[record_push].good <= rx_eop ? rx_good(rx_status) : 1'b1;
          record[record_push].truncated <= rx_eop && rx_status.truncated;
          record[record_push].oversize <= 1'b0;
          record[record_push].owed <= 1'b0;
          record[record_push].sdu_check <= 1'b0;
          record_open <= record_push;
          in_frame <= !rx_eop;
        end else begin
          discarding <= !rx_eop;
        end
      end

      // Frame cut by a late SDU violation, dropping the word of this cycle
      if (open_violation) begin
        entry[entry_current].last <= 1'b1;
        record[record_open].open <= 1'b0;
        in_frame <= 1'b0;
        discarding <= !(rx_valid && !rx_sop && rx_eop);
      end else if (word) begin
        if (need_cell && !continue_ok) begin
          // Out of cells or staging room, so the frame ends truncated
          entry[entry_current].last <= 1'b1;
          record[record_open].open <= 1'b0;
          record[record_open].good <= 1'b0;
          record[record_open].truncated <= 1'b1;
          in_frame <= 1'b0;
          discarding <= !rx_eop;
          starved <= !rx_eop && cell_short;
        end else begin
          if (need_cell) begin
            entry[entry_current].next <= pre_cell[0];
            entry[entry_current].next_known <= 1'b1;
            entry[entry_write].valid <= 1'b1;
            entry[entry_write].first <= 1'b0;
            entry[entry_write].last <= rx_eop;
            entry[entry_write].next_known <= 1'b0;
            entry[entry_write].words <= WordCountW'(1);
            entry[entry_write].addr <= pre_cell[0];
            entry_data[entry_write][63:0] <= rx_data;
            entry_current <= entry_write;
            entry_write <= stage_inc(entry_write);
            entries_added = 1;
          end else begin
            for (int index = 0; index < WordsPerCell; index++) begin
              if (entry[entry_current].words == WordCountW'(index)) begin
                entry_data[entry_current][64*index+:64] <= rx_data;
              end
            end
            entry[entry_current].words <= entry[entry_current].words + 1'b1;
            entry[entry_current].last  <= rx_eop;
          end
          record[record_open].len <= grown_len[LenW-1:0];
          if (rx_eop) begin
            record[record_open].open <= 1'b0;
            record[record_open].good <= rx_good(rx_status);
            record[record_open].truncated <= rx_status.truncated;
            in_frame <= 1'b0;
          end
        end

        // Staging cell of a bad one-cell frame given back
        if (end_bad_first) begin
          entry[entry_current].valid <= 1'b0;
          entry_write <= entry_current;
          entries_removed = entries_removed + 1'b1;
          record[record_open].staged <= 1'b0;
        end
      end else if (rx_valid && !rx_sop && discarding && rx_eop) begin
        discarding <= 1'b0;
        starved <= 1'b0;
      end

      entry_count  <= entry_count + entries_added - entries_removed;
      record_count <= record_count + (FrameSlotW + 1)'(started) - (FrameSlotW + 1)'(retiring);
    end
  end

endmodule
