// Egress header edit: one edit engine per egress context, the host-bound
// context passing frames through unchanged, and the PCP remap registers.
module bf_edit
  import bf_pkg::*;
(
    input logic         clk,
    input logic         rst,
          bf_eg_if.dst  eg  [NumEgCtx],
          bf_tx_if.src  tx  [NumEgCtx],
          bf_cfg_if.dst cfg,
          bf_reg_if.dev regs,
          bf_cnt_if.src cnt
);

  logic [NumPorts-1:0][NumClasses-1:0][2:0] remap;

  for (genvar c = 0; c < NumEgCtx; c++) begin : g_ctx
    localparam bit Host = (c == HostCtx);
    localparam int Port = Host ? 0 : c / 2;

    bf_edit_ctx #(
        .PASS_THROUGH(Host)
    ) u_ctx (
        .clk           (clk),
        .rst           (rst),
        .in_valid      (eg[c].valid),
        .in_ready      (eg[c].ready),
        .in_sop        (eg[c].sop),
        .in_eop        (eg[c].eop),
        .in_data       (eg[c].data),
        .in_nbytes     (eg[c].nbytes),
        .in_meta       (eg[c].meta),
        .in_host_rec   (eg[c].host_rec),
        .in_stomp      (eg[c].stomp),
        .remap         (remap[Port]),
        .rtag_ethertype(cfg.global_cfg.rtag_ethertype),
        .out_valid     (tx[c].valid),
        .out_ready     (tx[c].ready),
        .out_sop       (tx[c].sop),
        .out_eop       (tx[c].eop),
        .out_data      (tx[c].data),
        .out_nbytes    (tx[c].nbytes),
        .out_stomp     (tx[c].stomp),
        .out_ct        (tx[c].ct),
        .out_ts_request(tx[c].ts_request),
        .out_ts_tag    (tx[c].ts_tag),
        .out_host_rec  (tx[c].host_rec)
    );
  end

  bf_edit_regs u_regs (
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
      .remap(remap)
  );

  // The edit unit has no counters yet
  assign cnt.valid   = 1'b0;
  assign cnt.counter = '0;
  assign cnt.index   = '0;
  assign cnt.amount  = '0;

endmodule
