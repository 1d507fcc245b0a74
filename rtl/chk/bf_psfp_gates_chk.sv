// Assertions for the gate views of bf_psfp_gates
module bf_psfp_gates_chk
  import bf_pkg::*;
#(
    parameter int GATES  = 32,
    parameter int WINDOW = 1024,
    parameter int TICK_W = 16,
    parameter int VIEW_W = 6
) (
    input logic                           clk,
    input logic                           rst,
    input tick_t                          tick,
    input tick_t                          probe_tick,
    input logic                           check_valid,
    input logic                           reg_valid,
    input logic  [ GATES-1:0][VIEW_W-1:0] view_now,
    input logic  [TICK_W-1:0]             last_tick  [GATES],
    input logic  [ GATES-1:0]             last_old,
    input logic  [ GATES-1:0][VIEW_W-1:0] arrival
);

  // The sweep visits every gate once in GATES cycles
  localparam logic [TICK_W-1:0] AgeLimit = TICK_W'((1 << (TICK_W - 2)) + GATES);
  localparam tick_t RecentAge = tick_t'(1) << (TICK_W - 2);

  logic [GATES-1:0] too_old;

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      logic [TICK_W-1:0] age;
      age = tick[TICK_W-1:0] - last_tick[g];
      too_old[g] = !last_old[g] && age > AgeLimit;
    end
  end

  // A change that is not old is young enough for the 16-bit compare
  a_last_age :
  assert property (@(posedge clk) disable iff (rst) too_old == '0)
  else $error("bf_psfp_gates: a change older than the sweep bound is not marked old");

  // The parameter RAMs merge a register write into its row in the cycle
  // after the request, so the next request must come a cycle later
  a_register_spacing :
  assert property (@(posedge clk) disable iff (rst) reg_valid |=> !reg_valid)
  else $error("bf_psfp_gates: register requests in consecutive cycles");

  // Our own record: the views of the last WINDOW ticks since reset, and the
  // last change of each gate with its whole tick
  logic [GATES-1:0][VIEW_W-1:0] ring[WINDOW];
  tick_t ring_tick[WINDOW];
  logic [WINDOW-1:0] ring_valid;
  logic [GATES-1:0][VIEW_W-1:0] previous;
  logic [GATES-1:0][VIEW_W-1:0] prior;
  tick_t changed_at[GATES];
  logic [GATES-1:0] changed;

  always_ff @(posedge clk) begin
    if (rst) begin
      ring_valid <= '0;
      previous <= '0;
      prior <= '0;
      changed <= '0;
    end else begin
      ring[tick%WINDOW] <= view_now;
      ring_tick[tick%WINDOW] <= tick;
      ring_valid[tick%WINDOW] <= 1'b1;
      previous <= view_now;
      for (int g = 0; g < GATES; g++) begin
        if (view_now[g] != previous[g]) begin
          prior[g] <= previous[g];
          changed_at[g] <= tick;
          changed[g] <= 1'b1;
        end
      end
    end
  end

  // Expected view of every gate for the capture tick of this cycle. A
  // capture more than 2^14 ticks back is left out.
  logic [GATES-1:0][VIEW_W-1:0] expected;
  logic expected_known;

  always_ff @(posedge clk) begin
    tick_t age;
    int unsigned slot;
    age  = tick - probe_tick;
    slot = probe_tick % WINDOW;
    expected_known <= 1'b1;
    if (age == '0) begin
      expected <= view_now;
    end else if (age < tick_t'(WINDOW) && ring_valid[slot] && ring_tick[slot] == probe_tick) begin
      expected <= ring[slot];
    end else if (age < RecentAge) begin
      for (int g = 0; g < GATES; g++) begin
        tick_t since;
        since = probe_tick - changed_at[g];
        expected[g] <= (!changed[g] || !since[TickW-1]) ? previous[g] : prior[g];
      end
    end else begin
      expected_known <= 1'b0;
    end
  end

  a_view_lookup :
  assert property (@(posedge clk) disable iff (rst) check_valid && expected_known |-> arrival == expected)
  else $error("bf_psfp_gates: the view looked up for a capture tick differs from the views recorded");

endmodule
