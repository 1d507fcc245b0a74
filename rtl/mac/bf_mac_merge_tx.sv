// Look-ahead of the preemptable transmit FIFO, in the XGMII transmit domain.
// We keep up to eight words of preemptable frames so that the transmit MAC
// knows, before each word, whether at least 60 bytes of its frame are left
// and it may end the fragment there. A frame that may be cut starts only with
// a full view (eight words or its eop), because the look-ahead refills no
// faster than it drains. We also tell whether enough of the frame is in hand
// to start or resume a fragment.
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

  localparam int Depth = 8;
  localparam int PtrW = 3;
  localparam logic [6:0] MinRemainder = 7'd60;

  tx_word_t             words       [Depth];
  logic     [ PtrW-1:0] head;
  logic     [ PtrW-1:0] tail;
  logic     [   PtrW:0] count;
  logic                 push;
  logic                 pop;
  logic                 eop_in_view;
  logic     [END_W-1:0] ends_taken;
  logic     [END_W-1:0] ends_ahead;
  logic                 eop_in_fifo;

  assign fifo_ready = fifo_active && ((count != (PtrW + 1)'(Depth)) || pop);
  assign push = fifo_valid && fifo_ready;
  assign out_valid = fifo_active && (count != '0);
  assign out_data = words[head];
  assign pop = out_valid && out_ready;

  // With the eop in hand the count is exact, else eight words are enough
  always_comb begin
    logic [6:0] bytes;
    logic found;
    bytes = '0;
    found = 1'b0;
    eop_in_view = 1'b0;
    cut_ok = count == (PtrW + 1)'(Depth);
    ahead_full = cut_ok;
    for (int i = 0; i < Depth; i++) begin
      logic eop;
      logic [3:0] nbytes;
      eop = words[PtrW'(head+PtrW'(i))].eop;
      nbytes = words[PtrW'(head+PtrW'(i))].nbytes;
      if (!found && (PtrW + 1)'(i) < count) begin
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
  // write pointer, so an end it shows is already readable here. It can lag
  // behind our own count, which the signed difference allows for.
  assign ends_ahead = ends_written - ends_taken;
  assign eop_in_fifo = !ends_ahead[END_W-1] && (ends_ahead != '0);
  assign in_hand = eop_in_view || eop_in_fifo ||
      ((LEVEL_W + 1)'(fifo_level) + (LEVEL_W + 1)'(count) >= (LEVEL_W + 1)'(START_WORDS));

  // Only the first word is reset. The head points at it after reset, so
  // out_data is known then, while the read mux stays free of a reset term.
  always_ff @(posedge clk) begin
    if (push) begin
      words[tail] <= fifo_data;
    end
    if (rst) begin
      words[0] <= '0;
    end
  end

  // The look-ahead empties whenever the FIFO is inactive, so that no word
  // from before a reset survives in it.
  always_ff @(posedge clk) begin
    if (rst || !fifo_active) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      ends_taken <= '0;
    end else begin
      if (push && fifo_data.eop) begin
        ends_taken <= ends_taken + 1'b1;
      end
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
    end
  end

endmodule
