// Assertions for the gate list engine
module bf_gate_engine_chk (
    input logic clk,
    input logic rst,
    input logic arm,
    input logic pending,
    input logic list_read,
    input logic list_read_done
);

  a_arm_not_pending :
  assert property (@(posedge clk) disable iff (rst) arm |-> !pending)
  else $error("bf_gate_engine: armed while a change is pending");

  a_read_requested :
  assert property (@(posedge clk) disable iff (rst) list_read_done |-> list_read)
  else $error("bf_gate_engine: read answer without a request");

endmodule
