// Every MAC block leaves reset with its outputs known
`timescale 1ns / 1ps
module tb_mac_reset_outputs;
  import bf_pkg::*;
  import bf_mac_pkg::*;

  localparam string TestName = "mac_reset_outputs";
  localparam int ResetCycles = 16;
  localparam int CheckCycles = 256;

  // The simulator has no unknown value, so each block is built in eight
  // copies that start from their own random state. With the same inputs, an output
  // on which the copies differ depends on state that reset leaves alone,
  // which is an unknown output in a gate-level run from X. The chance that
  // eight copies agree on an unreset bit by luck is 1 in 128.
  localparam int Copies = 8;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_CLOCK(rx_clk, 6.39936)
  `BF_UNIT_CLOCK(tx_clk, 6.40064)
  `BF_UNIT_WATCHDOG(clk, 4 * ResetCycles + 4 * CheckCycles)

  // Resets and checks
  // As in the gate-level reset check, every input other than the clocks and
  // resets stays 0, each reset is released after its own clock, and the
  // outputs of a domain are compared from the first falling edge after that
  // for 256 cycles of the slower clock.
  logic rst = 1'b1;
  logic rx_rst = 1'b1;
  logic tx_rst = 1'b1;
  bit core_released = 1'b0;
  bit rx_released = 1'b0;
  bit tx_released = 1'b0;
  string unknown[$];
  int core_checks = 0;

  function automatic void note_unknown(input string name);
    foreach (unknown[i]) begin
      if (unknown[i] == name) return;
    end
    unknown.push_back(name);
    $display("%s differs between copies at %0.1f ns", name, $realtime);
  endfunction

  `define BF_AGREE(clock, released, signal) \
  always @(negedge clock) begin \
    if (released) begin \
      for (int c = 1; c < Copies; c++) begin \
        if (signal[c] != signal[0]) note_unknown(`"signal`"); \
      end \
    end \
  end

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #0.4;
    rst = 1'b0;
    core_released = 1'b1;
  end

  initial begin
    repeat (ResetCycles) @(posedge rx_clk);
    #0.4;
    rx_rst = 1'b0;
    rx_released = 1'b1;
  end

  initial begin
    repeat (ResetCycles) @(posedge tx_clk);
    #0.4;
    tx_rst = 1'b0;
    tx_released = 1'b1;
  end

  always @(negedge clk) begin
    if (core_released && rx_released && tx_released) core_checks++;
  end

  // bf_mac_rx
  logic rx_fifo_valid[Copies];
  rx_word_t rx_fifo_data[Copies];
  logic rx_link_seen[Copies];
  logic [63:0] rx_aligned_data[Copies];
  logic [7:0] rx_aligned_ctrl[Copies];
  cap_t rx_start_capture[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_rx
    bf_mac_rx u_dut (
        .clk          (rx_clk),
        .rst          (rx_rst),
        .rxd          ('0),
        .rxc          ('0),
        .tick         ('0),
        .max_frame_len('0),
        .enable       (1'b0),
        .fifo_valid   (rx_fifo_valid[c]),
        .fifo_ready   (1'b0),
        .fifo_data    (rx_fifo_data[c]),
        .fifo_active  (1'b0),
        .link_seen    (rx_link_seen[c]),
        .aligned_data (rx_aligned_data[c]),
        .aligned_ctrl (rx_aligned_ctrl[c]),
        .start_capture(rx_start_capture[c])
    );
  end

  `BF_AGREE(rx_clk, rx_released, rx_fifo_valid)
  `BF_AGREE(rx_clk, rx_released, rx_fifo_data)
  `BF_AGREE(rx_clk, rx_released, rx_link_seen)
  `BF_AGREE(rx_clk, rx_released, rx_aligned_data)
  `BF_AGREE(rx_clk, rx_released, rx_aligned_ctrl)
  `BF_AGREE(rx_clk, rx_released, rx_start_capture)

  // bf_mac_merge_rx
  logic merge_rx_verify_seen[Copies];
  logic merge_rx_respond_seen[Copies];
  logic merge_rx_link_up[Copies];
  logic merge_rx_fifo_valid[Copies];
  rx_word_t merge_rx_fifo_data[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_merge_rx
    bf_mac_merge_rx u_dut (
        .clk          (rx_clk),
        .rst          (rx_rst),
        .data         ('0),
        .ctrl         ('0),
        .start_cap    ('0),
        .max_frame_len('0),
        .verify_seen  (merge_rx_verify_seen[c]),
        .respond_seen (merge_rx_respond_seen[c]),
        .link_up      (merge_rx_link_up[c]),
        .fifo_valid   (merge_rx_fifo_valid[c]),
        .fifo_ready   (1'b0),
        .fifo_data    (merge_rx_fifo_data[c]),
        .fifo_active  (1'b0)
    );
  end

  `BF_AGREE(rx_clk, rx_released, merge_rx_verify_seen)
  `BF_AGREE(rx_clk, rx_released, merge_rx_respond_seen)
  `BF_AGREE(rx_clk, rx_released, merge_rx_link_up)
  `BF_AGREE(rx_clk, rx_released, merge_rx_fifo_valid)
  `BF_AGREE(rx_clk, rx_released, merge_rx_fifo_data)

  // bf_mac_tx
  localparam int ReleaseW = 4;

  logic tx_fifo_ready[Copies];
  logic tx_pre_ready[Copies];
  logic tx_verify_sent[Copies];
  logic tx_respond_sent[Copies];
  logic tx_event_valid[Copies];
  tx_event_t tx_event_data[Copies];
  logic tx_held_rest[Copies];
  logic [63:0] tx_txd[Copies];
  logic [7:0] tx_txc[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_tx
    bf_mac_tx #(
        .RELEASE_W(ReleaseW)
    ) u_dut (
        .clk           (tx_clk),
        .rst           (tx_rst),
        .fifo_valid    (1'b0),
        .fifo_ready    (tx_fifo_ready[c]),
        .fifo_data     ('0),
        .fifo_active   (1'b0),
        .core_open     (1'b0),
        .released      ('0),
        .pre_valid     (1'b0),
        .pre_ready     (tx_pre_ready[c]),
        .pre_data      ('0),
        .pre_active    (1'b0),
        .pre_released  ('0),
        .pre_cut_ok    (1'b0),
        .pre_ahead_full(1'b0),
        .pre_in_hand   (1'b0),
        .preempt_active(1'b0),
        .hold          (1'b0),
        .enable        (1'b0),
        .min_fragment  ('0),
        .send_verify   (1'b0),
        .send_respond  (1'b0),
        .verify_sent   (tx_verify_sent[c]),
        .respond_sent  (tx_respond_sent[c]),
        .tick          ('0),
        .event_valid   (tx_event_valid[c]),
        .event_data    (tx_event_data[c]),
        .held_rest     (tx_held_rest[c]),
        .txd           (tx_txd[c]),
        .txc           (tx_txc[c])
    );
  end

  `BF_AGREE(tx_clk, tx_released, tx_fifo_ready)
  `BF_AGREE(tx_clk, tx_released, tx_pre_ready)
  `BF_AGREE(tx_clk, tx_released, tx_verify_sent)
  `BF_AGREE(tx_clk, tx_released, tx_respond_sent)
  `BF_AGREE(tx_clk, tx_released, tx_event_valid)
  `BF_AGREE(tx_clk, tx_released, tx_event_data)
  `BF_AGREE(tx_clk, tx_released, tx_held_rest)
  `BF_AGREE(tx_clk, tx_released, tx_txd)
  `BF_AGREE(tx_clk, tx_released, tx_txc)

  // bf_mac_merge_tx, at the sizes of the port
  localparam int TxLevelW = 6;
  localparam int EndW = 5;

  logic merge_tx_fifo_ready[Copies];
  logic merge_tx_out_valid[Copies];
  tx_word_t merge_tx_out_data[Copies];
  logic merge_tx_cut_ok[Copies];
  logic merge_tx_ahead_full[Copies];
  logic merge_tx_in_hand[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_merge_tx
    bf_mac_merge_tx #(
        .LEVEL_W    (TxLevelW),
        .END_W      (EndW),
        .START_WORDS(32)
    ) u_dut (
        .clk         (tx_clk),
        .rst         (tx_rst),
        .fifo_valid  (1'b0),
        .fifo_ready  (merge_tx_fifo_ready[c]),
        .fifo_data   ('0),
        .fifo_active (1'b0),
        .fifo_level  ('0),
        .ends_written('0),
        .out_valid   (merge_tx_out_valid[c]),
        .out_ready   (1'b0),
        .out_data    (merge_tx_out_data[c]),
        .cut_ok      (merge_tx_cut_ok[c]),
        .ahead_full  (merge_tx_ahead_full[c]),
        .in_hand     (merge_tx_in_hand[c])
    );
  end

  `BF_AGREE(tx_clk, tx_released, merge_tx_fifo_ready)
  `BF_AGREE(tx_clk, tx_released, merge_tx_out_valid)
  `BF_AGREE(tx_clk, tx_released, merge_tx_out_data)
  `BF_AGREE(tx_clk, tx_released, merge_tx_cut_ok)
  `BF_AGREE(tx_clk, tx_released, merge_tx_ahead_full)
  `BF_AGREE(tx_clk, tx_released, merge_tx_in_hand)

  // bf_mac_verify
  logic verify_send_verify[Copies];
  logic verify_send_respond[Copies];
  logic verify_preempt_active[Copies];
  logic [1:0] verify_status[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_verify
    bf_mac_verify u_dut (
        .clk           (tx_clk),
        .rst           (tx_rst),
        .preempt_enable(1'b0),
        .verify_enable (1'b0),
        .verify_time   ('0),
        .link_up       (1'b0),
        .verify_seen   (1'b0),
        .respond_seen  (1'b0),
        .verify_sent   (1'b0),
        .respond_sent  (1'b0),
        .send_verify   (verify_send_verify[c]),
        .send_respond  (verify_send_respond[c]),
        .preempt_active(verify_preempt_active[c]),
        .status        (verify_status[c])
    );
  end

  `BF_AGREE(tx_clk, tx_released, verify_send_verify)
  `BF_AGREE(tx_clk, tx_released, verify_send_respond)
  `BF_AGREE(tx_clk, tx_released, verify_preempt_active)
  `BF_AGREE(tx_clk, tx_released, verify_status)

  // bf_mac_rx_core
  logic rx_core_fifo_ready[Copies];
  logic rx_core_valid[Copies];
  logic rx_core_sop[Copies];
  logic rx_core_eop[Copies];
  logic [63:0] rx_core_data[Copies];
  logic [3:0] rx_core_nbytes[Copies];
  rx_status_t rx_core_status[Copies];
  cap_t rx_core_cap[Copies];
  logic rx_core_active[Copies];
  logic [MacCntCodes-1:0][CntAddW-1:0] rx_core_cnt_add[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_rx_core
    bf_mac_rx_core u_dut (
        .clk        (clk),
        .rst        (rst),
        .fifo_valid (1'b0),
        .fifo_ready (rx_core_fifo_ready[c]),
        .fifo_data  ('0),
        .fifo_active(1'b0),
        .valid      (rx_core_valid[c]),
        .sop        (rx_core_sop[c]),
        .eop        (rx_core_eop[c]),
        .data       (rx_core_data[c]),
        .nbytes     (rx_core_nbytes[c]),
        .status     (rx_core_status[c]),
        .cap        (rx_core_cap[c]),
        .active     (rx_core_active[c]),
        .cnt_add    (rx_core_cnt_add[c])
    );
  end

  `BF_AGREE(clk, core_released, rx_core_fifo_ready)
  `BF_AGREE(clk, core_released, rx_core_valid)
  `BF_AGREE(clk, core_released, rx_core_sop)
  `BF_AGREE(clk, core_released, rx_core_eop)
  `BF_AGREE(clk, core_released, rx_core_data)
  `BF_AGREE(clk, core_released, rx_core_nbytes)
  `BF_AGREE(clk, core_released, rx_core_status)
  `BF_AGREE(clk, core_released, rx_core_cap)
  `BF_AGREE(clk, core_released, rx_core_active)
  `BF_AGREE(clk, core_released, rx_core_cnt_add)

  // bf_mac_tx_core, at the sizes of the express context
  localparam int DropW = 6;

  logic tx_core_ready[Copies];
  logic tx_core_fifo_valid[Copies];
  tx_word_t tx_core_fifo_data[Copies];
  logic [ReleaseW-1:0] tx_core_release_gray[Copies];
  logic [EndW-1:0] tx_core_end_gray[Copies];
  logic tx_core_open[Copies];
  logic [DropW-1:0] tx_core_reset_drops[Copies];
  logic tx_core_idle[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_tx_core
    bf_mac_tx_core #(
        .CT_START_WORDS(12),
        .RELEASE_W     (ReleaseW),
        .END_W         (EndW),
        .LEVEL_W       (TxLevelW),
        .AHEAD_LIMIT   (24),
        .DROP_W        (DropW)
    ) u_dut (
        .clk         (clk),
        .rst         (rst),
        .valid       (1'b0),
        .ready       (tx_core_ready[c]),
        .sop         (1'b0),
        .eop         (1'b0),
        .data        ('0),
        .nbytes      ('0),
        .stomp       (1'b0),
        .ct          (1'b0),
        .ts_request  (1'b0),
        .ts_tag      ('0),
        .fifo_valid  (tx_core_fifo_valid[c]),
        .fifo_ready  (1'b0),
        .fifo_data   (tx_core_fifo_data[c]),
        .fifo_active (1'b0),
        .fifo_level  ('0),
        .release_gray(tx_core_release_gray[c]),
        .end_gray    (tx_core_end_gray[c]),
        .open        (tx_core_open[c]),
        .frame_done  (1'b0),
        .reset_drops (tx_core_reset_drops[c]),
        .source_busy (1'b0),
        .idle        (tx_core_idle[c])
    );
  end

  `BF_AGREE(clk, core_released, tx_core_ready)
  `BF_AGREE(clk, core_released, tx_core_fifo_valid)
  `BF_AGREE(clk, core_released, tx_core_fifo_data)
  `BF_AGREE(clk, core_released, tx_core_release_gray)
  `BF_AGREE(clk, core_released, tx_core_end_gray)
  `BF_AGREE(clk, core_released, tx_core_open)
  `BF_AGREE(clk, core_released, tx_core_reset_drops)
  `BF_AGREE(clk, core_released, tx_core_idle)

  // bf_cdc_fifo, at the sizes of the receive and transmit FIFOs of a port
  localparam int RxFifoWidth = $bits(rx_word_t);
  localparam int TxFifoWidth = $bits(tx_word_t);

  logic rx_fifo_wr_ready[Copies];
  logic [3:0] rx_fifo_wr_level[Copies];
  logic rx_fifo_wr_active[Copies];
  logic rx_fifo_rd_valid[Copies];
  logic [RxFifoWidth-1:0] rx_fifo_rd_data[Copies];
  logic [3:0] rx_fifo_rd_level[Copies];
  logic rx_fifo_rd_active[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_rx_fifo
    bf_cdc_fifo #(
        .WIDTH     (RxFifoWidth),
        .DEPTH_LOG2(3)
    ) u_dut (
        .wr_clk   (rx_clk),
        .wr_rst   (rx_rst),
        .wr_valid (1'b0),
        .wr_ready (rx_fifo_wr_ready[c]),
        .wr_data  ('0),
        .wr_level (rx_fifo_wr_level[c]),
        .wr_active(rx_fifo_wr_active[c]),
        .rd_clk   (clk),
        .rd_rst   (rst),
        .rd_valid (rx_fifo_rd_valid[c]),
        .rd_ready (1'b0),
        .rd_data  (rx_fifo_rd_data[c]),
        .rd_level (rx_fifo_rd_level[c]),
        .rd_active(rx_fifo_rd_active[c])
    );
  end

  `BF_AGREE(rx_clk, rx_released, rx_fifo_wr_ready)
  `BF_AGREE(rx_clk, rx_released, rx_fifo_wr_level)
  `BF_AGREE(rx_clk, rx_released, rx_fifo_wr_active)
  `BF_AGREE(clk, core_released, rx_fifo_rd_valid)
  `BF_AGREE(clk, core_released, rx_fifo_rd_data)
  `BF_AGREE(clk, core_released, rx_fifo_rd_level)
  `BF_AGREE(clk, core_released, rx_fifo_rd_active)

  logic tx_fifo_wr_ready[Copies];
  logic [5:0] tx_fifo_wr_level[Copies];
  logic tx_fifo_wr_active[Copies];
  logic tx_fifo_rd_valid[Copies];
  logic [TxFifoWidth-1:0] tx_fifo_rd_data[Copies];
  logic [5:0] tx_fifo_rd_level[Copies];
  logic tx_fifo_rd_active[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_tx_fifo
    bf_cdc_fifo #(
        .WIDTH     (TxFifoWidth),
        .DEPTH_LOG2(5)
    ) u_dut (
        .wr_clk   (clk),
        .wr_rst   (rst),
        .wr_valid (1'b0),
        .wr_ready (tx_fifo_wr_ready[c]),
        .wr_data  ('0),
        .wr_level (tx_fifo_wr_level[c]),
        .wr_active(tx_fifo_wr_active[c]),
        .rd_clk   (tx_clk),
        .rd_rst   (tx_rst),
        .rd_valid (tx_fifo_rd_valid[c]),
        .rd_ready (1'b0),
        .rd_data  (tx_fifo_rd_data[c]),
        .rd_level (tx_fifo_rd_level[c]),
        .rd_active(tx_fifo_rd_active[c])
    );
  end

  `BF_AGREE(clk, core_released, tx_fifo_wr_ready)
  `BF_AGREE(clk, core_released, tx_fifo_wr_level)
  `BF_AGREE(clk, core_released, tx_fifo_wr_active)
  `BF_AGREE(tx_clk, tx_released, tx_fifo_rd_valid)
  `BF_AGREE(tx_clk, tx_released, tx_fifo_rd_data)
  `BF_AGREE(tx_clk, tx_released, tx_fifo_rd_level)
  `BF_AGREE(tx_clk, tx_released, tx_fifo_rd_active)

  // bf_mac_core_rx
  logic [1:0] core_rx_wr_ready[Copies];
  logic [1:0] core_rx_wr_active[Copies];
  logic [1:0] core_rx_rd_valid[Copies];
  logic [1:0] core_rx_rd_sop[Copies];
  logic [1:0] core_rx_rd_eop[Copies];
  logic [1:0][63:0] core_rx_rd_data[Copies];
  logic [1:0][3:0] core_rx_rd_nbytes[Copies];
  rx_status_t [1:0] core_rx_rd_status[Copies];
  cap_t [1:0] core_rx_rd_cap[Copies];
  logic [1:0] core_rx_rd_active[Copies];
  logic [1:0][MacCntCodes-1:0][CntAddW-1:0] core_rx_rd_cnt_add[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_core_rx
    bf_mac_core_rx #(
        .DEPTH_LOG2(3)
    ) u_dut (
        .wr_clk    (rx_clk),
        .wr_rst    (rx_rst),
        .wr_valid  ('0),
        .wr_ready  (core_rx_wr_ready[c]),
        .wr_data   ('0),
        .wr_active (core_rx_wr_active[c]),
        .rd_clk    (clk),
        .rd_rst    (rst),
        .rd_valid  (core_rx_rd_valid[c]),
        .rd_sop    (core_rx_rd_sop[c]),
        .rd_eop    (core_rx_rd_eop[c]),
        .rd_data   (core_rx_rd_data[c]),
        .rd_nbytes (core_rx_rd_nbytes[c]),
        .rd_status (core_rx_rd_status[c]),
        .rd_cap    (core_rx_rd_cap[c]),
        .rd_active (core_rx_rd_active[c]),
        .rd_cnt_add(core_rx_rd_cnt_add[c])
    );
  end

  `BF_AGREE(rx_clk, rx_released, core_rx_wr_ready)
  `BF_AGREE(rx_clk, rx_released, core_rx_wr_active)
  `BF_AGREE(clk, core_released, core_rx_rd_valid)
  `BF_AGREE(clk, core_released, core_rx_rd_sop)
  `BF_AGREE(clk, core_released, core_rx_rd_eop)
  `BF_AGREE(clk, core_released, core_rx_rd_data)
  `BF_AGREE(clk, core_released, core_rx_rd_nbytes)
  `BF_AGREE(clk, core_released, core_rx_rd_status)
  `BF_AGREE(clk, core_released, core_rx_rd_cap)
  `BF_AGREE(clk, core_released, core_rx_rd_active)
  `BF_AGREE(clk, core_released, core_rx_rd_cnt_add)

  // bf_mac_core_tx
  localparam int TxDepthLog2 = 5;

  logic [1:0] core_tx_wr_ready[Copies];
  logic [1:0] core_tx_wr_active[Copies];
  logic [1:0][ReleaseW-1:0] core_tx_wr_release_gray[Copies];
  logic [1:0][EndW-1:0] core_tx_wr_end_gray[Copies];
  logic [1:0] core_tx_wr_open[Copies];
  logic [1:0][DropW-1:0] core_tx_wr_reset_drops[Copies];
  logic [1:0] core_tx_wr_idle[Copies];
  logic [1:0] core_tx_rd_valid[Copies];
  tx_word_t [1:0] core_tx_rd_data[Copies];
  logic [1:0][TxDepthLog2:0] core_tx_rd_level[Copies];
  logic [1:0] core_tx_rd_active[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_core_tx
    bf_mac_core_tx #(
        .DEPTH_LOG2    (TxDepthLog2),
        .CT_START_WORDS(12),
        .RELEASE_W     (ReleaseW),
        .END_W         (EndW),
        .AHEAD_WORDS   (24),
        .DROP_W        (DropW)
    ) u_dut (
        .wr_clk         (clk),
        .wr_rst         (rst),
        .wr_valid       ('0),
        .wr_ready       (core_tx_wr_ready[c]),
        .wr_sop         ('0),
        .wr_eop         ('0),
        .wr_data        ('0),
        .wr_nbytes      ('0),
        .wr_stomp       ('0),
        .wr_ct          ('0),
        .wr_ts_request  ('0),
        .wr_ts_tag      ('0),
        .wr_active      (core_tx_wr_active[c]),
        .wr_release_gray(core_tx_wr_release_gray[c]),
        .wr_end_gray    (core_tx_wr_end_gray[c]),
        .wr_open        (core_tx_wr_open[c]),
        .wr_frame_done  ('0),
        .wr_reset_drops (core_tx_wr_reset_drops[c]),
        .wr_source_busy ('0),
        .wr_idle        (core_tx_wr_idle[c]),
        .rd_clk         (tx_clk),
        .rd_rst         (tx_rst),
        .rd_valid       (core_tx_rd_valid[c]),
        .rd_ready       ('0),
        .rd_data        (core_tx_rd_data[c]),
        .rd_level       (core_tx_rd_level[c]),
        .rd_active      (core_tx_rd_active[c])
    );
  end

  `BF_AGREE(clk, core_released, core_tx_wr_ready)
  `BF_AGREE(clk, core_released, core_tx_wr_active)
  `BF_AGREE(clk, core_released, core_tx_wr_release_gray)
  `BF_AGREE(clk, core_released, core_tx_wr_end_gray)
  `BF_AGREE(clk, core_released, core_tx_wr_open)
  `BF_AGREE(clk, core_released, core_tx_wr_reset_drops)
  `BF_AGREE(clk, core_released, core_tx_wr_idle)
  `BF_AGREE(tx_clk, tx_released, core_tx_rd_valid)
  `BF_AGREE(tx_clk, tx_released, core_tx_rd_data)
  `BF_AGREE(tx_clk, tx_released, core_tx_rd_level)
  `BF_AGREE(tx_clk, tx_released, core_tx_rd_active)

  // bf_mac_port
  logic [63:0] port_txd[Copies];
  logic [7:0] port_txc[Copies];
  logic port_held_rest[Copies];
  logic port_preempt_active[Copies];
  logic [1:0] port_verify_status[Copies];
  logic port_verify_changed[Copies];
  logic [1:0] port_rx_valid[Copies];
  logic [1:0] port_rx_sop[Copies];
  logic [1:0] port_rx_eop[Copies];
  logic [1:0][63:0] port_rx_data[Copies];
  logic [1:0][3:0] port_rx_nbytes[Copies];
  rx_status_t [1:0] port_rx_status[Copies];
  cap_t [1:0] port_rx_cap[Copies];
  logic [1:0] port_rx_active[Copies];
  logic [1:0] port_tx_ready[Copies];
  logic [1:0] port_tx_active[Copies];
  logic [1:0] port_tx_idle[Copies];
  logic port_cap_valid[Copies];
  logic [15:0] port_cap_tag[Copies];
  cap_t port_cap_value[Copies];
  logic port_link_seen[Copies];
  logic [MacCntCodes-1:0][CntAddW-1:0] port_cnt_add[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_port
    bf_mac_port u_dut (
        .clk           (clk),
        .rst           (rst),
        .rx_clk        (rx_clk),
        .rx_rst        (rx_rst),
        .rxd           ('0),
        .rxc           ('0),
        .tx_clk        (tx_clk),
        .tx_rst        (tx_rst),
        .txd           (port_txd[c]),
        .txc           (port_txc[c]),
        .tick_gray     ('0),
        .max_frame_len ('0),
        .rx_enable     (1'b0),
        .tx_enable     (1'b0),
        .preempt_enable(1'b0),
        .verify_enable (1'b0),
        .add_frag_size ('0),
        .verify_time   ('0),
        .hold          (1'b0),
        .held_rest     (port_held_rest[c]),
        .preempt_active(port_preempt_active[c]),
        .verify_status (port_verify_status[c]),
        .verify_changed(port_verify_changed[c]),
        .rx_valid      (port_rx_valid[c]),
        .rx_sop        (port_rx_sop[c]),
        .rx_eop        (port_rx_eop[c]),
        .rx_data       (port_rx_data[c]),
        .rx_nbytes     (port_rx_nbytes[c]),
        .rx_status     (port_rx_status[c]),
        .rx_cap        (port_rx_cap[c]),
        .rx_active     (port_rx_active[c]),
        .tx_valid      ('0),
        .tx_ready      (port_tx_ready[c]),
        .tx_sop        ('0),
        .tx_eop        ('0),
        .tx_data       ('0),
        .tx_nbytes     ('0),
        .tx_stomp      ('0),
        .tx_ct         ('0),
        .tx_ts_request ('0),
        .tx_ts_tag     ('0),
        .tx_busy       ('0),
        .tx_active     (port_tx_active[c]),
        .tx_idle       (port_tx_idle[c]),
        .cap_valid     (port_cap_valid[c]),
        .cap_ready     (1'b0),
        .cap_tag       (port_cap_tag[c]),
        .cap_value     (port_cap_value[c]),
        .link_seen     (port_link_seen[c]),
        .cnt_add       (port_cnt_add[c])
    );
  end

  `BF_AGREE(tx_clk, tx_released, port_txd)
  `BF_AGREE(tx_clk, tx_released, port_txc)
  `BF_AGREE(clk, core_released, port_held_rest)
  `BF_AGREE(clk, core_released, port_preempt_active)
  `BF_AGREE(clk, core_released, port_verify_status)
  `BF_AGREE(clk, core_released, port_verify_changed)
  `BF_AGREE(clk, core_released, port_rx_valid)
  `BF_AGREE(clk, core_released, port_rx_sop)
  `BF_AGREE(clk, core_released, port_rx_eop)
  `BF_AGREE(clk, core_released, port_rx_data)
  `BF_AGREE(clk, core_released, port_rx_nbytes)
  `BF_AGREE(clk, core_released, port_rx_status)
  `BF_AGREE(clk, core_released, port_rx_cap)
  `BF_AGREE(clk, core_released, port_rx_active)
  `BF_AGREE(clk, core_released, port_tx_ready)
  `BF_AGREE(clk, core_released, port_tx_active)
  `BF_AGREE(clk, core_released, port_tx_idle)
  `BF_AGREE(clk, core_released, port_cap_valid)
  `BF_AGREE(clk, core_released, port_cap_tag)
  `BF_AGREE(clk, core_released, port_cap_value)
  `BF_AGREE(clk, core_released, port_link_seen)
  `BF_AGREE(clk, core_released, port_cnt_add)

  // bf_mac_cnt
  logic cnt_valid[Copies];
  logic [5:0] cnt_counter[Copies];
  logic [StreamW-1:0] cnt_index[Copies];
  logic [15:0] cnt_amount[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_cnt
    bf_mac_cnt u_dut (
        .clk    (clk),
        .rst    (rst),
        .add    ('0),
        .valid  (cnt_valid[c]),
        .counter(cnt_counter[c]),
        .index  (cnt_index[c]),
        .amount (cnt_amount[c])
    );
  end

  `BF_AGREE(clk, core_released, cnt_valid)
  `BF_AGREE(clk, core_released, cnt_counter)
  `BF_AGREE(clk, core_released, cnt_index)
  `BF_AGREE(clk, core_released, cnt_amount)

  // bf_mac_host_rx
  logic host_rx_s_axis_tready[Copies];
  logic host_rx_valid[Copies];
  logic host_rx_sop[Copies];
  logic host_rx_eop[Copies];
  logic [63:0] host_rx_data[Copies];
  logic [3:0] host_rx_nbytes[Copies];
  rx_status_t host_rx_status[Copies];
  cap_t host_rx_cap[Copies];
  host_meta_t host_rx_host[Copies];
  logic host_rx_active[Copies];
  logic host_rx_busy[Copies];
  logic [MacCntCodes-1:0][CntAddW-1:0] host_rx_cnt_add[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_host_rx
    bf_mac_host_rx u_dut (
        .clk          (clk),
        .rst          (rst),
        .s_axis_tdata ('0),
        .s_axis_tkeep ('0),
        .s_axis_tlast (1'b0),
        .s_axis_tvalid(1'b0),
        .s_axis_tready(host_rx_s_axis_tready[c]),
        .tick         ('0),
        .valid        (host_rx_valid[c]),
        .sop          (host_rx_sop[c]),
        .eop          (host_rx_eop[c]),
        .data         (host_rx_data[c]),
        .nbytes       (host_rx_nbytes[c]),
        .status       (host_rx_status[c]),
        .cap          (host_rx_cap[c]),
        .host         (host_rx_host[c]),
        .active       (host_rx_active[c]),
        .busy         (host_rx_busy[c]),
        .cnt_add      (host_rx_cnt_add[c])
    );
  end

  `BF_AGREE(clk, core_released, host_rx_s_axis_tready)
  `BF_AGREE(clk, core_released, host_rx_valid)
  `BF_AGREE(clk, core_released, host_rx_sop)
  `BF_AGREE(clk, core_released, host_rx_eop)
  `BF_AGREE(clk, core_released, host_rx_data)
  `BF_AGREE(clk, core_released, host_rx_nbytes)
  `BF_AGREE(clk, core_released, host_rx_status)
  `BF_AGREE(clk, core_released, host_rx_cap)
  `BF_AGREE(clk, core_released, host_rx_host)
  `BF_AGREE(clk, core_released, host_rx_active)
  `BF_AGREE(clk, core_released, host_rx_busy)
  `BF_AGREE(clk, core_released, host_rx_cnt_add)

  // bf_mac_host_tx
  logic host_tx_frame_ready[Copies];
  logic host_tx_ts_ready[Copies];
  logic [63:0] host_tx_m_axis_tdata[Copies];
  logic [7:0] host_tx_m_axis_tkeep[Copies];
  logic host_tx_m_axis_tlast[Copies];
  logic host_tx_m_axis_tvalid[Copies];
  logic host_tx_busy[Copies];
  logic [MacCntCodes-1:0][CntAddW-1:0] host_tx_cnt_add[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_host_tx
    bf_mac_host_tx u_dut (
        .clk          (clk),
        .rst          (rst),
        .frame_valid  (1'b0),
        .frame_ready  (host_tx_frame_ready[c]),
        .frame_sop    (1'b0),
        .frame_eop    (1'b0),
        .frame_data   ('0),
        .frame_nbytes ('0),
        .frame_rec    ('0),
        .ts_valid     (1'b0),
        .ts_ready     (host_tx_ts_ready[c]),
        .ts           ('0),
        .m_axis_tdata (host_tx_m_axis_tdata[c]),
        .m_axis_tkeep (host_tx_m_axis_tkeep[c]),
        .m_axis_tlast (host_tx_m_axis_tlast[c]),
        .m_axis_tvalid(host_tx_m_axis_tvalid[c]),
        .m_axis_tready(1'b0),
        .busy         (host_tx_busy[c]),
        .cnt_add      (host_tx_cnt_add[c])
    );
  end

  `BF_AGREE(clk, core_released, host_tx_frame_ready)
  `BF_AGREE(clk, core_released, host_tx_ts_ready)
  `BF_AGREE(clk, core_released, host_tx_m_axis_tdata)
  `BF_AGREE(clk, core_released, host_tx_m_axis_tkeep)
  `BF_AGREE(clk, core_released, host_tx_m_axis_tlast)
  `BF_AGREE(clk, core_released, host_tx_m_axis_tvalid)
  `BF_AGREE(clk, core_released, host_tx_busy)
  `BF_AGREE(clk, core_released, host_tx_cnt_add)

  // bf_mac_regs
  logic regs_ack[Copies];
  logic [RegDataW-1:0] regs_rdata[Copies];
  logic regs_err[Copies];
  logic [VerifyTimeW-1:0] regs_verify_time[Copies];
  logic regs_irq[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_regs
    bf_mac_regs u_dut (
        .clk           (clk),
        .rst           (rst),
        .req           (1'b0),
        .we            (1'b0),
        .addr          ('0),
        .wdata         ('0),
        .wstrb         ('0),
        .ack           (regs_ack[c]),
        .rdata         (regs_rdata[c]),
        .err           (regs_err[c]),
        .rx_active     ('0),
        .tx_active     ('0),
        .link_seen     ('0),
        .host_rx_busy  (1'b0),
        .host_tx_busy  (1'b0),
        .preempt_active('0),
        .verify_status ('0),
        .verify_changed('0),
        .verify_time   (regs_verify_time[c]),
        .irq           (regs_irq[c])
    );
  end

  `BF_AGREE(clk, core_released, regs_ack)
  `BF_AGREE(clk, core_released, regs_rdata)
  `BF_AGREE(clk, core_released, regs_err)
  `BF_AGREE(clk, core_released, regs_verify_time)
  `BF_AGREE(clk, core_released, regs_irq)

  // Result
  initial begin
    wait (core_released && rx_released && tx_released);
    wait (core_checks >= 2 * CheckCycles);
    if (unknown.size() != 0) begin
      fail($sformatf("%0d outputs not known after reset", unknown.size()));
    end
    pass();
  end

endmodule
