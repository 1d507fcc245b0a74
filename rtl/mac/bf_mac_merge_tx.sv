// Look-ahead of the preemptable transmit FIFO, in the XGMII transmit domain.
// We keep up to nine words of preemptable frames, so that eight of them stay
// in view while the MAC takes a word every cycle, and the transmit MAC knows,
// before each word, whether at least 60 bytes of its frame are left and it
// may end the fragment there. A frame that may be cut starts only with a full
// view (eight words or its eop). We also tell whether enough of the frame is
// in hand to start or resume a fragment.
module bf_mac_merge_tx
  import bf_mac_pkg::*;
#(
    parameter int LEVEL_W     = 7,
    parameter int END_W       = 5,
    parameter int START_WORDS = 32
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   fifo_valid,
    output logic                   fifo_ready,
    input  tx_word_t               fifo_data,
    input  logic                   fifo_active,
    input  logic     [LEVEL_W-1:0] fifo_level,
    input  logic     [  END_W-1:0] ends_written,
    output logic                   out_valid,
    input  logic                   out_ready,
    output tx_word_t               out_data,
    output logic                   cut_ok,
    output logic                   ahead_full,
    output logic                   in_hand
);

  localparam int View = 8;
  localparam int Slots = View + 1;
  localparam int PtrW = 4;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Slots - 1);
  localparam logic [6:0] MinRemainder = 7'd60;

  function automatic logic [PtrW-1:0] slot_after(input logic [PtrW-1:0] slot,
                                                 input logic [PtrW-1:0] step);
    logic [PtrW:0] sum;
    sum = (PtrW + 1)'(slot) + (PtrW + 1)'(step);
    return sum >= (PtrW + 1)'(Slots) ? PtrW'(sum - (PtrW + 1)'(Slots)) : PtrW'(sum);
  endfunction

  tx_word_t               words       [Slots];
  logic     [   PtrW-1:0] head;
  logic     [   PtrW-1:0] tail;
  logic     [   PtrW-1:0] count;
  logic                   active;
  logic                   push;
  logic                   pop;
  logic                   eop_in_view;
  logic     [  END_W-1:0] ends_taken;
  logic     [  END_W-1:0] ends_seen;
  logic     [  END_W-1:0] ends_ahead;
  logic                   eop_in_fifo;
  logic     [LEVEL_W-1:0] level_seen;

  // Every output comes from a register here. The FIFO is taken only below the
  // nine slots, whatever the MAC pops, so that neither out_ready nor
  // fifo_active reaches fifo_ready in the same cycle, and the ninth slot
  // keeps the view full at one word per cycle. The FIFO's active flag is
  // seen one cycle late at the outputs. The MAC gates every use of the word
  // with that flag itself, and the look-ahead is emptied at once.
  assign fifo_ready = active && (count != PtrW'(Slots));
  assign push = fifo_valid && fifo_ready;
  assign out_valid = active && (count != '0);
  assign out_data = out_valid ? words[head] : '0;
  assign pop = out_valid && out_ready;

  // With the eop in hand the count is exact, else eight words are enough. All
  // nine slots are searched, because an eop taken from the FIFO no longer
  // counts as one in it.
  always_comb begin
    logic [6:0] bytes;
    logic found;
    bytes = '0;
    found = 1'b0;
    eop_in_view = 1'b0;
    cut_ok = count >= PtrW'(View);
    ahead_full = cut_ok;
    for (int i = 0; i < Slots; i++) begin
      logic eop;
      logic [3:0] nbytes;
      eop = words[slot_after(head, PtrW'(i))].eop;
      nbytes = words[slot_after(head, PtrW'(i))].nbytes;
      if (!found && PtrW'(i) < count) begin
        bytes = bytes + 7'(eop ? nbytes : 4'd8);
        if (eop) begin
          found       = 1'b1;
          cut_ok      = bytes >= MinRemainder;
          ahead_full  = 1'b1;
          eop_in_view = 1'b1;
        end
      end
    end
  end

  // Enough in hand. The end count crosses one stage slower than the FIFO's
  // write pointer, and we take it and the read level through a register, so
  // an end it shows is already readable here and the level never counts a
  // word that is not there. The end count can lag behind our own count,
  // which the signed difference allows for.
  assign ends_ahead = ends_seen - ends_taken;
  assign eop_in_fifo = !ends_ahead[END_W-1] && (ends_ahead != '0);
  assign in_hand = eop_in_view || eop_in_fifo ||
      ((LEVEL_W + 1)'(level_seen) + (LEVEL_W + 1)'(count) >= (LEVEL_W + 1)'(START_WORDS));

  always_ff @(posedge clk) begin
    if (push) begin
      words[tail] <= fifo_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active    <= 1'b0;
      ends_seen <= '0;
    end else begin
      active    <= fifo_active;
      ends_seen <= ends_written;
    end
  end

  // The look-ahead empties whenever the FIFO is inactive, so that no word
  // from before a reset survives in it. A word pushed here leaves the read
  // level in the same cycle.
  always_ff @(posedge clk) begin
    if (rst || !fifo_active) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      ends_taken <= '0;
      level_seen <= '0;
    end else begin
      if (push && fifo_data.eop) begin
        ends_taken <= ends_taken + 1'b1;
      end
      if (push) begin
        tail <= tail == LastSlot ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= head == LastSlot ? '0 : head + 1'b1;
      end
      count      <= count + PtrW'(push) - PtrW'(pop);
      level_seen <= fifo_level - LEVEL_W'(push);
    end
  end

endmodule
