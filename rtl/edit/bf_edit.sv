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

  typedef struct packed {
    logic sop;
    logic eop;
    logic [63:0] data;
    logic [3:0] nbytes;
    eg_meta_t meta;
    host_rec_t host_rec;
    logic stomp;
  } eg_word_t;

  logic [NumPorts-1:0][NumClasses-1:0][2:0] remap;

  for (genvar c = 0; c < NumEgCtx; c++) begin : g_ctx
    localparam bit Host = (c == HostCtx);
    localparam int Port = Host ? 0 : c / 2;

    // The MAC's ready passes both realigners within the cycle, so a skid
    // buffer registers it here before it goes back to the buffer reader.
    eg_word_t eg_word;
    logic ctx_valid;
    logic ctx_ready;
    eg_word_t ctx_word;

    assign eg_word = '{
            sop: eg[c].sop,
            eop: eg[c].eop,
            data: eg[c].data,
            nbytes: eg[c].nbytes,
            meta: eg[c].meta,
            host_rec: eg[c].host_rec,
            stomp: eg[c].stomp
        };

    bf_skid #(
        .WIDTH($bits(eg_word_t))
    ) u_skid (
        .clk      (clk),
        .rst      (rst),
        .in_valid (eg[c].valid),
        .in_ready (eg[c].ready),
        .in_data  (eg_word),
        .out_valid(ctx_valid),
        .out_ready(ctx_ready),
        .out_data (ctx_word)
    );

    bf_edit_ctx #(
        .PASS_THROUGH(Host)
    ) u_ctx (
        .clk           (clk),
        .rst           (rst),
        .in_valid      (ctx_valid),
        .in_ready      (ctx_ready),
        .in_sop        (ctx_word.sop),
        .in_eop        (ctx_word.eop),
        .in_data       (ctx_word.data),
        .in_nbytes     (ctx_word.nbytes),
        .in_meta       (ctx_word.meta),
        .in_host_rec   (ctx_word.host_rec),
        .in_stomp      (ctx_word.stomp),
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
