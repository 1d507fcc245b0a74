// Receive context checks of bf_buf
module bf_buf_writer_chk
  import bf_pkg::*;
  import bf_buf_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rx_valid,
    input logic rx_sop,
    input logic in_frame,
    input logic discarding,
    input logic [1:0] pre_count,
    input logic record_room,
    input logic start_ok,
    input logic word,
    input logic open_violation,
    input logic need_cell,
    input logic [LenW:0] grown_len,
    input logic [StageW:0] entry_count,
    input logic [FrameSlotW:0] record_count,
    input logic [FrameSlots-1:0] violation,
    input logic retiring,
    input logic [FrameSlotW-1:0] record_read,
    input logic sdu_pending,
    input logic sdu_ack,
    input logic claim_valid,
    input logic [FrameSlotW-1:0] claim_slot,
    input logic [FrameSlots-1:0] frame_valid,
    input logic write_take,
    input logic write_ready,
    input logic drop_ready,
    input logic drop_take
);

  a_sop_in_frame :
  assert property (@(posedge clk) disable iff (rst) rx_valid && rx_sop |-> !in_frame)
  else $error("bf_buf_writer: sop inside a frame");

  // A frame that starts in the cycle after another is refused for want of
  // record room. No receive context or the host adapter sends one.
  a_sop_spacing :
  assert property (@(posedge clk) disable iff (rst) rx_valid && rx_sop |=> !(rx_valid && rx_sop))
  else $error("bf_buf_writer: sop in the cycle after a sop");

  // Frames of 64 bytes and more bring cells no faster than the wheel takes
  // them. Only a bad one-cell frame (a runt) that waits at the front for the
  // status write can hold the staging cells up, and its effect lasts until
  // the staging has run empty once.
  logic runt_since_empty;

  always_ff @(posedge clk) begin
    if (rst) begin
      runt_since_empty <= 1'b0;
    end else if (drop_ready) begin
      runt_since_empty <= 1'b1;
    end else if (entry_count == '0) begin
      runt_since_empty <= 1'b0;
    end
  end

  a_staging_at_sop :
  assert property (@(posedge clk) disable iff (rst)
      rx_valid && rx_sop && !in_frame && !discarding && pre_count != '0 && record_room |->
      start_ok || runt_since_empty)
  else $error("bf_buf_writer: frame dropped for lack of staging room without a runt before it");

  a_staging_in_frame :
  assert property (@(posedge clk) disable iff (rst)
      word && !open_violation && need_cell && pre_count != '0 &&
      grown_len <= (LenW + 1)'(MaxFrameLenLimit) |->
      entry_count != (StageW + 1)'(StageCells) || runt_since_empty)
  else $error("bf_buf_writer: frame truncated for lack of staging room without a runt before it");

  // A frame retires without a write only as a whole bad frame of one cell
  a_drop_ready :
  assert property (@(posedge clk) disable iff (rst) drop_take |-> drop_ready)
  else $error("bf_buf_writer: retirement without a write of a frame that needs one");

  a_drop_not_written :
  assert property (@(posedge clk) disable iff (rst) !(drop_take && write_take))
  else $error("bf_buf_writer: frame written and retired without a write in one cycle");

  a_counts :
  assert property (@(posedge clk) disable iff (rst)
      32'(entry_count) <= StageCells && 32'(record_count) <= FrameSlots)
  else $error("bf_buf_writer: staging or record count out of range");

  a_sdu_event_kept :
  assert property (@(posedge clk) disable iff (rst) violation != '0 |-> !sdu_pending || sdu_ack)
  else $error("bf_buf_writer: SDU event lost");

  a_one_violation :
  assert property (@(posedge clk) disable iff (rst) $onehot0(violation))
  else $error("bf_buf_writer: two SDU violations in one cycle");

  a_claim_hits_record :
  assert property (@(posedge clk) disable iff (rst) claim_valid |-> frame_valid[claim_slot])
  else $error("bf_buf_writer: claim of an empty record");

  a_claim_not_retiring :
  assert property (@(posedge clk) disable iff (rst)
      claim_valid && retiring |-> claim_slot != record_read)
  else $error("bf_buf_writer: claim of the frame that ends in the same cycle");

  a_take_ready :
  assert property (@(posedge clk) disable iff (rst) write_take |-> write_ready)
  else $error("bf_buf_writer: cell written before it was ready");

endmodule
