// Host stream adapter, transmit direction: host-bound frames and transmit
// timestamps leave on AXI4-Stream as records. A record is never interrupted
// by the other kind, and the two kinds take turns when both wait.
module bf_mac_host_tx
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                                     frame_valid,
    output logic                                     frame_ready,
    input  logic                                     frame_sop,
    input  logic                                     frame_eop,
    input  logic      [           63:0]              frame_data,
    input  logic      [            3:0]              frame_nbytes,
    input  host_rec_t                                frame_rec,
    input  logic                                     ts_valid,
    output logic                                     ts_ready,
    input  txts_t                                    ts,
    output logic      [           63:0]              m_axis_tdata,
    output logic      [            7:0]              m_axis_tkeep,
    output logic                                     m_axis_tlast,
    output logic                                     m_axis_tvalid,
    input  logic                                     m_axis_tready,
    output logic                                     busy,
    output logic      [MacCntCodes-1:0][CntAddW-1:0] cnt_add
);

  localparam logic [3:0] RecordFrame = 4'd1;
  localparam logic [3:0] RecordTimestamp = 4'd2;

  typedef enum logic [2:0] {
    OutIdle,
    OutFrameTime,
    OutFrameData,
    OutTsTime
  } out_state_e;

  out_state_e state;
  logic out_free;
  logic prefer_ts;
  logic take_frame;
  logic take_ts;
  logic [63:0] frame_head;
  logic [63:0] ts_head;
  logic [7:0] frame_keep;
  logic out_frame;
  logic record_sent;
  logic [CntAddW-1:0] record_bytes;
  logic sent_frame;
  logic [CntAddW-1:0] sent_bytes;

  assign out_free = !m_axis_tvalid || m_axis_tready;
  assign busy = state != OutIdle;

  // Record choice at a record boundary
  always_comb begin
    take_frame = 1'b0;
    take_ts    = 1'b0;
    if (state == OutIdle && out_free) begin
      if (ts_valid && (prefer_ts || !(frame_valid && frame_sop))) begin
        take_ts = 1'b1;
      end else if (frame_valid && frame_sop) begin
        take_frame = 1'b1;
      end
    end
  end

  always_comb begin
    frame_head = '0;
    frame_head[3:0] = RecordFrame;
    frame_head[7:4] = frame_rec.reason;
    frame_head[12:8] = frame_rec.ctx;
    frame_head[13] = frame_rec.sid_valid;
    frame_head[25:16] = frame_rec.sid;
    frame_head[42:32] = frame_rec.len;
    ts_head = '0;
    ts_head[3:0] = RecordTimestamp;
    ts_head[10:8] = ts.port;
    ts_head[31:16] = ts.tag;
    for (int k = 0; k < 8; k++) begin
      frame_keep[k] = 4'(k) < frame_nbytes;
    end
  end

  // A word without sop outside a record cannot be placed, so it is dropped.
  always_comb begin
    frame_ready = 1'b0;
    if (state == OutFrameData) begin
      frame_ready = out_free;
    end else if (state == OutIdle) begin
      frame_ready = frame_valid && !frame_sop;
    end
  end
  assign ts_ready = (state == OutTsTime) && out_free;

  always_ff @(posedge clk) begin
    if (rst) begin
      state         <= OutIdle;
      prefer_ts     <= 1'b0;
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tkeep  <= '0;
      m_axis_tlast  <= 1'b0;
    end else begin
      if (m_axis_tready) begin
        m_axis_tvalid <= 1'b0;
      end
      case (state)
        OutIdle: begin
          if (take_ts) begin
            m_axis_tvalid <= 1'b1;
            m_axis_tdata  <= ts_head;
            m_axis_tkeep  <= '1;
            m_axis_tlast  <= 1'b0;
            prefer_ts     <= 1'b0;
            state         <= OutTsTime;
          end else if (take_frame) begin
            m_axis_tvalid <= 1'b1;
            m_axis_tdata  <= frame_head;
            m_axis_tkeep  <= '1;
            m_axis_tlast  <= 1'b0;
            prefer_ts     <= 1'b1;
            state         <= OutFrameTime;
          end
        end
        OutFrameTime: begin
          if (out_free) begin
            m_axis_tvalid <= 1'b1;
            m_axis_tdata  <= frame_rec.rx_ts;
            m_axis_tkeep  <= '1;
            m_axis_tlast  <= 1'b0;
            state         <= OutFrameData;
          end
        end
        OutFrameData: begin
          if (frame_ready && frame_valid) begin
            m_axis_tvalid <= 1'b1;
            m_axis_tdata  <= frame_data;
            m_axis_tkeep  <= frame_eop ? frame_keep : '1;
            m_axis_tlast  <= frame_eop;
            if (frame_eop) begin
              state <= OutIdle;
            end
          end
        end
        OutTsTime: begin
          if (out_free) begin
            m_axis_tvalid <= 1'b1;
            m_axis_tdata  <= ts.ts;
            m_axis_tkeep  <= '1;
            m_axis_tlast  <= 1'b1;
            state         <= OutIdle;
          end
        end
        default: state <= OutIdle;
      endcase
    end
  end

  // Counters, host index. A frame record counts once its last beat is taken.
  assign record_sent = m_axis_tvalid && m_axis_tready && m_axis_tlast && out_frame;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_frame    <= 1'b0;
      record_bytes <= '0;
      sent_frame   <= 1'b0;
      sent_bytes   <= '0;
    end else begin
      if (take_frame) begin
        out_frame    <= 1'b1;
        record_bytes <= '0;
      end else if (take_ts) begin
        out_frame <= 1'b0;
      end
      if (state == OutFrameData && frame_ready && frame_valid) begin
        record_bytes <= record_bytes + CntAddW'(frame_eop ? frame_nbytes : 4'd8);
      end
      sent_frame <= record_sent;
      sent_bytes <= record_sent ? record_bytes : '0;
    end
  end

  always_comb begin
    cnt_add = '0;
    cnt_add[CNT_TX_FRAMES] = CntAddW'(sent_frame);
    cnt_add[CNT_TX_BYTES] = sent_bytes;
  end

endmodule
