// Assertions for bf_mac_port
module bf_mac_port_chk
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input logic                        clk,
    input logic                        rst,
    input logic                        rx_clk,
    input logic                        rx_rst,
    input logic                        tx_clk,
    input logic                        tx_rst,
    input logic                        event_wr_valid,
    input logic                        event_wr_ready,
    input logic                        event_wr_active,
    input tx_event_t                   event_wr_data,
    input logic                        event_rd_active,
    input logic      [            1:0] tx_wr_active,
    input logic      [            1:0] tx_frame_done,
    input logic      [         LenW:0] max_frame_len,
    input logic                        tx_enable,
    input logic                        preempt_enable,
    input logic                        verify_enable,
    input logic      [            1:0] add_frag_size,
    input logic      [VerifyTimeW-1:0] verify_time,
    input logic      [         LenW:0] rx_max_len,
    input logic                        tx_enable_copy,
    input logic                        tx_preempt_enable,
    input logic                        tx_verify_enable,
    input logic      [            1:0] tx_add_frag_size,
    input logic      [VerifyTimeW-1:0] tx_verify_time
);

  localparam int TxCfgW = VerifyTimeW + 5;

  // The core reads a transmit result every cycle, so none is ever lost
  a_event_room :
  assert property (@(posedge tx_clk) disable iff (tx_rst)
      (event_wr_valid && event_wr_active) |-> event_wr_ready)
  else $error("bf_mac_port: transmit result FIFO full");

  // Transmit reset count. When the frame FIFO of a context turns active
  // again after a transmit reset, the core side adds every frame still
  // waiting for its result to CNT_DROP_TX_RESET. That is exact only if every
  // result written before the reset has been read by then, so we count the
  // results written on the XGMII side and read on the core side per context
  // and compare them in that cycle. A core reset flushes the result FIFO, so
  // the counts are realigned until its read side is active again, and a
  // transmit reset that begins before that is not checked.
`ifndef SYNTHESIS
  int unsigned results_written[2];
  int unsigned results_read[2];
  int unsigned results_base[2];
  logic recovering;
  logic [1:0] armed;
  logic [1:0] was_active;

  initial begin
    results_written = '{0, 0};
    results_read = '{0, 0};
  end

  always @(posedge tx_clk) begin
    if (event_wr_valid && event_wr_ready && (event_wr_data.sent || event_wr_data.underrun)) begin
      results_written[event_wr_data.preemptable] <= results_written[event_wr_data.preemptable] + 1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      recovering <= 1'b1;
    end else if (event_rd_active) begin
      recovering <= 1'b0;
    end
    for (int c = 0; c < 2; c++) begin
      was_active[c]   <= tx_wr_active[c];
      results_read[c] <= results_read[c] + 32'(tx_frame_done[c]);
      if (rst || recovering) begin
        results_base[c] <= results_written[c] - results_read[c];
      end
      if (rst) begin
        armed[c] <= 1'b0;
      end else if (tx_rst && !recovering) begin
        armed[c] <= 1'b1;
      end else if (tx_wr_active[c] && !was_active[c]) begin
        armed[c] <= 1'b0;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_reset_count
    a_results_before_handshake :
    assert property (@(posedge clk) disable iff (rst)
        (armed[c] && tx_wr_active[c] && !was_active[c]) |->
        results_written[c] - results_base[c] == results_read[c])
    else
      $error(
          "bf_mac_port: context %0d active again with %0d results unread, CNT_DROP_TX_RESET not exact",
          c,
          results_written[c] - results_base[c] - results_read[c]
      );

    c_reset_count_checked :
    cover property (@(posedge clk) disable iff (rst) armed[c] && tx_wr_active[c] && !was_active[c]);
  end
`endif

  // Configuration copies on the XGMII side. Every value that the core side
  // has presented is recorded, together with the reset values, and a copy
  // must always be one of them. A word torn between two writes is not.
`ifndef SYNTHESIS
  logic [TxCfgW-1:0] tx_cfg_core;
  logic [TxCfgW-1:0] tx_cfg_copy;
  bit rx_written[logic [LenW:0]];
  bit tx_written[logic [TxCfgW-1:0]];

  assign tx_cfg_core = {tx_enable, preempt_enable, verify_enable, add_frag_size, verify_time};
  assign tx_cfg_copy = {
    tx_enable_copy, tx_preempt_enable, tx_verify_enable, tx_add_frag_size, tx_verify_time
  };

  initial begin
    rx_written[(LenW+1)'(MaxFrameLenReset)] = 1'b1;
    tx_written[{1'b1, 1'b0, 1'b0, 2'd0, VerifyTimeReset}] = 1'b1;
  end

  always @(posedge clk) begin
    if (!$isunknown(max_frame_len)) rx_written[max_frame_len] = 1'b1;
    if (!$isunknown(tx_cfg_core)) tx_written[tx_cfg_core] = 1'b1;
  end

  a_rx_cfg_written :
  assert property (@(posedge rx_clk) disable iff (rx_rst) rx_written.exists(rx_max_len))
  else $error("bf_mac_port: receive copy of the length limit %0d was never written", rx_max_len);

  a_tx_cfg_written :
  assert property (@(posedge tx_clk) disable iff (tx_rst) tx_written.exists(tx_cfg_copy))
  else
    $error(
        "bf_mac_port: transmit copy of the merge configuration %h was never written", tx_cfg_copy
    );
`endif

endmodule
