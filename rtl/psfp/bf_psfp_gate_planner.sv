// Shared planner of the stream gates. When a gate shows its prefetched entry,
// takes a configuration change or restarts after a step, we work out the
// entry after it in a seven-stage pipeline that takes one gate per cycle,
// lowest gate first. The plan RAM keeps, per gate, the start of the entry
// that follows the one prefetched, its index and the end of its cycle.
module bf_psfp_gate_planner
  import bf_pkg::*;
#(
    parameter int GATES = 32,
    parameter int ENTRIES = 16,
    parameter int STATE_W = 37
) (
    input  logic                                  clk,
    input  logic                                  rst,
    // Gate events
    input  logic  [                    GATES-1:0] shown_next,
    input  logic  [                    GATES-1:0] change_take,
    input  logic  [                    GATES-1:0] flush,
    input  logic  [                    GATES-1:0] step_hold,
    // Restart after a step
    input  logic                                  restart_valid,
    input  logic  [            $clog2(GATES)-1:0] restart_gate,
    input  logic  [                 PhcNsW-1:0] restart_time,
    output logic                                  restart_accept,
    // Gate parameters
    input  logic  [                 PhcNsW-1:0] change_time     [GATES],
    input  logic  [                         31:0] change_interval [GATES],
    input  logic  [                         31:0] oper_cycle      [GATES],
    input  logic  [          $clog2(ENTRIES):0] oper_length     [GATES],
    input  logic  [                    GATES-1:0] oper_bank,
    // List writes
    input  logic                                  list_write,
    input  logic  [$clog2(2*GATES*ENTRIES)-1:0] list_write_address,
    input  logic  [               STATE_W+31:0] list_write_data,
    // Next entry of a gate
    output logic                                  push,
    output logic  [            $clog2(GATES)-1:0] push_gate,
    output logic  [                 PhcNsW-1:0] push_at,
    output logic  [                  STATE_W-1:0] push_states,
    output logic                                  push_start
);

  localparam int GateW = $clog2(GATES);
  localparam int IndexW = $clog2(ENTRIES);
  localparam int LengthW = IndexW + 1;
  localparam int TimeW = PhcNsW;
  localparam int AddressW = $clog2(2 * GATES * ENTRIES);
  localparam int PlanW = 2 * TimeW + LengthW;

  typedef enum logic [1:0] {
    KIND_NEXT,
    KIND_SWAP,
    KIND_START
  } kind_e;

  typedef struct packed {
    logic [TimeW-1:0] after;
    logic [TimeW-1:0] cycle_end;
    logic [LengthW-1:0] index;
  } plan_t;

  function automatic logic [GateW-1:0] lowest(input logic [GATES-1:0] request);
    logic [GateW-1:0] index;
    index = '0;
    for (int g = GATES - 1; g >= 0; g--) begin
      if (request[g]) index = GateW'(g);
    end
    return index;
  endfunction

  // Requests and gates in flight
  logic [GATES-1:0] request;
  logic [GATES-1:0] request_swap;
  logic [GATES-1:0] in_flight;
  logic [GATES-1:0] stale;
  logic [GATES-1:0] ready;
  logic [GATES-1:0] issued;
  logic [GATES-1:0] retired;
  logic issue;
  logic [GateW-1:0] issue_gate;
  kind_e issue_kind;
  logic restart_take;

  assign ready = request & ~in_flight;
  assign restart_take = restart_valid && !in_flight[restart_gate];
  assign restart_accept = restart_take;

  always_comb begin
    issue = 1'b0;
    issue_gate = lowest(ready);
    issue_kind = request_swap[issue_gate] ? KIND_SWAP : KIND_NEXT;
    issued = '0;
    if (restart_take) begin
      // A gate that took its change since the step keeps the new list
      issue = step_hold[restart_gate];
      issue_gate = restart_gate;
      issue_kind = KIND_START;
    end else if (ready != '0) begin
      issue = 1'b1;
      issued[issue_gate] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request <= '0;
      request_swap <= '0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        if (change_take[g]) begin
          request[g] <= 1'b1;
          request_swap[g] <= 1'b1;
        end else if (shown_next[g]) begin
          request[g] <= 1'b1;
          request_swap[g] <= 1'b0;
        end else if (flush[g] || issued[g]) begin
          request[g] <= 1'b0;
        end
      end
    end
  end

  // A gate flushed while in flight gets nothing from that plan
  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
      stale <= '0;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        if (issue && issue_gate == GateW'(g)) begin
          in_flight[g] <= 1'b1;
          stale[g] <= flush[g];
        end else if (retired[g]) begin
          in_flight[g] <= 1'b0;
          stale[g] <= 1'b0;
        end else if (flush[g]) begin
          stale[g] <= in_flight[g];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------

  plan_t plan_read;
  plan_t plan_write;
  logic [STATE_W+31:0] list_read_data;
  logic list_read;
  logic [AddressW-1:0] list_read_address;

  bf_ram_1r1w #(
      .DEPTH(GATES),
      .WIDTH(PlanW)
  ) u_plan (
      .clk  (clk),
      .we   (push),
      .waddr(push_gate),
      .wdata(plan_write),
      .re   (issue),
      .raddr(issue_gate),
      .rdata(plan_read)
  );

  bf_ram_1r1w #(
      .DEPTH(2 * GATES * ENTRIES),
      .WIDTH(STATE_W + 32)
  ) u_list (
      .clk  (clk),
      .we   (list_write),
      .waddr(list_write_address),
      .wdata(list_write_data),
      .re   (list_read),
      .raddr(list_read_address),
      .rdata(list_read_data)
  );

  // Stage 1: gate parameters, low halves of the change sums
  logic s1_valid;
  logic [GateW-1:0] s1_gate;
  kind_e s1_kind;
  logic [TimeW-1:0] s1_restart;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
    s1_gate <= issue_gate;
    s1_kind <= issue_kind;
    s1_restart <= restart_time;
  end

  // Stage 2: high halves
  logic s2_valid;
  logic [GateW-1:0] s2_gate;
  logic [TimeW-1:0] s2_after;
  logic [TimeW-1:0] s2_end;
  logic s2_after_carry;
  logic s2_end_carry;
  logic [LengthW-1:0] s2_index;
  logic [31:0] s2_cycle;
  logic [LengthW-1:0] s2_length;
  logic s2_bank;

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_gate <= s1_gate;
    s2_cycle <= oper_cycle[s1_gate];
    s2_length <= oper_length[s1_gate];
    s2_bank <= oper_bank[s1_gate];
    s2_after_carry <= 1'b0;
    s2_end_carry <= 1'b0;
    unique case (s1_kind)
      KIND_SWAP: begin
        // Entry 0 of the new list is shown from the change time on
        {s2_after_carry, s2_after[31:0]} <=
            {1'b0, change_time[s1_gate][31:0]} + {1'b0, change_interval[s1_gate]};
        s2_after[63:32] <= change_time[s1_gate][63:32];
        {s2_end_carry, s2_end[31:0]} <=
            {1'b0, change_time[s1_gate][31:0]} + {1'b0, oper_cycle[s1_gate]};
        s2_end[63:32] <= change_time[s1_gate][63:32];
        s2_index <= LengthW'(1);
      end
      KIND_START: begin
        s2_after <= s1_restart;
        s2_end   <= s1_restart;
        s2_index <= '0;
      end
      default: begin
        s2_after <= plan_read.after;
        s2_end   <= plan_read.cycle_end;
        s2_index <= plan_read.index;
      end
    endcase
  end

  // Stage 3: order of the following entry against the cycle end
  logic s3_valid;
  logic [GateW-1:0] s3_gate;
  logic [TimeW-1:0] s3_after;
  logic [TimeW-1:0] s3_end;
  logic [LengthW-1:0] s3_index;
  logic [31:0] s3_cycle;
  logic [LengthW-1:0] s3_length;
  logic s3_bank;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_gate <= s2_gate;
    s3_after <= {s2_after[63:32] + 32'(s2_after_carry), s2_after[31:0]};
    s3_end <= {s2_end[63:32] + 32'(s2_end_carry), s2_end[31:0]};
    s3_index <= s2_index;
    s3_cycle <= s2_cycle;
    s3_length <= s2_length;
    s3_bank <= s2_bank;
  end

  logic s4_valid;
  logic [GateW-1:0] s4_gate;
  logic [TimeW-1:0] s4_after;
  logic [TimeW-1:0] s4_end;
  logic [IndexW-1:0] s4_index;
  logic [31:0] s4_cycle;
  logic s4_bank;
  logic s4_high_greater;
  logic s4_high_equal;
  logic s4_low_ge;
  logic s4_past_length;

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
    s4_gate <= s3_gate;
    s4_after <= s3_after;
    s4_end <= s3_end;
    s4_index <= s3_index[IndexW-1:0];
    s4_cycle <= s3_cycle;
    s4_bank <= s3_bank;
    s4_high_greater <= s3_after[63:32] > s3_end[63:32];
    s4_high_equal <= s3_after[63:32] == s3_end[63:32];
    s4_low_ge <= s3_after[31:0] >= s3_end[31:0];
    s4_past_length <= s3_index >= s3_length;
  end

  // Stage 4: entry or cycle start, list read
  logic s4_start;
  logic [IndexW-1:0] s4_entry;

  assign s4_start = s4_high_greater || (s4_high_equal && s4_low_ge) || s4_past_length;
  assign s4_entry = s4_start ? '0 : s4_index;
  assign list_read = s4_valid;
  assign list_read_address = {s4_gate, s4_bank, s4_entry};

  logic s5_valid;
  logic [GateW-1:0] s5_gate;
  logic [TimeW-1:0] s5_at;
  logic [TimeW-1:0] s5_end;
  logic s5_end_carry;
  logic [IndexW-1:0] s5_entry;
  logic s5_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
    s5_gate  <= s4_gate;
    s5_at    <= s4_start ? s4_end : s4_after;
    s5_entry <= s4_entry;
    s5_start <= s4_start;
    if (s4_start) begin
      {s5_end_carry, s5_end[31:0]} <= {1'b0, s4_end[31:0]} + {1'b0, s4_cycle};
    end else begin
      s5_end_carry <= 1'b0;
      s5_end[31:0] <= s4_end[31:0];
    end
    s5_end[63:32] <= s4_end[63:32];
  end

  // Stage 5: entry read, start of the entry after it
  logic s6_valid;
  logic [GateW-1:0] s6_gate;
  logic [TimeW-1:0] s6_at;
  logic [TimeW-1:0] s6_end;
  logic [31:0] s6_after_low;
  logic s6_after_carry;
  logic [IndexW-1:0] s6_entry;
  logic s6_start;
  logic [STATE_W-1:0] s6_states;

  // The entry time and states leave on push_at and push_states, so they are
  // reset and held between plans. Both come from RAM words that have no reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      s6_valid  <= 1'b0;
      s6_at     <= '0;
      s6_states <= '0;
    end else begin
      s6_valid <= s5_valid;
      if (s5_valid) begin
        s6_at     <= s5_at;
        s6_states <= list_read_data[STATE_W+31:32];
      end
    end
    s6_gate <= s5_gate;
    s6_end <= {s5_end[63:32] + 32'(s5_end_carry), s5_end[31:0]};
    {s6_after_carry, s6_after_low} <= {1'b0, s5_at[31:0]} + {1'b0, list_read_data[31:0]};
    s6_entry <= s5_entry;
    s6_start <= s5_start;
  end

  // Stage 6: the gate gets its next entry and the plan RAM its successor
  always_comb begin
    retired = '0;
    retired[s6_gate] = s6_valid;
  end

  assign push = s6_valid && !stale[s6_gate] && !flush[s6_gate];
  assign push_gate = s6_gate;
  assign push_at = s6_at;
  assign push_states = s6_states;
  assign push_start = s6_start;

  assign plan_write = '{
          after: {s6_at[63:32] + 32'(s6_after_carry), s6_after_low},
          cycle_end: s6_end,
          index: LengthW'(s6_entry) + 1'b1
      };

endmodule
