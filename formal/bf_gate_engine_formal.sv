// Proof harness of the gate list engine
module bf_gate_engine_formal
  import bf_pkg::*;
#(
    parameter int ENTRIES = 2,
    parameter int GATES   = 2
) (
    input logic clk,
    input logic rst,

    input logic  [         PhcNsW-1:0] any_phc,
    input logic  [         PhcNsW-1:0] any_ahead,
    input logic                        any_step,
    input tick_t                       any_tick,
    input logic  [         PhcNsW-1:0] any_base,
    input logic  [               31:0] any_cycle,
    input logic  [               31:0] any_extension,
    input logic  [  $clog2(ENTRIES):0] any_length,
    input logic  [               15:0] any_hold_advance,
    input logic  [               15:0] any_release_advance,
    input logic                        any_arm,
    input logic                        any_write,
    input logic  [$clog2(ENTRIES)-1:0] any_write_index,
    input logic  [          GATES-1:0] any_states,
    input logic  [                1:0] any_operation,
    input logic  [               31:0] any_interval
);

  localparam int IndexW = $clog2(ENTRIES);
  localparam int History = 6;

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Device under test. The time base is free: steps, sets and any rate.
  logic pending;
  logic time_valid;
  logic running;
  logic step_hold;
  logic [PhcNsW-1:0] change_time;
  logic [PhcNsW-1:0] oper_base;
  logic [31:0] oper_cycle;
  logic [31:0] oper_extension;
  logic [IndexW:0] oper_length;
  logic change_error;
  logic [IndexW-1:0] entry_index;
  logic [GATES-1:0] gates;
  logic hold;
  logic [GATES-1:0] prev_gates;
  tick_t change_tick;
  tick_t entry_tick;
  logic [GateHorizonW-1:0] horizon[GATES];
  logic list_read_done;
  logic [GATES-1:0] list_read_states;
  logic [1:0] list_read_operation;
  logic [31:0] list_read_interval;

  bf_gate_engine #(
      .ENTRIES(ENTRIES),
      .GATES  (GATES)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .phc_ns              (any_phc),
      .phc_ahead_ns        (any_ahead),
      .step                (any_step),
      .tick                (any_tick),
      .admin_base          (any_base),
      .admin_cycle         (any_cycle),
      .admin_extension     (any_extension),
      .admin_length        (any_length),
      .hold_advance        (any_hold_advance),
      .release_advance     (any_release_advance),
      .arm                 (any_arm),
      .list_write          (any_write),
      .list_write_index    (any_write_index),
      .list_write_states   (any_states),
      .list_write_operation(any_operation),
      .list_write_interval (any_interval),
      .list_read           (1'b0),
      .list_read_oper      (1'b0),
      .list_read_index     ('0),
      .list_read_done      (list_read_done),
      .list_read_states    (list_read_states),
      .list_read_operation (list_read_operation),
      .list_read_interval  (list_read_interval),
      .pending             (pending),
      .time_valid          (time_valid),
      .running             (running),
      .step_hold           (step_hold),
      .change_time         (change_time),
      .oper_base           (oper_base),
      .oper_cycle          (oper_cycle),
      .oper_extension      (oper_extension),
      .oper_length         (oper_length),
      .change_error        (change_error),
      .entry_index         (entry_index),
      .gates               (gates),
      .hold                (hold),
      .prev_gates          (prev_gates),
      .change_tick         (change_tick),
      .entry_tick          (entry_tick),
      .horizon             (horizon)
  );

  // What the register window guarantees
  always_comb begin
    if (pending) begin
      assume (!any_arm);
      assume (!any_write);
    end
    if (any_arm) begin
      assume (any_cycle >= 32'd128);
      assume (any_length != '0 && 32'(any_length) <= ENTRIES);
    end
    if (any_write) begin
      assume (any_interval >= 32'd64);
    end
  end

  // Shadow of the last cycles: the look-ahead, the change time, whether the
  // change was pending with a known time, steps and swaps
  logic [PhcNsW-1:0] ahead_past[History];
  logic [PhcNsW-1:0] change_past[History];
  logic [History-1:0] armed_past;
  logic [History-1:0] step_past;
  logic [History-1:0] swap_past;
  logic [History-1:0] valid_past;
  logic bank_before;
  logic swap;

  assign swap = valid_past[0] && u_dut.oper_bank != bank_before;

  always_ff @(posedge clk) begin
    bank_before <= u_dut.oper_bank;
    ahead_past[0] <= any_ahead;
    change_past[0] <= change_time;
    armed_past[0] <= pending && time_valid;
    step_past[0] <= any_step;
    swap_past[0] <= swap;
    valid_past[0] <= !rst;
    for (int k = 1; k < History; k++) begin
      ahead_past[k]  <= ahead_past[k-1];
      change_past[k] <= change_past[k-1];
      armed_past[k]  <= armed_past[k-1];
      step_past[k]   <= step_past[k-1];
      swap_past[k]   <= swap_past[k-1];
      valid_past[k]  <= valid_past[k-1] && !rst;
    end
  end

  // A swap seen in cycle k was made at the end of cycle k-1. Its compare saw
  // the look-ahead of cycle k-3, and the change was pending with a known time
  // that has not moved since.
  always_ff @(posedge clk) begin
    if (!rst && swap) begin
      assert (valid_past[2]);
      assert (armed_past[2]);
      assert (ahead_past[2] >= change_past[2]);
      assert (change_past[0] == change_past[2]);
    end
  end

  // Once the look-ahead reaches a pending change time, the swap comes two
  // cycles later unless a step or set came in between
  always_ff @(posedge clk) begin
    if (!rst && valid_past[History-1] && armed_past[2] && ahead_past[2] >= change_past[2] &&
        step_past[History-1:0] == '0 && !any_step) begin
      assert (swap || swap_past[0] || swap_past[1]);
    end
  end

`ifdef LEMMAS
  // The change time is only written while it is not valid
  always_comb begin
    if (!rst && (u_dut.u_sequencer.seq_state != 4'd0 || u_dut.u_sequencer.change_wanted ||
                 u_dut.u_sequencer.restart_wanted)) begin
      assert (!time_valid);
    end
    // A restart is started from idle in the cycle after a step
    if (!rst && u_dut.u_sequencer.restart_wanted) begin
      assert (u_dut.u_sequencer.seq_state == 4'd0);
    end
    // A compare or hit of the change time belongs to a pending change
    if (!rst && (u_dut.u_executor.change_order_valid || u_dut.u_executor.change_hit)) begin
      assert (pending && time_valid);
    end
    // A change time is computed only for a pending change
    if (!rst && ((u_dut.u_sequencer.seq_state != 4'd0 && !u_dut.u_sequencer.seq_restart) ||
                 u_dut.u_sequencer.change_wanted)) begin
      assert (pending);
    end
  end
`endif

`ifdef COVER
  // A first list, and a change from a running list
  logic running_before;

  always_ff @(posedge clk) begin
    running_before <= running;
    if (!rst) begin
      cover (swap && running);
      cover (swap && running_before && valid_past[0]);
    end
  end
`endif

endmodule
