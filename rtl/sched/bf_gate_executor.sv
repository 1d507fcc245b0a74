// Executor of a gate list engine: holds the queue of planned changes and
// shows each one in the first cycle whose PHC is at or after its time. We
// compare against the look-ahead PHC in two stages, so a hit two cycles early
// lands exactly. It also swaps the lists at the change time, holds the states
// after a step, and gives the guard band its horizon per gate.
module bf_gate_executor
  import bf_pkg::*;
#(
    parameter int ENTRIES = GateListEntries,
    parameter int GATES = NumClasses,
    parameter logic [GATES-1:0] IDLE_STATES = '1
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic  [         PhcNsW-1:0] phc_ahead_ns,
    input  logic                        step,
    input  tick_t                       tick,
    input  logic                        arm,
    input  logic                        time_valid,
    input  logic  [         PhcNsW-1:0] change_time,
    input  logic  [          GATES-1:0] change_states,
    input  logic  [                1:0] change_operation,
    input  logic  [         PhcNsW-1:0] extend_bound,
    input  logic  [         PhcNsW-1:0] admin_base_taken,
    input  logic  [               31:0] admin_cycle_taken,
    input  logic  [               31:0] admin_extension_taken,
    input  logic  [  $clog2(ENTRIES):0] admin_length_taken,
    input  logic                        push,
    input  logic  [         PhcNsW-1:0] push_at,
    input  logic  [         PhcNsW-1:0] push_hold_at,
    input  logic  [          GATES-1:0] push_states,
    input  logic  [                1:0] push_operation,
    input  logic  [$clog2(ENTRIES)-1:0] push_index,
    input  logic                        push_boundary,
    output logic  [                1:0] queue_count_after,
    output logic                        flush,
    output logic                        change_take,
    output logic                        step_now,
    output logic                        oper_bank,
    output logic                        pending,
    output logic                        running,
    output logic                        step_hold,
    output logic  [         PhcNsW-1:0] oper_base,
    output logic  [               31:0] oper_cycle,
    output logic  [               31:0] oper_extension,
    output logic  [  $clog2(ENTRIES):0] oper_length,
    output logic                        change_error,
    output logic  [$clog2(ENTRIES)-1:0] entry_index,
    output logic  [          GATES-1:0] gates,
    output logic                        hold,
    output logic  [          GATES-1:0] prev_gates,
    output tick_t                       change_tick,
    output tick_t                       entry_tick,
    output logic  [   GateHorizonW-1:0] horizon              [GATES]
);

  localparam int IndexW = $clog2(ENTRIES);
  localparam int TimeW = PhcNsW;
  localparam int Depth = 3;
  localparam logic [GateHorizonW-1:0] HorizonMax = '1;

  typedef struct packed {
    logic [TimeW-1:0] at;
    logic [TimeW-1:0] hold_at;
    logic [GATES-1:0] states;
    logic [1:0] operation;
    logic [IndexW-1:0] index;
    logic boundary;
  } change_t;

  // Split 64-bit compare, a >= b: high order, high equality and low order
  // in the first stage, combined in the second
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

  function automatic logic hold_of(input logic [1:0] operation, input logic current);
    case (operation)
      GATE_OP_HOLD:    return 1'b1;
      GATE_OP_RELEASE: return 1'b0;
      default:         return current;
    endcase
  endfunction

  change_t queue[Depth];
  logic [Depth-1:0] queue_valid;
  logic [1:0] queue_count;

  logic [GATES-1:0] current_states;
  logic current_hold;
  logic [IndexW-1:0] current_index;
  logic current_started;
  logic head_hold_done;
  logic extended;

  logic pop;
  logic head_hit;
  logic hold_hit;
  logic change_hit;
  logic suppress;

  always_comb begin
    queue_count = '0;
    for (int k = 0; k < Depth; k++) begin
      queue_count = queue_count + 2'(queue_valid[k]);
    end
    queue_count_after = queue_count - 2'(pop);
  end

  // ---------------------------------------------------------------------
  // Compares
  // ---------------------------------------------------------------------

  order_t head_order;
  order_t hold_order;
  order_t change_order;
  order_t bound_order;
  logic   head_order_valid;
  logic   change_order_valid;
  logic   bound_order_valid;
  logic   bound_reached;
  logic   stage_step;
  logic   step_delayed;
  logic   head_suppressed;
  logic   hold_suppressed;

  // First compare stage, then the hits of the second
  always_ff @(posedge clk) begin
    head_order   <= order_first(phc_ahead_ns, queue[0].at);
    hold_order   <= order_first(phc_ahead_ns, queue[0].hold_at);
    change_order <= order_first(phc_ahead_ns, change_time);
    bound_order  <= order_first(queue[0].at, extend_bound);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_order_valid <= 1'b0;
      change_order_valid <= 1'b0;
      bound_order_valid <= 1'b0;
      stage_step <= 1'b0;
      step_delayed <= 1'b0;
      head_hit <= 1'b0;
      hold_hit <= 1'b0;
      change_hit <= 1'b0;
      bound_reached <= 1'b0;
    end else begin
      head_order_valid <= queue_valid[0] && !pop && !flush;
      change_order_valid <= pending && time_valid && !step_now && !change_hit;
      bound_order_valid <= queue_valid[0] && !pop && !flush && time_valid;
      stage_step <= step;
      step_delayed <= stage_step;

      // A compare that saw the new time base of a step is dropped
      head_hit <= head_order_valid && !stage_step && !pop && !flush && order_ge(head_order);
      hold_hit <= head_order_valid && !stage_step && !pop && !flush && !head_hold_done && order_ge(
          hold_order
      );
      change_hit <= change_order_valid && !stage_step && !change_hit && !step_now && order_ge(
          change_order
      );
      bound_reached <= bound_order_valid && !pop && !flush && order_ge(bound_order);
    end
  end

  assign step_now = step_delayed;

  // A cycle end at or after the bound is not started while a change waits
  assign head_suppressed = queue[0].boundary && pending && time_valid && bound_reached;
  assign hold_suppressed = head_suppressed;

  assign change_take = change_hit && !step_now;
  assign suppress = head_hit && !step_now && !change_hit && head_suppressed;
  assign pop = head_hit && !step_now && !change_hit && !head_suppressed;
  assign flush = step_now || change_hit || suppress;

  // ---------------------------------------------------------------------
  // Queue of planned changes
  // ---------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_valid <= '0;
    end else if (flush) begin
      queue_valid <= '0;
    end else begin
      if (pop) begin
        for (int k = 0; k < Depth - 1; k++) begin
          queue[k] <= queue[k+1];
          queue_valid[k] <= queue_valid[k+1];
        end
        queue_valid[Depth-1] <= 1'b0;
      end
      if (push) begin
        queue[queue_count_after] <= '{
            at: push_at,
            hold_at: push_hold_at,
            states: push_states,
            operation: push_operation,
            index: push_index,
            boundary: push_boundary
        };
        queue_valid[queue_count_after] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // States, hold and configuration
  // ---------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst) begin
      current_states <= IDLE_STATES;
      current_hold <= 1'b0;
      current_index <= '0;
      current_started <= 1'b0;
      head_hold_done <= 1'b0;
      running <= 1'b0;
      pending <= 1'b0;
      step_hold <= 1'b0;
      extended <= 1'b0;
      oper_bank <= 1'b0;
      oper_base <= '0;
      oper_cycle <= '0;
      oper_extension <= '0;
      oper_length <= '0;
      change_error <= 1'b0;
    end else begin
      change_error <= 1'b0;
      current_started <= change_take || pop;

      if (step_now) begin
        step_hold <= running;
        extended <= 1'b0;
        change_error <= pending;
      end else if (change_take) begin
        current_states <= change_states;
        current_hold <= hold_of(change_operation, current_hold);
        current_index <= '0;
        oper_bank <= !oper_bank;
        oper_base <= admin_base_taken;
        oper_cycle <= admin_cycle_taken;
        oper_extension <= admin_extension_taken;
        oper_length <= admin_length_taken;
        running <= 1'b1;
        pending <= 1'b0;
        extended <= 1'b0;
        step_hold <= 1'b0;
      end else if (suppress) begin
        extended <= 1'b1;
      end else if (pop) begin
        current_states <= queue[0].states;
        current_index  <= queue[0].index;
        if (!head_hold_done) begin
          current_hold <= hold_of(queue[0].operation, current_hold);
        end
        step_hold <= 1'b0;
      end else if (hold_hit && !hold_suppressed) begin
        current_hold <= hold_of(queue[0].operation, current_hold);
      end

      if (pop || flush) begin
        head_hold_done <= 1'b0;
      end else if (hold_hit) begin
        head_hold_done <= 1'b1;
      end

      if (arm) begin
        pending <= 1'b1;
      end
    end
  end

  // Output register and history
  always_ff @(posedge clk) begin
    if (rst) begin
      gates <= IDLE_STATES;
      hold <= 1'b0;
      entry_index <= '0;
      prev_gates <= IDLE_STATES;
      change_tick <= '0;
      entry_tick <= '0;
    end else begin
      gates <= current_states;
      hold <= current_hold;
      entry_index <= current_index;
      if (current_states != gates) begin
        prev_gates  <= gates;
        change_tick <= tick + 1'b1;
      end
      // Also a restart of the same entry, which changes no state
      if (current_started) begin
        entry_tick <= tick + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Horizon
  // ---------------------------------------------------------------------

  // Differences to the queued changes and to the change time, from the
  // look-ahead of two cycles before, so they belong to t(n+2) in cycle n.
  // They shift with the queue.
  typedef struct packed {
    logic [31:0] low;
    logic [31:0] high;
    logic borrow;
    logic high_borrow;
    logic valid;
  } difference_t;

  difference_t queue_difference[Depth];
  difference_t change_difference;
  logic [GateHorizonW-1:0] queue_left[Depth];
  logic [Depth-1:0] queue_left_valid;
  logic [GateHorizonW-1:0] change_left;
  logic change_left_valid;

  function automatic difference_t difference_first(input logic [TimeW-1:0] at,
                                                   input logic [TimeW-1:0] now, input logic valid);
    difference_t result;
    {result.borrow, result.low} = {1'b0, at[31:0]} - {1'b0, now[31:0]};
    {result.high_borrow, result.high} = {1'b0, at[63:32]} - {1'b0, now[63:32]};
    result.valid = valid;
    return result;
  endfunction

  // Zero once passed, saturated far ahead
  // Times compare unsigned, as in the hit compares
  function automatic logic [GateHorizonW-1:0] difference_left(
      input logic [31:0] low, input logic [31:0] high, input logic borrow, input logic high_borrow);
    logic [31:0] high_final;
    high_final = high - 32'(borrow);
    if (high_borrow || (high == '0 && borrow)) begin
      return '0;
    end else if (high_final != '0 || low[31:GateHorizonW] != '0) begin
      return HorizonMax;
    end else begin
      return low[GateHorizonW-1:0];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < Depth; k++) begin
        queue_difference[k].valid <= 1'b0;
        queue_left_valid[k] <= 1'b0;
      end
      change_difference.valid <= 1'b0;
      change_left_valid <= 1'b0;
    end else begin
      for (int k = 0; k < Depth; k++) begin
        if (pop) begin
          if (k < Depth - 1) begin
            queue_difference[k] <= difference_first(
                queue[k+1].at, phc_ahead_ns, queue_valid[k+1] && !flush
            );
            queue_left[k] <= difference_left(
                queue_difference[k+1].low,
                queue_difference[k+1].high,
                queue_difference[k+1].borrow,
                queue_difference[k+1].high_borrow
            );
            queue_left_valid[k] <= queue_difference[k+1].valid && !flush;
          end else begin
            queue_difference[k].valid <= 1'b0;
            queue_left_valid[k] <= 1'b0;
          end
        end else begin
          queue_difference[k] <= difference_first(
              queue[k].at, phc_ahead_ns, queue_valid[k] && !flush
          );
          queue_left[k] <= difference_left(
              queue_difference[k].low,
              queue_difference[k].high,
              queue_difference[k].borrow,
              queue_difference[k].high_borrow
          );
          queue_left_valid[k] <= queue_difference[k].valid && !flush;
        end
      end
      change_difference <= difference_first(
          change_time, phc_ahead_ns, time_valid && pending && !step_now
      );
      change_left <= difference_left(
          change_difference.low,
          change_difference.high,
          change_difference.borrow,
          change_difference.high_borrow
      );
      change_left_valid <= change_difference.valid && time_valid && pending && !step_now;
    end
  end

  // Queued times at or after the extension bound, in the same two stages
  // as the differences. A cycle end there is extended while the change
  // waits, so the planner's entries behind it never show and the change
  // after it is C. Only the first two can be the next change.
  order_t queue_bound_order[Depth];
  logic [Depth-2:0] queue_beyond;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Depth; k++) begin
      if (pop) begin
        if (k < Depth - 1) begin
          queue_bound_order[k] <= order_first(queue[k+1].at, extend_bound);
          queue_beyond[k] <= order_ge(queue_bound_order[k+1]);
        end
      end else begin
        queue_bound_order[k] <= order_first(queue[k].at, extend_bound);
        if (k < Depth - 1) begin
          queue_beyond[k] <= order_ge(queue_bound_order[k]);
        end
      end
    end
  end

  // A change shown in this cycle's hit is no longer ahead
  logic [GATES-1:0] next_closes;
  logic next_known;
  logic next_extended;
  logic after_known;
  logic [GateHorizonW-1:0] next_left;
  logic [GateHorizonW-1:0] after_left;

  always_comb begin
    if (pop) begin
      next_known  = queue_valid[1] && queue_left_valid[1];
      after_known = queue_valid[2] && queue_left_valid[2];
      next_closes = ~queue[1].states;
      next_left   = queue_left[1];
      after_left  = queue_left[2];
    end else begin
      next_known  = queue_valid[0] && queue_left_valid[0];
      after_known = queue_valid[1] && queue_left_valid[1];
      next_closes = ~queue[0].states;
      next_left   = queue_left[0];
      after_left  = queue_left[1];
    end
  end

  assign next_extended = pop ? queue[1].boundary && queue_beyond[1] :
      queue[0].boundary && queue_beyond[0];

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      if (!running && !pending && !arm) begin
        horizon[g] = HorizonMax;
      end else if (arm || (pending && !change_left_valid)) begin
        horizon[g] = '0;
      end else begin
        if (!running || extended || suppress) begin
          horizon[g] = HorizonMax;
        end else if (flush) begin
          horizon[g] = '0;
        end else if (next_known && next_closes[g]) begin
          horizon[g] = next_left;
        end else if (next_known && pending && next_extended) begin
          // Cut to the change time below
          horizon[g] = HorizonMax;
        end else if (next_known && after_known) begin
          horizon[g] = after_left;
        end else begin
          horizon[g] = '0;
        end
        if (pending && change_left < horizon[g]) begin
          horizon[g] = change_left;
        end
      end
    end
  end

endmodule
