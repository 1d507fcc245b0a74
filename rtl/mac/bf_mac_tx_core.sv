// Core side of one transmit context: writes bf_tx_if words into the
// clock-crossing FIFO and counts released frames for the transmit side.
// A frame is released at its first word, or for cut-through at its
// CT_START_WORDS-th word or its eop. While the FIFO is inactive we take and
// drop the words of any frame in flight, so the egress reader never stalls.
// With AHEAD_LIMIT set, we hold at most that many words in the FIFO, so that
// this context leaves read slots to the other one.
module bf_mac_tx_core
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int CT_START_WORDS = 12,
    parameter int RELEASE_W      = 4,
    parameter int END_W          = 5,
    parameter int LEVEL_W        = 7,
    parameter int AHEAD_LIMIT    = 0,
    parameter int DROP_W         = 6
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     valid,
    output logic                     ready,
    input  logic                     sop,
    input  logic                     eop,
    input  logic     [         63:0] data,
    input  logic     [          3:0] nbytes,
    input  logic                     stomp,
    input  logic                     ct,
    input  logic                     ts_request,
    input  logic     [         15:0] ts_tag,
    output logic                     fifo_valid,
    input  logic                     fifo_ready,
    output tx_word_t                 fifo_data,
    input  logic                     fifo_active,
    input  logic     [  LEVEL_W-1:0] fifo_level,
    output logic     [RELEASE_W-1:0] release_gray,
    output logic     [    END_W-1:0] end_gray,
    output logic                     open,
    input  logic                     frame_done,
    output logic     [   DROP_W-1:0] reset_drops,
    input  logic                     source_busy,
    output logic                     idle
);

  localparam int WordCountW = $clog2(CT_START_WORDS + 1);
  localparam logic [WordCountW-1:0] StartWords = WordCountW'(CT_START_WORDS);

  logic                  in_frame;
  logic                  dropping;
  logic                  drop_word;
  logic                  accept;
  logic                  write;
  logic                  held;
  logic [WordCountW-1:0] words;
  logic [ RELEASE_W-1:0] released;
  logic                  release_now;
  logic [     END_W-1:0] ends;
  logic                  room;
  logic                  was_active;
  logic [    DROP_W-1:0] outstanding;
  logic                  sop_dropped;

  assign room       = (AHEAD_LIMIT == 0) || (fifo_level < LEVEL_W'(AHEAD_LIMIT));
  assign drop_word  = dropping || !fifo_active;
  assign ready      = !rst && (drop_word || (fifo_ready && room));
  assign accept     = valid && ready;
  assign write      = accept && !drop_word;
  assign fifo_valid = valid && !drop_word && !rst && room;

  always_comb begin
    fifo_data = '{
        sop: sop,
        eop: eop,
        nbytes: nbytes,
        stomp: stomp,
        ct: ct,
        ts_request: ts_request,
        ts_tag: ts_tag,
        data: data
    };
  end

  // Release point of the frame being written
  always_comb begin
    release_now = 1'b0;
    if (write) begin
      if (sop) begin
        release_now = !ct || eop || (StartWords <= WordCountW'(1));
      end else if (held) begin
        release_now = eop || (words + 1'b1 >= StartWords);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_frame <= 1'b0;
      dropping <= 1'b0;
      held     <= 1'b0;
      words    <= '0;
      released <= '0;
      ends     <= '0;
    end else begin
      if (accept) begin
        if (eop) begin
          in_frame <= 1'b0;
          dropping <= 1'b0;
        end else if (drop_word) begin
          dropping <= 1'b1;
          in_frame <= 1'b0;
        end else if (sop) begin
          in_frame <= 1'b1;
        end
      end
      if (in_frame && !fifo_active) begin
        dropping <= !(accept && eop);
        in_frame <= 1'b0;
      end

      if (write) begin
        if (sop) begin
          words <= WordCountW'(1);
          held  <= !release_now;
        end else begin
          if (words != StartWords) begin
            words <= words + 1'b1;
          end
          if (release_now) begin
            held <= 1'b0;
          end
        end
      end

      if (!fifo_active) begin
        released <= '0;
        held     <= 1'b0;
      end else if (release_now) begin
        released <= released + 1'b1;
      end

      if (!fifo_active) begin
        ends <= '0;
      end else if (write && eop) begin
        ends <= ends + 1'b1;
      end
    end
  end

  // Frames lost to a transmit reset. A frame written to the FIFO is
  // outstanding until its result comes back. The results of frames that
  // ended before the reset have all crossed before the FIFO handshake
  // completes, so whatever is still outstanding then was discarded. A frame
  // whose first word arrives while the FIFO is inactive is lost at once.
  assign sop_dropped = accept && sop && drop_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      was_active  <= 1'b0;
      outstanding <= '0;
      reset_drops <= '0;
    end else begin
      was_active  <= fifo_active;
      reset_drops <= DROP_W'(sop_dropped);
      if (fifo_active && !was_active) begin
        reset_drops <= outstanding + DROP_W'(sop_dropped);
        outstanding <= DROP_W'(write && sop);
      end else begin
        outstanding <= outstanding + DROP_W'(write && sop) - DROP_W'(frame_done && outstanding != '0);
      end
    end
  end

  // Idle: no frame of this context in the edit, being written, in the FIFO,
  // on the wire or waiting as a cut rest. A frame stays outstanding until its
  // last fragment's result is back, so the transmit side needs no signal of
  // its own. Frames still counted while the FIFO is inactive are lost.
  always_ff @(posedge clk) begin
    if (rst) begin
      idle <= 1'b1;
    end else begin
      idle <= !source_busy && !in_frame && (outstanding == '0 || !fifo_active);
    end
  end

  // Open tells the transmit side that this side is out of reset and its FIFO
  // handshake is done. It crosses through bf_sync, one stage faster than the
  // release count through bf_gray_sync. Both fall at the first reset edge, so
  // open is seen low no later than the count is seen to jump to zero.
  always_ff @(posedge clk) begin
    if (rst) begin
      release_gray <= '0;
      end_gray     <= '0;
      open         <= 1'b0;
    end else begin
      release_gray <= released ^ (released >> 1);
      end_gray     <= ends ^ (ends >> 1);
      open         <= fifo_active;
    end
  end

endmodule
