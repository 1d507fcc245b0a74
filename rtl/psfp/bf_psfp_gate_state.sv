// Per-gate state of the stream gates: the entry shown, the prefetched next
// entry and the pending configuration change. Every gate compares its next
// entry and its change time against the look-ahead PHC in two stages, so a
// change lands in the first cycle at or after its time whatever the shared
// planner is doing. The gate swaps its lists at the change time and holds
// its state after a step until the planner gives it the restart.
module bf_psfp_gate_state
  import bf_pkg::*;
#(
    parameter int GATES = 32,
    parameter int ENTRIES = 16,
    parameter int STATE_W = 37
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic  [             PhcNsW-1:0] phc_ahead_ns,
    input  logic                              step,
    input  tick_t                             tick,
    // Arm, and the cycle time and length of the armed list a cycle later
    input  logic                              arm,
    input  logic  [        $clog2(GATES)-1:0] arm_gate,
    input  logic                              taken_load,
    input  logic  [        $clog2(GATES)-1:0] taken_gate,
    input  logic  [                     31:0] taken_cycle,
    input  logic  [      $clog2(ENTRIES):0] taken_length,
    // Change time from the sequencer
    input  logic                              change_done,
    input  logic  [        $clog2(GATES)-1:0] change_gate,
    input  logic  [             PhcNsW-1:0] change_found,
    input  logic  [             PhcNsW-1:0] change_bound,
    input  logic  [              STATE_W-1:0] change_found_states,
    input  logic  [                     31:0] change_found_interval,
    // Next entry from the planner
    input  logic                              push,
    input  logic  [        $clog2(GATES)-1:0] push_gate,
    input  logic  [             PhcNsW-1:0] push_at,
    input  logic  [              STATE_W-1:0] push_states,
    input  logic                              push_start,
    // Events
    output logic                              step_now,
    output logic  [                GATES-1:0] shown_next,
    output logic  [                GATES-1:0] change_take,
    output logic  [                GATES-1:0] flush,
    // Status
    output logic  [                GATES-1:0] pending,
    output logic  [                GATES-1:0] running,
    output logic  [                GATES-1:0] step_hold,
    output logic  [                GATES-1:0] oper_bank,
    output logic  [             PhcNsW-1:0] change_time     [GATES],
    output logic  [                     31:0] change_interval [GATES],
    output logic  [                     31:0] oper_cycle      [GATES],
    output logic  [      $clog2(ENTRIES):0] oper_length     [GATES],
    // States in the cycle of phc_ns
    output logic  [              STATE_W-1:0] shown           [GATES],
    output tick_t                             entry_tick      [GATES],
    output logic  [                GATES-1:0] entry_start
);

  localparam int LengthW = $clog2(ENTRIES) + 1;
  localparam int TimeW = PhcNsW;

  // Split 64-bit compare, a >= b
  typedef struct packed {
    logic high_greater;
    logic high_equal;
    logic low_ge;
  } order_t;

  function automatic order_t order_first(input logic [TimeW-1:0] a, input logic [TimeW-1:0] b);
    return
    '{
        high_greater: a[63:32] > b[63:32],
        high_equal: a[63:32] == b[63:32],
        low_ge: a[31:0] >= b[31:0]
    }
    ;
  endfunction

  function automatic logic order_ge(input order_t order);
    return order.high_greater || (order.high_equal && order.low_ge);
  endfunction

  // Against the PHC the high order comes from a flag instead. Between steps
  // the high word of the PHC only counts up, so a time whose high word was
  // ahead of it stays ahead until the two are equal, and every time is
  // taken again after a step.
  function automatic logic order_ge_ahead(input logic high_equal, input logic low_ge,
                                          input logic ahead);
    return (!high_equal && !ahead) || (high_equal && low_ge);
  endfunction

  logic stage_step;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage_step <= 1'b0;
      step_now   <= 1'b0;
    end else begin
      stage_step <= step;
      step_now   <= stage_step;
    end
  end

  // Next entry and change
  logic [GATES-1:0] next_valid;
  logic [TimeW-1:0] next_at[GATES];
  logic [STATE_W-1:0] next_states[GATES];
  logic [GATES-1:0] next_start;
  logic [GATES-1:0] time_valid;
  logic [TimeW-1:0] bound[GATES];
  logic [STATE_W-1:0] change_states[GATES];
  logic [31:0] cycle_taken[GATES];
  logic [LengthW-1:0] length_taken[GATES];
  logic [GATES-1:0] took_change;
  logic [GATES-1:0] took_next;

  // Compares
  // The PHC compares leave their high order bit unused
  /* verilator lint_off UNUSEDSIGNAL */
  order_t head_order[GATES];
  order_t change_order[GATES];
  /* verilator lint_on UNUSEDSIGNAL */
  order_t bound_order[GATES];
  logic [GATES-1:0] head_ahead;
  logic [GATES-1:0] change_ahead;
  logic push_ahead;
  logic change_found_ahead;
  logic [GATES-1:0] head_order_valid;
  logic [GATES-1:0] change_order_valid;
  logic [GATES-1:0] bound_order_valid;
  logic [GATES-1:0] head_hit;
  logic [GATES-1:0] change_hit;
  logic [GATES-1:0] bound_reached;
  logic [GATES-1:0] suppress;

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      logic head_suppressed;
      // A cycle start at or after the bound waits for the change instead
      head_suppressed = next_start[g] && pending[g] && time_valid[g] && bound_reached[g];
      change_take[g] = change_hit[g] && !step_now;
      suppress[g] = head_hit[g] && !step_now && !change_hit[g] && head_suppressed;
      shown_next[g] = head_hit[g] && !step_now && !change_hit[g] && !head_suppressed;
      flush[g] = step_now || change_hit[g] || suppress[g];
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GATES; g++) begin
      head_order[g]   <= order_first(phc_ahead_ns, next_at[g]);
      change_order[g] <= order_first(phc_ahead_ns, change_time[g]);
      bound_order[g]  <= order_first(next_at[g], bound[g]);
    end
  end

  // High order flags, set by one shared compare when a time is written
  assign push_ahead = push_at[63:32] > phc_ahead_ns[63:32];
  assign change_found_ahead = change_found[63:32] > phc_ahead_ns[63:32];

  always_ff @(posedge clk) begin
    if (rst) begin
      head_ahead <= '0;
      change_ahead <= '0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        if (push && push_gate == $clog2(GATES)'(g)) begin
          head_ahead[g] <= push_ahead;
        end else if (phc_ahead_ns[63:32] == next_at[g][63:32]) begin
          head_ahead[g] <= 1'b0;
        end
        if (change_done && change_gate == $clog2(GATES)'(g)) begin
          change_ahead[g] <= change_found_ahead;
        end else if (phc_ahead_ns[63:32] == change_time[g][63:32]) begin
          change_ahead[g] <= 1'b0;
        end
      end
    end
  end

  // A compare that saw the new time base of a step is dropped
  always_ff @(posedge clk) begin
    if (rst) begin
      head_order_valid <= '0;
      change_order_valid <= '0;
      bound_order_valid <= '0;
      head_hit <= '0;
      change_hit <= '0;
      bound_reached <= '0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        head_order_valid[g] <= next_valid[g] && !shown_next[g] && !flush[g];
        change_order_valid[g] <= pending[g] && time_valid[g] && !step_now && !change_hit[g];
        bound_order_valid[g] <= next_valid[g] && !shown_next[g] && !flush[g] && time_valid[g];
        head_hit[g] <= head_order_valid[g] && !stage_step && !shown_next[g] && !flush[g] &&
            order_ge_ahead(head_order[g].high_equal, head_order[g].low_ge, head_ahead[g]);
        change_hit[g] <= change_order_valid[g] && !stage_step && !change_hit[g] && !step_now &&
            order_ge_ahead(change_order[g].high_equal, change_order[g].low_ge, change_ahead[g]);
        bound_reached[g] <= bound_order_valid[g] && !shown_next[g] && !flush[g] &&
            order_ge(bound_order[g]);
      end
    end
  end

  // Next entry, flush first
  always_ff @(posedge clk) begin
    if (rst) begin
      next_valid <= '0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        if (flush[g] || shown_next[g]) begin
          next_valid[g] <= 1'b0;
        end else if (push && push_gate == $clog2(GATES)'(g)) begin
          next_valid[g] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      next_at[push_gate] <= push_at;
      next_states[push_gate] <= push_states;
      next_start[push_gate] <= push_start;
    end
  end

  // Change time and entry 0 of the new list
  always_ff @(posedge clk) begin
    if (rst) begin
      time_valid <= '0;
      for (int g = 0; g < GATES; g++) begin
        change_time[g] <= '0;
      end
    end else begin
      if (step_now) begin
        time_valid <= '0;
      end else if (change_done) begin
        time_valid[change_gate] <= 1'b1;
        change_time[change_gate] <= change_found;
      end
      if (arm) begin
        time_valid[arm_gate] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (change_done) begin
      bound[change_gate] <= change_bound;
      change_states[change_gate] <= change_found_states;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GATES; g++) begin
        change_interval[g] <= '0;
      end
    end else if (change_done) begin
      change_interval[change_gate] <= change_found_interval;
    end
  end

  // Cycle time and length taken at arm. Base time and extension stay in the
  // parameter RAM, where the change flips only the bank.
  always_ff @(posedge clk) begin
    if (taken_load) begin
      cycle_taken[taken_gate]  <= taken_cycle;
      length_taken[taken_gate] <= taken_length;
    end
  end

  // States, lists and configuration
  always_ff @(posedge clk) begin
    if (rst) begin
      pending <= '0;
      running <= '0;
      step_hold <= '0;
      oper_bank <= '0;
      took_change <= '0;
      took_next <= '0;
      for (int g = 0; g < GATES; g++) begin
        oper_cycle[g] <= '0;
        oper_length[g] <= '0;
      end
    end else begin
      took_change <= change_take;
      took_next <= shown_next;
      for (int g = 0; g < GATES; g++) begin
        if (step_now) begin
          step_hold[g] <= running[g];
        end else if (change_take[g]) begin
          oper_bank[g] <= !oper_bank[g];
          oper_cycle[g] <= cycle_taken[g];
          oper_length[g] <= length_taken[g];
          running[g] <= 1'b1;
          pending[g] <= 1'b0;
          step_hold[g] <= 1'b0;
        end else if (shown_next[g]) begin
          step_hold[g] <= 1'b0;
        end
      end
      if (arm) begin
        pending[arm_gate] <= 1'b1;
      end
    end
  end

  // Output register and entry start. The states are taken one cycle after
  // the event, which is safe because neither the next entry nor entry 0 of a
  // change can be written again that soon.
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GATES; g++) begin
        shown[g] <= '0;
        entry_tick[g] <= '0;
      end
      entry_start <= '0;
    end else begin
      entry_start <= took_change | took_next;
      for (int g = 0; g < GATES; g++) begin
        if (took_change[g]) begin
          shown[g] <= change_states[g];
        end else if (took_next[g]) begin
          shown[g] <= next_states[g];
        end
        if (took_change[g] || took_next[g]) begin
          entry_tick[g] <= tick + 1'b1;
        end
      end
    end
  end

endmodule
