// Gate control list engine: one list of gate states that change at PHC times.
// A planner walks the operational list one entry at a time and queues the
// next three changes, and the executor compares the first of them with the
// look-ahead PHC, so every change shows in the first cycle at or after its
// time. A sequencer finds the change time of an armed configuration change,
// and the restart time after a phase step, with a bit-serial remainder.
module bf_gate_engine
  import bf_pkg::*;
#(
    parameter int ENTRIES = GateListEntries,
    parameter int GATES = NumClasses,
    parameter logic [GATES-1:0] IDLE_STATES = '1
) (
    input  logic                        clk,
    input  logic                        rst,
    // Time base
    input  logic  [         PhcNsW-1:0] phc_ns,
    input  logic  [         PhcNsW-1:0] phc_ahead_ns,
    input  logic                        step,
    input  tick_t                       tick,
    // Administrative parameters, sampled at arm
    input  logic  [         PhcNsW-1:0] admin_base,
    input  logic  [               31:0] admin_cycle,
    input  logic  [               31:0] admin_extension,
    input  logic  [  $clog2(ENTRIES):0] admin_length,
    input  logic  [               15:0] hold_advance,
    input  logic  [               15:0] release_advance,
    input  logic                        arm,
    // List access
    input  logic                        list_write,
    input  logic  [$clog2(ENTRIES)-1:0] list_write_index,
    input  logic  [          GATES-1:0] list_write_states,
    input  logic  [                1:0] list_write_operation,
    input  logic  [               31:0] list_write_interval,
    input  logic                        list_read,
    input  logic                        list_read_oper,
    input  logic  [$clog2(ENTRIES)-1:0] list_read_index,
    output logic                        list_read_done,
    output logic  [          GATES-1:0] list_read_states,
    output logic  [                1:0] list_read_operation,
    output logic  [               31:0] list_read_interval,
    // Status
    output logic                        pending,
    output logic                        time_valid,
    output logic                        running,
    output logic                        step_hold,
    output logic  [         PhcNsW-1:0] change_time,
    output logic  [         PhcNsW-1:0] oper_base,
    output logic  [               31:0] oper_cycle,
    output logic  [               31:0] oper_extension,
    output logic  [  $clog2(ENTRIES):0] oper_length,
    output logic                        change_error,
    output logic  [$clog2(ENTRIES)-1:0] entry_index,
    // Gates in the cycle of phc_ns
    output logic  [          GATES-1:0] gates,
    output logic                        hold,
    output logic  [          GATES-1:0] prev_gates,
    output tick_t                       change_tick,
    output tick_t                       entry_tick,
    output logic  [   GateHorizonW-1:0] horizon             [GATES]
);

  localparam int IndexW = $clog2(ENTRIES);
  localparam int LengthW = IndexW + 1;
  localparam int TimeW = PhcNsW;
  localparam int Depth = 3;
  localparam int EntryW = GATES + 2 + 32;
  localparam logic [31:0] ChangeMargin = 32'd8192;
  localparam logic [GateHorizonW-1:0] HorizonMax = '1;

  typedef struct packed {
    logic [GATES-1:0] states;
    logic [1:0] operation;
    logic [31:0] interval;
  } list_entry_t;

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

  // ---------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------

  logic oper_bank;
  logic [TimeW-1:0] admin_base_taken;
  logic [31:0] admin_cycle_taken;
  logic [31:0] admin_extension_taken;
  logic [LengthW-1:0] admin_length_taken;
  logic [TimeW-1:0] extend_bound;
  list_entry_t change_entry;
  logic extended;

  change_t queue[Depth];
  logic [Depth-1:0] queue_valid;

  logic [GATES-1:0] current_states;
  logic current_hold;
  logic [IndexW-1:0] current_index;
  logic current_started;
  logic head_hold_done;

  // Executor events of this cycle
  logic head_hit;
  logic hold_hit;
  logic change_hit;
  logic change_take;
  logic step_now;
  logic suppress;
  logic pop;
  logic flush;
  logic push;
  change_t push_change;

  // ---------------------------------------------------------------------
  // List RAM, two banks
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    READER_NONE      = 2'd0,
    READER_PLANNER   = 2'd1,
    READER_SEQUENCER = 2'd2,
    READER_HOST      = 2'd3
  } reader_e;

  logic ram_read;
  logic [IndexW:0] ram_read_address;
  logic [EntryW-1:0] ram_read_data;
  list_entry_t ram_entry;
  reader_e read_owner;
  logic planner_read;
  logic [IndexW-1:0] planner_read_index;
  logic sequencer_read;
  logic host_read_busy;

  bf_ram_1r1w #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(EntryW)
  ) u_list (
      .clk  (clk),
      .we   (list_write),
      .waddr({!oper_bank, list_write_index}),
      .wdata({list_write_states, list_write_operation, list_write_interval}),
      .re   (ram_read),
      .raddr(ram_read_address),
      .rdata(ram_read_data)
  );

  assign ram_entry = ram_read_data;

  // Planner first, then the sequencer, then the host
  always_comb begin
    ram_read = 1'b1;
    ram_read_address = {oper_bank, planner_read_index};
    if (planner_read) begin
      ram_read_address = {oper_bank, planner_read_index};
    end else if (sequencer_read) begin
      ram_read_address = {!oper_bank, IndexW'(0)};
    end else if (list_read && !host_read_busy) begin
      ram_read_address = {list_read_oper ? oper_bank : !oper_bank, list_read_index};
    end else begin
      ram_read = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_owner <= READER_NONE;
      host_read_busy <= 1'b0;
    end else begin
      if (planner_read) begin
        read_owner <= READER_PLANNER;
      end else if (sequencer_read) begin
        read_owner <= READER_SEQUENCER;
      end else if (list_read && !host_read_busy) begin
        read_owner <= READER_HOST;
      end else begin
        read_owner <= READER_NONE;
      end
      // The request stays high in the cycle of its done pulse
      host_read_busy <= list_read && !host_read_busy && !planner_read && !sequencer_read;
    end
  end

  assign list_read_done = read_owner == READER_HOST;
  assign list_read_states = ram_entry.states;
  assign list_read_operation = ram_entry.operation;
  assign list_read_interval = ram_entry.interval;

  // ---------------------------------------------------------------------
  // Sequencer: change time and restart time
  // ---------------------------------------------------------------------

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_MARGIN,
    SEQ_MARGIN_HIGH,
    SEQ_DIFF,
    SEQ_DIFF_HIGH,
    SEQ_DIVIDE,
    SEQ_PAD,
    SEQ_SUM,
    SEQ_SUM_HIGH,
    SEQ_BOUND,
    SEQ_BOUND_HIGH,
    SEQ_BOUND_ORDER,
    SEQ_BOUND_PICK,
    SEQ_READ,
    SEQ_READ_WAIT
  } seq_state_e;

  seq_state_e seq_state;
  logic restart_wanted;
  logic change_wanted;
  logic seq_restart;
  logic [TimeW-1:0] restart_raw;
  logic [TimeW-1:0] change_raw;
  logic [TimeW-1:0] seq_t0;
  logic [TimeW-1:0] seq_base;
  logic [31:0] seq_cycle;
  logic seq_carry;
  logic seq_past;
  logic [TimeW-1:0] seq_bits;
  logic [31:0] seq_remainder;
  logic [6:0] seq_count;
  logic [31:0] seq_pad;
  logic [TimeW-1:0] seq_result;
  logic [TimeW-1:0] seq_bound;
  logic seq_bound_wrapped;
  order_t seq_order;
  logic [32:0] seq_trial;
  logic restart_ready;
  logic [TimeW-1:0] restart_time;
  logic [TimeW-1:0] step_time;

  assign sequencer_read = seq_state == SEQ_READ;
  assign seq_trial = {seq_remainder, seq_bits[TimeW-1]};

  always_ff @(posedge clk) begin
    if (step) begin
      step_time <= phc_ahead_ns;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      seq_state <= SEQ_IDLE;
      restart_wanted <= 1'b0;
      change_wanted <= 1'b0;
      seq_restart <= 1'b0;
      time_valid <= 1'b0;
      restart_ready <= 1'b0;
    end else begin
      restart_ready <= 1'b0;

      if (step_now) begin
        // A step starts over with the new time base
        seq_state <= SEQ_IDLE;
        restart_wanted <= running;
        change_wanted <= pending || arm;
        restart_raw <= step_time;
        change_raw <= step_time;
        time_valid <= 1'b0;
      end else begin
        if (arm) begin
          change_wanted <= 1'b1;
          change_raw <= phc_ns;
          time_valid <= 1'b0;
        end

        case (seq_state)
          SEQ_IDLE: begin
            if (restart_wanted) begin
              seq_restart <= 1'b1;
              restart_wanted <= 1'b0;
              seq_t0 <= restart_raw;
              seq_state <= SEQ_MARGIN;
            end else if (change_wanted && !arm) begin
              seq_restart <= 1'b0;
              change_wanted <= 1'b0;
              seq_t0 <= change_raw;
              seq_state <= SEQ_MARGIN;
            end
          end

          SEQ_MARGIN: begin
            {seq_carry, seq_t0[31:0]} <= {1'b0, seq_t0[31:0]} + {1'b0, ChangeMargin};
            seq_base <= seq_restart ? oper_base : admin_base_taken;
            seq_cycle <= seq_restart ? oper_cycle : admin_cycle_taken;
            seq_state <= SEQ_MARGIN_HIGH;
          end

          SEQ_MARGIN_HIGH: begin
            seq_t0[63:32] <= seq_t0[63:32] + 32'(seq_carry);
            seq_state <= SEQ_DIFF;
          end

          // Difference to the base time, in two halves
          SEQ_DIFF: begin
            {seq_carry, seq_bits[31:0]} <= {1'b0, seq_t0[31:0]} - {1'b0, seq_base[31:0]};
            seq_state <= SEQ_DIFF_HIGH;
          end

          SEQ_DIFF_HIGH: begin
            {seq_past, seq_bits[63:32]} <=
                {1'b0, seq_t0[63:32]} - {1'b0, seq_base[63:32]} - 33'(seq_carry);
            seq_remainder <= '0;
            seq_count <= '0;
            seq_state <= SEQ_DIVIDE;
          end

          // Restoring remainder, one bit per cycle. seq_past is the borrow,
          // so it is set when the base time is still ahead of T0.
          SEQ_DIVIDE: begin
            if (seq_past) begin
              seq_state <= SEQ_PAD;
            end else begin
              seq_bits <= {seq_bits[TimeW-2:0], 1'b0};
              if (seq_trial >= {1'b0, seq_cycle}) begin
                seq_remainder <= 32'(seq_trial - {1'b0, seq_cycle});
              end else begin
                seq_remainder <= seq_trial[31:0];
              end
              seq_count <= seq_count + 7'd1;
              if (seq_count == 7'(TimeW - 1)) begin
                seq_state <= SEQ_PAD;
              end
            end
          end

          SEQ_PAD: begin
            seq_pad   <= (seq_remainder == '0) ? '0 : seq_cycle - seq_remainder;
            seq_state <= SEQ_SUM;
          end

          SEQ_SUM: begin
            if (seq_past) begin
              seq_result <= seq_base;
              seq_state <= seq_restart ? SEQ_IDLE : SEQ_BOUND;
              restart_ready <= seq_restart;
            end else begin
              {seq_carry, seq_result[31:0]} <= {1'b0, seq_t0[31:0]} + {1'b0, seq_pad};
              seq_result[63:32] <= seq_t0[63:32];
              seq_state <= SEQ_SUM_HIGH;
            end
          end

          SEQ_SUM_HIGH: begin
            seq_result[63:32] <= seq_result[63:32] + 32'(seq_carry);
            seq_state <= seq_restart ? SEQ_IDLE : SEQ_BOUND;
            restart_ready <= seq_restart;
          end

          // Earliest cycle end that is extended: max(C - extension, T0),
          // with the extension of the running list
          SEQ_BOUND: begin
            {seq_carry, seq_bound[31:0]} <= {1'b0, seq_result[31:0]} - {1'b0, oper_extension};
            seq_state <= SEQ_BOUND_HIGH;
          end

          SEQ_BOUND_HIGH: begin
            {seq_bound_wrapped, seq_bound[63:32]} <= {1'b0, seq_result[63:32]} - 33'(seq_carry);
            seq_state <= SEQ_BOUND_ORDER;
          end

          SEQ_BOUND_ORDER: begin
            seq_order <= order_first(seq_bound, seq_t0);
            seq_state <= SEQ_BOUND_PICK;
          end

          SEQ_BOUND_PICK: begin
            if (seq_bound_wrapped || !order_ge(seq_order)) begin
              seq_bound <= seq_t0;
            end
            seq_state <= SEQ_READ;
          end

          SEQ_READ: begin
            if (!planner_read) begin
              seq_state <= SEQ_READ_WAIT;
            end
          end

          SEQ_READ_WAIT: begin
            if (read_owner == READER_SEQUENCER) begin
              time_valid <= !change_wanted && !arm;
              seq_state  <= SEQ_IDLE;
            end
          end

          default: seq_state <= SEQ_IDLE;
        endcase
      end
    end
  end

  assign restart_time = seq_result;

  always_ff @(posedge clk) begin
    if (rst) begin
      change_time <= '0;
    end else if (seq_state == SEQ_READ_WAIT && read_owner == READER_SEQUENCER) begin
      change_time <= seq_result;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_state == SEQ_READ_WAIT && read_owner == READER_SEQUENCER) begin
      change_entry <= ram_entry;
      extend_bound <= seq_bound;
    end
  end

  // ---------------------------------------------------------------------
  // Planner
  // ---------------------------------------------------------------------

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
  change_t plan_change;
  logic [31:0] plan_interval;
  logic [15:0] plan_advance;
  logic [1:0] queue_count;
  logic [1:0] queue_count_after;

  always_comb begin
    queue_count = '0;
    for (int k = 0; k < Depth; k++) begin
      queue_count = queue_count + 2'(queue_valid[k]);
    end
    queue_count_after = queue_count - 2'(pop);
  end

  assign planner_read = plan_state == PLAN_READ;
  assign planner_read_index = plan_boundary_next ? '0 : plan_index[IndexW-1:0];
  assign push = plan_state == PLAN_HOLD_HIGH && !flush;

  always_comb begin
    push_change = plan_change;
    push_change.hold_at[63:32] = plan_change.hold_at[63:32] - 32'(plan_carry_time);
  end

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
        plan_interval <= change_entry.interval;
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
            plan_order <= order_first(plan_time, plan_cycle_end);
            plan_state <= PLAN_DECIDE;
          end
        end

        PLAN_DECIDE: begin
          if (order_ge(plan_order) || plan_index >= (IndexW + 1)'(plan_length)) begin
            plan_boundary_next <= 1'b1;
          end
          plan_state <= PLAN_READ;
        end

        PLAN_READ: plan_state <= PLAN_READ_WAIT;

        PLAN_READ_WAIT: begin
          plan_change.at <= plan_boundary_next ? plan_cycle_end : plan_time;
          plan_change.states <= ram_entry.states;
          plan_change.operation <= ram_entry.operation;
          plan_change.index <= planner_read_index;
          plan_change.boundary <= plan_boundary_next;
          plan_interval <= ram_entry.interval;
          case (ram_entry.operation)
            GATE_OP_HOLD:    plan_advance <= plan_no_advance ? '0 : hold_advance;
            GATE_OP_RELEASE: plan_advance <= plan_no_advance ? '0 : release_advance;
            default:         plan_advance <= '0;
          endcase
          plan_state <= PLAN_HOLD;
        end

        PLAN_HOLD: begin
          {plan_carry_time, plan_change.hold_at[31:0]} <=
              {1'b0, plan_change.at[31:0]} - {17'd0, plan_advance};
          plan_change.hold_at[63:32] <= plan_change.at[63:32];
          plan_state <= PLAN_HOLD_HIGH;
        end

        // The push happens here, with the high word finished on the way
        PLAN_HOLD_HIGH: begin
          plan_no_advance <= 1'b0;
          if (plan_boundary_next) begin
            plan_index <= (IndexW + 1)'(1);
            plan_time <= plan_change.at;
            plan_cycle_end <= plan_change.at;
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

  // ---------------------------------------------------------------------
  // Executor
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

  // Queue of planned changes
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
        queue[queue_count_after] <= push_change;
        queue_valid[queue_count_after] <= 1'b1;
      end
    end
  end

  // States, hold and configuration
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
        current_states <= change_entry.states;
        current_hold <= hold_of(change_entry.operation, current_hold);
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

  always_ff @(posedge clk) begin
    if (arm) begin
      admin_base_taken <= admin_base;
      admin_cycle_taken <= admin_cycle;
      admin_extension_taken <= admin_extension;
      admin_length_taken <= admin_length;
    end
  end

  assign entry_index = current_index;

  // Output register and history
  always_ff @(posedge clk) begin
    if (rst) begin
      gates <= IDLE_STATES;
      hold <= 1'b0;
      prev_gates <= IDLE_STATES;
      change_tick <= '0;
      entry_tick <= '0;
    end else begin
      gates <= current_states;
      hold  <= current_hold;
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

  // A change shown in this cycle's hit is no longer ahead
  logic [GATES-1:0] next_closes;
  logic next_known;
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
