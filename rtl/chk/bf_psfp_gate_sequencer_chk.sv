// Assertions for the change and restart times of the stream gates
module bf_psfp_gate_sequencer_chk
  import bf_pkg::*;
#(
    parameter int GATES = 32
) (
    input logic                     clk,
    input logic                     rst,
    input logic [       PhcNsW-1:0] phc_ahead_ns,
    input logic                     step_now,
    input logic [        GATES-1:0] pending,
    input logic                     change_done,
    input logic [$clog2(GATES)-1:0] change_gate,
    input logic [       PhcNsW-1:0] change_time,
    input logic                     restart_valid,
    input logic [       PhcNsW-1:0] restart_time
);

  // Every job must end before the time it found, which lies at least 8,192 ns
  // after its arm or step, also when all gates wait for the shared units
  a_change_in_time :
  assert property (@(posedge clk) disable iff (rst) change_done && !step_now |->
      pending[change_gate] && change_time > phc_ahead_ns)
  else $error("bf_psfp_gate_sequencer: change time of gate %0d found too late", change_gate);

  a_restart_in_time :
  assert property (@(posedge clk) disable iff (rst) restart_valid && !step_now |->
      restart_time > phc_ahead_ns)
  else $error("bf_psfp_gate_sequencer: restart time found too late");

endmodule
