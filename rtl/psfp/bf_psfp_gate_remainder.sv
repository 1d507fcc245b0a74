// Next cycle start of a stream gate list at or after a time. From a raw PHC
// time we form T = raw + 8,192 ns and return the base time if that is at or
// after T, else T plus the pad to the next whole cycle. The remainder of
// T - base is found by restoring division, two quotient bits per cycle, so a
// job takes 40 cycles and no divider is needed.
module bf_psfp_gate_remainder
  import bf_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  logic              abort,
    input  logic              start,
    input  logic [PhcNsW-1:0] raw,
    input  logic [PhcNsW-1:0] base,
    input  logic [      31:0] cycle,
    output logic              done,
    output logic [PhcNsW-1:0] margin_time,
    output logic [PhcNsW-1:0] result
);

  localparam int TimeW = PhcNsW;
  localparam logic [31:0] ChangeMargin = 32'd8192;

  typedef enum logic [3:0] {
    REM_IDLE,
    REM_MARGIN,
    REM_MARGIN_HIGH,
    REM_DIFF,
    REM_DIFF_HIGH,
    REM_DIVIDE,
    REM_PAD,
    REM_SUM,
    REM_SUM_HIGH
  } rem_state_e;

  rem_state_e state;
  logic [TimeW-1:0] base_taken;
  logic [31:0] cycle_taken;
  logic carry;
  logic past;
  logic [TimeW-1:0] bits;
  logic [31:0] remainder;
  logic [5:0] count;
  logic [31:0] pad;
  logic [32:0] trial_high;
  logic [31:0] remainder_high;
  logic [32:0] trial_low;
  logic [31:0] remainder_low;

  // Two restoring steps in one cycle, each a 33-bit subtract
  always_comb begin
    trial_high = {remainder, bits[TimeW-1]};
    if (trial_high >= {1'b0, cycle_taken}) begin
      remainder_high = 32'(trial_high - {1'b0, cycle_taken});
    end else begin
      remainder_high = trial_high[31:0];
    end
    trial_low = {remainder_high, bits[TimeW-2]};
    if (trial_low >= {1'b0, cycle_taken}) begin
      remainder_low = 32'(trial_low - {1'b0, cycle_taken});
    end else begin
      remainder_low = trial_low[31:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state  <= REM_IDLE;
      done   <= 1'b0;
      result <= '0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state <= REM_IDLE;
      end else begin
        case (state)
          REM_IDLE: begin
            if (start) begin
              margin_time <= raw;
              base_taken <= base;
              cycle_taken <= cycle;
              state <= REM_MARGIN;
            end
          end

          REM_MARGIN: begin
            {carry, margin_time[31:0]} <= {1'b0, margin_time[31:0]} + {1'b0, ChangeMargin};
            state <= REM_MARGIN_HIGH;
          end

          REM_MARGIN_HIGH: begin
            margin_time[63:32] <= margin_time[63:32] + 32'(carry);
            state <= REM_DIFF;
          end

          // Distance from the base time, in two halves
          REM_DIFF: begin
            {carry, bits[31:0]} <= {1'b0, margin_time[31:0]} - {1'b0, base_taken[31:0]};
            state <= REM_DIFF_HIGH;
          end

          REM_DIFF_HIGH: begin
            {past, bits[63:32]} <=
                {1'b0, margin_time[63:32]} - {1'b0, base_taken[63:32]} - 33'(carry);
            remainder <= '0;
            count <= '0;
            state <= REM_DIVIDE;
          end

          // The borrow is set when the base time is still ahead
          REM_DIVIDE: begin
            if (past) begin
              state <= REM_PAD;
            end else begin
              bits <= {bits[TimeW-3:0], 2'b00};
              remainder <= remainder_low;
              count <= count + 6'd1;
              if (count == 6'(TimeW / 2 - 1)) begin
                state <= REM_PAD;
              end
            end
          end

          REM_PAD: begin
            pad   <= (remainder == '0) ? '0 : cycle_taken - remainder;
            state <= REM_SUM;
          end

          REM_SUM: begin
            if (past) begin
              result <= base_taken;
              done   <= 1'b1;
              state  <= REM_IDLE;
            end else begin
              {carry, result[31:0]} <= {1'b0, margin_time[31:0]} + {1'b0, pad};
              result[63:32] <= margin_time[63:32];
              state <= REM_SUM_HIGH;
            end
          end

          REM_SUM_HIGH: begin
            result[63:32] <= result[63:32] + 32'(carry);
            done <= 1'b1;
            state <= REM_IDLE;
          end

          default: state <= REM_IDLE;
        endcase
      end
    end
  end

endmodule
