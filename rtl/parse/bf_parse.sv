// Parser, pipeline arbiter and stream identification.
// Every receive context has its own header extractor and record queue. The
// arbiter takes one record or management beat every other cycle, and the
// identification stage turns it into a pipeline beat eight cycles after the
// grant, with the receive time and the stream handle filled in.
module bf_parse
  import bf_pkg::*;
  import bf_parse_pkg::*;
#(
    parameter int SID_WAY_DEPTH = StreamIdWayDepth
) (
    input logic clk,
    input logic rst,
    bf_rx_if.sink rx[NumCtx],
    bf_ctxhead_if.dst ctxhead,
    bf_mgmt_if.dst mgmt_host,
    bf_mgmt_if.dst mgmt_fdb,
    bf_mgmt_if.dst mgmt_frer,
    bf_tsmap_if.client tsmap,
    bf_beat_if.src beat_out,
    bf_cfg_if.dst cfg,
    bf_pstate_if.dst pstate,
    bf_reg_if.dev regs,
    bf_cnt_if.src cnt,
    output logic init_busy
);

  localparam int QueueDepth = 4;
  localparam int LevelW = $clog2(QueueDepth + 1);

  logic [NumCtx-1:0] rec_valid;
  logic [NumCtx-1:0] rec_pop;
  hdr_t rec[NumCtx];
  logic [LevelW-1:0] level[NumCtx];

  // Extractors
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic ct_enable;

    if (c < HostCtx) begin : g_port
      assign ct_enable = cfg.port_cfg[c/2].ct_enable;
    end else begin : g_host
      assign ct_enable = 1'b0;
    end

    bf_parse_extract #(
        .CTX        (c),
        .QUEUE_DEPTH(QueueDepth)
    ) u_extract (
        .clk           (clk),
        .rst           (rst),
        .rx_valid      (rx[c].valid),
        .rx_sop        (rx[c].sop),
        .rx_eop        (rx[c].eop),
        .rx_data       (rx[c].data),
        .rx_nbytes     (rx[c].nbytes),
        .rx_status     (rx[c].status),
        .rx_cap        (rx[c].cap),
        .rx_host       (rx[c].host),
        .head          (ctxhead.head[c]),
        .head_valid    (ctxhead.head_valid[c]),
        .ct_enable     (ct_enable),
        .rtag_ethertype(cfg.global_cfg.rtag_ethertype),
        .rec_valid     (rec_valid[c]),
        .rec_ready     (rec_pop[c]),
        .rec           (rec[c]),
        .level         (level[c]),
        .room          (ctxhead.rec_room[c])
    );
  end

  // Arbiter
  logic [NumMgmtSrc-1:0] mgmt_valid;
  logic [NumMgmtSrc-1:0] mgmt_ready;
  mgmt_t mgmt[NumMgmtSrc];
  logic sid_init_busy;
  logic init_hold;
  logic grant_valid;
  logic grant_mgmt;
  hdr_t grant_hdr;
  mgmt_t grant_mgmt_beat;
  logic grant_init_drop;

  // Management sources pass skid buffers, so that their ready signals are
  // flops and neither their valid nor the configuration reaches them through
  // the arbiter. The host stays closed during initialization by a registered
  // hold, which only falls once after each reset.
  logic [NumMgmtSrc-1:0] source_valid;
  logic [NumMgmtSrc-1:0] source_ready;
  logic [NumMgmtSrc-1:0] skid_ready;
  logic [NumMgmtSrc-1:0] closed;
  mgmt_t source[NumMgmtSrc];
  logic init_hold_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      init_hold_q <= 1'b1;
    end else begin
      init_hold_q <= init_hold;
    end
  end

  assign closed = NumMgmtSrc'(init_hold_q);
  assign source_valid = {mgmt_frer.valid, mgmt_fdb.valid, mgmt_host.valid};
  assign source[0] = mgmt_host.mgmt;
  assign source[1] = mgmt_fdb.mgmt;
  assign source[2] = mgmt_frer.mgmt;
  assign source_ready = skid_ready & ~closed;
  assign mgmt_host.ready = source_ready[0];
  assign mgmt_fdb.ready = source_ready[1];
  assign mgmt_frer.ready = source_ready[2];

  for (genvar m = 0; m < NumMgmtSrc; m++) begin : g_mgmt
    bf_skid #(
        .WIDTH($bits(mgmt_t))
    ) u_skid (
        .clk      (clk),
        .rst      (rst),
        .in_valid (source_valid[m] && !closed[m]),
        .in_ready (skid_ready[m]),
        .in_data  (source[m]),
        .out_valid(mgmt_valid[m]),
        .out_ready(mgmt_ready[m]),
        .out_data (mgmt[m])
    );
  end

  assign init_hold = sid_init_busy || !cfg.global_cfg.init_done;

  bf_parse_arb u_arb (
      .clk            (clk),
      .rst            (rst),
      .rec_valid      (rec_valid),
      .rec            (rec),
      .rec_pop        (rec_pop),
      .mgmt_valid     (mgmt_valid),
      .mgmt           (mgmt),
      .mgmt_ready     (mgmt_ready),
      .init_hold      (init_hold),
      .grant_valid    (grant_valid),
      .grant_mgmt     (grant_mgmt),
      .grant_hdr      (grant_hdr),
      .grant_mgmt_beat(grant_mgmt_beat),
      .grant_init_drop(grant_init_drop)
  );

  // Stream identification
  port_cfg_t port_cfg[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_cfg
    assign port_cfg[p] = cfg.port_cfg[p];
  end

  bf_parse_sid #(
      .SID_WAY_DEPTH(SID_WAY_DEPTH)
  ) u_sid (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (grant_valid),
      .in_mgmt        (grant_mgmt),
      .in_hdr         (grant_hdr),
      .in_mgmt_beat   (grant_mgmt_beat),
      .in_init_drop   (grant_init_drop),
      .port_cfg       (port_cfg),
      .host_pvid      (cfg.global_cfg.host_pvid),
      .tsmap_req_valid(tsmap.req_valid),
      .tsmap_req_port (tsmap.req_port),
      .tsmap_req_cap  (tsmap.req_cap),
      .tsmap_rsp_valid(tsmap.rsp_valid),
      .tsmap_rsp_ts   (tsmap.rsp_ts),
      .rx_delay       (tsmap.rx_delay),
      .out_valid      (beat_out.valid),
      .out_beat       (beat_out.beat),
      .cnt_valid      (cnt.valid),
      .cnt_counter    (cnt.counter),
      .cnt_index      (cnt.index),
      .cnt_amount     (cnt.amount),
      .init_busy      (sid_init_busy)
  );

  assign init_busy = sid_init_busy;

  // Registers
  bf_parse_regs #(
      .LEVEL_W(LevelW)
  ) u_regs (
      .clk  (clk),
      .rst  (rst),
      .req  (regs.req),
      .we   (regs.we),
      .addr (regs.addr),
      .wdata(regs.wdata),
      .wstrb(regs.wstrb),
      .ack  (regs.ack),
      .rdata(regs.rdata),
      .err  (regs.err),
      .level(level)
  );

  // Every context ends its frames with an eop, so the receive state is not
  // needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumCtx-1:0] unused_active;
  port_state_t unused_state[NumPorts];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < NumCtx; c++) begin : g_unused
    assign unused_active[c] = rx[c].active;
  end

  assign unused_state = pstate.state;

endmodule
