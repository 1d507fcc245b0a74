// Change time and restart time of a gate list engine. We bring a base time in
// the past forward with a restoring remainder, one quotient bit per cycle, so
// no divider is needed. An armed change also gets the earliest cycle end of
// the running list that is extended instead of started, and entry 0 of the
// administrative bank.
module bf_gate_sequencer
  import bf_pkg::*;
#(
    parameter int ENTRIES = GateListEntries,
    parameter int GATES   = NumClasses
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic [       PhcNsW-1:0] phc_ns,
    input  logic [       PhcNsW-1:0] phc_ahead_ns,
    input  logic                     step,
    input  logic                     step_now,
    input  logic [       PhcNsW-1:0] admin_base,
    input  logic [             31:0] admin_cycle,
    input  logic [             31:0] admin_extension,
    input  logic [$clog2(ENTRIES):0] admin_length,
    input  logic                     arm,
    input  logic                     pending,
    input  logic                     running,
    input  logic [       PhcNsW-1:0] oper_base,
    input  logic [             31:0] oper_cycle,
    input  logic [             31:0] oper_extension,
    input  logic                     planner_read,
    input  logic                     read_answer,
    input  logic [        GATES-1:0] read_states,
    input  logic [              1:0] read_operation,
    input  logic [             31:0] read_interval,
    output logic                     sequencer_read,
    output logic [       PhcNsW-1:0] admin_base_taken,
    output logic [             31:0] admin_cycle_taken,
    output logic [             31:0] admin_extension_taken,
    output logic [$clog2(ENTRIES):0] admin_length_taken,
    output logic                     time_valid,
    output logic [       PhcNsW-1:0] change_time,
    output logic [        GATES-1:0] change_states,
    output logic [              1:0] change_operation,
    output logic [             31:0] change_interval,
    output logic [       PhcNsW-1:0] extend_bound,
    output logic                     restart_ready,
    output logic [       PhcNsW-1:0] restart_time
);

  localparam int TimeW = PhcNsW;
  localparam logic [31:0] ChangeMargin = 32'd8192;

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
  logic bound_high_greater;
  logic bound_high_equal;
  logic bound_low_ge;
  logic [32:0] seq_trial;
  logic [TimeW-1:0] step_time;

  assign sequencer_read = seq_state == SEQ_READ;
  assign seq_trial = {seq_remainder, seq_bits[TimeW-1]};

  // Administrative parameters
  always_ff @(posedge clk) begin
    if (arm) begin
      admin_base_taken <= admin_base;
      admin_cycle_taken <= admin_cycle;
      admin_extension_taken <= admin_extension;
      admin_length_taken <= admin_length;
    end
  end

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
            bound_high_greater <= seq_bound[63:32] > seq_t0[63:32];
            bound_high_equal <= seq_bound[63:32] == seq_t0[63:32];
            bound_low_ge <= seq_bound[31:0] >= seq_t0[31:0];
            seq_state <= SEQ_BOUND_PICK;
          end

          SEQ_BOUND_PICK: begin
            if (seq_bound_wrapped ||
                !(bound_high_greater || (bound_high_equal && bound_low_ge))) begin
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
            if (read_answer) begin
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
    end else if (seq_state == SEQ_READ_WAIT && read_answer) begin
      change_time <= seq_result;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_state == SEQ_READ_WAIT && read_answer) begin
      change_states <= read_states;
      change_operation <= read_operation;
      change_interval <= read_interval;
      extend_bound <= seq_bound;
    end
  end

endmodule
