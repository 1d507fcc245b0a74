// Asynchronous FIFO with Gray-coded pointers and first-word-fall-through read.
// A reset on either side leads to a flush. The write side raises flush_req,
// the read side clears its pointer and answers with flush_ack, then the write
// side clears its pointer and drops the request. Each side resumes once it
// sees the other side's pointer at zero, and neither takes a transfer before.
module bf_cdc_fifo #(
    parameter int WIDTH      = 72,
    parameter int DEPTH_LOG2 = 4
) (
    input  logic                wr_clk,
    input  logic                wr_rst,
    input  logic                wr_valid,
    output logic                wr_ready,
    input  logic [   WIDTH-1:0] wr_data,
    output logic [DEPTH_LOG2:0] wr_level,
    output logic                wr_active,
    input  logic                rd_clk,
    input  logic                rd_rst,
    output logic                rd_valid,
    input  logic                rd_ready,
    output logic [   WIDTH-1:0] rd_data,
    output logic [DEPTH_LOG2:0] rd_level,
    output logic                rd_active
);

  localparam int Depth = 1 << DEPTH_LOG2;
  localparam int PtrWidth = DEPTH_LOG2 + 1;
  localparam logic [PtrWidth-1:0] DepthCount = PtrWidth'(Depth);

  // Cycles that each side waits after its own reset before it looks at the
  // other side's handshake level. They cover a round trip of the
  // synchronizers for clock periods up to three times apart, so that no
  // level left over from before the reset is taken as a fresh answer.
  localparam int SettleCycles = 16;
  localparam int SettleWidth = $clog2(SettleCycles + 1);

  typedef enum logic [1:0] {
    WrSettle,
    WrRequest,
    WrRelease,
    WrRun
  } wr_state_e;

  typedef enum logic [1:0] {
    RdSettle,
    RdRestart,
    RdHold,
    RdRun
  } rd_state_e;

  function automatic logic [PtrWidth-1:0] bin_to_gray(input logic [PtrWidth-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PtrWidth-1:0] gray_to_bin(input logic [PtrWidth-1:0] gray);
    logic [PtrWidth-1:0] bin;
    for (int i = 0; i < PtrWidth; i++) begin
      bin[i] = ^(gray >> i);
    end
    return bin;
  endfunction

  logic      [      WIDTH-1:0] storage             [Depth];

  // Write side state
  wr_state_e                   wr_state;
  logic      [SettleWidth-1:0] wr_settle;
  logic                        wr_flush_req;
  logic      [   PtrWidth-1:0] wr_ptr;
  logic      [   PtrWidth-1:0] wr_ptr_gray;
  logic                        wr_flush_ack_synced;
  logic                        wr_restart_synced;
  logic      [   PtrWidth-1:0] wr_rd_ptr_gray;
  logic      [   PtrWidth-1:0] wr_rd_ptr;
  logic      [   PtrWidth-1:0] wr_used;
  logic                        wr_full;
  logic                        wr_push;
  logic                        wr_clear;

  // Read side state
  rd_state_e                   rd_state;
  logic      [SettleWidth-1:0] rd_settle;
  logic                        rd_flush_ack;
  logic                        rd_restart;
  logic      [   PtrWidth-1:0] rd_ptr;
  logic      [   PtrWidth-1:0] rd_ptr_gray;
  logic                        rd_flush_req_synced;
  logic      [   PtrWidth-1:0] rd_wr_ptr_gray;
  logic      [   PtrWidth-1:0] rd_wr_ptr;
  logic      [   PtrWidth-1:0] rd_used;
  logic                        rd_filled;
  logic                        rd_pop;
  logic                        rd_clear;

  // Crossings into the write domain
  bf_sync #(
      .WIDTH (PtrWidth + 2),
      .STAGES(2)
  ) u_wr_sync (
      .clk(wr_clk),
      .rst(wr_rst),
      .d  ({rd_ptr_gray, rd_flush_ack, rd_restart}),
      .q  ({wr_rd_ptr_gray, wr_flush_ack_synced, wr_restart_synced})
  );

  // Crossings into the read domain
  bf_sync #(
      .WIDTH (PtrWidth + 1),
      .STAGES(2)
  ) u_rd_sync (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  ({wr_ptr_gray, wr_flush_req}),
      .q  ({rd_wr_ptr_gray, rd_flush_req_synced})
  );

  // Write side status
  assign wr_rd_ptr = gray_to_bin(wr_rd_ptr_gray);
  assign wr_used = wr_ptr - wr_rd_ptr;

  // A read pointer caught mid-flush may look further away than the depth.
  // We then report full, which is harmless because that flush discards
  // everything anyway.
  assign wr_full = wr_used >= DepthCount;
  assign wr_active = (wr_state == WrRun) && !wr_rst;
  assign wr_ready = wr_active && !wr_full;
  assign wr_level = !wr_active ? '0 : wr_full ? DepthCount : wr_used;
  assign wr_push = wr_valid && wr_ready;
  assign wr_clear  = wr_flush_ack_synced && !wr_rst &&
      ((wr_state == WrRequest) || ((wr_state == WrSettle) && (wr_settle == SettleWidth'(SettleCycles))));

  // Write handshake
  always_ff @(posedge wr_clk) begin
    if (wr_rst) begin
      wr_state     <= WrSettle;
      wr_settle    <= '0;
      wr_flush_req <= 1'b0;
    end else begin
      case (wr_state)
        WrSettle: begin
          if (wr_settle != SettleWidth'(SettleCycles)) begin
            wr_settle <= wr_settle + 1'b1;
          end else if (wr_flush_ack_synced) begin
            // A read side still holding can only be waiting for our pointer,
            // so we clear it and finish that flush instead of starting one
            wr_state <= WrRelease;
          end else begin
            wr_state     <= WrRequest;
            wr_flush_req <= 1'b1;
          end
        end
        WrRequest: begin
          if (wr_flush_ack_synced) begin
            wr_state     <= WrRelease;
            wr_flush_req <= 1'b0;
          end
        end
        WrRelease: begin
          if (wr_restart_synced && !wr_flush_ack_synced) begin
            wr_state     <= WrRequest;
            wr_flush_req <= 1'b1;
          end else if (!wr_flush_ack_synced && (wr_rd_ptr_gray == '0)) begin
            wr_state <= WrRun;
          end
        end
        WrRun: begin
          if (wr_flush_ack_synced || wr_restart_synced) begin
            wr_state     <= WrRequest;
            wr_flush_req <= 1'b1;
          end
        end
        default: begin
          wr_state     <= WrSettle;
          wr_settle    <= '0;
          wr_flush_req <= 1'b0;
        end
      endcase
    end
  end

  // Write pointer
  // The pointer is cleared by the handshake, never by wr_rst, because the
  // read side may still be reading against it when the reset arrives.
  always_ff @(posedge wr_clk) begin
    if (wr_clear) begin
      wr_ptr      <= '0;
      wr_ptr_gray <= '0;
    end else if (wr_push) begin
      wr_ptr      <= wr_ptr + 1'b1;
      wr_ptr_gray <= bin_to_gray(wr_ptr + 1'b1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage[wr_ptr[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // Read side status
  assign rd_wr_ptr = gray_to_bin(rd_wr_ptr_gray);
  assign rd_used = rd_wr_ptr - rd_ptr;
  assign rd_active = (rd_state == RdRun) && !rd_rst;
  assign rd_filled = (rd_state == RdRun) && (rd_used != '0);
  assign rd_valid = rd_filled && !rd_rst;
  assign rd_level = rd_active ? rd_used : '0;

  // The word reads as zero while the FIFO is empty, so that it is known after
  // reset, when neither the storage nor the read pointer is. The reset pin
  // stays off this path.
  assign rd_data = rd_filled ? storage[rd_ptr[DEPTH_LOG2-1:0]] : '0;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_clear = ((rd_state == RdRestart) || (rd_state == RdRun)) && rd_flush_req_synced && !rd_rst;

  // Read handshake
  always_ff @(posedge rd_clk) begin
    if (rd_rst) begin
      rd_state     <= RdSettle;
      rd_settle    <= '0;
      rd_restart   <= 1'b1;
      rd_flush_ack <= 1'b0;
    end else begin
      case (rd_state)
        RdSettle: begin
          if (rd_settle != SettleWidth'(SettleCycles)) begin
            rd_settle <= rd_settle + 1'b1;
          end else begin
            rd_state <= RdRestart;
          end
        end
        RdRestart, RdRun: begin
          if (rd_flush_req_synced) begin
            rd_state     <= RdHold;
            rd_restart   <= 1'b0;
            rd_flush_ack <= 1'b1;
          end
        end
        RdHold: begin
          if (!rd_flush_req_synced && (rd_wr_ptr_gray == '0)) begin
            rd_state     <= RdRun;
            rd_flush_ack <= 1'b0;
          end
        end
        default: begin
          rd_state     <= RdSettle;
          rd_settle    <= '0;
          rd_restart   <= 1'b1;
          rd_flush_ack <= 1'b0;
        end
      endcase
    end
  end

  // Read pointer
  // Cleared on entry to the hold state only, for the same reason as the
  // write pointer.
  always_ff @(posedge rd_clk) begin
    if (rd_clear) begin
      rd_ptr      <= '0;
      rd_ptr_gray <= '0;
    end else if (rd_pop) begin
      rd_ptr      <= rd_ptr + 1'b1;
      rd_ptr_gray <= bin_to_gray(rd_ptr + 1'b1);
    end
  end

endmodule
