// AXI4-Lite register port of the bridge.
// Write address and data are taken independently and held, and one access
// engine serves a held write or read at a time, alternating when both wait.
// Window 0 is decided here, windows 1 to 10 go to the units on bf_reg_if with
// a 64-cycle watchdog, and windows 0xC to 0xE address the counters.
module bf_csr
  import bf_pkg::*;
  import bf_csr_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst,
    input  logic          [RegAddrW-1:0] s_axil_awaddr,
    input  logic                         s_axil_awvalid,
    output logic                         s_axil_awready,
    input  logic          [        31:0] s_axil_wdata,
    input  logic          [         3:0] s_axil_wstrb,
    input  logic                         s_axil_wvalid,
    output logic                         s_axil_wready,
    output logic          [         1:0] s_axil_bresp,
    output logic                         s_axil_bvalid,
    input  logic                         s_axil_bready,
    input  logic          [RegAddrW-1:0] s_axil_araddr,
    input  logic                         s_axil_arvalid,
    output logic                         s_axil_arready,
    output logic          [        31:0] s_axil_rdata,
    output logic          [         1:0] s_axil_rresp,
    output logic                         s_axil_rvalid,
    input  logic                         s_axil_rready,
           bf_reg_if.host                regs          [NumRegWin],
           bf_mgmt_if.src                mgmt_host,
           bf_beat_if.dst                mgmt_done,
           bf_cnt_if.dst                 cnt           [NumCntSrc],
           bf_cfg_if.src                 cfg,
    input  logic                         init_busy,
    input  logic          [         7:0] irq_src,
    output logic                         irq
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int WatchdogCycles = 64;
  localparam int WatchdogW = $clog2(WatchdogCycles);
  localparam int WinW = $clog2(NumRegWin);

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_LOCAL,
    ENG_REMOTE,
    ENG_COUNT_WAIT,
    ENG_COUNT_ISSUE,
    ENG_RESPOND
  } eng_state_e;

  // Held channels
  logic                              aw_held;
  logic        [ RegAddrW-1:2]       aw_addr;
  logic                              w_held;
  logic        [         31:0]       w_data;
  logic        [          3:0]       w_strb;
  logic                              ar_held;
  logic        [ RegAddrW-1:2]       ar_addr;

  // Access engine
  eng_state_e                        eng_state;
  logic                              eng_we;
  logic        [ RegAddrW-1:0]       eng_addr;
  logic        [         31:0]       eng_wdata;
  logic        [          3:0]       eng_wstrb;
  logic                              eng_err;
  logic        [         31:0]       eng_rdata;
  logic                              prefer_read;
  logic                              start_write;
  logic                              start_read;
  logic        [WatchdogW-1:0]       watchdog;
  logic        [     WinW-1:0]       remote_sel;
  reg_window_e                       eng_window;

  // Remote windows
  logic        [NumRegWin-1:0]       remote_req;
  logic        [NumRegWin-1:0]       remote_ack;
  logic        [NumRegWin-1:0]       remote_err;
  logic        [NumRegWin-1:0][31:0] remote_rdata;

  // Window 0
  logic                              local_access;
  logic        [         31:0]       local_rdata;
  logic                              local_err;

  // Counters
  logic        [NumCntSrc-1:0]       cnt_valid;
  cnt_event_t  [NumCntSrc-1:0]       cnt_data;
  logic                              count_ok;
  logic                              count_high;
  logic        [ CntLaneW-1:0]       count_lane;
  logic        [ CntAddrW-1:0]       count_addr;
  logic                              count_issue;
  logic                              count_done;
  logic        [         63:0]       count_value;
  logic        [         31:0]       count_high_hold;
  logic                              sweep_busy;
  logic                              counter_lost;
  port_cfg_t   [ NumPorts-1:0]       port_cfg;

  // Registers are whole words, and the two low address bits are ignored
  logic                              unused_address_bits;
  assign unused_address_bits = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // AXI channels, closed during reset
  assign s_axil_awready = !aw_held && !rst;
  assign s_axil_wready = !w_held && !rst;
  assign s_axil_arready = !ar_held && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (start_write) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (start_write) begin
        w_held <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end else if (start_read) begin
        ar_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr[RegAddrW-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr[RegAddrW-1:2];
    end
  end

  // Pick the next access
  // A write starts only after its previous response was taken, and the same
  // holds for reads, so each channel has at most one access in progress.
  always_comb begin
    start_write = 1'b0;
    start_read  = 1'b0;
    if (eng_state == ENG_IDLE) begin
      if (aw_held && w_held && !s_axil_bvalid && (!prefer_read || !ar_held || s_axil_rvalid)) begin
        start_write = 1'b1;
      end else if (ar_held && !s_axil_rvalid) begin
        start_read = 1'b1;
      end
    end
  end

  assign eng_window = reg_window_e'(eng_addr[19:16]);

  // Counter address decode
  always_comb begin
    count_ok   = 1'b0;
    count_high = eng_addr[2];
    count_lane = '0;
    count_addr = '0;
    if (eng_window == WIN_COUNT && eng_addr[15:12] == 4'd0) begin
      count_ok   = eng_addr[11:8] < 4'(CntPortIndices);
      count_lane = cnt_is_wire({1'b0, eng_addr[7:3]}) ? CntLaneW'(eng_addr[11:8]) :
          CntLaneW'(CntFwdLane) + CntLaneW'(eng_addr[11:8]);
      count_addr = CntAddrW'(eng_addr[7:3]);
    end else if (eng_window == WIN_COUNT && eng_addr[15:12] == 4'd1) begin
      // Refused copies per class
      count_ok   = eng_addr[11:6] < 6'(CntPortIndices);
      count_lane = CntLaneW'(CntFwdLane) + CntLaneW'(eng_addr[9:6]);
      count_addr = CntAddrW'(cnt_fwd_entry({3'b110, eng_addr[5:3]}));
    end else if ((eng_addr[19:16] == 4'hD) || (eng_addr[19:16] == 4'hE)) begin
      count_ok   = ({1'b0, eng_addr[6:3]} < 5'(CntStreamCodes));
      count_lane = CntLaneW'(CntStreamLane) + CntLaneW'(eng_addr[6:3]);
      count_addr = {eng_addr[17], eng_addr[15:7]};
    end
  end

  // Engine
  always_ff @(posedge clk) begin
    if (rst) begin
      eng_state   <= ENG_IDLE;
      prefer_read <= 1'b0;
      eng_we      <= 1'b0;
      eng_err     <= 1'b0;
      watchdog    <= '0;
      remote_sel  <= '0;
    end else begin
      unique case (eng_state)
        ENG_IDLE: begin
          if (start_write || start_read) begin
            prefer_read <= start_write;
            eng_we      <= start_write;
            watchdog    <= '0;
            eng_state   <= ENG_LOCAL;
          end
        end
        ENG_LOCAL: begin
          remote_sel <= WinW'(eng_addr[19:16] - 4'd1);
          if (eng_window == WIN_CSR) begin
            eng_err   <= local_err;
            eng_state <= ENG_RESPOND;
          end else if ((eng_addr[19:16] >= WIN_MAC) && (eng_addr[19:16] <= WIN_EDIT)) begin
            eng_state <= ENG_REMOTE;
          end else if (count_ok && count_high && !eng_we) begin
            eng_err   <= 1'b0;
            eng_state <= ENG_RESPOND;
          end else if (count_ok && eng_we && eng_wstrb == '0) begin
            // A clear without a strobed byte changes nothing
            eng_err   <= 1'b0;
            eng_state <= ENG_RESPOND;
          end else if (count_ok) begin
            eng_state <= ENG_COUNT_ISSUE;
          end else begin
            eng_err   <= 1'b1;
            eng_state <= ENG_RESPOND;
          end
        end
        ENG_REMOTE: begin
          watchdog <= watchdog + 1'b1;
          if (remote_ack[remote_sel]) begin
            eng_err   <= remote_err[remote_sel];
            eng_state <= ENG_RESPOND;
          end else if (watchdog == WatchdogW'(WatchdogCycles - 1)) begin
            eng_err   <= 1'b1;
            eng_state <= ENG_RESPOND;
          end
        end
        ENG_COUNT_ISSUE: begin
          if (!sweep_busy) begin
            eng_state <= ENG_COUNT_WAIT;
          end
        end
        ENG_COUNT_WAIT: begin
          if (count_done) begin
            eng_err   <= 1'b0;
            eng_state <= ENG_RESPOND;
          end
        end
        ENG_RESPOND: eng_state <= ENG_IDLE;
        default: eng_state <= ENG_IDLE;
      endcase
    end
  end

  // Access data
  always_ff @(posedge clk) begin
    if (start_write) begin
      eng_addr  <= {aw_addr, 2'b00};
      eng_wdata <= w_data;
      eng_wstrb <= w_strb;
    end else if (start_read) begin
      eng_addr  <= {ar_addr, 2'b00};
      eng_wdata <= '0;
      eng_wstrb <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      eng_rdata       <= '0;
      count_high_hold <= '0;
    end else begin
      if (eng_state == ENG_IDLE) begin
        eng_rdata <= '0;
      end
      if ((eng_state == ENG_LOCAL) && (eng_window == WIN_CSR)) begin
        eng_rdata <= local_rdata;
      end
      if ((eng_state == ENG_LOCAL) && count_ok && count_high && !eng_we) begin
        eng_rdata <= count_high_hold;
      end
      if ((eng_state == ENG_REMOTE) && remote_ack[remote_sel] && !eng_we &&
          !remote_err[remote_sel]) begin
        eng_rdata <= remote_rdata[remote_sel];
      end
      if ((eng_state == ENG_COUNT_WAIT) && count_done && !eng_we) begin
        eng_rdata       <= count_value[31:0];
        count_high_hold <= count_value[63:32];
      end
    end
  end

  // Responses
  always_ff @(posedge clk) begin
    if (rst) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RespOkay;
      s_axil_rdata  <= '0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
      if (eng_state == ENG_RESPOND) begin
        if (eng_we) begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= eng_err ? RespSlvErr : RespOkay;
        end else begin
          s_axil_rvalid <= 1'b1;
          s_axil_rresp  <= eng_err ? RespSlvErr : RespOkay;
          s_axil_rdata  <= eng_err ? '0 : eng_rdata;
        end
      end
    end
  end

  // Window 0
  assign local_access = (eng_state == ENG_LOCAL) && (eng_window == WIN_CSR);

  bf_csr_global u_global (
      .clk         (clk),
      .rst         (rst),
      .access      (local_access),
      .access_we   (eng_we),
      .access_addr (eng_addr[15:0]),
      .access_wdata(eng_wdata),
      .access_wstrb(eng_wstrb),
      .access_rdata(local_rdata),
      .access_err  (local_err),
      .mgmt_valid  (mgmt_host.valid),
      .mgmt_ready  (mgmt_host.ready),
      .mgmt_beat   (mgmt_host.mgmt),
      .done_valid  (mgmt_done.valid && mgmt_done.beat.mgmt_valid),
      .done_mgmt   (mgmt_done.beat.mgmt),
      .port_cfg    (port_cfg),
      .global_cfg  (cfg.global_cfg),
      .init_busy   (init_busy),
      .sweep_busy  (sweep_busy),
      .irq_src     (irq_src),
      .counter_lost(counter_lost),
      .irq         (irq)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_cfg
    assign cfg.port_cfg[p] = port_cfg[p];
  end

  // Unit windows
  for (genvar w = 0; w < NumRegWin; w++) begin : g_window
    assign remote_req[w]   = (eng_state == ENG_REMOTE) && (remote_sel == WinW'(w));
    assign regs[w].req     = remote_req[w];
    assign regs[w].we      = eng_we;
    assign regs[w].addr    = eng_addr;
    assign regs[w].wdata   = eng_wdata;
    assign regs[w].wstrb   = eng_wstrb;
    assign remote_ack[w]   = regs[w].ack;
    assign remote_err[w]   = regs[w].err;
    assign remote_rdata[w] = regs[w].rdata;
  end

  // Counters
  for (genvar s = 0; s < NumCntSrc; s++) begin : g_cnt
    assign cnt_valid[s]        = cnt[s].valid;
    assign cnt_data[s].counter = cnt[s].counter;
    assign cnt_data[s].index   = cnt[s].index;
    assign cnt_data[s].amount  = cnt[s].amount;
  end

  assign count_issue = (eng_state == ENG_COUNT_ISSUE) && !sweep_busy;

  bf_csr_counters u_counters (
      .clk        (clk),
      .rst        (rst),
      .event_valid(cnt_valid),
      .event_data (cnt_data),
      .host_valid (count_issue),
      .host_kind  (eng_we ? CNT_OP_CLEAR : CNT_OP_READ),
      .host_lane  (count_lane),
      .host_addr  (count_addr),
      .host_done  (count_done),
      .host_value (count_value),
      .sweep_busy (sweep_busy),
      .event_lost (counter_lost)
  );

endmodule
