// Transmit MAC of one port with the transmit part of the merge sublayer, in
// the XGMII transmit clock domain. We build each frame or mPacket lane-0
// aligned (start word, data, FCS or mCRC, terminate) and a half-word shifter
// places it on lane 0 or lane 4. With preemption active, a preemptable frame
// is cut at a word boundary for a waiting express frame or for hold, and its
// CRC, counts and capture are kept until the continuation is sent.
module bf_mac_tx
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int RELEASE_W = 4
) (
    input  logic                        clk,
    input  logic                        rst,
    // Express context
    input  logic                        fifo_valid,
    output logic                        fifo_ready,
    // The cut-through flag has done its work in the release count
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_word_t                    fifo_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        fifo_active,
    input  logic                        core_open,
    input  logic      [  RELEASE_W-1:0] released,
    // Preemptable context through the look-ahead
    input  logic                        pre_valid,
    output logic                        pre_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tx_word_t                    pre_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        pre_active,
    input  logic      [  RELEASE_W-1:0] pre_released,
    input  logic                        pre_cut_ok,
    input  logic                        pre_ahead_full,
    input  logic                        pre_in_hand,
    // Merge control
    input  logic                        preempt_active,
    input  logic                        hold,
    input  logic                        enable,
    input  logic      [FrameCountW-1:0] min_fragment,
    input  logic                        send_verify,
    input  logic                        send_respond,
    output logic                        verify_sent,
    output logic                        respond_sent,
    input  tick_t                       tick,
    output logic                        event_valid,
    output tx_event_t                   event_data,
    output logic                        held_rest,
    output logic      [           63:0] txd,
    output logic      [            7:0] txc
);

  typedef enum logic [1:0] {
    TxIdle,
    TxData,
    TxGap
  } tx_state_e;

  typedef enum logic [1:0] {
    SrcExpress,
    SrcPreempt,
    SrcMpacket
  } source_e;

  tx_state_e                   state;
  source_e                     source;
  logic      [  RELEASE_W-1:0] started;
  logic      [  RELEASE_W-1:0] pre_started;
  logic      [           31:0] crc;
  logic      [           31:0] crc_word;
  logic      [FrameCountW-1:0] bytes;
  logic      [FrameCountW-1:0] fragment_bytes;
  logic                        offset;
  logic                        next_offset;
  logic      [            1:0] deficit;
  logic      [            1:0] gap_left;
  logic                        late;
  logic                        discarding;
  logic                        pre_discarding;
  logic                        tail_valid;
  logic      [           63:0] tail_data;
  logic      [            7:0] tail_ctrl;
  logic                        ts_valid;
  logic      [           15:0] ts_tag;
  cap_t                        ts_cap;
  logic      [            2:0] mpacket_words;

  // Preemptable frame between fragments
  logic                        pre_open;
  logic                        pre_cuttable;
  logic      [FrameCountW-1:0] pre_min_fragment;
  logic                        continuation;
  logic      [            1:0] frame_count;
  logic      [            1:0] current_frame;
  logic      [            1:0] fragment_count;
  logic      [           31:0] pre_crc;
  logic      [FrameCountW-1:0] pre_bytes;
  logic                        pre_ts_valid;
  logic      [           15:0] pre_ts_tag;
  cap_t                        pre_ts_cap;

  // Word built this cycle, lane 0 aligned
  logic      [           63:0] word_data;
  logic      [            7:0] word_ctrl;
  logic      [           31:0] hold_data;
  logic      [            3:0] hold_ctrl;

  // Current source. Its start fields are read from the FIFO heads.
  logic                        src_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  tx_word_t                    src_data;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                        can_start;
  logic                        pre_can_start;
  logic                        pre_can_resume;
  logic                        hold_active;
  logic                        start;
  logic                        start_mpacket;
  logic                        start_express;
  logic                        start_pre;
  logic                        resume_pre;
  logic      [           63:0] start_data;
  logic                        start_offset;
  logic                        pop;
  logic                        pre_pop;
  logic                        underrun;
  logic                        cut;
  logic                        frame_end;
  logic      [            3:0] end_bytes;
  logic      [           31:0] fcs;
  logic      [          127:0] end_data;
  logic      [           15:0] end_ctrl;

  // Gap after a frame
  logic      [            1:0] remainder;
  logic                        extend;
  logic      [            2:0] quarters;
  logic      [            2:0] gap_words;
  logic      [            1:0] deficit_next;

  // Result waiting for its terminate character
  tx_event_t                   end_event;
  logic      [            1:0] end_delay;
  logic      [            1:0] event_wait;
  tx_event_t                   event_held;

  // After a core reset the read side of the FIFO can still show words
  // written before it, until the flush reaches us. We therefore start only
  // while the core side reports open, which it does only after the flush.
  assign can_start = fifo_active && core_open && !discarding && fifo_valid && fifo_data.sop &&
      (released != started);
  // A fragment that may be cut starts only with enough of its frame in hand
  // to reach the next cut point while the express context takes the read
  // slots.
  assign pre_can_start = pre_active && !pre_open && !pre_discarding && pre_valid &&
      pre_data.sop && (pre_released != pre_started) &&
      ((pre_ahead_full && pre_in_hand) || !preempt_active);
  assign pre_can_resume = pre_active && pre_open && pre_valid && pre_ahead_full && pre_in_hand;

  // A low transmit enable stops the preemptable MAC as hold does, and also
  // keeps every frame and continuation from starting
  assign hold_active = (hold || !enable) && preempt_active;

  // Start priority: respond, verify, express, then preemptable
  always_comb begin
    start_mpacket = 1'b0;
    start_express = 1'b0;
    start_pre     = 1'b0;
    resume_pre    = 1'b0;
    if (state == TxIdle) begin
      if (send_respond || send_verify) begin
        start_mpacket = 1'b1;
      end else if (enable && can_start) begin
        start_express = 1'b1;
      end else if (enable && !hold_active && pre_can_resume) begin
        resume_pre = 1'b1;
      end else if (enable && !hold_active && pre_can_start) begin
        start_pre = 1'b1;
      end
    end
    start = start_mpacket || start_express || start_pre || resume_pre;
  end
  assign verify_sent  = start_mpacket && !send_respond;
  assign respond_sent = start_mpacket && send_respond;

  // Start word
  always_comb begin
    logic [7:0] smd;
    smd = SmdExpress;
    if (start_mpacket) begin
      smd = send_respond ? SmdRespond : SmdVerify;
    end else if (start_pre && preempt_active) begin
      smd = SmdStart[frame_count];
    end
    if (resume_pre) begin
      start_data = {
        FragCountCode[fragment_count], SmdCont[current_frame], {5{PreambleByte}}, XgmiiStart
      };
    end else begin
      start_data = {smd, {6{PreambleByte}}, XgmiiStart};
    end
  end

  assign start_offset = late ? 1'b0 : next_offset;

  // Words of the frame or mPacket in progress. A verify or respond carries
  // 60 zero bytes.
  always_comb begin
    src_valid = 1'b1;
    src_data  = '0;
    case (source)
      SrcExpress: begin
        src_valid = fifo_valid && fifo_active && core_open;
        src_data  = fifo_data;
      end
      SrcPreempt: begin
        src_valid = pre_valid && pre_active;
        src_data  = pre_data;
      end
      default: begin
        src_data.eop = mpacket_words == 3'(VerifyWords - 1);
        src_data.nbytes = src_data.eop ? 4'd4 : 4'd8;
      end
    endcase
  end

  // A fragment may end before the next word once the minimum fragment is
  // sent and at least 60 bytes of the frame are left. Once preemption is
  // inactive a frame on the wire is sent to its end.
  assign cut = (state == TxData) && (source == SrcPreempt) && pre_cuttable && pre_cut_ok &&
      preempt_active && (can_start || hold_active) && (fragment_bytes >= pre_min_fragment);
  assign underrun = (state == TxData) && !cut && !src_valid;
  assign frame_end = (state == TxData) && (cut || underrun || src_data.eop);

  // Words leave a FIFO in a frame, while discarding the rest of an underrun
  // frame, and when a word without sop sits at the head.
  always_comb begin
    pop = 1'b0;
    pre_pop = 1'b0;
    if (state == TxData && source == SrcExpress) begin
      pop = fifo_valid && fifo_active && core_open;
    end else if (discarding || (state == TxIdle && !fifo_data.sop)) begin
      pop = fifo_valid;
    end
    if (state == TxData && source == SrcPreempt) begin
      pre_pop = src_valid && !cut;
    end else if (pre_discarding || (state == TxIdle && !pre_open && !pre_data.sop)) begin
      pre_pop = pre_valid;
    end
  end
  assign fifo_ready = pop;
  assign pre_ready  = pre_pop;

  bf_crc32_d64 u_crc (
      .crc_in (crc),
      .data   (src_data.data),
      .nbytes (src_data.eop ? src_data.nbytes : 4'd8),
      .crc_out(crc_word)
  );

  // Last word with FCS or mCRC and terminate. An underrun sends an error
  // character in place of the next byte and the CRC so far as a stomped
  // FCS. A cut sends the mCRC of the bytes so far and no data.
  always_comb begin
    logic [63:0] last_data;
    end_bytes = underrun ? 4'd1 : cut ? 4'd0 : src_data.nbytes;
    if (underrun) begin
      fcs = crc;
    end else if (cut) begin
      fcs = ~crc ^ McrcMask;
    end else if (source == SrcMpacket) begin
      fcs = ~crc_word ^ McrcMask;
    end else if (src_data.stomp) begin
      fcs = crc_word;
    end else begin
      fcs = ~crc_word;
    end
    last_data = underrun ? {56'd0, XgmiiError} : src_data.data;
    for (int k = 0; k < 16; k++) begin
      if (k < 8 && 4'(k) < end_bytes) begin
        end_data[8*k+:8] = last_data[8*k+:8];
        end_ctrl[k] = underrun;
      end else if (5'(k) < 5'(end_bytes) + 5'd4) begin
        end_data[8*k+:8] = fcs[8*(k-int'(end_bytes))+:8];
        end_ctrl[k] = 1'b0;
      end else if (5'(k) == 5'(end_bytes) + 5'd4) begin
        end_data[8*k+:8] = XgmiiTerminate;
        end_ctrl[k] = 1'b1;
      end else begin
        end_data[8*k+:8] = XgmiiIdle;
        end_ctrl[k] = 1'b1;
      end
    end
  end

  // Deficit idle count: shorten the gap by up to three bytes while the
  // deficit allows it, else stretch it to the next lane 0 or lane 4.
  always_comb begin
    remainder = end_bytes[1:0];
    // The two-bit sum wraps to the deficit left after a stretch.
    extend = 3'(deficit) + 3'(remainder) > 3'd3;
    deficit_next = deficit + remainder;
    quarters = 3'(end_bytes[3:2]) + 3'd4 + 3'(extend);
    gap_words = (3'(offset) + quarters) >> 1;
  end

  // Word of this cycle
  always_comb begin
    word_data = {8{XgmiiIdle}};
    word_ctrl = '1;
    if (start) begin
      word_data = start_data;
      word_ctrl = 8'h01;
    end else if (state == TxData) begin
      if (frame_end) begin
        word_data = end_data[63:0];
        word_ctrl = end_ctrl[7:0];
      end else begin
        word_data = src_data.data;
        word_ctrl = '0;
      end
    end else if (state == TxGap && tail_valid) begin
      word_data = tail_data;
      word_ctrl = tail_ctrl;
    end
  end

  // Frame state
  always_ff @(posedge clk) begin
    if (rst) begin
      state            <= TxIdle;
      source           <= SrcExpress;
      started          <= '0;
      pre_started      <= '0;
      crc              <= '1;
      bytes            <= '0;
      fragment_bytes   <= '0;
      offset           <= 1'b0;
      next_offset      <= 1'b0;
      deficit          <= '0;
      gap_left         <= '0;
      late             <= 1'b0;
      discarding       <= 1'b0;
      pre_discarding   <= 1'b0;
      tail_valid       <= 1'b0;
      tail_data        <= '0;
      tail_ctrl        <= '0;
      ts_valid         <= 1'b0;
      ts_tag           <= '0;
      ts_cap           <= '0;
      mpacket_words    <= '0;
      pre_open         <= 1'b0;
      pre_cuttable     <= 1'b0;
      pre_min_fragment <= '0;
      continuation     <= 1'b0;
      frame_count      <= '0;
      current_frame    <= '0;
      fragment_count   <= '0;
      pre_crc          <= '1;
      pre_bytes        <= '0;
      pre_ts_valid     <= 1'b0;
      pre_ts_tag       <= '0;
      pre_ts_cap       <= '0;
    end else begin
      case (state)
        TxIdle: begin
          if (start) begin
            state          <= TxData;
            offset         <= start_offset;
            late           <= 1'b0;
            fragment_bytes <= '0;
            mpacket_words  <= '0;
            if (late) begin
              deficit <= '0;
            end
          end else begin
            late <= 1'b1;
          end
          if (start) begin
            continuation <= resume_pre;
          end
          if (start_mpacket) begin
            source <= SrcMpacket;
            crc    <= '1;
          end
          if (start_express) begin
            source   <= SrcExpress;
            started  <= started + 1'b1;
            crc      <= '1;
            bytes    <= FrameCountW'(FcsBytes);
            ts_valid <= fifo_data.ts_request;
            ts_tag   <= fifo_data.ts_tag;
            ts_cap   <= '{tick: tick, frac: '0, lane4: start_offset};
          end
          if (start_pre) begin
            source           <= SrcPreempt;
            pre_started      <= pre_started + 1'b1;
            pre_cuttable     <= preempt_active;
            pre_min_fragment <= min_fragment;
            crc              <= '1;
            bytes            <= FrameCountW'(FcsBytes);
            ts_valid         <= pre_data.ts_request;
            ts_tag           <= pre_data.ts_tag;
            ts_cap           <= '{tick: tick, frac: '0, lane4: start_offset};
            if (preempt_active) begin
              current_frame  <= frame_count;
              frame_count    <= frame_count + 1'b1;
              fragment_count <= '0;
            end
          end
          if (resume_pre) begin
            source         <= SrcPreempt;
            crc            <= pre_crc;
            bytes          <= pre_bytes;
            ts_valid       <= pre_ts_valid;
            ts_tag         <= pre_ts_tag;
            ts_cap         <= pre_ts_cap;
            fragment_count <= fragment_count + 1'b1;
          end
        end
        TxData: begin
          if (!underrun && !cut) begin
            crc            <= crc_word;
            bytes          <= bytes + FrameCountW'(src_data.eop ? src_data.nbytes : 4'd8);
            fragment_bytes <= fragment_bytes + FrameCountW'(src_data.eop ? src_data.nbytes : 4'd8);
            mpacket_words  <= mpacket_words + 1'b1;
          end
          if (frame_end) begin
            state       <= TxGap;
            gap_left    <= 2'(gap_words - 3'd1);
            next_offset <= offset ^ quarters[0];
            deficit     <= deficit_next;
            tail_valid  <= end_bytes > 4'd3;
            tail_data   <= end_data[127:64];
            tail_ctrl   <= end_ctrl[15:8];
            if (source == SrcExpress) begin
              discarding <= underrun && fifo_active;
            end
            if (source == SrcPreempt) begin
              pre_open       <= cut;
              pre_discarding <= underrun && pre_active;
            end
            if (cut) begin
              pre_crc      <= crc;
              pre_bytes    <= bytes;
              pre_ts_valid <= ts_valid;
              pre_ts_tag   <= ts_tag;
              pre_ts_cap   <= ts_cap;
            end
          end
        end
        TxGap: begin
          tail_valid <= 1'b0;
          gap_left   <= gap_left - 1'b1;
          if (gap_left == 2'd1) begin
            state <= TxIdle;
          end
        end
        default: state <= TxIdle;
      endcase

      if (discarding && pop && fifo_data.eop) begin
        discarding <= 1'b0;
      end
      if (!fifo_active) begin
        discarding <= 1'b0;
      end
      if (!fifo_active || !core_open) begin
        started <= '0;
      end

      // The preemptable look-ahead is inactive whenever its FIFO or core
      // side is, and a frame left open between fragments is then lost.
      if (pre_discarding && pre_pop && pre_data.eop) begin
        pre_discarding <= 1'b0;
      end
      if (!pre_active) begin
        pre_discarding <= 1'b0;
        pre_started    <= '0;
        if (state != TxData || source != SrcPreempt) begin
          pre_open <= 1'b0;
        end
      end
    end
  end

  // Frame result. Verify and respond mPackets give none, and a cut gives
  // one that only counts the fragment.
  always_comb begin
    end_event = '{
        preemptable: source == SrcPreempt,
        fragment: continuation && source == SrcPreempt,
        sent: !underrun && !cut,
        underrun: underrun,
        stomped: !underrun && !cut && src_data.stomp,
        bytes: bytes + FrameCountW'(end_bytes),
        ts_valid: ts_valid && !cut,
        ts_tag: ts_tag,
        cap: ts_cap
    };
  end

  // The result leaves with the terminate character, at byte end_bytes + 4 of
  // the end word and tail. The lane 4 shifter holds an upper half one cycle
  // more.
  // A transmit reset before then drops the result, so a frame counts as sent
  // exactly when its terminate character has reached XGMII.
  assign end_delay = 2'(end_bytes >= 4'd4) + 2'(offset && !end_bytes[2]);

  always_ff @(posedge clk) begin
    if (rst) begin
      event_wait <= '0;
      event_held <= '0;
    end else if (frame_end && source != SrcMpacket && end_delay != 2'd0) begin
      event_wait <= end_delay;
      event_held <= end_event;
    end else if (event_wait != 2'd0) begin
      event_wait <= event_wait - 1'b1;
    end
  end

  always_comb begin
    event_valid = 1'b0;
    event_data  = event_held;
    if (event_wait == 2'd1) begin
      event_valid = 1'b1;
    end else if (frame_end && source != SrcMpacket && end_delay == 2'd0) begin
      event_valid = 1'b1;
      event_data  = end_event;
    end
  end

  // Rest of a frame cut under hold. It is set with the cut and cleared when
  // the terminate of the frame's last fragment is launched, which is when its
  // result leaves. A rest that an express frame cut off is reported too once
  // transmit enable falls, because it then waits as long as the port stops.
  logic pre_frame_done;

  assign pre_frame_done = event_valid && event_data.preemptable &&
      (event_data.sent || event_data.underrun);

  always_ff @(posedge clk) begin
    if (rst) begin
      held_rest <= 1'b0;
    end else if (!pre_active) begin
      held_rest <= 1'b0;
    end else if ((frame_end && cut && hold_active) || (pre_open && !enable)) begin
      held_rest <= 1'b1;
    end else if (pre_frame_done) begin
      held_rest <= 1'b0;
    end
  end

  // Lane 4 shifter and output register
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_data <= {4{XgmiiIdle}};
      hold_ctrl <= '1;
      txd       <= {8{XgmiiIdle}};
      txc       <= '1;
    end else begin
      hold_data <= word_data[63:32];
      hold_ctrl <= word_ctrl[7:4];
      if ((start && start_offset) || (state != TxIdle && offset)) begin
        txd <= {word_data[31:0], hold_data};
        txc <= {word_ctrl[3:0], hold_ctrl};
      end else begin
        txd <= word_data;
        txc <= word_ctrl;
      end
    end
  end

endmodule
