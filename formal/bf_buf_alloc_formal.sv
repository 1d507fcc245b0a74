// Proof harness of the cell allocator, free lists and splice
module bf_buf_alloc_formal
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int CELLS = 38,
    parameter int SPLICE_DEPTH = 2,
    parameter int IN_PLAY_HELD = 4,
    parameter int MAX_FRAME_CELLS = 3
) (
    input logic clk,
    input logic rst,

    input logic    [NumCtx-1:0] any_request,
    input logic    [NumCtx-1:0] any_urgent,
    input logic    [       1:0] any_action,
    input logic    [       7:0] any_slot,
    input logic    [       5:0] any_len_low,
    input logic                 any_free_start,
    input logic    [       7:0] any_free_slot,
    input logic                 any_status_grant,
    input status_t              any_status_other
);

  // Cells 0 to 2 * NumCtx - 1 start out held by the receive contexts. Only
  // the first IN_PLAY_HELD of them are ever used here, the rest stay held.
  localparam int CellBase = 2 * NumCtx;
  localparam int Slots = IN_PLAY_HELD + CELLS - CellBase;
  localparam int SlotW = $clog2(Slots);
  localparam int CountW = CellW + 1;
  localparam int WaitW = 6;
  // Cycles with the status read granted and no chain write, from the free to
  // the splice: the free front, the two status read cycles and every queued
  // splice.
  localparam int SpliceBound = SPLICE_DEPTH + 5;

  localparam logic [1:0] ActStart = 2'd1;
  localparam logic [1:0] ActExtend = 2'd2;
  localparam logic [1:0] ActClose = 2'd3;

  typedef enum logic [2:0] {
    OWN_ALLOC,
    OWN_HELD,
    OWN_OPEN,
    OWN_FRAME,
    OWN_FREEING
  } own_e;

  function automatic cell_t cell_of_slot(logic [SlotW-1:0] slot);
    return (32'(slot) < IN_PLAY_HELD) ? cell_t'(slot) :
        cell_t'(32'(slot) + CellBase - IN_PLAY_HELD);
  endfunction

  function automatic logic [SlotW-1:0] slot_of_cell(cell_t address);
    return (32'(address) < IN_PLAY_HELD) ? SlotW'(address) :
        SlotW'(32'(address) - CellBase + IN_PLAY_HELD);
  endfunction

  function automatic logic in_play(cell_t address);
    return 32'(address) < IN_PLAY_HELD || (32'(address) >= CellBase && 32'(address) < CELLS);
  endfunction

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Device under test
  logic [NumCtx-1:0] grant;
  cell_t grant_cell;
  logic chain_we;
  cell_t chain_addr;
  cell_t chain_data;
  logic free_valid;
  cell_t free_head;
  logic free_ready;
  logic status_re;
  cell_t status_raddr;
  logic status_grant;
  status_t status_rdata;
  logic [CtxW-1:0] cells_taken;
  logic [CellW:0] cells_in_use;
  logic [CellW:0] cells_high_water;

  bf_buf_alloc #(
      .CELLS(CELLS),
      .SPLICE_DEPTH(SPLICE_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .request(any_request),
      .urgent(any_urgent),
      .grant(grant),
      .grant_cell(grant_cell),
      .chain_we(chain_we),
      .chain_addr(chain_addr),
      .chain_data(chain_data),
      .free_valid(free_valid),
      .free_head(free_head),
      .free_ready(free_ready),
      .status_re(status_re),
      .status_raddr(status_raddr),
      .status_grant(status_grant),
      .status_rdata(status_rdata),
      .cells_taken(cells_taken),
      .cells_in_use(cells_in_use),
      .cells_high_water(cells_high_water),
      .high_water_clear(1'b0)
  );

  // Ownership shadow of every cell in play
  own_e own[Slots];
  logic [SlotW-1:0] head_of[Slots];
  logic read_done[Slots];
  logic offered[Slots];
  logic [SlotW-1:0] frame_tail[Slots];
  len_t frame_len[Slots];
  logic [CellCountW-1:0] frame_cells[Slots];
  logic [WaitW-1:0] splice_wait[Slots];

  logic open_valid;
  logic [SlotW-1:0] open_head;
  logic [SlotW-1:0] open_last;
  logic [CellCountW-1:0] open_cells;

  logic free_valid_reg;
  logic [SlotW-1:0] free_slot_reg;

  logic grant_any;
  logic [SlotW-1:0] grant_slot;
  logic [SlotW-1:0] action_slot;
  logic [SlotW-1:0] free_slot_new;
  logic free_take;
  logic free_load;
  logic splice_take;
  logic [SlotW-1:0] splice_slot;
  logic read_push;
  logic [SlotW-1:0] read_slot;
  logic progress;

  assign grant_any = grant != '0;
  assign grant_slot = slot_of_cell(grant_cell);
  assign action_slot = SlotW'(any_slot);
  assign free_slot_new = SlotW'(any_free_slot);
  assign free_take = free_valid && free_ready;
  assign free_load = !free_valid_reg || free_take;
  assign splice_take = u_dut.splice_take;
  assign splice_slot = slot_of_cell(u_dut.splice_out_head);
  assign read_push = u_dut.read_in_flight;
  assign read_slot = slot_of_cell(u_dut.read_head);
  assign progress = status_grant && !chain_we;

  // Environment: frames built from held cells, frees of closed frames
  always_comb begin
    if (!rst) begin
      assume (32'(any_slot) < Slots);
      assume (32'(any_free_slot) < Slots);
      case (any_action)
        ActStart: begin
          assume (!open_valid);
          assume (own[action_slot] == OWN_HELD);
        end
        ActExtend: begin
          assume (open_valid && 32'(open_cells) < MAX_FRAME_CELLS);
          assume (own[action_slot] == OWN_HELD);
        end
        ActClose: assume (open_valid);
        default:  ;
      endcase
      if (free_load && any_free_start) begin
        assume (own[free_slot_new] == OWN_FRAME && head_of[free_slot_new] == free_slot_new);
        assume (!offered[free_slot_new]);
      end
    end
  end

  assign chain_we = !rst && any_action == ActExtend;
  assign chain_addr = cell_of_slot(open_last);
  assign chain_data = cell_of_slot(action_slot);
  assign cells_taken = CtxW'(!rst && (any_action == ActStart || any_action == ActExtend));
  assign free_valid = free_valid_reg;
  assign free_head = cell_of_slot(free_slot_reg);
  assign status_grant = any_status_grant;

  // Frame status RAM with a read and an output register. The other reader of
  // the shared port leaves unrelated data behind.
  status_t status_word;

  always_ff @(posedge clk) begin
    if (status_re && status_grant) begin
      status_word <= any_status_other;
      status_word.tail <= cell_of_slot(frame_tail[slot_of_cell(status_raddr)]);
      status_word.len <= frame_len[slot_of_cell(status_raddr)];
    end else if (!status_grant) begin
      status_word <= any_status_other;
    end
    status_rdata <= status_word;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      open_valid <= 1'b0;
      free_valid_reg <= 1'b0;
    end else begin
      if (any_action == ActStart) begin
        open_valid <= 1'b1;
        open_head  <= action_slot;
        open_last  <= action_slot;
        open_cells <= CellCountW'(1);
      end else if (any_action == ActExtend) begin
        open_last  <= action_slot;
        open_cells <= open_cells + 1'b1;
      end else if (any_action == ActClose) begin
        open_valid <= 1'b0;
      end
      if (free_load) begin
        free_valid_reg <= any_free_start;
        free_slot_reg  <= free_slot_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (rst) begin
        own[slot] <= (slot < IN_PLAY_HELD) ? OWN_HELD : OWN_ALLOC;
        offered[slot] <= 1'b0;
        read_done[slot] <= 1'b0;
        splice_wait[slot] <= '0;
      end else begin
        if (grant_any && grant_slot == SlotW'(slot)) begin
          own[slot] <= OWN_HELD;
        end
        if ((any_action == ActStart || any_action == ActExtend) &&
            action_slot == SlotW'(slot)) begin
          own[slot] <= OWN_OPEN;
          head_of[slot] <= (any_action == ActStart) ? action_slot : open_head;
        end
        if (any_action == ActClose && own[slot] == OWN_OPEN) begin
          own[slot] <= OWN_FRAME;
        end
        if (any_action == ActClose && open_head == SlotW'(slot)) begin
          frame_tail[slot] <= open_last;
          frame_len[slot] <= len_t'(64 * (32'(open_cells) - 1) + 1 + 32'(any_len_low));
          frame_cells[slot] <= open_cells;
          offered[slot] <= 1'b0;
        end
        if (free_take && free_slot_reg == SlotW'(slot)) begin
          offered[slot] <= 1'b0;
        end
        if (free_load && any_free_start && free_slot_new == SlotW'(slot)) begin
          offered[slot] <= 1'b1;
        end
        if (free_take && own[slot] == OWN_FRAME && head_of[slot] == free_slot_reg) begin
          own[slot] <= OWN_FREEING;
          read_done[slot] <= 1'b0;
        end
        if (read_push && own[slot] == OWN_FREEING && head_of[slot] == read_slot) begin
          read_done[slot] <= 1'b1;
        end
        if (splice_take && own[slot] == OWN_FREEING && head_of[slot] == splice_slot) begin
          own[slot] <= OWN_ALLOC;
        end
        if (own[slot] == OWN_FREEING && head_of[slot] == SlotW'(slot) &&
            !(splice_take && splice_slot == SlotW'(slot))) begin
          splice_wait[slot] <= splice_wait[slot] + WaitW'(progress);
        end else begin
          splice_wait[slot] <= '0;
        end
      end
    end
  end

  // Shadow counts
  logic [CountW-1:0] allocator_cells;
  logic [CountW-1:0] frame_cells_now;

  always_comb begin
    allocator_cells = '0;
    frame_cells_now = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      allocator_cells = allocator_cells + CountW'(own[slot] == OWN_ALLOC);
      frame_cells_now = frame_cells_now + CountW'(own[slot] == OWN_OPEN ||
          own[slot] == OWN_FRAME || (own[slot] == OWN_FREEING && !read_done[slot]));
    end
  end

  // Grants only of free cells in play
  always_comb begin
    if (!rst && grant_any) begin
      assert (in_play(grant_cell));
      assert (own[grant_slot] == OWN_ALLOC);
    end
  end

  // The free count of the allocator and the cells in use are exact
  always_comb begin
    if (!rst) begin
      assert ((CountW'(CELLS) - u_dut.fresh_next) + u_dut.list_count[0] + u_dut.list_count[1] ==
          allocator_cells);
      assert (cells_in_use == frame_cells_now);
    end
  end

  // A splice takes back exactly one freed frame, whole
  always_comb begin
    if (!rst && splice_take) begin
      assert (in_play(u_dut.splice_out_head));
      assert (own[splice_slot] == OWN_FREEING);
      assert (head_of[splice_slot] == splice_slot);
      assert (read_done[splice_slot]);
      assert (u_dut.splice_out_tail == cell_of_slot(frame_tail[splice_slot]));
      assert (u_dut.splice_out_cells == frame_cells[splice_slot]);
    end
    if (!rst && read_push) begin
      assert (in_play(u_dut.read_head));
      assert (own[read_slot] == OWN_FREEING && head_of[read_slot] == read_slot);
      assert (!read_done[read_slot]);
    end
  end

  // Every freed frame comes back in time. The counters are not inductive, so
  // only the bounded runs read this.
`ifdef SPLICE_TIME
  always_comb begin
    if (!rst) begin
      for (int slot = 0; slot < Slots; slot++) begin
        assert (splice_wait[slot] <= WaitW'(SpliceBound));
      end
    end
  end
`endif

  // A request waits at most one cycle while the allocator has a free cell
  logic request_before;
  logic free_cell_before;
  logic grant_before;

  always_ff @(posedge clk) begin
    if (rst) begin
      request_before <= 1'b0;
    end else begin
      request_before <= any_request != '0;
    end
    free_cell_before <= allocator_cells != '0;
    grant_before <= grant_any;
  end

  always_comb begin
    if (!rst && request_before && any_request != '0 && free_cell_before && !grant_before) begin
      assert (grant_any);
    end
  end

  // Induction lemmas. Each free list is a chain through the link RAM that
  // holds its cells by rank, and each frame one that holds them by position.
  // They only slow down the bounded runs, so only the proof reads them.
`ifdef LEMMAS
  localparam int RankW = SlotW + 1;
  localparam int SpliceAddrW = (SPLICE_DEPTH > 1) ? $clog2(SPLICE_DEPTH) : 1;

  logic [1:0] list_of[Slots];
  logic [RankW-1:0] rank[Slots];
  logic [CellCountW-1:0] position[Slots];
  logic [RankW-1:0] list_members[2];

  always_comb begin
    list_members[0] = '0;
    list_members[1] = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (list_of[slot] == 2'd1) begin
        list_members[0] = list_members[0] + 1'b1;
      end
      if (list_of[slot] == 2'd2) begin
        list_members[1] = list_members[1] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (rst) begin
        list_of[slot] <= 2'd0;
      end else begin
        if (grant_any && list_of[grant_slot] != 2'd0) begin
          if (grant_slot == SlotW'(slot)) begin
            list_of[slot] <= 2'd0;
          end else if (list_of[slot] == list_of[grant_slot] && rank[slot] > rank[grant_slot]) begin
            rank[slot] <= rank[slot] - 1'b1;
          end
        end
        if (splice_take && own[slot] == OWN_FREEING && head_of[slot] == splice_slot) begin
          list_of[slot] <= u_dut.splice_target ? 2'd2 : 2'd1;
          rank[slot] <= list_members[u_dut.splice_target] + RankW'(position[slot]);
        end
        if ((any_action == ActStart || any_action == ActExtend) && action_slot == SlotW'(slot)) begin
          position[slot] <= (any_action == ActStart) ? '0 : open_cells;
        end
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assert (32'(u_dut.fresh_next) >= CellBase && 32'(u_dut.fresh_next) <= CELLS);
      assert (32'(u_dut.u_splice.level) <= SPLICE_DEPTH);
      assert (32'(u_dut.u_splice.wr_addr) ==
          (32'(u_dut.u_splice.rd_addr) + 32'(u_dut.u_splice.level)) % SPLICE_DEPTH);
      assert (32'(u_dut.u_splice.level) + 32'(u_dut.hold_valid) + 32'(u_dut.read_issued) +
          32'(u_dut.read_in_flight) <= SPLICE_DEPTH);
      if (open_valid) begin
        assert (own[open_head] == OWN_OPEN && head_of[open_head] == open_head);
        assert (own[open_last] == OWN_OPEN && head_of[open_last] == open_head);
        assert (position[open_head] == '0);
        assert (position[open_last] == open_cells - 1'b1);
        assert (open_cells != '0 && 32'(open_cells) <= MAX_FRAME_CELLS);
      end
      if (free_valid_reg) begin
        assert (own[free_slot_reg] == OWN_FRAME && head_of[free_slot_reg] == free_slot_reg);
        assert (offered[free_slot_reg]);
      end
      if (u_dut.read_issued) begin
        assert (status_word.tail == cell_of_slot(frame_tail[slot_of_cell(u_dut.issued_head)]));
        assert (status_word.len == frame_len[slot_of_cell(u_dut.issued_head)]);
      end
      if (u_dut.read_in_flight) begin
        assert (status_rdata.tail == cell_of_slot(frame_tail[read_slot]));
        assert (status_rdata.len == frame_len[read_slot]);
      end
      for (int list = 0; list < 2; list++) begin
        assert (u_dut.list_count[list] == CountW'(list_members[list]));
        if (u_dut.pop_in_flight[list]) begin
          assert (u_dut.list_count[list] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      logic fresh;
      logic [SlotW-1:0] next_slot;
      logic [CellCountW-1:0] members;
      logic [3:0] places;
      cell_t next_cell;
      fresh = slot >= IN_PLAY_HELD && 32'(cell_of_slot(SlotW'(slot))) >= 32'(u_dut.fresh_next);
      next_cell = u_dut.u_link.memory[cell_of_slot(SlotW'(slot))];
      next_slot = slot_of_cell(next_cell);
      members = '0;
      for (int other = 0; other < Slots; other++) begin
        if (own[other] != OWN_ALLOC && own[other] != OWN_HELD && own[other] == own[slot] &&
            head_of[other] == SlotW'(slot)) begin
          members = members + 1'b1;
        end
      end
      places = 4'(u_dut.hold_valid && u_dut.hold_head == cell_of_slot(SlotW'(slot))) +
          4'(u_dut.read_issued && u_dut.issued_head == cell_of_slot(SlotW'(slot))) +
          4'(u_dut.read_in_flight && u_dut.read_head == cell_of_slot(SlotW'(slot)));
      for (int index = 0; index < SPLICE_DEPTH; index++) begin
        logic [SpliceAddrW-1:0] entry;
        entry = SpliceAddrW'((32'(u_dut.u_splice.rd_addr) + index) % SPLICE_DEPTH);
        if (index < 32'(u_dut.u_splice.level) &&
            u_dut.u_splice.storage[entry][CellW+CellW+CellCountW-1-:CellW] ==
            cell_of_slot(
                SlotW'(slot)
            )) begin
          places = places + 1'b1;
          if (!rst) begin
            assert (u_dut.u_splice.storage[entry][CellW+CellCountW-1-:CellW] == cell_of_slot(
                frame_tail[slot]
            ));
            assert (u_dut.u_splice.storage[entry][CellCountW-1:0] == frame_cells[slot]);
            assert (read_done[slot]);
          end
        end
      end
      if (!rst) begin
        assert (own[slot] <= OWN_FREEING);

        // Free cells are in exactly one list or not yet used
        assert ((own[slot] == OWN_ALLOC) == (list_of[slot] != 2'd0 || fresh));
        assert (!(list_of[slot] != 2'd0 && fresh));
        assert (list_of[slot] != 2'd3);
        if (slot < IN_PLAY_HELD || 32'(cell_of_slot(SlotW'(slot))) < 32'(u_dut.fresh_next)) begin
          assert (!fresh);
        end
        if (list_of[slot] != 2'd0) begin
          assert (32'(rank[slot]) < 32'(list_members[list_of[slot]-1]));
          for (int other = 0; other < Slots; other++) begin
            if (other != slot && list_of[other] == list_of[slot]) begin
              assert (rank[other] != rank[slot]);
            end
          end
          if (rank[slot] == '0) begin
            if (u_dut.pop_in_flight[list_of[slot]-1]) begin
              assert (u_dut.link_rdata == cell_of_slot(SlotW'(slot)));
            end else begin
              assert (u_dut.list_head[list_of[slot]-1] == cell_of_slot(SlotW'(slot)));
            end
          end
          if (rank[slot] == list_members[list_of[slot]-1] - 1'b1) begin
            assert (u_dut.list_tail[list_of[slot]-1] == cell_of_slot(SlotW'(slot)));
          end else begin
            assert (in_play(next_cell));
            assert (list_of[next_slot] == list_of[slot]);
            assert (rank[next_slot] == rank[slot] + 1'b1);
          end
        end
        // Frame cells form a chain from head to tail
        if (own[slot] == OWN_OPEN || own[slot] == OWN_FRAME || own[slot] == OWN_FREEING) begin
          assert (own[head_of[slot]] == own[slot] && head_of[head_of[slot]] == head_of[slot]);
          if (own[slot] == OWN_FREEING) begin
            assert (read_done[slot] == read_done[head_of[slot]]);
          end
          assert (position[head_of[slot]] == '0);
          for (int other = 0; other < Slots; other++) begin
            if (other != slot && own[other] == own[slot] && head_of[other] == head_of[slot]) begin
              assert (position[other] != position[slot]);
            end
          end
          if (own[slot] == OWN_OPEN) begin
            assert (open_valid && head_of[slot] == open_head);
            assert (position[slot] < open_cells);
            if (SlotW'(slot) != open_last) begin
              assert (in_play(next_cell));
              assert (own[next_slot] == OWN_OPEN && head_of[next_slot] == head_of[slot]);
              assert (position[next_slot] == position[slot] + 1'b1);
            end
          end else begin
            assert (position[slot] < frame_cells[head_of[slot]]);
            if (SlotW'(slot) != frame_tail[head_of[slot]]) begin
              assert (in_play(next_cell));
              assert (own[next_slot] == own[slot] && head_of[next_slot] == head_of[slot]);
              assert (position[next_slot] == position[slot] + 1'b1);
            end else begin
              assert (position[slot] == frame_cells[head_of[slot]] - 1'b1);
            end
          end
        end
        if ((own[slot] == OWN_FRAME || own[slot] == OWN_FREEING) &&
            head_of[slot] == SlotW'(slot)) begin
          assert (members == frame_cells[slot]);
          assert (frame_cells[slot] != '0 && 32'(frame_cells[slot]) <= MAX_FRAME_CELLS);
          assert (32'(frame_len[slot]) > 64 * (32'(frame_cells[slot]) - 1));
          assert (32'(frame_len[slot]) <= 64 * 32'(frame_cells[slot]));
          assert (own[frame_tail[slot]] == own[slot] && head_of[frame_tail[slot]] == SlotW'(slot));
        end
        if (own[slot] == OWN_OPEN && head_of[slot] == SlotW'(slot)) begin
          assert (members == open_cells);
        end
        if (own[slot] == OWN_FREEING && head_of[slot] == SlotW'(slot)) begin
          assert (places == 4'd1);
          if (u_dut.hold_valid && u_dut.hold_head == cell_of_slot(SlotW'(slot))) begin
            assert (!read_done[slot]);
          end
          if (u_dut.read_issued && u_dut.issued_head == cell_of_slot(SlotW'(slot))) begin
            assert (!read_done[slot]);
          end
          if (u_dut.read_in_flight && u_dut.read_head == cell_of_slot(SlotW'(slot))) begin
            assert (!read_done[slot]);
          end
        end else begin
          assert (places == '0);
        end
        if (offered[slot]) begin
          assert (own[slot] == OWN_FRAME && head_of[slot] == SlotW'(slot));
          assert (free_valid_reg && free_slot_reg == SlotW'(slot));
        end
        if (own[slot] == OWN_FRAME && head_of[slot] == SlotW'(slot) && !offered[slot]) begin
          assert (!(free_valid_reg && free_slot_reg == SlotW'(slot)));
        end
        if (own[slot] == OWN_FREEING && read_done[slot]) begin
          assert (head_of[slot] != SlotW'(slot) || !(u_dut.hold_valid &&
              u_dut.hold_head == cell_of_slot(SlotW'(slot))));
        end
      end
    end
    if (!rst) begin
      if (u_dut.hold_valid) begin
        assert (in_play(u_dut.hold_head));
      end
      if (u_dut.read_issued) begin
        assert (in_play(u_dut.issued_head));
      end
      if (u_dut.read_in_flight) begin
        assert (in_play(u_dut.read_head));
      end
      for (int index = 0; index < SPLICE_DEPTH; index++) begin
        if (index < 32'(u_dut.u_splice.level)) begin
          assert (in_play(u_dut.u_splice.storage[SpliceAddrW'((32'(u_dut.u_splice.rd_addr) +
              index) % SPLICE_DEPTH)][CellW+CellW+CellCountW-1-:CellW]));
        end
      end
    end
  end

`endif

  // Reachability, including the splice that meets the pop of a last free cell
  always_comb begin
    if (!rst) begin
      cover (grant_any && u_dut.pick != PICK_FRESH &&
          u_dut.list_count[u_dut.pop_list] == CountW'(1) && splice_take);
      cover (grant_any && u_dut.pick != PICK_FRESH &&
          u_dut.list_count[u_dut.pop_list] == CountW'(1) && splice_take &&
          u_dut.list_count[!u_dut.pop_list] == '0);
      cover (grant_any && u_dut.pick == PICK_LIST1);
      cover (grant_any && u_dut.pop_in_flight != '0 && u_dut.pick != PICK_FRESH);
      cover (splice_take && u_dut.splice_out_cells == CellCountW'(MAX_FRAME_CELLS));
      cover (allocator_cells == CountW'(Slots - IN_PLAY_HELD) && u_dut.fresh_next ==
          CountW'(CELLS) && u_dut.list_count[0] != '0 && u_dut.list_count[1] != '0);
    end
  end

endmodule
