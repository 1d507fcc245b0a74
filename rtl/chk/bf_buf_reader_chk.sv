// Egress reader checks of bf_buf
module bf_buf_reader_chk
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int READ_LATENCY = 4
) (
    input logic clk,
    input logic rst,
    input logic take,
    input logic idle,
    input logic busy,
    input logic eg_valid,
    input logic eg_ready,
    input logic eg_eop,
    input logic [63:0] eg_data,
    input logic dec_request,
    input logic dec_grant,
    input logic read_request,
    input logic read_grant,
    input logic read_arrive,
    input logic carry_valid,
    input logic [WordCountW-1:0] buffer_words,
    input logic [WordIndexW-1:0] buffer_index,
    input logic started,
    input logic complete,
    input logic frame_good,
    input logic status_arrive,
    input logic status_good,
    input logic copy_ct,
    input logic [CellCountW-1:0] written,
    input logic [2:0] ct_start_cells
);

  logic owed;
  logic waiting;
  logic may_start;
  logic was_busy;

  // Start condition of the cycle before
  always_ff @(posedge clk) begin
    waiting <= busy && !started;
    may_start <= complete || status_arrive && status_good || written >= CellCountW'(ct_start_cells);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      was_busy <= 1'b0;
    end else begin
      was_busy <= busy;
    end
  end

  // One decrement per copy
  always_ff @(posedge clk) begin
    if (rst) begin
      owed <= 1'b0;
    end else if (take && idle) begin
      owed <= 1'b1;
    end else if (dec_request && dec_grant) begin
      owed <= 1'b0;
    end
  end

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (rst) take |-> idle)
  else $error("bf_buf_reader: copy handed to a busy reader");

  a_one_decrement :
  assert property (@(posedge clk) disable iff (rst) dec_request && dec_grant |-> owed)
  else $error("bf_buf_reader: second decrement for one copy");

  a_decrement_before_idle :
  assert property (@(posedge clk) disable iff (rst) was_busy && !busy |-> !owed)
  else $error("bf_buf_reader: copy ended without its decrement");

  a_word_held :
  assert property (@(posedge clk) disable iff (rst) eg_valid && !eg_ready |=> eg_valid && $stable(
      eg_data
  ) && $stable(
      eg_eop
  ))
  else $error("bf_buf_reader: word changed under backpressure");

  a_start_rule :
  assert property (@(posedge clk) disable iff (rst) waiting && started |-> may_start)
  else $error("bf_buf_reader: cut-through copy started before its threshold");

  a_arrival_room :
  assert property (@(posedge clk) disable iff (rst)
      read_arrive |-> !carry_valid && buffer_words <= WordCountW'(READ_LATENCY - 1))
  else $error("bf_buf_reader: cell arrived with more words waiting than the carry queue holds");

  a_carry_at_top :
  assert property (@(posedge clk) disable iff (rst) read_arrive && buffer_words != '0 |->
      32'(buffer_index) + 32'(buffer_words) == WordsPerCell)
  else $error("bf_buf_reader: words to carry are not the top words of the buffer");

  a_read_after_start :
  assert property (@(posedge clk) disable iff (rst) read_request && read_grant |->
      started || (complete ? frame_good : status_arrive ? status_good :
      copy_ct && written >= CellCountW'(ct_start_cells)))
  else $error("bf_buf_reader: cell read before the copy may start");

endmodule
