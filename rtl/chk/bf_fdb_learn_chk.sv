// Assertions of the learn queues and the management request port
module bf_fdb_learn_chk
  import bf_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic req_valid,
    input logic req_ready,
    input mgmt_t req_mgmt,
    input logic eof_valid,
    input logic rec_valid,
    input logic rec_learn,
    input logic rec_wait,
    input logic [NumCtx-1:0] refuse_now,
    input logic age_pending,
    input logic grant_valid,
    input logic take_age,
    input logic take_source
);

  // A request is held until it is taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (rst)
      req_valid && !req_ready |=> req_valid && $stable(
      req_mgmt
  ));

  a_req_kind :
  assert property (@(posedge clk) disable iff (rst)
      req_valid |-> req_mgmt.table_id == TBL_LEARN || req_mgmt.table_id == TBL_AGE);

  // A refusal comes only with a waiting request of its context
  a_refuse_on_request :
  assert property (@(posedge clk) disable iff (rst)
      refuse_now != '0 |-> rec_valid && rec_learn && rec_wait && $onehot(refuse_now));

  // Aging and learning alternate, so neither waits past one beat of the other
  logic learn_passed;
  logic age_passed;

  always_ff @(posedge clk) begin
    if (rst) begin
      learn_passed <= 1'b0;
      age_passed   <= 1'b0;
    end else begin
      if (take_source || !grant_valid) begin
        learn_passed <= 1'b0;
      end else if (take_age && grant_valid) begin
        learn_passed <= 1'b1;
      end
      if (take_age || !age_pending) begin
        age_passed <= 1'b0;
      end else if (take_source && age_pending) begin
        age_passed <= 1'b1;
      end
    end
  end

  a_one_take :
  assert property (@(posedge clk) disable iff (rst) !(take_age && take_source));

  a_learn_not_starved :
  assert property (@(posedge clk) disable iff (rst) learn_passed && take_age |-> !grant_valid);

  a_age_not_starved :
  assert property (@(posedge clk) disable iff (rst) age_passed && take_source |-> !age_pending);

  logic unused_eof;
  assign unused_eof = eof_valid;

endmodule

bind bf_fdb_learn bf_fdb_learn_chk u_chk (.*);
