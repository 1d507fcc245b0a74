// One XGMII port: receive and transmit MACs with the merge sublayer, their
// clock-crossing FIFOs and the core side of both contexts.
module bf_mac_port
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int TX_FIFO_DEPTH_LOG2 = 5,
    parameter int RX_FIFO_DEPTH_LOG2 = 3,
    parameter int CT_START_WORDS     = 12
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      rx_clk,
    input  logic                                      rx_rst,
    input  logic       [           63:0]              rxd,
    input  logic       [            7:0]              rxc,
    input  logic                                      tx_clk,
    input  logic                                      tx_rst,
    output logic       [           63:0]              txd,
    output logic       [            7:0]              txc,
    input  tick_t                                     tick_gray,
    input  logic       [         LenW:0]              max_frame_len,
    input  logic                                      rx_enable,
    input  logic                                      tx_enable,
    input  logic                                      preempt_enable,
    input  logic                                      verify_enable,
    input  logic       [            1:0]              add_frag_size,
    input  logic       [VerifyTimeW-1:0]              verify_time,
    input  logic                                      hold,
    output logic                                      held_rest,
    output logic                                      preempt_active,
    output logic       [            1:0]              verify_status,
    output logic                                      verify_changed,
    // Receive contexts, express first
    output logic       [            1:0]              rx_valid,
    output logic       [            1:0]              rx_sop,
    output logic       [            1:0]              rx_eop,
    output logic       [            1:0][       63:0] rx_data,
    output logic       [            1:0][        3:0] rx_nbytes,
    output rx_status_t [            1:0]              rx_status,
    output cap_t       [            1:0]              rx_cap,
    output logic       [            1:0]              rx_active,
    // Transmit contexts, express first
    input  logic       [            1:0]              tx_valid,
    output logic       [            1:0]              tx_ready,
    input  logic       [            1:0]              tx_sop,
    input  logic       [            1:0]              tx_eop,
    input  logic       [            1:0][       63:0] tx_data,
    input  logic       [            1:0][        3:0] tx_nbytes,
    input  logic       [            1:0]              tx_stomp,
    input  logic       [            1:0]              tx_ct,
    input  logic       [            1:0]              tx_ts_request,
    input  logic       [            1:0][       15:0] tx_ts_tag,
    input  logic       [            1:0]              tx_busy,
    output logic       [            1:0]              tx_active,
    output logic       [            1:0]              tx_idle,
    // Transmit capture toward the merge
    output logic                                      cap_valid,
    input  logic                                      cap_ready,
    output logic       [           15:0]              cap_tag,
    output cap_t                                      cap_value,
    output logic                                      link_seen,
    output logic       [MacCntCodes-1:0][CntAddW-1:0] cnt_add
);

  localparam int ReleaseW = 4;
  localparam int EndW = 5;
  localparam int TxLevelW = TX_FIFO_DEPTH_LOG2 + 1;
  // Words the express transmit FIFO may hold, and words of a preemptable
  // frame in hand before a fragment that may be cut starts
  localparam int ExpressAheadWords = 24;
  localparam int PreemptStartWords = 32;
  localparam int TxDropW = 6;

  // Receive domain
  tick_t rx_tick;
  logic [LenW:0] rx_max_len;
  logic rx_enable_sync;
  logic rx_link;

  // The tick samplers keep running through a port reset, so that a frame in
  // the first cycle after the reset still gets a valid capture.
  bf_gray_sync #(
      .WIDTH(TickW)
  ) u_rx_tick (
      .clk    (rx_clk),
      .rst    (1'b0),
      .gray_in(tick_gray),
      .bin_out(rx_tick)
  );

  // The length limit crosses as a whole word, so that a write while frames
  // arrive is never seen half old and half new. The enable is a single bit.
  bf_sync_word #(
      .WIDTH      (LenW + 1),
      .RESET_VALUE((LenW + 1)'(MaxFrameLenReset))
  ) u_rx_cfg (
      .src_clk (clk),
      .src_rst (rst),
      .src_data(max_frame_len),
      .dst_clk (rx_clk),
      .dst_rst (rx_rst),
      .dst_data(rx_max_len)
  );

  bf_sync #(
      .WIDTH(1)
  ) u_rx_enable_sync (
      .clk(rx_clk),
      .rst(rx_rst),
      .d  (rx_enable),
      .q  (rx_enable_sync)
  );

  logic rx_wr_valid;
  logic rx_wr_ready;
  rx_word_t rx_wr_data;
  logic rx_wr_active;
  logic pre_wr_active;
  logic pre_wr_ready;

  logic [63:0] rx_aligned_data;
  logic [7:0] rx_aligned_ctrl;
  logic rx_verify_seen;
  logic rx_respond_seen;
  logic rx_link_up;
  cap_t rx_start_cap;
  logic pre_wr_valid;
  rx_word_t pre_wr_data;

  bf_mac_rx u_rx (
      .clk          (rx_clk),
      .rst          (rx_rst),
      .rxd          (rxd),
      .rxc          (rxc),
      .tick         (rx_tick),
      .max_frame_len(rx_max_len),
      .enable       (rx_enable_sync),
      .fifo_valid   (rx_wr_valid),
      .fifo_ready   (rx_wr_ready),
      .fifo_data    (rx_wr_data),
      .fifo_active  (rx_wr_active),
      .link_seen    (rx_link),
      .aligned_data (rx_aligned_data),
      .aligned_ctrl (rx_aligned_ctrl),
      .start_capture(rx_start_cap)
  );

  bf_mac_merge_rx u_merge_rx (
      .clk          (rx_clk),
      .rst          (rx_rst),
      .data         (rx_aligned_data),
      .ctrl         (rx_aligned_ctrl),
      .start_cap    (rx_start_cap),
      .max_frame_len(rx_max_len),
      .verify_seen  (rx_verify_seen),
      .respond_seen (rx_respond_seen),
      .link_up      (rx_link_up),
      .fifo_valid   (pre_wr_valid),
      .fifo_ready   (pre_wr_ready),
      .fifo_data    (pre_wr_data),
      .fifo_active  (pre_wr_active)
  );

  // Receive contexts, core side
  logic [1:0][MacCntCodes-1:0][CntAddW-1:0] rx_add;

  bf_mac_core_rx #(
      .DEPTH_LOG2(RX_FIFO_DEPTH_LOG2)
  ) u_core_rx (
      .wr_clk    (rx_clk),
      .wr_rst    (rx_rst),
      .wr_valid  ({pre_wr_valid, rx_wr_valid}),
      .wr_ready  ({pre_wr_ready, rx_wr_ready}),
      .wr_data   ({pre_wr_data, rx_wr_data}),
      .wr_active ({pre_wr_active, rx_wr_active}),
      .rd_clk    (clk),
      .rd_rst    (rst),
      .rd_valid  (rx_valid),
      .rd_sop    (rx_sop),
      .rd_eop    (rx_eop),
      .rd_data   (rx_data),
      .rd_nbytes (rx_nbytes),
      .rd_status (rx_status),
      .rd_cap    (rx_cap),
      .rd_active (rx_active),
      .rd_cnt_add(rx_add)
  );

  bf_sync #(
      .WIDTH(1)
  ) u_link_sync (
      .clk(clk),
      .rst(rst),
      .d  (rx_link),
      .q  (link_seen)
  );

  // Transmit contexts, core side
  logic [1:0] tx_wr_active;
  logic [1:0] tx_rd_valid;
  logic [1:0] tx_rd_ready;
  logic [1:0][ReleaseW-1:0] release_gray;
  // Only the preemptable context's end count is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][EndW-1:0] end_gray;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] tx_core_open;
  logic [1:0] tx_frame_done;
  logic [1:0][TxDropW-1:0] tx_reset_drops;
  tx_word_t [1:0] tx_rd_data;
  logic [1:0] tx_rd_active;
  // The express read level is observed by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][TX_FIFO_DEPTH_LOG2:0] tx_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tx_active = tx_wr_active;

  bf_mac_core_tx #(
      .DEPTH_LOG2    (TX_FIFO_DEPTH_LOG2),
      .CT_START_WORDS(CT_START_WORDS),
      .RELEASE_W     (ReleaseW),
      .END_W         (EndW),
      .AHEAD_WORDS   (ExpressAheadWords),
      .DROP_W        (TxDropW)
  ) u_core_tx (
      .wr_clk         (clk),
      .wr_rst         (rst),
      .wr_valid       (tx_valid),
      .wr_ready       (tx_ready),
      .wr_sop         (tx_sop),
      .wr_eop         (tx_eop),
      .wr_data        (tx_data),
      .wr_nbytes      (tx_nbytes),
      .wr_stomp       (tx_stomp),
      .wr_ct          (tx_ct),
      .wr_ts_request  (tx_ts_request),
      .wr_ts_tag      (tx_ts_tag),
      .wr_active      (tx_wr_active),
      .wr_release_gray(release_gray),
      .wr_end_gray    (end_gray),
      .wr_open        (tx_core_open),
      .wr_frame_done  (tx_frame_done),
      .wr_reset_drops (tx_reset_drops),
      .wr_source_busy (tx_busy),
      .wr_idle        (tx_idle),
      .rd_clk         (tx_clk),
      .rd_rst         (tx_rst),
      .rd_valid       (tx_rd_valid),
      .rd_ready       (tx_rd_ready),
      .rd_data        (tx_rd_data),
      .rd_level       (tx_rd_level),
      .rd_active      (tx_rd_active)
  );

  // Transmit domain
  tick_t tx_tick;
  logic [ReleaseW-1:0] released;
  logic event_wr_valid;
  tx_event_t event_wr_data;
  // A result is written without waiting: the core reads every cycle, so the
  // FIFO is never full while active. The checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic event_wr_ready;
  logic event_wr_active;
  logic [2:0] event_wr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_gray_sync #(
      .WIDTH(TickW)
  ) u_tx_tick (
      .clk    (tx_clk),
      .rst    (1'b0),
      .gray_in(tick_gray),
      .bin_out(tx_tick)
  );

  bf_gray_sync #(
      .WIDTH(ReleaseW)
  ) u_release_sync (
      .clk    (tx_clk),
      .rst    (tx_rst),
      .gray_in(release_gray[0]),
      .bin_out(released)
  );

  logic [1:0] core_open;
  logic [ReleaseW-1:0] pre_released;
  logic [EndW-1:0] pre_ends_written;

  bf_gray_sync #(
      .WIDTH(EndW)
  ) u_pre_end_sync (
      .clk    (tx_clk),
      .rst    (tx_rst),
      .gray_in(end_gray[1]),
      .bin_out(pre_ends_written)
  );

  bf_sync #(
      .WIDTH(2)
  ) u_open_sync (
      .clk(tx_clk),
      .rst(tx_rst),
      .d  (tx_core_open),
      .q  (core_open)
  );

  bf_gray_sync #(
      .WIDTH(ReleaseW)
  ) u_pre_release_sync (
      .clk    (tx_clk),
      .rst    (tx_rst),
      .gray_in(release_gray[1]),
      .bin_out(pre_released)
  );

  // Merge configuration crosses as one word, because a torn word could
  // enable preemption without verification for a cycle. Hold is a level
  // from the scheduler and takes a plain synchronizer.
  logic tx_enable_copy;
  logic tx_preempt_enable;
  logic tx_verify_enable;
  logic [1:0] tx_add_frag_size;
  logic [VerifyTimeW-1:0] tx_verify_time;
  logic tx_hold;
  logic tx_held_rest;
  logic [FrameCountW-1:0] min_fragment;

  bf_sync_word #(
      .WIDTH      (VerifyTimeW + 5),
      .RESET_VALUE({1'b1, 1'b0, 1'b0, 2'd0, VerifyTimeReset})
  ) u_tx_cfg (
      .src_clk(clk),
      .src_rst(rst),
      .src_data({tx_enable, preempt_enable, verify_enable, add_frag_size, verify_time}),
      .dst_clk(tx_clk),
      .dst_rst(tx_rst),
      .dst_data({
        tx_enable_copy, tx_preempt_enable, tx_verify_enable, tx_add_frag_size, tx_verify_time
      })
  );

  bf_sync #(
      .WIDTH(1)
  ) u_hold_sync (
      .clk(tx_clk),
      .rst(tx_rst),
      .d  (hold),
      .q  (tx_hold)
  );

  assign min_fragment = FrameCountW'({tx_add_frag_size, 6'd0}) + FrameCountW'(60);

  // Preemptable look-ahead
  logic pre_valid;
  logic pre_ready;
  tx_word_t pre_data;
  logic pre_active;
  logic pre_cut_ok;
  logic pre_ahead_full;
  logic pre_in_hand;

  assign pre_active = tx_rd_active[1] && core_open[1];

  bf_mac_merge_tx #(
      .LEVEL_W    (TxLevelW),
      .END_W      (EndW),
      .START_WORDS(PreemptStartWords)
  ) u_merge_tx (
      .clk         (tx_clk),
      .rst         (tx_rst),
      .fifo_valid  (tx_rd_valid[1]),
      .fifo_ready  (tx_rd_ready[1]),
      .fifo_data   (tx_rd_data[1]),
      .fifo_active (pre_active),
      .fifo_level  (tx_rd_level[1]),
      .ends_written(pre_ends_written),
      .out_valid   (pre_valid),
      .out_ready   (pre_ready),
      .out_data    (pre_data),
      .cut_ok      (pre_cut_ok),
      .ahead_full  (pre_ahead_full),
      .in_hand     (pre_in_hand)
  );

  // Verify handshake
  logic tx_verify_seen;
  logic tx_respond_seen;
  logic send_verify;
  logic send_respond;
  logic verify_sent;
  logic respond_sent;
  logic tx_preempt_active;
  logic [1:0] tx_verify_status;

  bf_sync_pulse u_verify_seen_sync (
      .src_clk  (rx_clk),
      .src_rst  (rx_rst),
      .src_pulse(rx_verify_seen),
      .dst_clk  (tx_clk),
      .dst_rst  (tx_rst),
      .dst_pulse(tx_verify_seen)
  );

  bf_sync_pulse u_respond_seen_sync (
      .src_clk  (rx_clk),
      .src_rst  (rx_rst),
      .src_pulse(rx_respond_seen),
      .dst_clk  (tx_clk),
      .dst_rst  (tx_rst),
      .dst_pulse(tx_respond_seen)
  );

  logic tx_link_up;

  bf_sync #(
      .WIDTH(1)
  ) u_link_up_sync (
      .clk(tx_clk),
      .rst(tx_rst),
      .d  (rx_link_up),
      .q  (tx_link_up)
  );

  bf_mac_verify u_verify (
      .clk           (tx_clk),
      .rst           (tx_rst),
      .preempt_enable(tx_preempt_enable),
      .verify_enable (tx_verify_enable),
      .verify_time   (tx_verify_time),
      .link_up       (tx_link_up),
      .verify_seen   (tx_verify_seen),
      .respond_seen  (tx_respond_seen),
      .verify_sent   (verify_sent),
      .respond_sent  (respond_sent),
      .send_verify   (send_verify),
      .send_respond  (send_respond),
      .preempt_active(tx_preempt_active),
      .status        (tx_verify_status)
  );

  logic [2:0] merge_state_sync;
  logic [2:0] merge_state_last;
  logic [2:0] merge_state;

  bf_sync #(
      .WIDTH(3)
  ) u_merge_state_sync (
      .clk(clk),
      .rst(rst),
      .d  ({tx_preempt_active, tx_verify_status}),
      .q  (merge_state_sync)
  );

  // The bits may resolve one core cycle apart, so a value is taken only once
  // it has been seen in two cycles in a row. After a core reset the
  // synchronizer first shows its reset value, so we wait for it to fill and
  // take the first value without reporting a change.
  logic [1:0] merge_settle;
  logic merge_primed;

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_state_last <= '0;
      merge_state      <= '0;
      merge_settle     <= '0;
      merge_primed     <= 1'b0;
      verify_changed   <= 1'b0;
    end else begin
      merge_state_last <= merge_state_sync;
      verify_changed   <= 1'b0;
      if (merge_settle != 2'd3) begin
        merge_settle <= merge_settle + 1'b1;
      end else if (merge_state_sync == merge_state_last) begin
        merge_state    <= merge_state_sync;
        merge_primed   <= 1'b1;
        verify_changed <= merge_primed && (merge_state_sync[1:0] != merge_state[1:0]);
      end
    end
  end

  assign preempt_active = merge_state[2];
  assign verify_status  = merge_state[1:0];

  bf_mac_tx #(
      .RELEASE_W(ReleaseW)
  ) u_tx (
      .clk           (tx_clk),
      .rst           (tx_rst),
      .fifo_valid    (tx_rd_valid[0]),
      .fifo_ready    (tx_rd_ready[0]),
      .fifo_data     (tx_rd_data[0]),
      .fifo_active   (tx_rd_active[0]),
      .core_open     (core_open[0]),
      .released      (released),
      .pre_valid     (pre_valid),
      .pre_ready     (pre_ready),
      .pre_data      (pre_data),
      .pre_active    (pre_active),
      .pre_released  (pre_released),
      .pre_cut_ok    (pre_cut_ok),
      .pre_ahead_full(pre_ahead_full),
      .pre_in_hand   (pre_in_hand),
      .preempt_active(tx_preempt_active),
      .hold          (tx_hold),
      .enable        (tx_enable_copy),
      .min_fragment  (min_fragment),
      .send_verify   (send_verify),
      .send_respond  (send_respond),
      .verify_sent   (verify_sent),
      .respond_sent  (respond_sent),
      .tick          (tx_tick),
      .event_valid   (event_wr_valid),
      .event_data    (event_wr_data),
      .held_rest     (tx_held_rest),
      .txd           (txd),
      .txc           (txc)
  );

  // The scheduler stops preemptable selection while the rest of a frame cut
  // under hold waits
  bf_sync #(
      .WIDTH(1)
  ) u_held_sync (
      .clk(clk),
      .rst(rst),
      .d  (tx_held_rest),
      .q  (held_rest)
  );

  // Transmit results, core side
  logic event_rd_valid;
  logic event_rd_ready;
  // The read status is unused
  /* verilator lint_off UNUSEDSIGNAL */
  tx_event_t event_rd_data;
  logic event_rd_active;
  logic [2:0] event_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_cdc_fifo #(
      .WIDTH     ($bits(tx_event_t)),
      .DEPTH_LOG2(2)
  ) u_event_fifo (
      .wr_clk   (tx_clk),
      .wr_rst   (tx_rst),
      .wr_valid (event_wr_valid),
      .wr_ready (event_wr_ready),
      .wr_data  (event_wr_data),
      .wr_level (event_wr_level),
      .wr_active(event_wr_active),
      .rd_clk   (clk),
      .rd_rst   (rst),
      .rd_valid (event_rd_valid),
      .rd_ready (event_rd_ready),
      .rd_data  (event_rd_data),
      .rd_level (event_rd_level),
      .rd_active(event_rd_active)
  );

  // A result with a timestamp waits for its turn on the capture merge
  assign cap_valid = event_rd_valid && event_rd_data.ts_valid;
  assign cap_tag = event_rd_data.ts_tag;
  assign cap_value = event_rd_data.cap;
  assign event_rd_ready = event_rd_valid && (!event_rd_data.ts_valid || cap_ready);

  // Final results per context, for the transmit reset count
  always_comb begin
    tx_frame_done = '0;
    if (event_rd_ready && (event_rd_data.sent || event_rd_data.underrun)) begin
      tx_frame_done[event_rd_data.preemptable] = 1'b1;
    end
  end

  // Hold is counted where it enters, in the core domain
  logic hold_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_last <= 1'b0;
    end else begin
      hold_last <= hold;
    end
  end

  // Transmit results and hold
  always_comb begin
    logic [MacCntCodes-1:0][CntAddW-1:0] port_add;
    port_add = '0;
    if (event_rd_ready) begin
      port_add[CNT_TX_FRAGMENTS] = CntAddW'(event_rd_data.fragment);
      if (event_rd_data.underrun) begin
        port_add[CNT_TX_UNDERRUN] = 1;
      end else if (event_rd_data.sent) begin
        port_add[CNT_TX_FRAMES]  = 1;
        port_add[CNT_TX_BYTES]   = CntAddW'(event_rd_data.bytes);
        port_add[CNT_TX_STOMPED] = CntAddW'(event_rd_data.stomped);
      end
    end
    port_add[CNT_TX_HOLD] = CntAddW'(hold && !hold_last);
    port_add[CNT_DROP_TX_RESET] = CntAddW'(tx_reset_drops[0]) + CntAddW'(tx_reset_drops[1]);
    for (int k = 0; k < MacCntCodes; k++) begin
      cnt_add[k] = rx_add[0][k] + rx_add[1][k] + port_add[k];
    end
  end

endmodule
