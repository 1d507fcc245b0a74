// Allocator properties of the proofs, against an owner per cell
module bf_buf_alloc_formal_sva
  import bf_pkg::*;
#(
    parameter int CELLS = 256,
    parameter int SPLICE_DEPTH = 8
) (
    // Without the shadow, in builds above the limit below, no port is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   clk,
    input logic                   rst,
    input logic  [    NumCtx-1:0] request,
    input logic  [    NumCtx-1:0] grant,
    input cell_t                  grant_cell,
    input logic                   chain_we,
    input cell_t                  chain_addr,
    input cell_t                  chain_data,
    input logic                   free_valid,
    input logic                   free_ready,
    input cell_t                  free_head,
    input logic                   status_grant,
    input logic  [      CtxW-1:0] cells_taken,
    input logic  [       CellW:0] cells_in_use,
    input logic  [       CellW:0] fresh_next,
    input logic  [       CellW:0] list_count0,
    input logic  [       CellW:0] list_count1,
    input logic                   read_push,
    input cell_t                  read_head,
    input logic  [CellCountW-1:0] read_cells,
    input logic                   splice_take,
    input cell_t                  splice_head
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int ShadowLimit = 4096;
  localparam int CountW = CellW + 1;
  localparam int WaitW = 8;
  localparam int SpliceBound = SPLICE_DEPTH + 5;

  typedef enum logic [1:0] {
    OWN_ALLOC,
    OWN_OUT,
    OWN_FREEING
  } own_e;

  if (CELLS <= ShadowLimit) begin : g_shadow
    own_e own[CELLS];
    logic linked[CELLS];
    cell_t head_of[CELLS];
    logic read_done[CELLS];
    logic [WaitW-1:0] splice_wait[CELLS];
    logic [CountW-1:0] allocator_cells;
    logic [CountW-1:0] frame_cells;
    logic overdue;
    logic grant_any;
    logic free_take;
    logic progress;
    int read_members;
    logic request_before;
    logic free_cell_before;
    logic grant_before;

    assign grant_any = grant != '0;
    assign free_take = free_valid && free_ready;
    assign progress  = status_grant && !chain_we;

    // Cells of the frame whose status was just read
    always_comb begin
      read_members = 0;
      for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
        if (own[cell_index] == OWN_FREEING && !read_done[cell_index] &&
            head_of[cell_index] == read_head) begin
          read_members++;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        allocator_cells <= CountW'(CELLS - 2 * NumCtx);
        frame_cells <= '0;
        overdue <= 1'b0;
      end else begin
        allocator_cells <= allocator_cells - CountW'(grant_any) + CountW'(splice_take ? count_frame(
            splice_head
        ) : 0);
        frame_cells <= frame_cells + CountW'(cells_taken) - CountW'(read_push ? read_members : 0);
      end
      for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
        if (rst) begin
          own[cell_index] <= (cell_index < 2 * NumCtx) ? OWN_OUT : OWN_ALLOC;
          linked[cell_index] <= 1'b0;
          read_done[cell_index] <= 1'b0;
          splice_wait[cell_index] <= '0;
        end else begin
          if (grant_any && grant_cell == cell_t'(cell_index)) begin
            own[cell_index] <= OWN_OUT;
            linked[cell_index] <= 1'b0;
          end
          if (chain_we && chain_data == cell_t'(cell_index)) begin
            linked[cell_index] <= 1'b1;
            head_of[cell_index] <= linked[int'(chain_addr)] ? head_of[int'(chain_addr)] : chain_addr;
          end
          if (free_take && own[cell_index] == OWN_OUT &&
              (free_head == cell_t'(cell_index) ||
               (linked[cell_index] && head_of[cell_index] == free_head))) begin
            own[cell_index] <= OWN_FREEING;
            head_of[cell_index] <= free_head;
            read_done[cell_index] <= 1'b0;
          end
          if (read_push && own[cell_index] == OWN_FREEING && head_of[cell_index] == read_head) begin
            read_done[cell_index] <= 1'b1;
          end
          if (splice_take && own[cell_index] == OWN_FREEING &&
              head_of[cell_index] == splice_head) begin
            own[cell_index] <= OWN_ALLOC;
            linked[cell_index] <= 1'b0;
          end
          if (own[cell_index] == OWN_FREEING && head_of[cell_index] == cell_t'(cell_index) &&
              !(splice_take && splice_head == cell_t'(cell_index))) begin
            splice_wait[cell_index] <= splice_wait[cell_index] + WaitW'(progress);
            if (32'(splice_wait[cell_index]) + 32'(progress) > SpliceBound) begin
              overdue <= 1'b1;
            end
          end else begin
            splice_wait[cell_index] <= '0;
          end
        end
      end
    end

    function automatic int count_frame(cell_t head);
      int members;
      members = 0;
      for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
        if (own[cell_index] == OWN_FREEING && head_of[cell_index] == head) begin
          members++;
        end
      end
      return members;
    endfunction

    always_ff @(posedge clk) begin
      if (rst) begin
        request_before <= 1'b0;
      end else begin
        request_before <= request != '0;
      end
      free_cell_before <= allocator_cells != '0;
      grant_before <= grant_any;
    end

    a_grant_free_cell :
    assert property (@(posedge clk) disable iff (rst)
        grant_any |-> int'(grant_cell) < CELLS && own[int'(grant_cell)] == OWN_ALLOC)
    else $error("bf_buf_alloc: cell %0d handed out while it is not free", grant_cell);

    a_free_count_exact :
    assert property (@(posedge clk) disable iff (rst)
        CountW'(CELLS) - fresh_next + list_count0 + list_count1 == allocator_cells)
    else $error("bf_buf_alloc: free count differs from the %0d free cells", allocator_cells);

    a_in_use_exact :
    assert property (@(posedge clk) disable iff (rst) cells_in_use == frame_cells)
    else $error("bf_buf_alloc: cells in use %0d, frames hold %0d", cells_in_use, frame_cells);

    a_free_of_held_frame :
    assert property (@(posedge clk) disable iff (rst)
        free_take |-> int'(free_head) < CELLS && own[int'(free_head)] == OWN_OUT)
    else $error("bf_buf_alloc: free of %0d, which is not the head of a held frame", free_head);

    a_read_whole_frame :
    assert property (@(posedge clk) disable iff (rst)
        read_push |-> int'(read_head) < CELLS && own[int'(read_head)] == OWN_FREEING &&
        !read_done[int'(read_head)] && read_members == int'(read_cells))
    else
      $error(
          "bf_buf_alloc: frame %0d has %0d cells, status says %0d",
          read_head,
          read_members,
          read_cells
      );

    a_splice_once :
    assert property (@(posedge clk) disable iff (rst)
        splice_take |-> int'(splice_head) < CELLS && own[int'(splice_head)] == OWN_FREEING &&
        read_done[int'(splice_head)])
    else $error("bf_buf_alloc: splice of %0d, which is not a freed frame", splice_head);

    a_spliced_in_time :
    assert property (@(posedge clk) disable iff (rst) !overdue)
    else $error("bf_buf_alloc: a freed frame was not spliced within %0d cycles", SpliceBound);

    a_no_stall :
    assert property (@(posedge clk) disable iff (rst)
        request_before && request != '0 && free_cell_before && !grant_before |-> grant_any)
    else $error("bf_buf_alloc: request refused two cycles running with a free cell");
  end

endmodule

bind bf_buf_alloc bf_buf_alloc_formal_sva #(
    .CELLS       (CELLS),
    .SPLICE_DEPTH(SPLICE_DEPTH)
) u_formal_sva (
    .clk         (clk),
    .rst         (rst),
    .request     (request),
    .grant       (grant),
    .grant_cell  (grant_cell),
    .chain_we    (chain_we),
    .chain_addr  (chain_addr),
    .chain_data  (chain_data),
    .free_valid  (free_valid),
    .free_ready  (free_ready),
    .free_head   (free_head),
    .status_grant(status_grant),
    .cells_taken (cells_taken),
    .cells_in_use(cells_in_use),
    .fresh_next  (fresh_next),
    .list_count0 (list_count[0]),
    .list_count1 (list_count[1]),
    .read_push   (read_in_flight),
    .read_head   (read_head),
    .read_cells  (freed_cells),
    .splice_take (splice_take),
    .splice_head (splice_out_head)
);
