// Assertions for the length trim of the guard band backlog of one port
module bf_sched_trim_chk (
    input logic       clk,
    input logic       rst,
    input logic       deq_valid,
    input logic [1:0] length_found,
    input logic [1:0] length_open,
    input logic [1:0] trim_valid,
    input logic       trim_now,
    input logic       trim_express,
    input logic [15:0] trim_part,
    input logic [15:0] trim_amount
);

  // A request blocks a trim for one cycle, and the express context goes
  // first, so no trim waits more than three cycles
  logic [1:0] waited[2];

  always_ff @(posedge clk) begin
    if (rst) begin
      waited <= '{default: '0};
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (!trim_valid[k] || (trim_now && trim_express == (k == 0))) begin
          waited[k] <= '0;
        end else if (waited[k] != 2'd3) begin
          waited[k] <= waited[k] + 2'd1;
        end
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_context
    a_trim_wait :
    assert property (@(posedge clk) disable iff (rst)
                     !(trim_valid[k] && waited[k] == 2'd3 && !(trim_now && trim_express == (k == 0))))
    else $error("bf_sched_port: trim of context %0d waited more than three cycles", k);

    // The reader has one copy per context, so its length cannot come
    // while the trim of the copy before is still waiting
    a_found_over_trim :
    assert property (@(posedge clk) disable iff (rst)
                     length_found[k] && length_open[k] |-> !trim_valid[k])
    else $error("bf_sched_port: length found while the trim before it waits in context %0d", k);
  end

  a_trim_no_request :
  assert property (@(posedge clk) disable iff (rst) trim_now |-> !deq_valid)
  else $error("bf_sched_port: trim in the cycle of a request");

  // The part is lowered to zero, not below it
  c_trim_floor :
  cover property (@(posedge clk) disable iff (rst) trim_now && trim_amount > trim_part);

endmodule
