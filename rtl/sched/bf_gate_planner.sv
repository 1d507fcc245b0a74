// Planner of a gate list engine: walks the operational list one entry at a
// time and pushes each change, with its time and hold time, into the
// executor's queue while there is room. Entry times and cycle ends are 64-bit
// adds split into two 32-bit stages, so a change takes about eight cycles.
module bf_gate_planner
  import bf_pkg::*;
#(
    parameter int ENTRIES = GateListEntries,
    parameter int GATES   = NumClasses
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic [               15:0] hold_advance,
    input  logic [               15:0] release_advance,
    input  logic                       flush,
    input  logic                       change_take,
    input  logic [         PhcNsW-1:0] change_time,
    input  logic [               31:0] change_interval,
    input  logic [               31:0] admin_cycle_taken,
    input  logic [  $clog2(ENTRIES):0] admin_length_taken,
    input  logic                       restart_ready,
    input  logic [         PhcNsW-1:0] restart_time,
    input  logic [               31:0] oper_cycle,
    input  logic [  $clog2(ENTRIES):0] oper_length,
    input  logic [                1:0] queue_count_after,
    input  logic [          GATES-1:0] read_states,
    input  logic [                1:0] read_operation,
    input  logic [               31:0] read_interval,
    output logic                       planner_read,
    output logic [$clog2(ENTRIES)-1:0] planner_read_index,
    output logic                       push,
    output logic [         PhcNsW-1:0] push_at,
    output logic [         PhcNsW-1:0] push_hold_at,
    output logic [          GATES-1:0] push_states,
    output logic [                1:0] push_operation,
    output logic [$clog2(ENTRIES)-1:0] push_index,
    output logic                       push_boundary
);

  localparam int IndexW = $clog2(ENTRIES);
  localparam int LengthW = IndexW + 1;
  localparam int TimeW = PhcNsW;
  localparam int Depth = 3;

  typedef struct packed {
    logic high_greater;
    logic high_equal;
    logic low_ge;
  } order_t;

  typedef enum logic [3:0] {
    PLAN_IDLE,
    PLAN_START,
    PLAN_START_HIGH,
    PLAN_ORDER,
    PLAN_DECIDE,
    PLAN_READ,
    PLAN_READ_WAIT,
    PLAN_HOLD,
    PLAN_HOLD_HIGH,
    PLAN_NEXT,
    PLAN_NEXT_HIGH
  } plan_state_e;

  plan_state_e plan_state;
  logic [IndexW:0] plan_index;
  logic [TimeW-1:0] plan_time;
  logic [TimeW-1:0] plan_cycle_end;
  logic [31:0] plan_cycle;
  logic [LengthW-1:0] plan_length;
  logic plan_boundary_next;
  logic plan_no_advance;
  logic plan_carry_time;
  logic plan_carry_end;
  order_t plan_order;
  logic [31:0] plan_interval;
  logic [15:0] plan_advance;

  // Change being planned
  logic [TimeW-1:0] plan_at;
  logic [TimeW-1:0] plan_hold_at;
  logic [GATES-1:0] plan_states;
  logic [1:0] plan_operation;
  logic [IndexW-1:0] plan_change_index;
  logic plan_boundary;

  assign planner_read = plan_state == PLAN_READ;
  assign planner_read_index = plan_boundary_next ? '0 : plan_index[IndexW-1:0];
  assign push = plan_state == PLAN_HOLD_HIGH && !flush;

  // The high word of the hold time is finished on the way into the queue
  assign push_at = plan_at;
  assign push_hold_at = {plan_hold_at[63:32] - 32'(plan_carry_time), plan_hold_at[31:0]};
  assign push_states = plan_states;
  assign push_operation = plan_operation;
  assign push_index = plan_change_index;
  assign push_boundary = plan_boundary;

  always_ff @(posedge clk) begin
    if (rst) begin
      plan_state <= PLAN_IDLE;
    end else if (flush) begin
      plan_state <= PLAN_IDLE;
      if (change_take) begin
        // The new list starts at the change: entry 1 and the cycle end
        plan_index <= (IndexW + 1)'(1);
        plan_time <= change_time;
        plan_cycle_end <= change_time;
        plan_interval <= change_interval;
        plan_cycle <= admin_cycle_taken;
        plan_length <= admin_length_taken;
        plan_boundary_next <= 1'b0;
        plan_state <= PLAN_START;
      end
    end else if (restart_ready) begin
      // After a step the list restarts with entry 0 at the restart time
      plan_cycle_end <= restart_time;
      plan_cycle <= oper_cycle;
      plan_length <= oper_length;
      plan_boundary_next <= 1'b1;
      plan_no_advance <= 1'b1;
      plan_state <= PLAN_ORDER;
    end else begin
      case (plan_state)
        PLAN_IDLE: ;

        PLAN_START: begin
          {plan_carry_time, plan_time[31:0]} <= {1'b0, plan_time[31:0]} + {1'b0, plan_interval};
          {plan_carry_end, plan_cycle_end[31:0]} <=
              {1'b0, plan_cycle_end[31:0]} + {1'b0, plan_cycle};
          plan_state <= PLAN_START_HIGH;
        end

        PLAN_START_HIGH: begin
          plan_time[63:32] <= plan_time[63:32] + 32'(plan_carry_time);
          plan_cycle_end[63:32] <= plan_cycle_end[63:32] + 32'(plan_carry_end);
          plan_no_advance <= 1'b0;
          plan_state <= PLAN_ORDER;
        end

        // Wait for room, then find whether the next entry is reached
        PLAN_ORDER: begin
          if (queue_count_after < 2'(Depth)) begin
            plan_order <= '{
                high_greater: plan_time[63:32] > plan_cycle_end[63:32],
                high_equal: plan_time[63:32] == plan_cycle_end[63:32],
                low_ge: plan_time[31:0] >= plan_cycle_end[31:0]
            };
            plan_state <= PLAN_DECIDE;
          end
        end

        PLAN_DECIDE: begin
          if (plan_order.high_greater || (plan_order.high_equal && plan_order.low_ge) ||
              plan_index >= (IndexW + 1)'(plan_length)) begin
            plan_boundary_next <= 1'b1;
          end
          plan_state <= PLAN_READ;
        end

        PLAN_READ: plan_state <= PLAN_READ_WAIT;

        PLAN_READ_WAIT: begin
          plan_at <= plan_boundary_next ? plan_cycle_end : plan_time;
          plan_states <= read_states;
          plan_operation <= read_operation;
          plan_change_index <= planner_read_index;
          plan_boundary <= plan_boundary_next;
          plan_interval <= read_interval;
          case (read_operation)
            GATE_OP_HOLD:    plan_advance <= plan_no_advance ? '0 : hold_advance;
            GATE_OP_RELEASE: plan_advance <= plan_no_advance ? '0 : release_advance;
            default:         plan_advance <= '0;
          endcase
          plan_state <= PLAN_HOLD;
        end

        PLAN_HOLD: begin
          {plan_carry_time, plan_hold_at[31:0]} <= {1'b0, plan_at[31:0]} - {17'd0, plan_advance};
          plan_hold_at[63:32] <= plan_at[63:32];
          plan_state <= PLAN_HOLD_HIGH;
        end

        // The push happens here
        PLAN_HOLD_HIGH: begin
          plan_no_advance <= 1'b0;
          if (plan_boundary_next) begin
            plan_index <= (IndexW + 1)'(1);
            plan_time <= plan_at;
            plan_cycle_end <= plan_at;
            plan_boundary_next <= 1'b0;
            plan_state <= PLAN_START;
          end else begin
            plan_index <= plan_index + 1'b1;
            plan_state <= PLAN_NEXT;
          end
        end

        PLAN_NEXT: begin
          {plan_carry_time, plan_time[31:0]} <= {1'b0, plan_time[31:0]} + {1'b0, plan_interval};
          plan_state <= PLAN_NEXT_HIGH;
        end

        PLAN_NEXT_HIGH: begin
          plan_time[63:32] <= plan_time[63:32] + 32'(plan_carry_time);
          plan_state <= PLAN_ORDER;
        end

        default: plan_state <= PLAN_IDLE;
      endcase
    end
  end

endmodule
