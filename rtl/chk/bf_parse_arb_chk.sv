// Assertions of the pipeline arbiter
module bf_parse_arb_chk
  import bf_pkg::*;
  import bf_parse_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  accept,
    input logic                  cooldown,
    input logic                  headers_wait,
    input logic [           3:0] frame_grants,
    input logic [      NumCtx:0] grant,
    input logic [    NumCtx-1:0] rec_valid,
    input logic [    NumCtx-1:0] rec_pop,
    input logic [NumMgmtSrc-1:0] mgmt_valid,
    input logic [NumMgmtSrc-1:0] mgmt_ready,
    input logic                  init_hold
);

  // One grant every other cycle at most
  a_spacing :
  assert property (@(posedge clk) disable iff (rst) accept |=> !accept);

  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0({rec_pop, mgmt_ready}));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) (rec_pop & ~rec_valid) == '0);

  a_ready_valid :
  assert property (@(posedge clk) disable iff (rst) (mgmt_ready & ~mgmt_valid) == '0);

  // Management takes one beat in sixteen while headers wait
  a_mgmt_share :
  assert property (@(posedge clk) disable iff (rst)
      accept && grant[NumCtx] && headers_wait |-> frame_grants == 4'd15);

  // No host command while the tables are being cleared
  a_host_held :
  assert property (@(posedge clk) disable iff (rst) init_hold |-> !mgmt_ready[0]);

  // An express record waits only for the beat in progress
  a_express_first :
  assert property (@(posedge clk) disable iff (rst)
      accept && (rec_valid & NumCtx'(17'h05555)) != '0 |-> (grant[NumCtx-1:0] & NumCtx'(17'h05555)) != '0);

  // Management sources are served round robin, so a waiting source sees at
  // most one grant to each of the others before its own
  logic [NumMgmtSrc-1:0][3:0] passed_over;

  always_ff @(posedge clk) begin
    for (int m = 0; m < NumMgmtSrc; m++) begin
      if (rst || mgmt_ready[m] || !mgmt_valid[m] || (m == 0 && init_hold)) begin
        passed_over[m] <= '0;
      end else if (mgmt_ready != '0 && passed_over[m] != '1) begin
        passed_over[m] <= passed_over[m] + 1'b1;
      end
    end
  end

  for (genvar m = 0; m < NumMgmtSrc; m++) begin : g_mgmt_fair
    a_mgmt_fair :
    assert property (@(posedge clk) disable iff (rst) 32'(passed_over[m]) < NumMgmtSrc);
  end

  logic unused_cooldown;
  assign unused_cooldown = cooldown;

endmodule

bind bf_parse_arb bf_parse_arb_chk u_chk (.*);
