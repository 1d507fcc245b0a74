// One splice of an egress frame: up to INSERT_BYTES bytes inserted, or
// REMOVE_BYTES bytes removed, at a byte position given with the sop word.
// Past the splice every output byte is the input byte at a fixed distance, so
// each output lane selects from a window of the held input word and the word
// at the input, without a byte buffer. The last stage of a context also pads
// short frames with zeros.
module bf_edit_align
  import bf_pkg::*;
  import bf_edit_pkg::*;
#(
    parameter int INSERT_BYTES = 4,
    parameter int REMOVE_BYTES = 4,
    parameter int SIDE_W       = 1,
    parameter bit PAD          = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 in_valid,
    output logic                                 in_ready,
    // A word taken while idle starts a frame, and sop is left to the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 in_sop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 in_eop,
    input  logic         [            63:0]      in_data,
    input  logic         [             3:0]      in_nbytes,
    input  logic                                 in_stomp,
    // Splice of the frame, taken with the sop word
    input  edit_splice_e                         in_splice,
    input  logic         [             5:0]      in_splice_at,
    input  logic         [INSERT_BYTES-1:0][7:0] in_insert,
    input  logic         [      SIDE_W-1:0]      in_side,
    output logic                                 out_valid,
    input  logic                                 out_ready,
    output logic                                 out_sop,
    output logic                                 out_eop,
    output logic         [            63:0]      out_data,
    output logic         [             3:0]      out_nbytes,
    output logic                                 out_stomp,
    output logic         [      SIDE_W-1:0]      out_side
);

  localparam int WordIndexW = 4;
  localparam logic [WordIndexW-1:0] LastWordIndex = '1;
  // Byte counts relative to the output word, signed
  localparam int RelW = 8;
  localparam logic signed [RelW-1:0] PadBytes = RelW'(MinFrameLen - 4);

  // Window: the held word and the word at the input
  logic                                 held_valid;
  logic                                 held_eop;
  logic         [            63:0]      held_data;
  logic         [             3:0]      held_nbytes;
  logic                                 held_stomp;

  // Frame state
  logic         [  WordIndexW-1:0]      word_index;
  logic                                 ahead;
  logic                                 padding;
  edit_splice_e                         splice;
  logic         [             5:0]      splice_at;
  logic         [INSERT_BYTES-1:0][7:0] insert;

  // Splice of the word in hand, from the sop word or the registers
  logic                                 idle;
  edit_splice_e                         plan_splice;
  logic         [             5:0]      plan_at;
  logic         [INSERT_BYTES-1:0][7:0] plan_insert;

  assign idle = !held_valid;

  always_comb begin
    if (idle) begin
      plan_splice = in_splice;
      plan_at     = in_splice_at;
      plan_insert = in_insert;
    end else begin
      plan_splice = splice;
      plan_at     = splice_at;
      plan_insert = insert;
    end
  end

  // Positions relative to the first byte of the output word. The word index
  // saturates past every splice position, where only the sign matters.
  logic        [     6:0] position;
  logic signed [RelW-1:0] to_splice;
  logic signed [RelW-1:0] to_pad;
  logic signed [RelW-1:0] input_left;
  logic signed [RelW-1:0] output_left;
  logic signed [RelW-1:0] final_left;
  logic                   end_seen;

  assign position  = {word_index, 3'b000};
  assign to_splice = RelW'(plan_at) - RelW'(position);
  assign to_pad    = PadBytes - RelW'(position);

  // Input bytes left from this output word on. Before the splice (and in
  // insert mode) the held word lies one word behind the output word, and
  // after a removal's skip it is level with it.
  assign end_seen  = held_eop || (in_valid && in_eop);

  always_comb begin
    if (ahead) begin
      input_left = held_eop ? RelW'(held_nbytes) : RelW'(8) + RelW'(in_nbytes);
    end else begin
      input_left = held_eop ? RelW'(held_nbytes) - RelW'(8) : RelW'(in_nbytes);
    end

    output_left = input_left;
    case (plan_splice)
      SPLICE_INSERT: begin
        if (input_left > to_splice) begin
          output_left = input_left + RelW'(INSERT_BYTES);
        end
      end
      SPLICE_REMOVE: begin
        if (input_left > to_splice + RelW'(REMOVE_BYTES)) begin
          output_left = input_left - RelW'(REMOVE_BYTES);
        end else if (input_left > to_splice) begin
          output_left = to_splice;
        end
      end
      default: ;
    endcase

    // Once the word after the end has gone out, only padding is left
    if (padding) begin
      output_left = '0;
    end

    final_left = output_left;
    if (PAD && output_left < to_pad) begin
      final_left = to_pad;
    end
  end

  // Flow. A removal first takes one input word without output (the skip),
  // so that the held word is level with the output word from then on.
  logic out_free;
  logic skip;
  logic emit;
  logic emit_last;
  logic take;

  assign out_free = !out_valid || out_ready;
  assign skip = held_valid && !held_eop && !ahead && plan_splice == SPLICE_REMOVE &&
      to_splice < RelW'(8);
  assign in_ready = !rst && !held_eop && (skip || out_free);
  assign take = in_valid && in_ready;
  assign emit = out_free && !skip && (held_eop || in_valid);
  assign emit_last = emit && end_seen && final_left <= RelW'(8);

  // Output lanes
  logic [15:0][7:0] window;
  logic [ 7:0][7:0] lanes;

  assign window = {in_data, held_data};

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      logic signed [RelW-1:0] from_splice;
      from_splice = RelW'(lane) - to_splice;
      lanes[lane] = window[8+lane];
      case (plan_splice)
        SPLICE_INSERT: begin
          if (from_splice >= RelW'(INSERT_BYTES)) begin
            lanes[lane] = window[8+lane-INSERT_BYTES];
          end else if (from_splice >= 0) begin
            lanes[lane] = '0;
            for (int i = 0; i < INSERT_BYTES; i++) begin
              if (from_splice == RelW'(i)) begin
                lanes[lane] = plan_insert[i];
              end
            end
          end
        end
        SPLICE_REMOVE: begin
          if (ahead) begin
            lanes[lane] = (from_splice >= 0) ? window[lane+REMOVE_BYTES] : window[lane];
          end
        end
        default: ;
      endcase
      // Bytes past the end of the edited frame are padding
      if (end_seen && RelW'(lane) >= output_left) begin
        lanes[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid  <= 1'b0;
      held_eop    <= 1'b0;
      held_data   <= '0;
      held_nbytes <= '0;
      held_stomp  <= 1'b0;
      word_index  <= '0;
      ahead       <= 1'b0;
      padding     <= 1'b0;
      splice      <= SPLICE_NONE;
      splice_at   <= '0;
      insert      <= '0;
      out_valid   <= 1'b0;
      out_sop     <= 1'b0;
      out_eop     <= 1'b0;
      out_data    <= '0;
      out_nbytes  <= '0;
      out_stomp   <= 1'b0;
      out_side    <= '0;
    end else begin
      if (out_ready) begin
        out_valid <= 1'b0;
      end

      // Input word into the window
      if (take) begin
        held_valid  <= 1'b1;
        held_eop    <= in_eop;
        held_data   <= in_data;
        held_nbytes <= in_nbytes;
        held_stomp  <= in_stomp;
        if (idle) begin
          splice    <= in_splice;
          splice_at <= in_splice_at;
          insert    <= in_insert;
        end
      end
      if (skip && take) begin
        ahead <= 1'b1;
      end

      // Output word
      if (emit) begin
        out_valid  <= 1'b1;
        out_sop    <= word_index == '0;
        out_eop    <= emit_last;
        out_data   <= lanes;
        out_nbytes <= emit_last ? 4'(final_left) : 4'd8;
        out_stomp  <= emit_last && (held_eop ? held_stomp : in_stomp);
        // The first output word goes out in the cycle the sop word is
        // taken, so the side fields need no copy of their own
        if (idle) begin
          out_side <= in_side;
        end
        if (word_index != LastWordIndex) begin
          word_index <= word_index + 1'b1;
        end
        if (held_eop) begin
          padding <= 1'b1;
        end
      end
      if (emit_last) begin
        held_valid <= 1'b0;
        held_eop   <= 1'b0;
        ahead      <= 1'b0;
        padding    <= 1'b0;
        word_index <= '0;
      end
    end
  end

endmodule
