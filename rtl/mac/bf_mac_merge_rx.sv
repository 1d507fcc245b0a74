// Receive part of the merge sublayer, in the XGMII receive clock domain.
// We check verify and respond mPackets in the lane-0 aligned word stream of
// the receive MAC and reassemble SMD-S and SMD-C mPackets into the
// preemptable receive FIFO. Four bytes are always held back, so the CRC runs
// over frame bytes only and the held bytes are the mCRC or FCS at the
// terminate. Reassembly results travel to the core with the FIFO words, so a
// reset drops them along with the frame.
module bf_mac_merge_rx
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  logic     [  63:0] data,
    input  logic     [   7:0] ctrl,
    input  cap_t              start_cap,
    input  logic     [LenW:0] max_frame_len,
    output logic              verify_seen,
    output logic              respond_seen,
    output logic              link_up,
    output logic              fifo_valid,
    input  logic              fifo_ready,
    output rx_word_t          fifo_data,
    input  logic              fifo_active
);

  localparam int CountW = 7;
  localparam logic [CountW-1:0] PacketBytes = CountW'(VerifyWords * 8);
  localparam logic [CountW-1:0] ZeroBytes = CountW'(VerifyWords * 8 - 4);
  localparam int FrameW = LenW + 2;

  // Word decode
  logic       start_word;
  logic       preamble_ok;
  logic       short_preamble_ok;
  logic       smd_mpacket;
  logic       smd_start;
  logic       smd_cont;
  logic [1:0] smd_count;
  logic       smd_known;
  logic       fragment_count_ok;
  logic [1:0] next_fragment;
  logic [3:0] data_bytes;
  logic       word_end;
  logic       term_ok;

  always_comb begin
    start_word  = ctrl[0] && (data[7:0] == XgmiiStart) && (ctrl[7:1] == '0);
    preamble_ok = 1'b1;
    for (int k = 1; k < 6; k++) begin
      if (data[8*k+:8] != PreambleByte) begin
        preamble_ok = 1'b0;
      end
    end
    short_preamble_ok = preamble_ok;
    preamble_ok = preamble_ok && (data[55:48] == PreambleByte);

    smd_mpacket = preamble_ok && ((data[63:56] == SmdVerify) || (data[63:56] == SmdRespond));
    smd_start = 1'b0;
    smd_cont = 1'b0;
    smd_count = '0;
    smd_known = smd_mpacket || (preamble_ok && data[63:56] == SmdExpress);
    for (int n = 0; n < 4; n++) begin
      if (preamble_ok && data[63:56] == SmdStart[n]) begin
        smd_start = 1'b1;
        smd_count = 2'(n);
      end
      if (short_preamble_ok && data[55:48] == SmdCont[n]) begin
        smd_cont  = 1'b1;
        smd_count = 2'(n);
      end
    end
    smd_known  = smd_known || smd_start || smd_cont;

    data_bytes = 4'd8;
    for (int k = 7; k >= 0; k--) begin
      if (ctrl[k]) begin
        data_bytes = 4'(k);
      end
    end
    fragment_count_ok = data[63:56] == FragCountCode[next_fragment];

    // An error character ends the mPacket as a bad end, and the lanes after
    // the terminate are not part of it
    word_end = ctrl != '0;
    term_ok = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) == data_bytes) begin
        term_ok = data[8*k+:8] == XgmiiTerminate;
      end
    end
  end

  // Verify and respond
  logic              in_verify;
  logic              respond;
  logic              zeros_ok;
  logic [CountW-1:0] count;
  logic [      31:0] verify_crc;
  logic [      31:0] verify_crc_word;
  logic [      31:0] verify_crc_next;
  logic              zeros_word;
  logic [CountW-1:0] count_next;

  // Bytes before the mCRC must be zero
  always_comb begin
    zeros_word = 1'b1;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) < data_bytes && count + CountW'(k) < ZeroBytes && data[8*k+:8] != 8'h00) begin
        zeros_word = 1'b0;
      end
    end
    count_next = count + CountW'(data_bytes);
  end

  bf_crc32_d64 u_verify_crc (
      .crc_in (verify_crc),
      .data   (data),
      .nbytes (data_bytes),
      .crc_out(verify_crc_word)
  );

  // The CRC block takes a count of zero as eight bytes
  assign verify_crc_next = (data_bytes == '0) ? verify_crc : verify_crc_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_verify    <= 1'b0;
      respond      <= 1'b0;
      zeros_ok     <= 1'b0;
      count        <= '0;
      verify_crc   <= '1;
      verify_seen  <= 1'b0;
      respond_seen <= 1'b0;
    end else begin
      verify_seen  <= 1'b0;
      respond_seen <= 1'b0;
      if (start_word) begin
        in_verify  <= smd_mpacket;
        respond    <= data[63:56] == SmdRespond;
        zeros_ok   <= 1'b1;
        count      <= '0;
        verify_crc <= '1;
      end else if (in_verify) begin
        verify_crc <= verify_crc_next;
        zeros_ok   <= zeros_ok && zeros_word;
        // A long run of data can only be a broken packet, so we stop early
        if (word_end || count_next > PacketBytes) begin
          in_verify <= 1'b0;
          if (word_end && term_ok && count_next == PacketBytes && zeros_ok && zeros_word &&
              verify_crc_next == McrcResidue) begin
            verify_seen  <= !respond;
            respond_seen <= respond;
          end
        end else begin
          count <= count_next;
        end
      end
    end
  end

  // Link fault
  localparam int FaultSets = 4;
  localparam int FaultGapWords = 64;
  localparam int SettleCycles = 4;
  localparam logic [7:0] XgmiiSequence = 8'h9C;
  localparam logic [7:0] LocalFault = 8'h01;
  localparam logic [7:0] RemoteFault = 8'h02;

  logic [                      1:0] fault_in;
  logic [                      2:0] fault_sets;
  logic [                      2:0] fault_count;
  logic [$clog2(FaultGapWords)-1:0] fault_gap;
  logic                             link_fault;
  logic [ $clog2(SettleCycles)-1:0] settle;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      fault_in[h] = ctrl[4*h] && (data[32*h+:8] == XgmiiSequence) && (ctrl[4*h+1+:3] == '0) &&
          (data[32*h+8+:16] == '0) &&
          ((data[32*h+24+:8] == LocalFault) || (data[32*h+24+:8] == RemoteFault));
    end
    fault_sets = fault_count + 3'(fault_in[0]) + 3'(fault_in[1]);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      fault_count <= '0;
      fault_gap   <= '0;
      link_fault  <= 1'b0;
      settle      <= '0;
      link_up     <= 1'b0;
    end else begin
      if (fault_in != '0) begin
        fault_gap   <= '0;
        fault_count <= (fault_sets > 3'(FaultSets)) ? 3'(FaultSets) : fault_sets;
        if (fault_sets >= 3'(FaultSets)) begin
          link_fault <= 1'b1;
        end
      end else if (fault_gap == '1) begin
        fault_count <= '0;
        link_fault  <= 1'b0;
      end else begin
        fault_gap <= fault_gap + 1'b1;
      end

      // The receive side counts as up a few cycles after its reset, so that
      // even a one-cycle reset is long enough to cross to the transmit side
      if (settle != '1) begin
        settle <= settle + 1'b1;
      end
      link_up <= (settle == '1) && !link_fault;
    end
  end

  // Reassembly state
  logic                    in_fragment;
  logic                    assembling;
  logic                    discarding;
  logic                    writing;
  logic                    sop_pending;
  logic                    split;
  logic       [       1:0] frame_number;
  logic       [      31:0] crc;
  logic       [      31:0] held;
  logic       [       2:0] held_count;
  logic       [      55:0] stage;
  logic       [       2:0] stage_count;
  logic                    pending_valid;
  logic       [      63:0] pending;
  logic       [FrameW-1:0] frame_bytes;
  logic       [    LenW:0] frame_limit;
  logic       [FrameW-1:0] cut_point;
  logic                    runt_event;
  logic                    tail_sop;
  cap_t                    frame_cap;
  logic       [       1:0] tail_count;
  logic       [      63:0] tail_first;
  logic       [      63:0] tail_last;
  logic       [       3:0] tail_nbytes;
  rx_status_t              tail_status;

  // Bytes of this word behind the held ones, and the four held back
  logic       [      95:0] combined;
  logic       [       3:0] total;
  logic       [       3:0] emit;
  logic       [      63:0] emitted;
  logic       [      31:0] held_next;
  logic       [       2:0] held_count_next;
  logic       [      31:0] crc_word;
  logic       [      31:0] crc_next;
  logic       [     119:0] packed_bytes;
  logic       [       3:0] packed_count;
  logic                    fcs_ok;
  logic                    mcrc_ok;
  rx_status_t              end_status;

  // Bytes above the valid count are cleared, so that the packer can merge
  // words with an OR
  function automatic logic [63:0] low_bytes(input logic [63:0] value, input logic [3:0] n);
    logic [63:0] result;
    for (int k = 0; k < 8; k++) begin
      result[8*k+:8] = (4'(k) < n) ? value[8*k+:8] : 8'd0;
    end
    return result;
  endfunction

  always_comb begin
    total = 4'(held_count) + (word_end ? data_bytes : 4'd8);
    combined = ({32'd0, low_bytes(data, data_bytes)} << (8 * held_count)) | {64'd0, held};
    emit = (total > 4'd4) ? total - 4'd4 : 4'd0;
    emitted = low_bytes(combined[63:0], emit);
    held_next = 32'(combined >> (8 * emit));
    held_count_next = (total > 4'd4) ? 3'd4 : 3'(total);
    packed_bytes = {64'd0, stage} | ({56'd0, emitted} << (8 * stage_count));
    packed_count = 4'(stage_count) + emit;
  end

  bf_crc32_d64 u_crc (
      .crc_in (crc),
      .data   (emitted),
      .nbytes (emit),
      .crc_out(crc_word)
  );

  always_comb begin
    logic [FrameW-1:0] length;
    crc_next = (emit == '0) ? crc : crc_word;
    fcs_ok = (held_count_next == 3'd4) && (held_next == ~crc_next);
    mcrc_ok = (held_count_next == 3'd4) && (held_next == (~crc_next ^ McrcMask));
    length = frame_bytes + FrameW'(emit) + FrameW'(FcsBytes);
    end_status = '{
        fcs_bad: 1'b0,
        xgmii_error: 1'b0,
        oversize: length > FrameW'(frame_limit),
        runt: length < FrameW'(MinFrameLen),
        truncated: 1'b0
    };
  end

  // Reassembly results of the last cycle, and those still waiting for a
  // write slot
  logic         fragment_seen;
  logic         assembly_ok;
  logic         assembly_error;
  logic         smd_error;
  merge_event_t events_waiting;
  merge_event_t events;

  assign events = events_waiting | {fragment_seen, assembly_ok, assembly_error, smd_error, 1'b0};

  // Write port: one word per cycle, from the body or from the tail
  logic     write_req;
  rx_word_t write_word;
  logic     body_end;
  logic     body_bad;
  logic     cont_ok;
  logic     lost_open;

  assign body_end = in_fragment && word_end;
  assign cont_ok = assembling && (smd_count == frame_number) && fragment_count_ok;
  // A frame left open in the FIFO is closed when its reassembly fails at
  // the start of the next mPacket
  assign lost_open = start_word && writing && !sop_pending && pending_valid &&
      ((smd_start && assembling) || (smd_cont && !cont_ok));
  assign body_bad = !term_ok || !(fcs_ok || mcrc_ok);

  // An oversize frame is cut where the receive MAC cuts an express frame of
  // the same length: after the last full word within the limit, once four
  // more frame bytes are known
  logic cut;

  assign cut = in_fragment && !start_word && !(word_end && body_bad) &&
      (frame_bytes + FrameW'(emit) >= cut_point + FrameW'(FcsBytes));

  always_comb begin
    write_req = 1'b0;
    write_word = '{
        merge: events,
        event_only: 1'b0,
        sop: sop_pending,
        eop: 1'b0,
        nbytes: 4'd8,
        status: '0,
        cap: frame_cap,
        data: pending
    };
    if (tail_count != '0) begin
      write_req = 1'b1;
      write_word.sop = tail_sop;
      write_word.eop = tail_count == 2'd1;
      write_word.data = (tail_count == 2'd1) ? tail_last : tail_first;
      write_word.nbytes = (tail_count == 2'd1) ? tail_nbytes : 4'd8;
      write_word.status = (tail_count == 2'd1) ? tail_status : '0;
    end else if (lost_open) begin
      write_req = 1'b1;
      write_word.eop = 1'b1;
      write_word.status = '{truncated: 1'b1, default: 1'b0};
      write_word.merge.discarded = 1'b1;
    end else if (cut && writing && pending_valid) begin
      // Pending is the last word to deliver, or the one before it
      write_req = 1'b1;
      if (frame_bytes >= cut_point) begin
        write_word.eop = 1'b1;
        write_word.status = '{oversize: 1'b1, default: 1'b0};
      end
    end else if (in_fragment && writing && pending_valid) begin
      if (body_end && body_bad) begin
        // A broken fragment closes the frame as truncated
        write_req = !sop_pending;
        write_word.eop = 1'b1;
        write_word.status = '{truncated: 1'b1, default: 1'b0};
        write_word.merge.discarded = 1'b1;
      end else if (body_end && fcs_ok && packed_count == '0) begin
        write_req = 1'b1;
        write_word.eop = 1'b1;
        write_word.status = end_status;
      end else if (body_end && fcs_ok) begin
        write_req = 1'b1;
      end else if (packed_count >= 4'd8) begin
        write_req = 1'b1;
      end
    end
  end

  // Results with no word to ride on go as a word of their own
  always_comb begin
    fifo_valid = write_req && fifo_active;
    fifo_data  = write_word;
    if (!write_req && (events != '0 || runt_event)) begin
      fifo_valid = fifo_active;
      fifo_data = '{
          merge: events,
          event_only: 1'b1,
          sop: 1'b0,
          eop: 1'b0,
          nbytes: '0,
          status: '{runt: runt_event, default: 1'b0},
          cap: '0,
          data: '0
      };
    end
  end

  // Results are dropped while the FIFO is inactive, like the frames
  always_ff @(posedge clk) begin
    if (rst || !fifo_active || (fifo_valid && fifo_ready)) begin
      events_waiting <= '0;
    end else begin
      events_waiting <= events;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_fragment    <= 1'b0;
      assembling     <= 1'b0;
      discarding     <= 1'b0;
      writing        <= 1'b0;
      sop_pending    <= 1'b0;
      split          <= 1'b0;
      frame_number   <= '0;
      next_fragment  <= '0;
      crc            <= '1;
      held           <= '0;
      held_count     <= '0;
      stage          <= '0;
      stage_count    <= '0;
      pending_valid  <= 1'b0;
      pending        <= '0;
      frame_bytes    <= '0;
      frame_cap      <= '0;
      frame_limit    <= '0;
      cut_point      <= '0;
      runt_event     <= 1'b0;
      tail_sop       <= 1'b0;
      tail_count     <= '0;
      tail_first     <= '0;
      tail_last      <= '0;
      tail_nbytes    <= '0;
      tail_status    <= '0;
      fragment_seen  <= 1'b0;
      assembly_ok    <= 1'b0;
      assembly_error <= 1'b0;
      smd_error      <= 1'b0;
    end else begin
      fragment_seen  <= 1'b0;
      assembly_ok    <= 1'b0;
      assembly_error <= 1'b0;
      smd_error      <= 1'b0;

      if (tail_count != '0) begin
        tail_count <= tail_count - 1'b1;
        tail_sop   <= 1'b0;
      end
      if (!write_req || !fifo_active) begin
        runt_event <= 1'b0;
      end

      // A word lost to a full FIFO ends the writing, and the core side
      // closes the frame as truncated at the next sop
      if (write_req && !fifo_ready) begin
        writing <= 1'b0;
      end
      if (!fifo_active) begin
        writing <= 1'b0;
      end

      if (start_word) begin
        in_fragment <= 1'b0;
        held        <= '0;
        held_count  <= '0;
        if (smd_start) begin
          // A frame still open is lost
          assembly_error <= assembling;
          in_fragment    <= 1'b1;
          assembling     <= 1'b1;
          discarding     <= 1'b0;
          writing        <= fifo_active;
          sop_pending    <= 1'b1;
          split          <= 1'b0;
          frame_number   <= smd_count;
          next_fragment  <= '0;
          crc            <= '1;
          stage          <= '0;
          stage_count    <= '0;
          pending_valid  <= 1'b0;
          frame_bytes    <= '0;
          frame_cap      <= start_cap;
          frame_limit    <= max_frame_len;
          cut_point      <= FrameW'({max_frame_len[LenW:3], 3'b000});
        end else if (smd_cont) begin
          // Each failed frame counts once, so the rest of one is ignored
          if (cont_ok) begin
            in_fragment   <= 1'b1;
            next_fragment <= next_fragment + 1'b1;
            fragment_seen <= 1'b1;
          end else if (assembling) begin
            assembly_error <= 1'b1;
            assembling     <= 1'b0;
            discarding     <= 1'b1;
            writing        <= 1'b0;
          end else if (!discarding || smd_count != frame_number) begin
            smd_error <= 1'b1;
          end
        end else if (short_preamble_ok && !smd_known) begin
          smd_error <= 1'b1;
        end
      end else if (in_fragment) begin
        crc         <= crc_next;
        held        <= held_next;
        held_count  <= held_count_next;
        frame_bytes <= frame_bytes + FrameW'(emit);

        // Full words go out one behind, so the last one can carry eop
        if (packed_count >= 4'd8) begin
          stage         <= packed_bytes[119:64];
          stage_count   <= 3'(packed_count - 4'd8);
          pending       <= packed_bytes[63:0];
          pending_valid <= 1'b1;
          if (write_req && tail_count == '0 && pending_valid) begin
            sop_pending <= 1'b0;
          end
        end else begin
          stage       <= packed_bytes[55:0];
          stage_count <= 3'(packed_count);
        end

        // The rest of a cut frame is ignored like that of a discarded one
        if (cut) begin
          in_fragment <= 1'b0;
          assembling  <= 1'b0;
          discarding  <= 1'b1;
          writing     <= 1'b0;
          if (writing && frame_bytes < cut_point) begin
            tail_count  <= 2'd1;
            tail_sop    <= 1'b0;
            tail_last   <= packed_bytes[63:0];
            tail_nbytes <= 4'd8;
            tail_status <= '{oversize: 1'b1, default: 1'b0};
          end
        end else if (word_end) begin
          in_fragment <= 1'b0;
          if (body_bad) begin
            assembly_error <= 1'b1;
            assembling     <= 1'b0;
            discarding     <= 1'b1;
          end else if (mcrc_ok) begin
            split <= 1'b1;
          end else begin
            assembly_ok <= split && !end_status.oversize;
            assembling  <= 1'b0;
            // Up to two more words after the pending one. A frame with no
            // word written yet starts in them, and one with no byte at all
            // is reported as a runt.
            if (writing) begin
              tail_sop <= !pending_valid;
              if (packed_count > 4'd8) begin
                tail_count  <= 2'd2;
                tail_first  <= packed_bytes[63:0];
                tail_last   <= {8'd0, packed_bytes[119:64]};
                tail_nbytes <= packed_count - 4'd8;
              end else if (packed_count != '0) begin
                tail_count  <= 2'd1;
                tail_last   <= packed_bytes[63:0];
                tail_nbytes <= packed_count;
              end else if (!pending_valid) begin
                runt_event <= 1'b1;
              end
              tail_status <= end_status;
            end
          end
        end
      end
    end
  end

endmodule
