// Assertions for the change history of bf_psfp_gates
module bf_psfp_gates_chk
  import bf_pkg::*;
#(
    parameter int GATES  = 32,
    parameter int DEPTH  = 12,
    parameter int TICK_W = 16,
    parameter int VIEW_W = 6
) (
    input logic                           clk,
    input logic                           rst,
    input tick_t                          tick,
    input tick_t                          probe_tick,
    input logic                           check_valid,
    input logic  [TICK_W-1:0]             history_tick[GATES][DEPTH],
    input logic  [ DEPTH-1:0]             history_old [GATES],
    input logic  [VIEW_W-1:0]             history_view[GATES][DEPTH],
    input logic  [ GATES-1:0][VIEW_W-1:0] arrival
);

  // The sweep visits every gate once in GATES cycles
  localparam logic [TICK_W-1:0] AgeLimit = TICK_W'((1 << (TICK_W - 2)) + GATES);

  logic [GATES-1:0] too_old;
  logic [GATES-1:0] out_of_order;

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      too_old[g] = 1'b0;
      out_of_order[g] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        logic [TICK_W-1:0] age;
        age = tick[TICK_W-1:0] - history_tick[g][k];
        if (!history_old[g][k] && age > AgeLimit) begin
          too_old[g] = 1'b1;
        end
        if (k > 0) begin
          logic [TICK_W-1:0] step;
          step = history_tick[g][k-1] - history_tick[g][k];
          if (!history_old[g][k] && (history_old[g][k-1] || step[TICK_W-1])) begin
            out_of_order[g] = 1'b1;
          end
        end
      end
    end
  end

  // A change that is not old is young enough for the 16-bit compare
  a_history_age :
  assert property (@(posedge clk) disable iff (rst) too_old == '0)
  else $error("bf_psfp_gates: a change older than the sweep bound is not marked old");

  // Changes are kept newest first, and only the oldest ones are old
  a_history_order :
  assert property (@(posedge clk) disable iff (rst) out_of_order == '0)
  else $error("bf_psfp_gates: change history out of order");

  // Whole lookup in the cycle the beat enters, the way a single-cycle design
  // would do it, against the split lookup one cycle later
  localparam tick_t RecentAge = tick_t'(1) << (TICK_W - 2);

  logic [GATES-1:0][VIEW_W-1:0] expected;
  logic probe_past;

  always_ff @(posedge clk) begin
    probe_past <= probe_tick != tick;
    for (int g = 0; g < GATES; g++) begin
      logic [VIEW_W-1:0] seen;
      seen = history_view[g][DEPTH-1];
      if (tick - probe_tick < RecentAge) begin
        for (int k = DEPTH - 1; k >= 0; k--) begin
          logic [TICK_W-1:0] distance;
          distance = probe_tick[TICK_W-1:0] - history_tick[g][k];
          if (history_old[g][k] || !distance[TICK_W-1]) begin
            seen = history_view[g][k];
          end
        end
      end
      expected[g] <= seen;
    end
  end

  // A capture in the cycle the beat enters also sees a change recorded at that
  // edge, which a single-cycle lookup misses, so only earlier captures are
  // compared. Every frame in the pipeline has one.
  a_split_lookup :
  assert property (@(posedge clk) disable iff (rst) check_valid && probe_past |-> arrival == expected)
  else $error("bf_psfp_gates: split history lookup differs from the single-cycle lookup");

endmodule
