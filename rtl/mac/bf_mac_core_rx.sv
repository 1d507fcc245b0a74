// Core side of the two receive contexts of one port with their clock-crossing
// FIFOs, from the XGMII receive clock (wr_) to the core clock (rd_). A
// context counts as active only when both sides of its FIFO run, so that a
// frame starting after active rose is never dropped by the handshake.
module bf_mac_core_rx
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int DEPTH_LOG2 = 3
) (
    input  logic                                           wr_clk,
    input  logic                                           wr_rst,
    input  logic       [1:0]                               wr_valid,
    output logic       [1:0]                               wr_ready,
    input  rx_word_t   [1:0]                               wr_data,
    output logic       [1:0]                               wr_active,
    input  logic                                           rd_clk,
    input  logic                                           rd_rst,
    output logic       [1:0]                               rd_valid,
    output logic       [1:0]                               rd_sop,
    output logic       [1:0]                               rd_eop,
    output logic       [1:0][           63:0]              rd_data,
    output logic       [1:0][            3:0]              rd_nbytes,
    output rx_status_t [1:0]                               rd_status,
    output cap_t       [1:0]                               rd_cap,
    output logic       [1:0]                               rd_active,
    output logic       [1:0][MacCntCodes-1:0][CntAddW-1:0] rd_cnt_add
);

  logic [1:0] fifo_valid;
  logic [1:0] fifo_ready;
  rx_word_t [1:0] fifo_data;
  logic [1:0] fifo_rd_active;
  logic [1:0] wr_active_core;
  logic [1:0] ctx_active;
  // FIFO levels are observed by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][DEPTH_LOG2:0] rx_wr_level;
  logic [1:0][DEPTH_LOG2:0] rx_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_cdc_fifo #(
      .WIDTH     ($bits(rx_word_t)),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk   (wr_clk),
      .wr_rst   (wr_rst),
      .wr_valid (wr_valid[0]),
      .wr_ready (wr_ready[0]),
      .wr_data  (wr_data[0]),
      .wr_level (rx_wr_level[0]),
      .wr_active(wr_active[0]),
      .rd_clk   (rd_clk),
      .rd_rst   (rd_rst),
      .rd_valid (fifo_valid[0]),
      .rd_ready (fifo_ready[0]),
      .rd_data  (fifo_data[0]),
      .rd_level (rx_rd_level[0]),
      .rd_active(fifo_rd_active[0])
  );

  bf_cdc_fifo #(
      .WIDTH     ($bits(rx_word_t)),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_rx_pre_fifo (
      .wr_clk   (wr_clk),
      .wr_rst   (wr_rst),
      .wr_valid (wr_valid[1]),
      .wr_ready (wr_ready[1]),
      .wr_data  (wr_data[1]),
      .wr_level (rx_wr_level[1]),
      .wr_active(wr_active[1]),
      .rd_clk   (rd_clk),
      .rd_rst   (rd_rst),
      .rd_valid (fifo_valid[1]),
      .rd_ready (fifo_ready[1]),
      .rd_data  (fifo_data[1]),
      .rd_level (rx_rd_level[1]),
      .rd_active(fifo_rd_active[1])
  );

  bf_sync #(
      .WIDTH(2)
  ) u_rx_active_sync (
      .clk(rd_clk),
      .rst(rd_rst),
      .d  ({wr_active[1], wr_active[0]}),
      .q  (wr_active_core)
  );

  assign ctx_active = fifo_rd_active & wr_active_core;

  for (genvar c = 0; c < 2; c++) begin : g_rx_ctx
    bf_mac_rx_core u_rx_core (
        .clk        (rd_clk),
        .rst        (rd_rst),
        .fifo_valid (fifo_valid[c]),
        .fifo_ready (fifo_ready[c]),
        .fifo_data  (fifo_data[c]),
        .fifo_active(ctx_active[c]),
        .valid      (rd_valid[c]),
        .sop        (rd_sop[c]),
        .eop        (rd_eop[c]),
        .data       (rd_data[c]),
        .nbytes     (rd_nbytes[c]),
        .status     (rd_status[c]),
        .cap        (rd_cap[c]),
        .active     (rd_active[c]),
        .cnt_add    (rd_cnt_add[c])
    );
  end

endmodule
