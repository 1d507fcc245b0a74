// Assertions for the selection terms of one port
module bf_sched_port_chk
  import bf_pkg::*;
(
    input logic                    clk,
    input logic                    rst,
    input logic   [NumClasses-1:0] overrun,
    input logic   [NumClasses-1:0] shaped,
    input logic   [NumClasses-1:0] may_start,
    input logic   [NumClasses-1:0] gates,
    input logic                    deq_valid,
    input class_t                  deq_class,
    input logic   [NumClasses-1:0] charge_blocked,
    input logic   [    PhcNsW-1:0] phc_ns,
    input logic   [  PhcFracW-1:0] phc_frac,
    input logic                    step,
    input logic   [          15:0] backlog_all,
    input logic   [          15:0] backlog_express,
    input logic   [          15:0] backlog_preemptable
);

  localparam int LookAhead = 4;
  localparam int TimeW = PhcNsW + PhcFracW;
  // 3.2 ns is not a whole number of 2^-32 ns, so the largest increment
  // at or below it is the nominal 3 + 0x33333333 / 2^32
  localparam logic [TimeW-1:0] IncrementLimit = TimeW'({32'd3, 32'h3333_3333});

  // PHC advance in each cycle. A step or set reaches phc_ns LookAhead
  // cycles after it raised step, and that cycle's advance is not a rate.
  logic [  TimeW-1:0] phc_before;
  logic               phc_before_valid;
  logic [LookAhead:1] step_line;
  logic [  TimeW-1:0] advance;
  logic               fast;

  always_ff @(posedge clk) begin
    if (rst) begin
      phc_before_valid <= 1'b0;
      step_line <= '0;
    end else begin
      phc_before_valid <= 1'b1;
      step_line <= {step_line[LookAhead-1:1], step};
    end
    phc_before <= {phc_ns, phc_frac};
  end

  assign advance = {phc_ns, phc_frac} - phc_before;
  assign fast = phc_before_valid && !step_line[LookAhead] && advance > IncrementLimit;

  // Per class, whether the PHC ran fast in a cycle after its last selection
  logic [NumClasses-1:0] fast_since_selection;

  always_ff @(posedge clk) begin
    if (rst) begin
      fast_since_selection <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (deq_valid && deq_class == class_t'(c)) begin
          fast_since_selection[c] <= 1'b0;
        end else if (fast) begin
          fast_since_selection[c] <= 1'b1;
        end
      end
    end
  end

  // The guard band test holds at 3.2 ns a cycle, so only a faster PHC can
  // let a gate close on a frame that passed it
  a_no_overrun :
  assert property (@(posedge clk) disable iff (rst) (overrun & ~fast_since_selection) == '0)
  else
    $error(
        "bf_sched_port: a frame was still being sent when its gate closed (%b), with the PHC at most 3.2 ns a cycle",
        overrun & ~fast_since_selection
    );

  a_backlog_sum :
  assert property (@(posedge clk) disable iff (rst)
                   {1'b0, backlog_all} == {1'b0, backlog_express} + {1'b0, backlog_preemptable})
  else $error("bf_sched_port: backlog sum differs from its two parts");

  a_start_gate_open :
  assert property (@(posedge clk) disable iff (rst) (may_start & ~gates) == '0)
  else $error("bf_sched_port: a class may start behind a closed gate");

  a_charge_before_next :
  assert property (@(posedge clk) disable iff (rst)
                   deq_valid |-> !(shaped[deq_class] && charge_blocked[deq_class]))
  else $error("bf_sched_port: class %0d selected before its last frame was charged", deq_class);

endmodule
