// Top-level testbench of bf_bridge
`timescale 1ps / 1fs

module tb_top;
  import bf_tb_pkg::*;
  import bf_ref_pkg::*;
  import bf_ref_psfp_pkg::*;
  import bf_ref_frer_pkg::*;
  import bf_scoreboard_pkg::*;
  import bf_ref_sched_pkg::*;
  import bf_tb_link_pkg::*;
  import bf_mm_pkg::*;

  // Frequency offset and phase of every XGMII clock, within 100 ppm
  function automatic real rx_offset_ppm(int port);
    real table_ppm[8] = '{100.0, -100.0, 37.5, -62.5, 0.0, 81.0, -19.0, 55.0};
    return table_ppm[port];
  endfunction

  function automatic real tx_offset_ppm(int port);
    real table_ppm[8] = '{-100.0, 100.0, -45.0, 12.5, 70.0, -88.0, 0.0, -33.0};
    return table_ppm[port];
  endfunction

  function automatic real clock_phase_ps(int index);
    return 397.0 * real'(index) + 113.0;
  endfunction

  logic clk_core;
  logic rst_core;
  logic rst_core_last;
  logic [7:0] xgmii_rx_clk;
  logic [7:0] xgmii_rx_rst;
  logic [7:0][63:0] xgmii_rxd;
  logic [7:0][7:0] xgmii_rxc;
  logic [7:0] xgmii_tx_clk;
  logic [7:0] xgmii_tx_rst;
  logic [7:0][63:0] xgmii_txd;
  logic [7:0][7:0] xgmii_txc;
  logic [63:0] s_axis_tdata;
  logic [7:0] s_axis_tkeep;
  logic s_axis_tlast;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [19:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [19:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;
  logic pps_out;

  // Second bridge of the pair tests. Its port PairPort is wired to the same
  // port of the first bridge, and its clocks run only in a pair test.
  localparam int PairPort = 7;
  bit pair_clocks = 0;
  bit pair_link = 0;
  logic [7:0][63:0] partner_rxd;
  logic [7:0][7:0] partner_rxc;
  logic [7:0][63:0] pair_partner_rxd;
  logic [7:0][7:0] pair_partner_rxc;
  logic pair_clk_core;
  logic pair_rst_core;
  logic pair_rst_core_last;
  logic [7:0] pair_rx_clk;
  logic [7:0] pair_rx_rst;
  logic [7:0][63:0] pair_rxd;
  logic [7:0][7:0] pair_rxc;
  logic [7:0] pair_tx_clk;
  logic [7:0] pair_tx_rst;
  logic [7:0][63:0] pair_txd;
  logic [7:0][7:0] pair_txc;
  logic [7:0] pair_link_rx_clk;
  logic [7:0] pair_link_tx_clk;
  logic [63:0] pair_m_axis_tdata;
  logic [7:0] pair_m_axis_tkeep;
  logic pair_m_axis_tlast;
  logic pair_m_axis_tvalid;
  logic pair_s_axis_tready;
  logic [19:0] pair_awaddr;
  logic pair_awvalid;
  logic pair_awready;
  logic [31:0] pair_wdata;
  logic [3:0] pair_wstrb;
  logic pair_wvalid;
  logic pair_wready;
  logic [1:0] pair_bresp;
  logic pair_bvalid;
  logic pair_bready;
  logic [19:0] pair_araddr;
  logic pair_arvalid;
  logic pair_arready;
  logic [31:0] pair_rdata;
  logic [1:0] pair_rresp;
  logic pair_rvalid;
  logic pair_rready;
  logic pair_irq;
  logic pair_pps_out;

  // Clocks
  bf_tb_clock #(
      .PERIOD_PS(CorePeriodPs),
      .PHASE_PS (50.0)
  ) u_core_clock (
      .run        (1'b1),
      .copy_enable(1'b0),
      .clk        (clk_core),
      .clk_copy   ()
  );

  for (genvar p = 0; p < 8; p++) begin : g_port
    bf_tb_clock #(
        .PERIOD_PS (XgmiiPeriodPs),
        .OFFSET_PPM(rx_offset_ppm(p)),
        .PHASE_PS  (clock_phase_ps(2 * p))
    ) u_rx_clock (
        .run        (1'b1),
        .copy_enable(pair_clocks && p == PairPort),
        .clk        (xgmii_rx_clk[p]),
        .clk_copy   (pair_link_tx_clk[p])
    );

    bf_tb_clock #(
        .PERIOD_PS (XgmiiPeriodPs),
        .OFFSET_PPM(tx_offset_ppm(p)),
        .PHASE_PS  (clock_phase_ps(2 * p + 1))
    ) u_tx_clock (
        .run        (1'b1),
        .copy_enable(pair_clocks && p == PairPort),
        .clk        (xgmii_tx_clk[p]),
        .clk_copy   (pair_link_rx_clk[p])
    );

    bf_xgmii_tx_bfm u_xgmii_tx (
        .port   (p),
        .index  (p),
        .clk    (xgmii_rx_clk[p]),
        .rst    (xgmii_rx_rst[p]),
        .xgmii_d(partner_rxd[p]),
        .xgmii_c(partner_rxc[p])
    );

    // In a pair test the paired port receives from the second bridge
    assign xgmii_rxd[p] = pair_link && p == PairPort ? pair_txd[p] : partner_rxd[p];
    assign xgmii_rxc[p] = pair_link && p == PairPort ? pair_txc[p] : partner_rxc[p];

    bf_xgmii_rx_bfm u_xgmii_rx (
        .port   (p),
        .index  (p),
        .clk    (xgmii_tx_clk[p]),
        .rst    (xgmii_tx_rst[p]),
        .xgmii_d(xgmii_txd[p]),
        .xgmii_c(xgmii_txc[p])
    );
  end

  // Core reset, with a flag in its last cycle so that a bus model can put
  // a transfer into the first cycle after it
  int  core_reset_request = 0;
  int  core_reset_count = 0;
  real core_reset_start_ps = 0.0;
  real core_reset_end_ps = -1.0;

  initial begin
    rst_core = 1;
    rst_core_last = 0;
  end

  always @(posedge clk_core) begin
    if (core_reset_count == 0 && core_reset_request > 0) begin
      core_reset_count = core_reset_request;
      core_reset_request = 0;
      core_reset_start_ps = $realtime;
      rst_core <= 1;
      rst_core_last <= core_reset_count == 1;
    end else if (core_reset_count > 0) begin
      core_reset_count--;
      rst_core_last <= core_reset_count == 1;
      if (core_reset_count == 0) begin
        rst_core <= 0;
        core_reset_end_ps = $realtime;
      end
    end
  end

  // Design
  bf_bridge dut (
      .clk_core      (clk_core),
      .rst_core      (rst_core),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst  (xgmii_rx_rst),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst  (xgmii_tx_rst),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .pps_out       (pps_out)
  );

  // Host side models
  bf_axil_master u_axil (
      .clk     (clk_core),
      .rst     (rst_core),
      .rst_last(rst_core_last),
      .awaddr  (s_axil_awaddr),
      .awvalid (s_axil_awvalid),
      .awready (s_axil_awready),
      .wdata   (s_axil_wdata),
      .wstrb   (s_axil_wstrb),
      .wvalid  (s_axil_wvalid),
      .wready  (s_axil_wready),
      .bresp   (s_axil_bresp),
      .bvalid  (s_axil_bvalid),
      .bready  (s_axil_bready),
      .araddr  (s_axil_araddr),
      .arvalid (s_axil_arvalid),
      .arready (s_axil_arready),
      .rdata   (s_axil_rdata),
      .rresp   (s_axil_rresp),
      .rvalid  (s_axil_rvalid),
      .rready  (s_axil_rready)
  );

  bf_axis_source u_axis_source (
      .clk     (clk_core),
      .rst     (rst_core),
      .rst_last(rst_core_last),
      .tdata   (s_axis_tdata),
      .tkeep   (s_axis_tkeep),
      .tlast   (s_axis_tlast),
      .tvalid  (s_axis_tvalid),
      .tready  (s_axis_tready)
  );

  bf_axis_sink u_axis_sink (
      .clk   (clk_core),
      .rst   (rst_core),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  // Gate states at transmission selection, from the probe that the
  // scheduler's unit document names. Without it the monitor still keeps the
  // model's timeline for the capture checks.
`ifdef BF_GATE_PROBE
  logic [7:0][7:0] probe_gates;
  logic [7:0] probe_hold;
  for (genvar p = 0; p < 8; p++) begin : g_probe
    assign probe_gates[p] = dut.u_sched.gate_states[p];
    assign probe_hold[p]  = dut.u_sched.hold[p];
  end

  bf_gate_monitor #(
      .PROBE_PRESENT(1'b1)
  ) u_gate_monitor (
      .clk_core   (clk_core),
      .rst_core   (rst_core),
      .gate_states(probe_gates),
      .hold       (probe_hold),
      .phc_ns     (dut.time_base.phc_ns)
  );
