// Receive MAC of one port, in the XGMII receive clock domain.
// We realign frames that start on lane 4, check the preamble, run the CRC
// over every byte including the FCS and hold the last four bytes back in a
// one-word delay, so the FCS never leaves this module. A frame is taken only
// when its start character arrives while the clock-crossing FIFO is active,
// so frames that start during the FIFO reset handshake are dropped.
module bf_mac_rx
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic              clk,
    input  logic              rst,
    input  logic     [  63:0] rxd,
    input  logic     [   7:0] rxc,
    input  tick_t             tick,
    input  logic     [LenW:0] max_frame_len,
    input  logic              enable,
    output logic              fifo_valid,
    input  logic              fifo_ready,
    output rx_word_t          fifo_data,
    input  logic              fifo_active,
    output logic              link_seen,
    output logic     [  63:0] aligned_data,
    output logic     [   7:0] aligned_ctrl,
    output cap_t              start_capture
);

  localparam int CountW = LenW + 2;
  localparam logic [CountW-1:0] MinCount = CountW'(MinFrameLen);

  typedef enum logic [2:0] {
    RxIdle,
    RxData,
    RxTail,
    RxTrunc,
    RxDrop
  } rx_state_e;

  // Input registers
  logic       [      63:0] in_data;
  logic       [       7:0] in_ctrl;
  logic       [      63:0] prev_data;
  logic       [       7:0] prev_ctrl;
  logic                    lane4;
  cap_t                    start_cap;

  // Aligned word
  logic       [      63:0] al_data;
  logic       [       7:0] al_ctrl;

  // Frame state
  rx_state_e               state;
  rx_state_e               state_next;
  logic       [      31:0] crc;
  logic       [      31:0] crc_next;
  logic       [      31:0] crc_word;
  logic       [CountW-1:0] count;
  logic       [CountW-1:0] count_next;
  logic       [      63:0] pending;
  logic                    pending_valid;
  logic                    sop_done;
  logic                    frame_error;
  cap_t                    frame_cap;
  logic       [      63:0] tail_data;
  logic       [       3:0] tail_nbytes;
  logic                    tail_sop;
  rx_status_t              tail_status;
  logic                    trunc_ended;
  logic                    event_valid;
  rx_status_t              event_status;

  // Word decode
  logic       [       7:0] end_lane;
  logic       [       7:0] error_lane;
  logic       [       3:0] data_bytes;
  logic                    word_end;
  logic                    term_ok;
  logic                    error_in;
  logic                    start_word;
  logic                    preamble_ok;
  logic                    merge_word;

  // Write request
  logic                    write_req;
  rx_word_t                write_word;
  logic                    write_ok;
  logic                    core_down;

  logic       [CountW-1:0] limit;

  // Input and realignment
  always_ff @(posedge clk) begin
    if (rst) begin
      in_data   <= {8{XgmiiIdle}};
      in_ctrl   <= '1;
      prev_data <= {8{XgmiiIdle}};
      prev_ctrl <= '1;
      al_data   <= {8{XgmiiIdle}};
      al_ctrl   <= '1;
      lane4     <= 1'b0;
      start_cap <= '0;
      link_seen <= 1'b0;
    end else begin
      in_data   <= rxd;
      in_ctrl   <= rxc;
      prev_data <= in_data;
      prev_ctrl <= in_ctrl;
      if (lane4) begin
        al_data <= {in_data[31:0], prev_data[63:32]};
        al_ctrl <= {in_ctrl[3:0], prev_ctrl[7:4]};
      end else begin
        al_data <= prev_data;
        al_ctrl <= prev_ctrl;
      end
      if (in_ctrl[0] && in_data[7:0] == XgmiiStart) begin
        lane4     <= 1'b0;
        start_cap <= '{tick: tick, frac: '0, lane4: 1'b0};
        link_seen <= 1'b1;
      end else if (in_ctrl[4] && in_data[39:32] == XgmiiStart) begin
        lane4     <= 1'b1;
        start_cap <= '{tick: tick, frac: '0, lane4: 1'b1};
        link_seen <= 1'b1;
      end
    end
  end

  // Decode of the aligned word
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      error_lane[k] = al_ctrl[k] && (al_data[8*k+:8] == XgmiiError);
      end_lane[k]   = al_ctrl[k] && (al_data[8*k+:8] != XgmiiError);
    end
    data_bytes = 4'd8;
    for (int k = 7; k >= 0; k--) begin
      if (end_lane[k]) begin
        data_bytes = 4'(k);
      end
    end
    word_end = end_lane != '0;
    term_ok  = 1'b0;
    error_in = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (4'(k) == data_bytes) begin
        term_ok = al_data[8*k+:8] == XgmiiTerminate;
      end
      if (4'(k) < data_bytes && error_lane[k]) begin
        error_in = 1'b1;
      end
    end
    start_word = al_ctrl[0] && (al_data[7:0] == XgmiiStart);
    preamble_ok = (al_ctrl[7:1] == '0) && (al_data[63:56] == SfdByte);
    // Every mPacket with five preamble bytes other than an express frame
    // belongs to bf_mac_merge_rx, which also counts unknown SMDs
    merge_word = (al_ctrl[7:1] == '0) &&
        !((al_data[55:48] == PreambleByte) && (al_data[63:56] == SfdByte));
    for (int k = 1; k < 6; k++) begin
      if (al_data[8*k+:8] != PreambleByte) begin
        merge_word = 1'b0;
      end
    end
    for (int k = 1; k < 7; k++) begin
      if (al_data[8*k+:8] != PreambleByte) begin
        preamble_ok = 1'b0;
      end
    end
  end

  assign aligned_data  = al_data;
  assign aligned_ctrl  = al_ctrl;
  assign start_capture = start_cap;

  bf_crc32_d64 u_crc (
      .crc_in (crc),
      .data   (al_data),
      .nbytes (data_bytes),
      .crc_out(crc_word)
  );

  assign crc_next   = (data_bytes == '0) ? crc : crc_word;
  assign count_next = count + CountW'(data_bytes);

  assign core_down  = !fifo_active;

  // Frame state machine
  logic begin_frame;

  always_comb begin
    rx_status_t end_status;

    state_next = state;
    write_req = 1'b0;
    write_word = '0;
    begin_frame = 1'b0;

    end_status = '{
        fcs_bad: crc_next != CrcResidue,
        xgmii_error: frame_error || error_in || !term_ok,
        oversize: count_next > limit,
        runt: count_next < MinCount,
        truncated: 1'b0
    };

    case (state)
      RxIdle, RxTail: begin
        if (state == RxTail) begin
          write_req = 1'b1;
          write_word = '{
              merge: '0,
              event_only: 1'b0,
              sop: tail_sop,
              eop: 1'b1,
              nbytes: tail_nbytes,
              status: tail_status,
              cap: frame_cap,
              data: tail_data
          };
          state_next = fifo_ready ? RxIdle : RxTrunc;
        end
        if (start_word && state_next != RxTrunc) begin
          if (!preamble_ok) begin
            state_next = RxDrop;
          end else if (enable && !core_down) begin
            state_next  = RxData;
            begin_frame = 1'b1;
          end else begin
            state_next = RxDrop;
          end
        end
      end

      RxData: begin
        if (core_down) begin
          state_next = RxDrop;
        end else if (!enable) begin
          state_next = sop_done ? RxTrunc : RxDrop;
        end else if (!word_end) begin
          if (count_next > limit) begin
            write_req = 1'b1;
            write_word = '{
                merge: '0,
                event_only: 1'b0,
                sop: !sop_done,
                eop: 1'b1,
                nbytes: 4'd8,
                status: '{xgmii_error: frame_error || error_in, oversize: 1'b1, default: 1'b0},
                cap: frame_cap,
                data: pending_valid ? pending : al_data
            };
            state_next = RxDrop;
          end else if (pending_valid) begin
            write_req = 1'b1;
            write_word = '{
                merge: '0,
                event_only: 1'b0,
                sop: !sop_done,
                eop: 1'b0,
                nbytes: 4'd8,
                status: '0,
                cap: frame_cap,
                data: pending
            };
          end
        end else if (data_bytes > 4'd4) begin
          if (pending_valid) begin
            write_req = 1'b1;
            write_word = '{
                merge: '0,
                event_only: 1'b0,
                sop: !sop_done,
                eop: 1'b0,
                nbytes: 4'd8,
                status: '0,
                cap: frame_cap,
                data: pending
            };
          end
          state_next = RxTail;
        end else begin
          if (pending_valid) begin
            write_req = 1'b1;
            write_word = '{
                merge: '0,
                event_only: 1'b0,
                sop: !sop_done,
                eop: 1'b1,
                nbytes: data_bytes + 4'd4,
                status: end_status,
                cap: frame_cap,
                data: pending
            };
          end
          state_next = RxIdle;
        end
      end

      RxTrunc: begin
        if (core_down) begin
          state_next = RxDrop;
        end else begin
          write_req = 1'b1;
          write_word = '{
              merge: '0,
              event_only: 1'b0,
              sop: 1'b0,
              eop: 1'b1,
              nbytes: 4'd8,
              status: '{truncated: 1'b1, default: 1'b0},
              cap: frame_cap,
              data: '0
          };
          if (fifo_ready) begin
            state_next = (trunc_ended || word_end) ? RxIdle : RxDrop;
          end
        end
      end

      RxDrop: begin
        if (word_end) begin
          state_next = RxIdle;
        end
      end

      default: state_next = RxIdle;
    endcase

    // A lost write ends the frame as truncated once a start has gone out.
    if (write_req && !fifo_ready && state == RxData) begin
      state_next = sop_done ? RxTrunc : (word_end ? RxIdle : RxDrop);
    end
  end

  assign write_ok = write_req && fifo_ready;

  // Frame registers
  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= RxIdle;
      crc           <= '1;
      count         <= '0;
      pending       <= '0;
      pending_valid <= 1'b0;
      sop_done      <= 1'b0;
      frame_error   <= 1'b0;
      frame_cap     <= '0;
      tail_data     <= '0;
      tail_nbytes   <= '0;
      tail_sop      <= 1'b0;
      tail_status   <= '0;
      trunc_ended   <= 1'b0;
      event_valid   <= 1'b0;
      event_status  <= '0;
      limit         <= '0;
    end else begin
      state <= state_next;

      // New frame. Its length limit holds to its end, whatever is written
      // meanwhile.
      if (begin_frame) begin
        limit         <= CountW'(max_frame_len);
        crc           <= '1;
        count         <= '0;
        pending_valid <= 1'b0;
        sop_done      <= 1'b0;
        frame_error   <= 1'b0;
        frame_cap     <= start_cap;
        trunc_ended   <= 1'b0;
      end

      // Data words
      if (state == RxData) begin
        crc         <= crc_next;
        count       <= count_next;
        frame_error <= frame_error || error_in;
        if (!word_end) begin
          pending       <= al_data;
          pending_valid <= 1'b1;
        end
        if (write_ok) begin
          sop_done <= 1'b1;
        end
        if (word_end) begin
          trunc_ended <= 1'b1;
        end
        if (word_end && data_bytes > 4'd4) begin
          tail_data <= al_data;
          tail_nbytes <= data_bytes - 4'd4;
          tail_sop <= !sop_done && !(write_ok && pending_valid);
          tail_status <= '{
              fcs_bad: crc_next != CrcResidue,
              xgmii_error: frame_error || error_in || !term_ok,
              oversize: count_next > limit,
              runt: count_next < MinCount,
              truncated: 1'b0
          };
        end
      end
      if (state == RxTrunc && word_end) begin
        trunc_ended <= 1'b1;
      end

      // Frames that never reach the core are reported as events
      if (event_valid && !write_req && fifo_ready) begin
        event_valid <= 1'b0;
      end
      if ((state == RxIdle || (state == RxTail && fifo_ready)) && start_word) begin
        if (!preamble_ok && !merge_word) begin
          event_valid  <= 1'b1;
          event_status <= '{xgmii_error: 1'b1, default: 1'b0};
        end
      end
      if (state == RxData && word_end && data_bytes <= 4'd4 && !pending_valid && enable &&
          !core_down) begin
        event_valid <= 1'b1;
        event_status <= '{
            fcs_bad: crc_next != CrcResidue,
            xgmii_error: frame_error || error_in || !term_ok,
            oversize: 1'b0,
            runt: 1'b1,
            truncated: 1'b0
        };
      end
    end
  end

  // FIFO write
  always_comb begin
    fifo_valid = write_req;
    fifo_data  = write_word;
    if (!write_req && event_valid) begin
      fifo_valid = 1'b1;
      fifo_data = '{
          merge: '0,
          event_only: 1'b1,
          sop: 1'b0,
          eop: 1'b0,
          nbytes: '0,
          status: event_status,
          cap: '0,
          data: '0
      };
    end
  end

endmodule
