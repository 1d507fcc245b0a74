// Assertions for the shared planner of the stream gates
module bf_psfp_gate_planner_chk #(
    parameter int GATES = 32
) (
    input logic                     clk,
    input logic                     rst,
    input logic [        GATES-1:0] shown_next,
    input logic [        GATES-1:0] change_take,
    input logic [        GATES-1:0] flush,
    input logic [        GATES-1:0] in_flight,
    input logic                     issue,
    input logic [$clog2(GATES)-1:0] issue_gate,
    input logic                     push,
    input logic [$clog2(GATES)-1:0] push_gate
);

  // One request of every other gate and the restart, a flushed plan of the
  // same gate still in the stages, and the stages themselves
  localparam int RefillLimit = GATES + 16;

  logic [GATES-1:0] waiting;
  int unsigned waited[GATES];
  logic [GATES-1:0] late;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= '0;
      for (int g = 0; g < GATES; g++) waited[g] <= 0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        if (shown_next[g] || change_take[g]) begin
          waiting[g] <= 1'b1;
          waited[g]  <= 0;
        end else if (flush[g] || (push && push_gate == $clog2(GATES)'(g))) begin
          waiting[g] <= 1'b0;
        end else if (waiting[g]) begin
          waited[g] <= waited[g] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GATES; g++) late[g] = waiting[g] && waited[g] > RefillLimit;
  end

  a_refill_bound :
  assert property (@(posedge clk) disable iff (rst) late == '0)
  else $error("bf_psfp_gate_planner: next entry of a gate not refilled within %0d cycles", RefillLimit);

  a_issue_idle_gate :
  assert property (@(posedge clk) disable iff (rst) issue |-> !in_flight[issue_gate])
  else $error("bf_psfp_gate_planner: a gate issued twice");

  a_push_in_flight :
  assert property (@(posedge clk) disable iff (rst) push |-> in_flight[push_gate])
  else $error("bf_psfp_gate_planner: next entry for a gate without a plan");

endmodule
