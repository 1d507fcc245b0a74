// Assertions for the register bank of one scheduler port
module bf_sched_regs_port_chk #(
    parameter int CLASSES,
    parameter int SLOPE_W,
    parameter int SUM_W,
    parameter int SUM_LIMIT
) (
    input logic                            clk,
    input logic                            rst,
    input logic [CLASSES-1:0][SLOPE_W-1:0] idle_slope,
    input logic [  SUM_W-1:0]              slope_sum
);

  // The sum is kept by difference, so check it against a fresh one
  logic [SUM_W-1:0] slope_total;

  always_comb begin
    slope_total = '0;
    for (int c = 0; c < CLASSES; c++) begin
      slope_total = slope_total + SUM_W'(idle_slope[c]);
    end
  end

  a_slope_sum :
  assert property (@(posedge clk) disable iff (rst) slope_sum == slope_total)
  else $error("bf_sched_regs_port: slope sum %0d, idle slopes add to %0d", slope_sum, slope_total);

  a_slope_limit :
  assert property (@(posedge clk) disable iff (rst) slope_sum <= SUM_W'(SUM_LIMIT))
  else $error("bf_sched_regs_port: slope sum %0d past the limit", slope_sum);

endmodule
