// PHC accumulator, look-ahead delay line and local tick.
// We accumulate the time at the look-ahead point in three 32-bit lanes whose
// carries are registered, so lane k runs k cycles behind lane 0 and the
// aligned value comes out of short delay registers without a correcting add.
// The PHC is the look-ahead value delayed by LOOK_AHEAD cycles, so rate trims,
// steps and sets reach both copies in the same way, LOOK_AHEAD cycles apart.
module bf_time_phc
  import bf_pkg::*;
#(
    parameter int LOOK_AHEAD = 4,
    parameter int INC_NS_W   = 4
) (
    input  logic                 clk,
    input  logic                 rst,
    // Commands from the register window, one at a time
    input  logic                 inc_write,
    input  logic  [INC_NS_W-1:0] inc_ns,
    input  logic  [PhcFracW-1:0] inc_frac,
    input  logic                 step_write,
    input  logic  [  PhcNsW-1:0] step_delta,
    input  logic                 set_write,
    input  logic  [  PhcNsW-1:0] set_ns,
    input  logic  [PhcFracW-1:0] set_frac,
    output logic                 busy,
    // Time base
    output logic  [  PhcNsW-1:0] phc_ns,
    output logic  [PhcFracW-1:0] phc_frac,
    output logic  [  PhcNsW-1:0] phc_ahead_ns,
    output tick_t                tick,
    output tick_t                tick_gray,
    output logic                 step,
    output logic                 landing,
    // Increment in use, for interpolation
    output logic  [INC_NS_W-1:0] inc_ns_used,
    output logic  [PhcFracW-1:0] inc_frac_used
);

  localparam int LaneW = 32;
  localparam int AccW = 3 * LaneW;

  // Reset state
  localparam logic [AccW-1:0] IncReset = {32'd0, 32'd3, 32'h3333_3333};

  // The lanes reset to the skewed image of a PHC that reads 0 in the first
  // cycle after reset, so the count runs evenly from that cycle on.
  function automatic logic [AccW-1:0] reset_time(input int cycles);
    return AccW'(cycles) * IncReset;
  endfunction

  function automatic logic carry_of(input logic [LaneW-1:0] a, input logic [LaneW-1:0] b,
                                    input logic carry_in);
    logic [LaneW:0] sum;
    sum = {1'b0, a} + {1'b0, b} + (LaneW + 1)'(carry_in);
    return sum[LaneW];
  endfunction

  localparam int Lane0Age = LOOK_AHEAD + 2;
  localparam logic [AccW-1:0] Time0 = reset_time(Lane0Age);
  localparam logic [AccW-1:0] Time1 = reset_time(Lane0Age - 1);
  localparam logic [AccW-1:0] Time2 = reset_time(Lane0Age - 2);
  localparam logic Carry0Reset = carry_of(Time1[31:0], IncReset[31:0], 1'b0);
  localparam logic Carry1Reset = carry_of(
      Time2[63:32], IncReset[63:32], carry_of(Time2[31:0], IncReset[31:0], 1'b0)
  );

  // Command kinds in the skew pipeline
  typedef enum logic [1:0] {
    CMD_NONE = 2'd0,
    CMD_INC  = 2'd1,
    CMD_STEP = 2'd2,
    CMD_SET  = 2'd3
  } cmd_e;

  localparam int CmdStages = 6;

  cmd_e                 cmd            [ CmdStages];
  logic  [  PhcNsW-1:0] cmd_ns;
  logic  [PhcFracW-1:0] cmd_frac;
  logic  [INC_NS_W-1:0] cmd_inc_ns;
  logic  [   LaneW-1:0] step_low;
  logic                 step_low_carry;
  logic  [   LaneW-1:0] step_high;

  // Lanes and increments in use
  logic  [   LaneW-1:0] lane0;
  logic  [   LaneW-1:0] lane1;
  logic  [   LaneW-1:0] lane2;
  logic                 carry0;
  logic                 carry1;
  logic  [   LaneW-1:0] lane0_d1;
  logic  [   LaneW-1:0] lane0_d2;
  logic  [   LaneW-1:0] lane1_d1;
  logic  [PhcFracW-1:0] inc_frac_lane0;
  logic  [INC_NS_W-1:0] inc_ns_lane1;
  logic  [    AccW-1:0] ahead_line     [LOOK_AHEAD];

  tick_t                tick_next;

  // Command capture and step precompute
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < CmdStages; k++) begin
        cmd[k] <= CMD_NONE;
      end
    end else begin
      if (set_write) begin
        cmd[0] <= CMD_SET;
      end else if (step_write) begin
        cmd[0] <= CMD_STEP;
      end else if (inc_write) begin
        cmd[0] <= CMD_INC;
      end else begin
        cmd[0] <= CMD_NONE;
      end
      for (int k = 1; k < CmdStages; k++) begin
        cmd[k] <= cmd[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_write) begin
      cmd_ns   <= set_ns;
      cmd_frac <= set_frac;
    end else if (step_write) begin
      cmd_ns <= step_delta;
    end else if (inc_write) begin
      cmd_inc_ns <= inc_ns;
      cmd_frac   <= inc_frac;
    end
  end

  // A step adds delta plus the increment in lanes 1 and 2. The sum is split
  // over two cycles before the step reaches lane 1.
  always_ff @(posedge clk) begin
    {step_low_carry, step_low} <= {1'b0, cmd_ns[31:0]} + (LaneW + 1)'(inc_ns_lane1);
    step_high <= cmd_ns[63:32] + LaneW'(step_low_carry);
  end

  assign busy = (cmd[0] != CMD_NONE) || (cmd[1] != CMD_NONE) || (cmd[2] != CMD_NONE) ||
      (cmd[3] != CMD_NONE) || (cmd[4] != CMD_NONE) || (cmd[5] != CMD_NONE);

  // Increments, lane 1 one cycle after lane 0
  always_ff @(posedge clk) begin
    if (rst) begin
      inc_frac_lane0 <= IncReset[31:0];
      inc_ns_lane1   <= INC_NS_W'(IncReset[63:32]);
    end else begin
      if (cmd[1] == CMD_INC) begin
        inc_frac_lane0 <= cmd_frac;
      end
      if (cmd[2] == CMD_INC) begin
        inc_ns_lane1 <= cmd_inc_ns;
      end
    end
  end

  // Lanes
  always_ff @(posedge clk) begin
    if (rst) begin
      lane0  <= Time0[31:0];
      carry0 <= Carry0Reset;
      lane1  <= Time1[63:32];
      carry1 <= Carry1Reset;
      lane2  <= Time2[95:64];
    end else begin
      if (cmd[2] == CMD_SET) begin
        lane0  <= cmd_frac;
        carry0 <= 1'b0;
      end else begin
        {carry0, lane0} <= {1'b0, lane0} + {1'b0, inc_frac_lane0};
      end

      if (cmd[3] == CMD_SET) begin
        lane1  <= cmd_ns[31:0];
        carry1 <= 1'b0;
      end else if (cmd[3] == CMD_STEP) begin
        {carry1, lane1} <= {1'b0, lane1} + {1'b0, step_low} + (LaneW + 1)'(carry0);
      end else begin
        {carry1, lane1} <= {1'b0, lane1} + (LaneW + 1)'(inc_ns_lane1) + (LaneW + 1)'(carry0);
      end

      if (cmd[4] == CMD_SET) begin
        lane2 <= cmd_ns[63:32];
      end else if (cmd[4] == CMD_STEP) begin
        lane2 <= lane2 + step_high + LaneW'(carry1);
      end else begin
        lane2 <= lane2 + LaneW'(carry1);
      end
    end
  end

  // Alignment and look-ahead delay line
  always_ff @(posedge clk) begin
    if (rst) begin
      lane0_d1 <= Time1[31:0];
      lane0_d2 <= Time2[31:0];
      lane1_d1 <= Time2[63:32];
      for (int k = 0; k < LOOK_AHEAD; k++) begin
        ahead_line[k] <= reset_time(LOOK_AHEAD - 1 - k);
      end
    end else begin
      lane0_d1 <= lane0;
      lane0_d2 <= lane0_d1;
      lane1_d1 <= lane1;
      ahead_line[0] <= {lane2, lane1_d1, lane0_d2};
      for (int k = 1; k < LOOK_AHEAD; k++) begin
        ahead_line[k] <= ahead_line[k-1];
      end
    end
  end

  assign phc_ahead_ns = {lane2, lane1_d1};
  assign inc_ns_used = inc_ns_lane1;
  assign inc_frac_used = inc_frac_lane0;
  assign phc_ns = ahead_line[LOOK_AHEAD-1][AccW-1:PhcFracW];
  assign phc_frac = ahead_line[LOOK_AHEAD-1][PhcFracW-1:0];

  // The pulse marks the cycle in which the look-ahead first shows the new time
  always_ff @(posedge clk) begin
    if (rst) begin
      step <= 1'b0;
    end else begin
      step <= (cmd[4] == CMD_STEP) || (cmd[4] == CMD_SET);
    end
  end

  // First cycle in which phc_ns shows a command of any kind
  logic [LOOK_AHEAD:0] land_line;

  always_ff @(posedge clk) begin
    if (rst) begin
      land_line <= '0;
    end else begin
      land_line <= {land_line[LOOK_AHEAD-1:0], cmd[4] != CMD_NONE};
    end
  end

  assign landing   = land_line[LOOK_AHEAD];

  // Local tick and its Gray code, both registered
  assign tick_next = tick + 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      tick      <= '0;
      tick_gray <= '0;
    end else begin
      tick      <= tick_next;
      tick_gray <= tick_next ^ (tick_next >> 1);
    end
  end

endmodule
