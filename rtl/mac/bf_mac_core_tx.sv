// Core side of the two transmit contexts of one port with their
// clock-crossing FIFOs, from the core clock (wr_) to the XGMII transmit clock
// (rd_). The express context (0) holds at most AHEAD_WORDS words in its FIFO.
module bf_mac_core_tx
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int DEPTH_LOG2     = 5,
    parameter int CT_START_WORDS = 12,
    parameter int RELEASE_W      = 4,
    parameter int END_W          = 5,
    parameter int AHEAD_WORDS    = 24,
    parameter int DROP_W         = 6
) (
    input  logic                          wr_clk,
    input  logic                          wr_rst,
    input  logic     [1:0]                wr_valid,
    output logic     [1:0]                wr_ready,
    input  logic     [1:0]                wr_sop,
    input  logic     [1:0]                wr_eop,
    input  logic     [1:0][         63:0] wr_data,
    input  logic     [1:0][          3:0] wr_nbytes,
    input  logic     [1:0]                wr_stomp,
    input  logic     [1:0]                wr_ct,
    input  logic     [1:0]                wr_ts_request,
    input  logic     [1:0][         15:0] wr_ts_tag,
    output logic     [1:0]                wr_active,
    output logic     [1:0][RELEASE_W-1:0] wr_release_gray,
    output logic     [1:0][    END_W-1:0] wr_end_gray,
    output logic     [1:0]                wr_open,
    input  logic     [1:0]                wr_frame_done,
    output logic     [1:0][   DROP_W-1:0] wr_reset_drops,
    input  logic     [1:0]                wr_source_busy,
    output logic     [1:0]                wr_idle,
    input  logic                          rd_clk,
    input  logic                          rd_rst,
    output logic     [1:0]                rd_valid,
    input  logic     [1:0]                rd_ready,
    output tx_word_t [1:0]                rd_data,
    output logic     [1:0][ DEPTH_LOG2:0] rd_level,
    output logic     [1:0]                rd_active
);

  localparam int LevelW = DEPTH_LOG2 + 1;

  logic [1:0] fifo_valid;
  logic [1:0] fifo_ready;
  tx_word_t [1:0] fifo_data;
  logic [1:0][LevelW-1:0] fifo_level;

  for (genvar c = 0; c < 2; c++) begin : g_tx_ctx
    bf_mac_tx_core #(
        .CT_START_WORDS(CT_START_WORDS),
        .RELEASE_W     (RELEASE_W),
        .END_W         (END_W),
        .LEVEL_W       (LevelW),
        .AHEAD_LIMIT   (c == 0 ? AHEAD_WORDS : 0),
        .DROP_W        (DROP_W)
    ) u_tx_core (
        .clk         (wr_clk),
        .rst         (wr_rst),
        .valid       (wr_valid[c]),
        .ready       (wr_ready[c]),
        .sop         (wr_sop[c]),
        .eop         (wr_eop[c]),
        .data        (wr_data[c]),
        .nbytes      (wr_nbytes[c]),
        .stomp       (wr_stomp[c]),
        .ct          (wr_ct[c]),
        .ts_request  (wr_ts_request[c]),
        .ts_tag      (wr_ts_tag[c]),
        .fifo_valid  (fifo_valid[c]),
        .fifo_ready  (fifo_ready[c]),
        .fifo_data   (fifo_data[c]),
        .fifo_active (wr_active[c]),
        .fifo_level  (fifo_level[c]),
        .release_gray(wr_release_gray[c]),
        .end_gray    (wr_end_gray[c]),
        .open        (wr_open[c]),
        .frame_done  (wr_frame_done[c]),
        .reset_drops (wr_reset_drops[c]),
        .source_busy (wr_source_busy[c]),
        .idle        (wr_idle[c])
    );

    bf_cdc_fifo #(
        .WIDTH     ($bits(tx_word_t)),
        .DEPTH_LOG2(DEPTH_LOG2)
    ) u_tx_fifo (
        .wr_clk   (wr_clk),
        .wr_rst   (wr_rst),
        .wr_valid (fifo_valid[c]),
        .wr_ready (fifo_ready[c]),
        .wr_data  (fifo_data[c]),
        .wr_level (fifo_level[c]),
        .wr_active(wr_active[c]),
        .rd_clk   (rd_clk),
        .rd_rst   (rd_rst),
        .rd_valid (rd_valid[c]),
        .rd_ready (rd_ready[c]),
        .rd_data  (rd_data[c]),
        .rd_level (rd_level[c]),
        .rd_active(rd_active[c])
    );
  end

endmodule
