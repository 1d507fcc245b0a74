// Per-port and per-stream 64-bit counters.
// Wire banks take the MAC's per-port codes and per-stream banks one code
// each, both from per-source queues, so every such bank has one source.
// Forwarding banks take the other per-port codes from merge registers, one
// per index and owned code, which a scan pointer turns into one add per
// cycle. Host reads and clears share the banks, and every bank clears
// itself in a sweep after reset.
module bf_csr_counters
  import bf_pkg::*;
  import bf_csr_pkg::*;
#(
    parameter int STREAMS = StreamsMax
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic       [NumCntSrc-1:0] event_valid,
    input  cnt_event_t [NumCntSrc-1:0] event_data,
    input  logic                       host_valid,
    input  cnt_op_e                    host_kind,
    input  logic       [ CntLaneW-1:0] host_lane,
    input  logic       [ CntAddrW-1:0] host_addr,
    output logic                       host_done,
    output logic       [         63:0] host_value,
    output logic                       sweep_busy,
    output logic                       event_lost
);

  localparam int StreamAddrW = $clog2(STREAMS);
  localparam int WireAddrW = $clog2(CntWireEntries);
  localparam int FwdAddrW = $clog2(CntFwdEntries);
  localparam int SrcW = $clog2(NumCntSrc);
  localparam int WaitW = $clog2(CntHostWaitLimit + 1);

  // Source queues
  logic       [NumCntSrc-1:0]                queue_push;
  logic       [NumCntSrc-1:0]                queue_ready;
  logic       [NumCntSrc-1:0]                queue_valid;
  logic       [NumCntSrc-1:0]                queue_pop;
  cnt_event_t [NumCntSrc-1:0]                queue_head;
  logic       [NumCntSrc-1:0]                event_legal;
  logic       [NumCntSrc-1:0]                event_merged;
  logic       [NumCntSrc-1:0][ CntLaneW-1:0] head_lane;

  // Bank arbitration
  logic       [ CntLanes-1:0][NumCntSrc-1:0] lane_req;
  logic       [ CntLanes-1:0][NumCntSrc-1:0] lane_grant;
  logic       [ CntLanes-1:0][     SrcW-1:0] lane_grant_index;
  logic       [ CntLanes-1:0]                lane_grant_valid;
  logic       [ CntLanes-1:0]                lane_host;
  logic       [ CntLanes-1:0]                lane_sweeping;
  logic       [ CntLanes-1:0]                lane_accept;
  logic       [ CntLanes-1:0]                lane_result_valid;
  logic       [ CntLanes-1:0][         63:0] lane_result_value;

  // Sweep
  logic       [ CntAddrW-1:0]                sweep_addr;

  // Host operation waiting for its bank
  logic                                      host_held;
  cnt_op_e                                   host_held_kind;
  logic       [ CntLaneW-1:0]                host_held_lane;
  logic       [ CntAddrW-1:0]                host_held_addr;
  logic       [    WaitW-1:0]                host_waited;
  logic                                      host_asks;
  cnt_op_e                                   host_ask_kind;
  logic       [ CntLaneW-1:0]                host_ask_lane;
  logic       [ CntAddrW-1:0]                host_ask_addr;
  logic                                      host_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else if (sweep_busy) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == CntAddrW'(STREAMS - 1)) begin
        sweep_busy <= 1'b0;
      end
    end
  end

  // Queue per source
  for (genvar s = 0; s < NumCntSrc; s++) begin : g_source
    cnt_event_t head;
    logic [5:0] code;

    assign code = event_data[s].counter;

    // Per-port indices above the host and codes without a counter are
    // discarded. An owned forwarding code skips the queue.
    assign event_legal[s] = cnt_is_port(code) ?
        (event_data[s].index < StreamW'(CntPortIndices)) :
        (code < 6'(CntStreamFirst + CntStreamCodes));
    assign event_merged[s] = event_legal[s] && cnt_is_port(code) && !cnt_is_wire(code) &&
        cnt_owns(s, code);
    assign queue_push[s] = event_valid[s] && event_legal[s] && !event_merged[s];

    // The queue level is not needed, only full and empty
    /* verilator lint_off PINCONNECTEMPTY */
    bf_fifo #(
        .WIDTH($bits(cnt_event_t)),
        .DEPTH(CntQueueDepth)
    ) u_queue (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(queue_push[s]),
        .wr_ready(queue_ready[s]),
        .wr_data (event_data[s]),
        .rd_valid(queue_valid[s]),
        .rd_ready(queue_pop[s]),
        .rd_data (head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign queue_head[s] = head;

    always_comb begin
      if (!cnt_is_port(head.counter)) begin
        head_lane[s] = CntLaneW'(CntStreamLane) + CntLaneW'(head.counter[3:0]);
      end else if (cnt_is_wire(head.counter)) begin
        head_lane[s] = CntLaneW'(head.index);
      end else begin
        head_lane[s] = CntLaneW'(CntFwdLane) + CntLaneW'(head.index);
      end
    end
  end

  always_comb begin
    event_lost = 1'b0;
    for (int s = 0; s < NumCntSrc; s++) begin
      if (queue_push[s] && !queue_ready[s]) begin
        event_lost = 1'b1;
      end
    end
  end

  // Merge registers per port index
  logic [CntPortIndices-1:0]                scan_hold;
  logic [CntPortIndices-1:0][CntMergeW-1:0] scan_amount;
  logic [CntPortIndices-1:0][          5:0] scan_code;

  for (genvar i = 0; i < CntPortIndices; i++) begin : g_merge
    bf_csr_cnt_merge #(
        .INDEX(i)
    ) u_merge (
        .clk        (clk),
        .rst        (rst),
        .event_valid(event_valid),
        .event_data (event_data),
        .scan_hold  (scan_hold[i]),
        .head_amount(scan_amount[i]),
        .head_code  (scan_code[i])
    );
  end

  // Host operation. On a wire or per-stream bank it waits while a head asks
  // for the bank, so that a queue never falls behind it, and goes first once
  // it has waited CntHostWaitLimit cycles. On a forwarding bank it goes at
  // once and the scan waits.
  assign host_asks = host_valid || host_held;
  assign host_ask_kind = host_held ? host_held_kind : host_kind;
  assign host_ask_lane = host_held ? host_held_lane : host_lane;
  assign host_ask_addr = host_held ? host_held_addr : host_addr;
  assign host_taken = lane_host != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      host_held   <= 1'b0;
      host_waited <= '0;
    end else if (host_taken) begin
      host_held   <= 1'b0;
      host_waited <= '0;
    end else if (host_asks) begin
      host_held <= 1'b1;
      if (host_waited != WaitW'(CntHostWaitLimit)) begin
        host_waited <= host_waited + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_valid && !host_held) begin
      host_held_kind <= host_kind;
      host_held_lane <= host_lane;
      host_held_addr <= host_addr;
    end
  end

  // Request matrix
  always_comb begin
    lane_req = '0;
    for (int l = 0; l < CntLanes; l++) begin
      for (int s = 0; s < NumCntSrc; s++) begin
        lane_req[l][s] = queue_valid[s] && (head_lane[s] == CntLaneW'(l)) && !lane_sweeping[l];
      end
    end
  end

  always_comb begin
    queue_pop = '0;
    for (int l = 0; l < CntLanes; l++) begin
      for (int s = 0; s < NumCntSrc; s++) begin
        if (lane_accept[l] && lane_grant[l][s]) begin
          queue_pop[s] = 1'b1;
        end
      end
    end
  end

  // Banks
  for (genvar l = 0; l < CntLanes; l++) begin : g_lane
    localparam bit Wire = l < CntFwdLane;
    localparam bit Forwarding = l >= CntFwdLane && l < CntStreamLane;
    localparam int Depth = Wire ? CntWireEntries : (Forwarding ? CntFwdEntries : STREAMS);
    localparam int AddrW = Wire ? WireAddrW : (Forwarding ? FwdAddrW : StreamAddrW);

    cnt_event_t                  picked;
    logic                        op_valid;
    cnt_op_e                     op_kind;
    logic                        op_report;
    logic       [     AddrW-1:0] op_addr;
    logic       [CntAmountW-1:0] op_amount;
    logic                        merge_busy;
    logic       [ CntMergeW-1:0] merge_head;
    logic       [           5:0] merge_code;

    // The port banks are back in service after their own entries, so that
    // port events right after reset do not wait for the per-stream sweep.
    if (Depth < STREAMS) begin : g_short
      assign lane_sweeping[l] = sweep_busy && (sweep_addr < CntAddrW'(Depth));
    end else begin : g_full
      assign lane_sweeping[l] = sweep_busy;
    end

    bf_rr_arb #(
        .N(NumCntSrc)
    ) u_arb (
        .clk        (clk),
        .rst        (rst),
        .req        (lane_req[l]),
        .accept     (lane_accept[l]),
        .grant      (lane_grant[l]),
        .grant_index(lane_grant_index[l]),
        .grant_valid(lane_grant_valid[l])
    );

    if (Forwarding) begin : g_scan
      localparam int Index = l - CntFwdLane;

      assign merge_head = scan_amount[Index];
      assign merge_code = scan_code[Index];
      assign lane_host[l] = host_asks && (host_ask_lane == CntLaneW'(l)) && !lane_sweeping[l];
      assign scan_hold[Index] = lane_sweeping[l] || lane_host[l];

      // The send is decided here and again in the merge module, from the
      // same head and hold, so that no path runs from the hold through it.
      assign merge_busy = !scan_hold[Index] && merge_head != '0;
    end else begin : g_queue
      assign merge_head = '0;
      assign merge_code = '0;
      assign merge_busy = 1'b0;
      assign lane_host[l] = host_asks && (host_ask_lane == CntLaneW'(l)) && !lane_sweeping[l] &&
          (!lane_grant_valid[l] || host_waited == WaitW'(CntHostWaitLimit));
    end

    assign lane_accept[l] = lane_grant_valid[l] && !lane_host[l] && !merge_busy;
    assign picked = queue_head[lane_grant_index[l]];

    always_comb begin
      op_valid  = 1'b0;
      op_kind   = CNT_OP_ADD;
      op_report = 1'b0;
      op_addr   = '0;
      op_amount = '0;
      if (lane_sweeping[l]) begin
        op_valid = 1'b1;
        op_kind  = CNT_OP_CLEAR;
        op_addr  = AddrW'(sweep_addr);
      end else if (lane_host[l]) begin
        op_valid  = 1'b1;
        op_kind   = host_ask_kind;
        op_report = 1'b1;
        op_addr   = AddrW'(host_ask_addr);
      end else if (merge_busy) begin
        op_valid  = 1'b1;
        op_amount = merge_head;
        op_addr   = AddrW'(cnt_fwd_entry(merge_code));
      end else if (lane_accept[l]) begin
        op_valid  = 1'b1;
        op_amount = CntAmountW'(picked.amount);
        if (Wire) begin
          op_addr = AddrW'(picked.counter[4:0]);
        end else if (Forwarding) begin
          op_addr = AddrW'(cnt_fwd_entry(picked.counter));
        end else begin
          op_addr = AddrW'(picked.index);
        end
      end
    end

    bf_csr_cnt_lane #(
        .DEPTH(Depth)
    ) u_lane (
        .clk         (clk),
        .rst         (rst),
        .op_valid    (op_valid),
        .op_kind     (op_kind),
        .op_report   (op_report),
        .op_addr     (op_addr),
        .op_amount   (op_amount),
        .result_valid(lane_result_valid[l]),
        .result_value(lane_result_value[l])
    );
  end

  // Host result
  always_comb begin
    host_done  = 1'b0;
    host_value = '0;
    for (int l = 0; l < CntLanes; l++) begin
      if (lane_result_valid[l]) begin
        host_done  = 1'b1;
        host_value = lane_result_value[l];
      end
    end
  end

endmodule
