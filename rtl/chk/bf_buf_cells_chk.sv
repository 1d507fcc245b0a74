// Cell ownership checks of bf_buf against a shadow of every cell
module bf_buf_cells_chk
  import bf_pkg::*;
#(
    parameter int CELLS = 256
) (
    input logic clk,
    input logic rst,
    input logic [NumCtx-1:0] alloc_grant,
    input cell_t alloc_cell,
    input logic cell_we,
    input cell_t cell_waddr,
    input logic write_first,
    input cell_t write_prev,
    input logic cell_re,
    input cell_t cell_raddr,
    input logic free_valid,
    input logic free_ready,
    input cell_t free_head,
    input logic splice_push,
    input cell_t splice_head,
    input logic [CellCountW-1:0] splice_cells,
    input logic [NumCtx-1:0] retire_valid,
    input logic drop_valid,
    input cell_t drop_cell
);

  // The status write selects the retiring context by AND-OR
  a_one_retire :
  assert property (@(posedge clk) disable iff (rst) $onehot0(retire_valid))
  else $error("bf_buf: %0d contexts retire in one cycle", $countones(retire_valid));

  // The shadow costs four bits and a pointer per cell, so it is kept only in
  // the reduced builds that simulation and the proofs use.
  localparam int ShadowLimit = 4096;

  if (CELLS <= ShadowLimit) begin : g_shadow
    logic allocated[CELLS];
    logic written[CELLS];
    logic member[CELLS];
    cell_t owner[CELLS];
    int splice_members;
    logic grant_any;

    assign grant_any = alloc_grant != '0;

    always_comb begin
      splice_members = 0;
      for (int index = 0; index < CELLS; index++) begin
        if (allocated[index] && member[index] && owner[index] == splice_head) begin
          splice_members++;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int index = 0; index < CELLS; index++) begin
          allocated[index] <= index < 2 * NumCtx;
          written[index]   <= 1'b0;
          member[index]    <= 1'b0;
        end
      end else begin
        if (grant_any) begin
          allocated[int'(alloc_cell)] <= 1'b1;
        end
        if (cell_we) begin
          written[int'(cell_waddr)] <= 1'b1;
          member[int'(cell_waddr)]  <= 1'b1;
          owner[int'(cell_waddr)]   <= write_first ? cell_waddr : owner[int'(write_prev)];
        end
        // A frame retired without a cell write owns its head all the same
        if (drop_valid) begin
          member[int'(drop_cell)] <= 1'b1;
          owner[int'(drop_cell)]  <= drop_cell;
        end
        if (splice_push) begin
          for (int index = 0; index < CELLS; index++) begin
            if (allocated[index] && member[index] && owner[index] == splice_head) begin
              allocated[index] <= 1'b0;
              written[index]   <= 1'b0;
              member[index]    <= 1'b0;
            end
          end
        end
      end
    end

    a_one_allocation :
    assert property (@(posedge clk) disable iff (rst) $onehot0(alloc_grant))
    else $error("bf_buf: more than one allocation in a cycle");

    a_no_double_allocation :
    assert property (@(posedge clk) disable iff (rst) grant_any |-> !allocated[int'(alloc_cell)])
    else $error("bf_buf: cell %0d allocated twice without a free", alloc_cell);

    a_write_allocated :
    assert property (@(posedge clk) disable iff (rst) cell_we |-> allocated[int'(cell_waddr)])
    else $error("bf_buf: write of unallocated cell %0d", cell_waddr);

    a_drop_unwritten :
    assert property (@(posedge clk) disable iff (rst)
        drop_valid |-> allocated[int'(drop_cell)] && !member[int'(drop_cell)])
    else $error("bf_buf: frame retired without a write holds cell %0d twice", drop_cell);

    a_read_written :
    assert property (@(posedge clk) disable iff (rst) cell_re |-> written[int'(cell_raddr)])
    else $error("bf_buf: read of unwritten cell %0d", cell_raddr);

    a_free_of_head :
    assert property (@(posedge clk) disable iff (rst)
        free_valid && free_ready |-> member[int'(free_head)] &&
        owner[int'(free_head)] == free_head)
    else $error("bf_buf: free of %0d, which is not the head of a retired frame", free_head);

    a_splice_whole_frame :
    assert property (@(posedge clk) disable iff (rst)
        splice_push |-> splice_members == int'(splice_cells))
    else
      $error(
          "bf_buf: frame %0d has %0d cells, status says %0d",
          splice_head,
          splice_members,
          splice_cells
      );
  end

endmodule
