// Reference count properties of the proofs, against a count per head
module bf_qm_refcount_formal_sva
  import bf_pkg::*;
#(
    parameter int CELLS = 256,
    parameter int QUEUE_DEPTH = 16,
    parameter int FREE_DEPTH = 8,
    parameter int DEC_W = RefCountW + 1
) (
    // Without the shadow, in builds above the limit below, no port is read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk,
    input logic                        rst,
    input logic                        set_valid,
    input cell_t                       set_head,
    input logic        [RefCountW-1:0] set_value,
    input logic                        release_valid,
    input cell_t                       release_head,
    input logic                        ref_valid,
    input logic                        ref_ready,
    input ref_update_t                 ref_update,
    input logic                        free_valid,
    input logic                        free_ready,
    input cell_t                       free_head,
    input logic                        stage_valid,
    input cell_t                       stage_head,
    input logic        [    DEC_W-1:0] stage_result,
    input logic                        reaches_zero,
    input logic                        free_push,
    input logic                        free_push_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The shadow costs about twenty bits per head and a loop over all heads
  // every cycle, so it is kept only in the reduced builds.
  localparam int ShadowLimit = 4096;
  localparam int PendingW = $clog2(QUEUE_DEPTH + 4) + 1;
  localparam int WaitW = 8;
  localparam int FreeBound = 4 * (QUEUE_DEPTH + FREE_DEPTH + 2);

  if (CELLS <= ShadowLimit) begin : g_shadow
    logic live[CELLS];
    logic [DEC_W-1:0] shadow[CELLS];
    logic [PendingW-1:0] pending[CELLS];
    logic [WaitW-1:0] wait_cycles[CELLS];
    logic overdue;
    logic ref_take;
    logic free_take;

    assign ref_take  = ref_valid && ref_ready;
    assign free_take = free_valid && free_ready;

    always_ff @(posedge clk) begin
      if (rst) begin
        overdue <= 1'b0;
      end
      for (int head = 0; head < CELLS; head++) begin
        logic set_here;
        logic release_here;
        logic take_here;
        logic free_here;
        logic [DEC_W-1:0] base;
        set_here = set_valid && set_head == cell_t'(head);
        release_here = release_valid && release_head == cell_t'(head);
        take_here = ref_take && ref_update.head == cell_t'(head) && ref_update.op == REF_DECREMENT;
        free_here = free_take && free_head == cell_t'(head);
        base = set_here ? DEC_W'(set_value) : shadow[head];
        if (rst) begin
          live[head] <= 1'b0;
          shadow[head] <= '0;
          pending[head] <= '0;
          wait_cycles[head] <= '0;
        end else begin
          if (set_here) begin
            live[head] <= 1'b1;
          end else if (free_here) begin
            live[head] <= 1'b0;
          end
          shadow[head] <= base - DEC_W'(release_here) - (take_here ? DEC_W'(ref_update.value) : '0);
          pending[head] <= pending[head] + PendingW'(set_here || release_here || take_here) -
              PendingW'(stage_valid && stage_head == cell_t'(head));
          if (live[head] && shadow[head] == '0 && !free_here) begin
            wait_cycles[head] <= wait_cycles[head] + WaitW'(free_ready);
            if (32'(wait_cycles[head]) + 32'(free_ready) > FreeBound) begin
              overdue <= 1'b1;
            end
          end else begin
            wait_cycles[head] <= '0;
          end
        end
      end
    end

    a_free_live_zero :
    assert property (@(posedge clk) disable iff (rst)
        free_valid |-> int'(free_head) < CELLS && live[int'(free_head)] &&
        shadow[int'(free_head)] == '0 && pending[int'(free_head)] == '0)
    else $error("bf_qm_refcount: free of head %0d, which is not at zero or not live", free_head);

    a_last_update_exact :
    assert property (@(posedge clk) disable iff (rst)
        stage_valid && int'(stage_head) < CELLS && pending[int'(stage_head)] == PendingW'(1) |->
        stage_result == shadow[int'(stage_head)])
    else
      $error(
          "bf_qm_refcount: head %0d counts %0d, shadow %0d",
          stage_head,
          stage_result,
          shadow[int'(stage_head)]
      );

    a_zero_at_last_update :
    assert property (@(posedge clk) disable iff (rst)
        reaches_zero |-> int'(stage_head) < CELLS && pending[int'(stage_head)] == PendingW'(1))
    else $error("bf_qm_refcount: head %0d reaches zero before its last update", stage_head);

    a_free_push_room :
    assert property (@(posedge clk) disable iff (rst) free_push |-> free_push_ready)
    else $error("bf_qm_refcount: free queue full at a free");

    a_freed_in_time :
    assert property (@(posedge clk) disable iff (rst) !overdue)
    else $error("bf_qm_refcount: a head at zero was not freed within %0d cycles", FreeBound);
  end

endmodule

bind bf_qm_refcount bf_qm_refcount_formal_sva #(
    .CELLS      (CELLS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FREE_DEPTH (FREE_DEPTH),
    .DEC_W      (DecW)
) u_formal_sva (
    .clk            (clk),
    .rst            (rst),
    .set_valid      (set_valid),
    .set_head       (set_head),
    .set_value      (set_value),
    .release_valid  (release_valid),
    .release_head   (release_head),
    .ref_valid      (ref_valid),
    .ref_ready      (ref_ready),
    .ref_update     (ref_update),
    .free_valid     (free_valid),
    .free_ready     (free_ready),
    .free_head      (free_head),
    .stage_valid    (modify_valid),
    .stage_head     (modify_update.head),
    .stage_result   (result),
    .reaches_zero   (reaches_zero),
    .free_push      (write_free),
    .free_push_ready(free_push_ready)
);
