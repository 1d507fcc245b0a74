// Assertions for the reference count pipeline
module bf_qm_refcount_chk
  import bf_pkg::*;
#(
    parameter int QUEUE_DEPTH = 16,
    parameter int DEC_W = RefCountW + 1
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    ref_valid,
    input logic                                    ref_ready,
    input ref_update_t                             ref_update,
    input logic                                    reader_take,
    input logic                                    reader_into_set,
    input logic                                    reader_into_release,
    input logic                                    free_valid,
    input logic                                    free_ready,
    input cell_t                                   free_head,
    input logic        [$clog2(QUEUE_DEPTH+1)-1:0] queue_level,
    input logic        [                      1:0] push_count,
    input logic                                    pop,
    input logic                                    stage_valid,
    input logic        [            RefCountW-1:0] base,
    input logic        [                DEC_W-1:0] stage_dec,
    input logic                                    reaches_zero,
    input logic                                    free_push,
    input logic                                    free_push_ready
);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
                   32'(queue_level) + 32'(push_count) - 32'(pop) <= QUEUE_DEPTH)
  else $error("bf_qm_refcount: update queue overflows at level %0d", queue_level);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (rst) pop |-> queue_level != '0)
  else $error("bf_qm_refcount: pop of an empty update queue");

  a_count_not_negative :
  assert property (@(posedge clk) disable iff (rst) stage_valid |-> 32'(base) >= 32'(stage_dec))
  else $error("bf_qm_refcount: count %0d decremented by %0d", base, stage_dec);

  a_free_at_zero :
  assert property (@(posedge clk) disable iff (rst)
                   reaches_zero |-> stage_valid && 32'(base) == 32'(stage_dec))
  else $error("bf_qm_refcount: free of a head whose count is not zero");

  a_free_queue_room :
  assert property (@(posedge clk) disable iff (rst) free_push |-> free_push_ready)
  else $error("bf_qm_refcount: free queue full at a free");

  a_reader_set_alone :
  assert property (@(posedge clk) disable iff (rst)
                   reader_take && ref_update.op == REF_SET |-> !reader_into_set && !reader_into_release)
  else $error("bf_qm_refcount: reader set merged with another update");

  a_ref_held :
  assert property (@(posedge clk) disable iff (rst)
                   ref_valid && !ref_ready |=> ref_valid && $stable(
      ref_update
  ))
  else $error("bf_qm_refcount: reader update withdrawn before it was taken");

  a_free_held :
  assert property (@(posedge clk) disable iff (rst)
                   free_valid && !free_ready |=> free_valid && $stable(
      free_head
  ))
  else $error("bf_qm_refcount: free withdrawn before it was taken");

endmodule
