// Assertions for the selection terms of one port
module bf_sched_port_chk
  import bf_pkg::*;
(
    input logic                      clk,
    input logic                      rst,
    input logic   [  NumClasses-1:0] overrun,
    input logic   [  NumClasses-1:0] shaped,
    input logic                      deq_valid,
    input class_t                    deq_class,
    input logic   [  NumClasses-1:0] charge_blocked,
    input logic   [      PhcNsW-1:0] phc_ns,
    input logic   [    PhcFracW-1:0] phc_frac,
    input logic                      step,
    input logic   [            15:0] backlog_all,
    input logic   [            15:0] backlog_express,
    input logic   [            15:0] backlog_preemptable,
    input logic   [  NumClasses-1:0] preemptable_classes,
    input logic   [            11:0] guard              [NumClasses],
    input logic   [GateHorizonW-1:0] horizon_held       [NumClasses],
    input logic                      running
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

  // The test compares against phc_ns in whole nanoseconds, so a frame that
  // met it exactly (0.8 ns x (B + W) = H - t(n)) can see its close up to
  // 0.2 ns early in real time. Such a frame may be counted at any rate. The
  // operands are those of the registered fit test, one cycle ahead of its use.
  logic [NumClasses-1:0] exact;
  logic [NumClasses-1:0] exact_at_selection;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      logic [23:0] need;
      need = 24'(preemptable_classes[c] ? backlog_all : backlog_express) + 24'(guard[c]);
      exact[c] <= (need << 2) == 24'(horizon_held[c]) * 24'd5;
    end
  end

  // Per class, whether the PHC ran fast in a cycle after its last selection,
  // and whether the port stopped since then
  logic [NumClasses-1:0] fast_since_selection;
  logic [NumClasses-1:0] stopped_since_selection;

  always_ff @(posedge clk) begin
    if (rst) begin
      fast_since_selection <= '0;
      exact_at_selection <= '0;
      stopped_since_selection <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        if (deq_valid && deq_class == class_t'(c)) begin
          fast_since_selection[c] <= 1'b0;
          exact_at_selection[c] <= exact[c];
          stopped_since_selection[c] <= 1'b0;
        end else begin
          if (fast) fast_since_selection[c] <= 1'b1;
          if (!running) stopped_since_selection[c] <= 1'b1;
        end
      end
    end
  end

  // The guard band test holds at 3.2 ns a cycle, so only a faster PHC, an
  // exact fit or a stop of the port can let a gate close on a frame that
  // passed it
  a_no_overrun :
  assert property (@(posedge clk) disable iff (rst)
                   (overrun & ~fast_since_selection & ~exact_at_selection &
                    ~stopped_since_selection) == '0)
  else
    $error(
        "bf_sched_port: overrun counted at 3.2 ns a cycle without an exact fit (%b)",
        overrun & ~fast_since_selection & ~exact_at_selection & ~stopped_since_selection
    );

  a_stopped :
  assert property (@(posedge clk) disable iff (rst) deq_valid |-> running)
  else $error("bf_sched_port: selection while the port is stopped");

  a_backlog_sum :
  assert property (@(posedge clk) disable iff (rst)
                   {1'b0, backlog_all} == {1'b0, backlog_express} + {1'b0, backlog_preemptable})
  else $error("bf_sched_port: backlog sum differs from its two parts");

  // The backlog adds saturate rather than wrap. Saturation is not an error,
  // because copies that their reader discards as bad still count.
  c_backlog_saturated :
  cover property (@(posedge clk) disable iff (rst)
                  backlog_all == '1 || backlog_express == '1 || backlog_preemptable == '1);

  a_charge_before_next :
  assert property (@(posedge clk) disable iff (rst)
                   deq_valid |-> !(shaped[deq_class] && charge_blocked[deq_class]))
  else $error("bf_sched_port: class %0d selected before its last frame was charged", deq_class);

endmodule
