// Assertions for the change queue and states of the gate list executor
module bf_gate_executor_chk
  import bf_pkg::*;
#(
    parameter int GATES = NumClasses
) (
    input logic              clk,
    input logic              rst,
    input logic [       2:0] queue_valid,
    input logic [PhcNsW-1:0] queue_first_at,
    input logic [PhcNsW-1:0] queue_second_at,
    input logic [PhcNsW-1:0] queue_third_at,
    input logic              push,
    input logic [       1:0] queue_count_after,
    input logic              pop,
    input logic              change_take,
    input logic [ GATES-1:0] gates
);

  a_queue_packed :
  assert property (@(posedge clk) disable iff (rst)
                   queue_valid == 3'b000 || queue_valid == 3'b001 || queue_valid == 3'b011 ||
                   queue_valid == 3'b111)
  else $error("bf_gate_executor: hole in the change queue");

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) push |-> queue_count_after < 2'd3)
  else $error("bf_gate_executor: change pushed into a full queue");

  a_queue_in_time_order :
  assert property (@(posedge clk) disable iff (rst)
                   (!queue_valid[1] || queue_second_at > queue_first_at) &&
                   (!queue_valid[2] || queue_third_at > queue_second_at))
  else $error("bf_gate_executor: queued changes out of time order");

  a_gates_change_shown :
  assert property (@(posedge clk) disable iff (rst) gates != $past(
      gates
  ) |-> $past(
      pop || change_take, 2
  ) || $past(
      rst, 2
  ))
  else $error("bf_gate_executor: gate states changed without a list change");

endmodule
