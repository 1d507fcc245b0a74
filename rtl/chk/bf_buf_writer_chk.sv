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
    input logic [FrameSlots-1:0] record_cellless,
    input logic [FrameSlotW-1:0] retire_slot,
    input logic retire_tail,
    input logic sdu_pending,
    input logic sdu_ack,
    input logic claim_valid,
    input logic [FrameSlotW-1:0] claim_slot,
    input logic [FrameSlots-1:0] frame_valid,
    input logic write_take,
    input logic write_ready,
    input logic write_last,
    input logic own_slot,
    input logic slot_yield,
    input logic slot_write,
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
  // them, and a bad frame that ends in its first cell holds no staging cell.
  // A start is refused only without a cell, or while the records are full and
  // one of them waits to retire without a cell (a flood of runts).
  a_staging_at_sop :
  assert property (@(posedge clk) disable iff (rst)
      rx_valid && rx_sop && !in_frame && !discarding && record_room |->
      start_ok || pre_count == '0 ||
      (32'(record_count) == FrameSlots && record_cellless != '0))
  else $error("bf_buf_writer: frame refused with a free cell and no runt waiting in full records");

  a_staging_in_frame :
  assert property (@(posedge clk) disable iff (rst)
      word && !open_violation && need_cell && pre_count != '0 &&
      grown_len <= (LenW + 1)'(MaxFrameLenLimit) |->
      entry_count != (StageW + 1)'(StageCells) || slot_write)
  else $error("bf_buf_writer: frame truncated for lack of staging room");

  // The write slot as the context sees it is the one it gets
  a_slot_write :
  assert property (@(posedge clk) disable iff (rst) write_take == slot_write)
  else $error("bf_buf_writer: write %0d, counted as %0d", write_take, slot_write);

  a_write_in_slot :
  assert property (@(posedge clk) disable iff (rst) write_take |-> own_slot && !slot_yield)
  else $error("bf_buf_writer: cell written outside the context's slot");

  // Only a record without a cell retires without a write
  a_drop_ready :
  assert property (@(posedge clk) disable iff (rst) drop_take |-> drop_ready)
  else $error("bf_buf_writer: retirement without a write of a frame that needs one");

  a_drop_cellless :
  assert property (@(posedge clk) disable iff (rst) drop_take |-> record_cellless[retire_slot])
  else $error("bf_buf_writer: record with a staged cell retired without a write");

  // A write may share its cycle only with the retirement of the newest
  // record, and never when it writes a last cell
  a_drop_not_written :
  assert property (@(posedge clk) disable iff (rst)
      drop_take && write_take |-> retire_tail && !write_last)
  else $error("bf_buf_writer: two retirements, or a write behind a record without a cell");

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
      claim_valid && retiring |-> claim_slot != retire_slot)
  else $error("bf_buf_writer: claim of the frame that ends in the same cycle");

  a_take_ready :
  assert property (@(posedge clk) disable iff (rst) write_take |-> write_ready)
  else $error("bf_buf_writer: cell written before it was ready");

endmodule