`else
  bf_gate_monitor u_gate_monitor (
      .clk_core   (clk_core),
      .rst_core   (rst_core),
      .gate_states('0),
      .hold       ('0),
      .phc_ns     ('0)
  );
`endif
  // Second bridge, wired to the first at PairPort
  bf_tb_clock #(
      .PERIOD_PS(CorePeriodPs),
      .PHASE_PS (1650.0)
  ) u_pair_core_clock (
      .run        (pair_clocks),
      .copy_enable(1'b0),
      .clk        (pair_clk_core),
      .clk_copy   ()
  );

  for (genvar p = 0; p < 8; p++) begin : g_pair_port
    if (p == PairPort) begin : g_link
      assign pair_rx_clk[p] = pair_link_rx_clk[p];
      assign pair_tx_clk[p] = pair_link_tx_clk[p];
    end else begin : g_clocks
      bf_tb_clock #(
          .PERIOD_PS (XgmiiPeriodPs),
          .OFFSET_PPM(tx_offset_ppm(7 - p)),
          .PHASE_PS  (clock_phase_ps(2 * p + 16))
      ) u_rx_clock (
          .run        (pair_clocks),
          .copy_enable(1'b0),
          .clk        (pair_rx_clk[p]),
          .clk_copy   ()
      );

      bf_tb_clock #(
          .PERIOD_PS (XgmiiPeriodPs),
          .OFFSET_PPM(rx_offset_ppm(7 - p)),
          .PHASE_PS  (clock_phase_ps(2 * p + 17))
      ) u_tx_clock (
          .run        (pair_clocks),
          .copy_enable(1'b0),
          .clk        (pair_tx_clk[p]),
          .clk_copy   ()
      );
    end

    bf_xgmii_tx_bfm u_xgmii_tx (
        .port   (p),
        .index  (NumPorts + p),
        .clk    (pair_rx_clk[p]),
        .rst    (pair_rx_rst[p]),
        .xgmii_d(pair_partner_rxd[p]),
        .xgmii_c(pair_partner_rxc[p])
    );

    bf_xgmii_rx_bfm u_xgmii_rx (
        .port   (p),
        .index  (NumPorts + p),
        .clk    (pair_tx_clk[p]),
        .rst    (pair_tx_rst[p]),
        .xgmii_d(pair_txd[p]),
        .xgmii_c(pair_txc[p])
    );

    assign pair_rxd[p] = p == PairPort ? xgmii_txd[p] : pair_partner_rxd[p];
    assign pair_rxc[p] = p == PairPort ? xgmii_txc[p] : pair_partner_rxc[p];
  end

  int pair_core_reset_request = 0;
  int pair_core_reset_count = 0;

  initial begin
    pair_rst_core = 1;
    pair_rst_core_last = 0;
  end

  always @(posedge pair_clk_core) begin
    if (pair_core_reset_count == 0 && pair_core_reset_request > 0) begin
      pair_core_reset_count = pair_core_reset_request;
      pair_core_reset_request = 0;
      pair_rst_core <= 1;
      pair_rst_core_last <= pair_core_reset_count == 1;
    end else if (pair_core_reset_count > 0) begin
      pair_core_reset_count--;
      pair_rst_core_last <= pair_core_reset_count == 1;
      if (pair_core_reset_count == 0) pair_rst_core <= 0;
    end
  end

  bf_bridge pair_dut (
      .clk_core      (pair_clk_core),
      .rst_core      (pair_rst_core),
      .xgmii_rx_clk  (pair_rx_clk),
      .xgmii_rx_rst  (pair_rx_rst),
      .xgmii_rxd     (pair_rxd),
      .xgmii_rxc     (pair_rxc),
      .xgmii_tx_clk  (pair_tx_clk),
      .xgmii_tx_rst  (pair_tx_rst),
      .xgmii_txd     (pair_txd),
      .xgmii_txc     (pair_txc),
      .s_axis_tdata  (64'd0),
      .s_axis_tkeep  (8'd0),
      .s_axis_tlast  (1'b0),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (pair_s_axis_tready),
      .m_axis_tdata  (pair_m_axis_tdata),
      .m_axis_tkeep  (pair_m_axis_tkeep),
      .m_axis_tlast  (pair_m_axis_tlast),
      .m_axis_tvalid (pair_m_axis_tvalid),
      .m_axis_tready (1'b1),
      .s_axil_awaddr (pair_awaddr),
      .s_axil_awvalid(pair_awvalid),
      .s_axil_awready(pair_awready),
      .s_axil_wdata  (pair_wdata),
      .s_axil_wstrb  (pair_wstrb),
      .s_axil_wvalid (pair_wvalid),
      .s_axil_wready (pair_wready),
      .s_axil_bresp  (pair_bresp),
      .s_axil_bvalid (pair_bvalid),
      .s_axil_bready (pair_bready),
      .s_axil_araddr (pair_araddr),
      .s_axil_arvalid(pair_arvalid),
      .s_axil_arready(pair_arready),
      .s_axil_rdata  (pair_rdata),
      .s_axil_rresp  (pair_rresp),
      .s_axil_rvalid (pair_rvalid),
      .s_axil_rready (pair_rready),
      .irq           (pair_irq),
      .pps_out       (pair_pps_out)
  );

  bf_axil_master u_pair_axil (
      .clk     (pair_clk_core),
      .rst     (pair_rst_core),
      .rst_last(pair_rst_core_last),
      .awaddr  (pair_awaddr),
      .awvalid (pair_awvalid),
      .awready (pair_awready),
      .wdata   (pair_wdata),
      .wstrb   (pair_wstrb),
      .wvalid  (pair_wvalid),
      .wready  (pair_wready),
      .bresp   (pair_bresp),
      .bvalid  (pair_bvalid),
      .bready  (pair_bready),
      .araddr  (pair_araddr),
      .arvalid (pair_arvalid),
      .arready (pair_arready),
      .rdata   (pair_rdata),
      .rresp   (pair_rresp),
      .rvalid  (pair_rvalid),
      .rready  (pair_rready)
  );

  // Model, scoreboard and captures
  bf_ref_model model;
  bf_scoreboard scoreboard;
  bf_tb_link_fabric links;
  bf_pcap_writer capture[NumDest];
  string capture_expect[NumDest][$];
  string test_name;
  string build_dir;
  longint unsigned core_cycles = 0;
  longint unsigned watchdog_cycles = 200_000;
  bit model_enable = 1;

  // The second bridge has a model, scoreboard and captures of its own
  bf_ref_model pair_model;
  bf_scoreboard pair_scoreboard;
  bf_pcap_writer pair_capture[NumDest];
  string pair_capture_expect[NumDest][$];

  // Ingress frames become expected copies, and copies that are caught by a
  // reset window become optional (see the reset tests)
  bf_frame sent_log[NumPorts][$];

  // The model's decision on each frame and the end of the initialization
  // sweep, for the counter check at the end of a test
  drop_e sent_reason[NumPorts][$];
  bit sent_cut_through[NumPorts][$];
  bf_frame host_log[$];
  drop_e host_reason[$];
  real init_done_ps = -1.0;

  function automatic void ingress_frame(bf_frame frame, int ingress);
    bf_ref_copy copies[$];
    sent_log[ingress].push_back(frame);
    sent_cut_through[ingress].push_back(model.ports[ingress].ct_enable);
    if (!model_enable) return;
    sent_reason[ingress].push_back(model.forward(frame, ingress, copies));
    foreach (copies[i]) begin
      apply_reset_windows(copies[i]);
      scoreboard.add(copies[i]);
    end
  endfunction

  // A frame cut by a reset of its own port or by a core reset is written
  // to the capture as "cut": its bytes stop anywhere, so neither its FCS
  // nor its dissection is checked. An unterminated frame comes only from a
  // transmit reset. Its copy stays optional and counts as lost to the reset.
  localparam real CutMarginPs = 100_000.0;
  localparam real CutRxBeforePs = 200_000.0;
  localparam real CutRxAfterPs = 2_500_000.0;
  localparam real DeferPs = 2_000_000.0;
  bf_frame deferred[$];
  int reset_cut[NumPorts];

  function automatic void capture_frame(bf_frame frame, string label);
    capture[frame.port].write(frame);
    capture_expect[frame.port].push_back(label);
  endfunction

  function automatic string label_of(bf_frame frame);
    if (frame.xgmii_error || frame.unterminated) return near_reset(frame) ? "cut" : "error";
    if (!frame.fcs_good()) return near_reset(frame) ? "cut" : "stomped";
    return "good";
  endfunction

  function automatic bit near_reset(bf_frame frame);
    if (frame.port < NumPorts &&
        in_window(tx_reset_start_ps[frame.port], tx_reset_end_ps[frame.port], frame.end_ps,
                  CutMarginPs))
      return 1;
    if (core_reset_end_ps > 0.0 &&
        in_window(core_reset_start_ps, core_reset_end_ps, frame.end_ps, CutMarginPs))
      return 1;
    for (int p = 0; p < NumPorts; p++) begin
      if (rx_reset_end_ps[p] > 0.0 && frame.end_ps >= rx_reset_start_ps[p] - CutRxBeforePs &&
          frame.end_ps <= rx_reset_end_ps[p] + CutRxAfterPs)
        return 1;
    end
    return 0;
  endfunction

  // A cut frame that no expected copy explains may come from an ingress
  // frame that the model has not seen yet, because frames are registered
  // at their end. It waits until that frame must have ended.
  function automatic void egress_frame(bf_frame frame);
    if (frame.unterminated) begin
      if (!in_window(
              tx_reset_start_ps[frame.port],
              tx_reset_end_ps[frame.port],
              frame.end_ps,
              XgmiiPeriodPs * 2
          )) begin
        tb_error($sformatf("port %0d frame ended without terminate: %s", frame.port, frame.summary()
                 ));
        capture_frame(frame, "error");
      end else begin
        reset_cut[frame.port]++;
        capture_frame(frame, "cut");
      end
      return;
    end
    if (model_enable && (frame.xgmii_error || !frame.fcs_good()) && !scoreboard.can_match(frame)) begin
      deferred.push_back(frame);
      return;
    end
    capture_frame(frame, label_of(frame));
    if (model_enable) void'(scoreboard.observe(frame));
    if (links.carries(frame.port)) links.carry(frame);
  endfunction

  // After the wait, a frame cut by a core or receive reset whose ingress
  // frame the model dropped (a core reset clears the model's tables) is
  // accepted when its bytes are a prefix of a frame that was on its ingress
  // link at that reset.
  function automatic void resolve_deferred(bit all);
    bf_frame waiting[$];
    foreach (deferred[i]) begin
      bf_frame frame = deferred[i];
      if (scoreboard.can_match(frame)) begin
        capture_frame(frame, label_of(frame));
        void'(scoreboard.observe(frame));
      end else if (!all && $realtime < frame.end_ps + DeferPs) begin
        waiting.push_back(frame);
      end else if (near_reset(frame) && prefix_of_ingress(frame)) begin
        tb_note($sformatf("port %0d: frame cut by a reset: %s", frame.port, frame.summary()));
        capture_frame(frame, "cut");
      end else begin
        capture_frame(frame, label_of(frame));
        void'(scoreboard.observe(frame));
      end
    end
    deferred = waiting;
  endfunction

  function automatic bit prefix_of_ingress(bf_frame frame);
    int limit = frame.data.size() - 4;
    for (int p = 0; p < NumPorts; p++) begin
      foreach (sent_log[p][i]) begin
        bf_frame origin = sent_log[p][i];
        bit same = 1;
        if (origin.end_ps < frame.start_ps - DeferPs || origin.start_ps > frame.start_ps) continue;
        if (limit < 8 || limit > origin.data.size()) continue;
        for (int k = 0; k < limit && same; k++) begin
          if (frame.data[k] != origin.data[k] && frame.data[k] != XgmiiError) same = 0;
        end
        if (same) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit in_window(real start_ps, real end_ps, real when_ps, real margin_ps);
    if (end_ps < start_ps) end_ps = $realtime;
    return when_ps >= start_ps - margin_ps && when_ps <= end_ps + margin_ps;
  endfunction

  always @(posedge clk_core) begin
    core_cycles++;
    if (core_cycles > watchdog_cycles) begin
      $display("FAIL %s: watchdog after %0d core cycles (%s)", test_name, core_cycles,
               error_count != 0 ? first_error : "no error before");
      $fatal(1);
    end

    for (int p = 0; p < NumPorts; p++) begin
      while (xgmii_sent[p].size() != 0) ingress_frame(xgmii_sent[p].pop_front(), p);
    end
    for (int p = 0; p < NumPorts; p++) begin
      while (xgmii_received[p].size() != 0) egress_frame(xgmii_received[p].pop_front());
    end
    if (deferred.size() != 0) resolve_deferred(0);
    while (axis_sent.size() != 0) host_frame_sent(axis_sent.pop_front());
    while (axis_received.size() != 0) host_record(axis_received.pop_front());
    if (pair_clocks) pair_traffic();
  end

  // Reset windows, host records, register access and the tests
  `include "bf_tb_regs.svh"
  `include "bf_tb_env.svh"
  `include "bf_tb_counters.svh"
  // Test selection by +test=<name>
  bit test_go;
  bit test_found;
  bit test_over;

  `define BF_TEST(NAME) \
    initial begin \
      wait (test_go); \
      if (test_name == `"NAME`") begin \
        test_found = 1'b1; \
        test_``NAME(); \
        test_over = 1'b1; \
      end \
    end

  `include "bf_top_tests.svh"
  `include "bf_review_tests.svh"
  `include "bf_pipeline_tests.svh"
  `include "bf_sched_tests.svh"
  `include "bf_stream_tests.svh"
  `include "bf_time_tests.svh"
  `include "bf_preempt_tests.svh"
  `include "bf_config_tests.svh"
  `include "bf_error_tests.svh"
  `include "bf_counter_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("out=%s", build_dir)) build_dir = ".";
    model = new;
    scoreboard = new;
    links = new;
    pair_model = new;
    pair_scoreboard = new;
    foreach (capture[e]) begin
      capture[e] = new;
      void'(capture[e].open($sformatf("%s/%s_port%0d.pcap", build_dir, test_name, e)));
    end
    test_go = 1'b1;
    #1;
    if (!test_found) tb_error($sformatf("unknown test %s", test_name));
    wait (test_over);
    finish_test();
  end

endmodule
