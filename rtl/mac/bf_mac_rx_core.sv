// Core side of one receive context: drains the clock-crossing FIFO onto
// bf_rx_if and turns frame results and the reassembly results that ride on
// the words into counter increments. A frame that is open when the FIFO goes
// inactive (receive reset) is closed with a truncated eop, and active falls
// one cycle after that eop. Words read while the FIFO is inactive are
// dropped, so no sop goes out while active is low.
module bf_mac_rx_core
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      fifo_valid,
    output logic                                      fifo_ready,
    input  rx_word_t                                  fifo_data,
    input  logic                                      fifo_active,
    output logic                                      valid,
    output logic                                      sop,
    output logic                                      eop,
    output logic       [           63:0]              data,
    output logic       [            3:0]              nbytes,
    output rx_status_t                                status,
    output cap_t                                      cap,
    output logic                                      active,
    output logic       [MacCntCodes-1:0][CntAddW-1:0] cnt_add
);

  logic in_frame;
  logic quiet;
  logic [LenW:0] words;
  logic take;
  logic close;
  logic [CntAddW-1:0] frame_bytes;

  assign fifo_ready = !rst;
  assign take       = fifo_valid && !fifo_data.event_only && fifo_active;
  assign close      = in_frame && (!fifo_active || (take && fifo_data.sop));

  // Output stage
  always_ff @(posedge clk) begin
    if (rst) begin
      valid    <= 1'b0;
      sop      <= 1'b0;
      eop      <= 1'b0;
      data     <= '0;
      nbytes   <= '0;
      status   <= '0;
      cap      <= '0;
      active   <= 1'b0;
      in_frame <= 1'b0;
      quiet    <= 1'b0;
      words    <= '0;
    end else begin
      valid  <= 1'b0;
      active <= fifo_active || close;
      if (close) begin
        valid    <= 1'b1;
        sop      <= 1'b0;
        eop      <= 1'b1;
        data     <= '0;
        nbytes   <= 4'd1;
        status   <= '{truncated: 1'b1, default: 1'b0};
        quiet    <= 1'b0;
        in_frame <= 1'b0;
      end else if (take && (in_frame || fifo_data.sop)) begin
        valid    <= 1'b1;
        sop      <= fifo_data.sop;
        eop      <= fifo_data.eop;
        data     <= fifo_data.data;
        nbytes   <= fifo_data.nbytes;
        status   <= fifo_data.eop ? fifo_data.status : '0;
        cap      <= fifo_data.cap;
        quiet    <= fifo_data.merge.discarded;
        in_frame <= !fifo_data.eop;
        words    <= fifo_data.sop ? (LenW + 1)'(1) : words + 1'b1;
      end
    end
  end

  // Counter increments at the end of each frame
  assign frame_bytes = CntAddW'({words - 1'b1, 3'b000}) + CntAddW'(nbytes) + CntAddW'(FcsBytes);

  function automatic logic [MacCntCodes-1:0][CntAddW-1:0] frame_count(
      input rx_status_t result, input logic [CntAddW-1:0] bytes);
    logic [MacCntCodes-1:0][CntAddW-1:0] add;
    add = '0;
    if (result.truncated) begin
      add[CNT_RX_TRUNCATED] = 1;
    end else if (result.xgmii_error) begin
      add[CNT_RX_XGMII_ERROR] = 1;
    end else if (result.oversize) begin
      add[CNT_RX_OVERSIZE] = 1;
    end else if (result.runt) begin
      add[CNT_RX_RUNT] = 1;
    end else if (result.fcs_bad) begin
      add[CNT_RX_FCS_ERROR] = 1;
    end else begin
      add[CNT_RX_FRAMES] = 1;
      add[CNT_RX_BYTES]  = bytes;
    end
    return add;
  endfunction

  // Event words and reassembly results are counted straight from the FIFO
  // head, so they can meet a frame end on the output in one cycle. A frame
  // closed by reassembly has been counted there already.
  always_comb begin
    logic [MacCntCodes-1:0][CntAddW-1:0] frame_add;
    logic [MacCntCodes-1:0][CntAddW-1:0] event_add;
    frame_add = '0;
    event_add = '0;
    if (valid && eop && !quiet) begin
      frame_add = frame_count(status, frame_bytes);
    end
    if (fifo_valid && fifo_data.event_only && !rx_good(fifo_data.status)) begin
      event_add = frame_count(fifo_data.status, '0);
    end
    if (fifo_valid && fifo_active) begin
      event_add[CNT_RX_FRAGMENTS]    = CntAddW'(fifo_data.merge.fragment);
      event_add[CNT_RX_ASSEMBLY_OK]  = CntAddW'(fifo_data.merge.assembly_ok);
      event_add[CNT_RX_ASSEMBLY_ERR] = CntAddW'(fifo_data.merge.assembly_error);
      event_add[CNT_RX_SMD_ERROR]    = CntAddW'(fifo_data.merge.smd_error);
    end
    for (int k = 0; k < MacCntCodes; k++) begin
      cnt_add[k] = frame_add[k] + event_add[k];
    end
  end

endmodule
