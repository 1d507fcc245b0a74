// Bielefeld-TSN top level, where the units meet through their interfaces
module bf_bridge
  import bf_pkg::*;
#(
  parameter int CELLS = CellsMax,
  parameter int QUEUE_ENTRIES = QueueEntriesMax,
  parameter int STREAMS = StreamsMax,
  parameter int MAC_BUCKETS = MacBuckets,
  parameter int VLANS = VlansMax,
  parameter int SID_WAY_DEPTH = StreamIdWayDepth,
  parameter int GCL_ENTRIES = GateListEntries,
  parameter int STREAM_GATES = 32
) (
  input  logic                           clk_core,
  input  logic                           rst_core,
  input  logic [NumPorts-1:0]            xgmii_rx_clk,
  input  logic [NumPorts-1:0]            xgmii_rx_rst,
  input  logic [NumPorts-1:0][63:0]      xgmii_rxd,
  input  logic [NumPorts-1:0][7:0]       xgmii_rxc,
  input  logic [NumPorts-1:0]            xgmii_tx_clk,
  input  logic [NumPorts-1:0]            xgmii_tx_rst,
  output logic [NumPorts-1:0][63:0]      xgmii_txd,
  output logic [NumPorts-1:0][7:0]       xgmii_txc,
  input  logic [63:0]                    s_axis_tdata,
  input  logic [7:0]                     s_axis_tkeep,
  input  logic                           s_axis_tlast,
  input  logic                           s_axis_tvalid,
  output logic                           s_axis_tready,
  output logic [63:0]                    m_axis_tdata,
  output logic [7:0]                     m_axis_tkeep,
  output logic                           m_axis_tlast,
  output logic                           m_axis_tvalid,
  input  logic                           m_axis_tready,
  input  logic [RegAddrW-1:0]            s_axil_awaddr,
  input  logic                           s_axil_awvalid,
  output logic                           s_axil_awready,
  input  logic [31:0]                    s_axil_wdata,
  input  logic [3:0]                     s_axil_wstrb,
  input  logic                           s_axil_wvalid,
  output logic                           s_axil_wready,
  output logic [1:0]                     s_axil_bresp,
  output logic                           s_axil_bvalid,
  input  logic                           s_axil_bready,
  input  logic [RegAddrW-1:0]            s_axil_araddr,
  input  logic                           s_axil_arvalid,
  output logic                           s_axil_arready,
  output logic [31:0]                    s_axil_rdata,
  output logic [1:0]                     s_axil_rresp,
  output logic                           s_axil_rvalid,
  input  logic                           s_axil_rready,
  output logic                           irq,
  output logic                           pps_out
);

  // Unit boundaries
  bf_rx_if rx[NumCtx] ();
  bf_tx_if tx[NumEgCtx] ();
  bf_eg_if eg[NumEgCtx] ();
  bf_egress_if egress[NumDest] ();
  bf_ctxhead_if ctxhead ();
  bf_beat_if beat_parse ();
  bf_beat_if beat_fdb ();
  bf_beat_if beat_psfp ();
  bf_beat_if beat_frer ();
  bf_beat_if beat_sched ();
  bf_beat_if mgmt_done ();
  bf_mgmt_if mgmt_host ();
  bf_mgmt_if mgmt_fdb ();
  bf_mgmt_if mgmt_frer ();
  bf_desc_if desc_bus ();
  bf_eof_if eof_bus ();
  bf_eof_if eof_notice ();
  bf_ref_if ref_update ();
  bf_free_if frame_free ();
  bf_event_if sdu_viol ();
  bf_time_if time_base ();
  bf_tsmap_if tsmap ();
  bf_txcap_if txcap_bus ();
  bf_txts_if txts_bus ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs[NumRegWin] ();
  bf_cnt_if cnt[NumCntSrc] ();

  logic [NumPorts-1:0] hold;
  logic init_busy_parse;
  logic init_busy_fdb;
  logic init_busy_psfp;
  logic init_busy_frer;
  logic init_busy_sched;
  logic init_busy_buf;
  logic init_busy_qm;
  logic init_busy;
  logic irq_mac;
  logic irq_time;
  logic irq_frer;
  logic irq_psfp;
  logic irq_sched;
  logic [7:0] irq_src;

  assign init_busy = init_busy_parse | init_busy_fdb | init_busy_psfp | init_busy_frer |
                     init_busy_sched | init_busy_buf | init_busy_qm;
  assign irq_src = {3'd0, irq_psfp, irq_sched, irq_frer, irq_time, irq_mac};

  // Ports and host stream
  bf_mac u_mac (
    .clk           (clk_core),
    .rst           (rst_core),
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
    .hold          (hold),
    .rx            (rx),
    .tx            (tx),
    .txcap         (txcap_bus),
    .txts          (txts_bus),
    .time_base     (time_base),
    .cfg           (cfg),
    .pstate        (pstate),
    .regs          (regs[0]),
    .cnt           (cnt[CntSrcMac]),
    .irq           (irq_mac)
  );

  // Time base
  bf_time u_time (
    .clk       (clk_core),
    .rst       (rst_core),
    .time_base (time_base),
    .tsmap     (tsmap),
    .txcap     (txcap_bus),
    .txts      (txts_bus),
    .regs      (regs[1]),
    .pps_out   (pps_out),
    .irq       (irq_time)
  );

  // Ingress pipeline
  bf_parse #(
    .SID_WAY_DEPTH (SID_WAY_DEPTH)
  ) u_parse (
    .clk       (clk_core),
    .rst       (rst_core),
    .rx        (rx),
    .ctxhead   (ctxhead),
    .mgmt_host (mgmt_host),
    .mgmt_fdb  (mgmt_fdb),
    .mgmt_frer (mgmt_frer),
    .tsmap     (tsmap),
    .beat_out  (beat_parse),
    .cfg       (cfg),
    .pstate    (pstate),
    .regs      (regs[2]),
    .cnt       (cnt[CntSrcParse]),
    .init_busy (init_busy_parse)
  );

  bf_fdb #(
    .MAC_BUCKETS (MAC_BUCKETS),
    .VLANS       (VLANS),
    .STREAMS     (STREAMS)
  ) u_fdb (
    .clk       (clk_core),
    .rst       (rst_core),
    .beat_in   (beat_parse),
    .beat_out  (beat_fdb),
    .mgmt_req  (mgmt_fdb),
    .eof       (eof_bus),
    .eof_notice(eof_notice),
    .time_base (time_base),
    .cfg       (cfg),
    .regs      (regs[3]),
    .cnt       (cnt[CntSrcFdb]),
    .init_busy (init_busy_fdb)
  );

  bf_psfp #(
    .STREAMS      (STREAMS),
    .STREAM_GATES (STREAM_GATES)
  ) u_psfp (
    .clk       (clk_core),
    .rst       (rst_core),
    .beat_in   (beat_fdb),
    .beat_out  (beat_psfp),
    .sdu_viol  (sdu_viol),
    .time_base (time_base),
    .cfg       (cfg),
    .regs      (regs[4]),
    .cnt       (cnt[CntSrcPsfp]),
    .cnt_color (cnt[CntSrcColor]),
    .irq_gate  (irq_psfp),
    .init_busy (init_busy_psfp)
  );

  bf_frer #(
    .STREAMS (STREAMS)
  ) u_frer (
    .clk       (clk_core),
    .rst       (rst_core),
    .beat_in   (beat_psfp),
    .beat_out  (beat_frer),
    .mgmt_req  (mgmt_frer),
    .time_base (time_base),
    .cfg       (cfg),
    .regs      (regs[5]),
    .cnt       (cnt[CntSrcFrer]),
    .init_busy (init_busy_frer),
    .irq       (irq_frer)
  );

  // Scheduler, with the ATS stage of the pipeline
  bf_sched #(
    .STREAMS     (STREAMS),
    .GCL_ENTRIES (GCL_ENTRIES)
  ) u_sched (
    .clk       (clk_core),
    .rst       (rst_core),
    .beat_in   (beat_frer),
    .beat_out  (beat_sched),
    .egress    (egress),
    .eof       (eof_bus),
    .time_base (time_base),
    .cfg       (cfg),
    .pstate    (pstate),
    .hold      (hold),
    .regs      (regs[8]),
    .cnt       (cnt[CntSrcSched]),
    .init_busy (init_busy_sched),
    .irq       (irq_sched)
  );

  // Buffer, with the buffer stage of the pipeline and the egress readers
  bf_buf #(
    .CELLS (CELLS)
  ) u_buf (
    .clk       (clk_core),
    .rst       (rst_core),
    .rx        (rx),
    .ctxhead   (ctxhead),
    .beat_in   (beat_sched),
    .desc_out  (desc_bus),
    .mgmt_done (mgmt_done),
    .eof       (eof_bus),
    .eof_notice(eof_notice),
    .ref_out   (ref_update),
    .free_in   (frame_free),
    .egress    (egress),
    .eg        (eg),
    .sdu_viol  (sdu_viol),
    .cfg       (cfg),
    .pstate    (pstate),
    .regs      (regs[6]),
    .cnt       (cnt[CntSrcBuf]),
    .init_busy (init_busy_buf)
  );

  // Queues and reference counts
  bf_qm #(
    .CELLS         (CELLS),
    .QUEUE_ENTRIES (QUEUE_ENTRIES)
  ) u_qm (
    .clk       (clk_core),
    .rst       (rst_core),
    .desc_in   (desc_bus),
    .eof       (eof_bus),
    .ref_in    (ref_update),
    .free_out  (frame_free),
    .egress    (egress),
    .cfg       (cfg),
    .pstate    (pstate),
    .regs      (regs[7]),
    .cnt       (cnt[CntSrcQm]),
    .init_busy (init_busy_qm)
  );

  // Egress edit
  bf_edit u_edit (
    .clk  (clk_core),
    .rst  (rst_core),
    .eg   (eg),
    .tx   (tx),
    .cfg  (cfg),
    .regs (regs[9]),
    .cnt  (cnt[CntSrcEdit])
  );

  // Registers, counters and interrupts
  bf_csr u_csr (
    .clk            (clk_core),
    .rst            (rst_core),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .regs           (regs),
    .mgmt_host      (mgmt_host),
    .mgmt_done      (mgmt_done),
    .cnt            (cnt),
    .cfg            (cfg),
    .init_busy      (init_busy),
    .irq_src        (irq_src),
    .irq            (irq)
  );

endmodule
