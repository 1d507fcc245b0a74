// Egress header edit: one edit engine per egress context, the host-bound
// context passing frames through unchanged, and the PCP remap registers.
module bf_edit
  import bf_pkg::*;
  import bf_edit_pkg::*;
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
  // The host context reports nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumEgCtx-1:0] report_valid;
  logic [NumEgCtx-1:0][EditCodes-1:0] report;
  /* verilator lint_on UNUSEDSIGNAL */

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
        .out_host_rec  (tx[c].host_rec),
        .busy          (tx[c].busy),
        .report_valid  (report_valid[c]),
        .report        (report[c])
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

  // Edit counts
  // One register per port and code gathers the reports of both contexts of
  // the port. The port turns fastest, so consecutive events go to
  // different ports, and each register is sent every 40 cycles.
  localparam int CountW = 8;
  localparam int CodeW = $clog2(EditCodes);

  logic [NumPorts-1:0][EditCodes-1:0][CountW-1:0] edit_count;
  logic [NumPorts-1:0][EditCodes-1:0][1:0] edit_add;
  logic [PortW-1:0] send_port;
  logic [CodeW-1:0] send_code;
  logic [CountW-1:0] send_value;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < EditCodes; k++) begin
        edit_add[p][k] = 2'(report_valid[2*p] && report[2*p][k]) +
            2'(report_valid[2*p+1] && report[2*p+1][k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      send_port <= '0;
      send_code <= '0;
    end else if (send_port == PortW'(NumPorts - 1)) begin
      send_port <= '0;
      send_code <= (send_code == CodeW'(EditCodes - 1)) ? '0 : send_code + 1'b1;
    end else begin
      send_port <= send_port + 1'b1;
    end
  end

  assign send_value = edit_count[send_port][send_code];

  always_ff @(posedge clk) begin
    if (rst) begin
      edit_count <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int k = 0; k < EditCodes; k++) begin
          if (send_port == PortW'(p) && send_code == CodeW'(k)) begin
            edit_count[p][k] <= CountW'(edit_add[p][k]);
          end else begin
            edit_count[p][k] <= edit_count[p][k] + CountW'(edit_add[p][k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt.valid <= 1'b0;
    end else begin
      cnt.valid <= send_value != '0;
    end
  end

  always_ff @(posedge clk) begin
    cnt.counter <= 6'(CNT_EDIT_TAG_INSERT) + 6'(send_code);
    cnt.index   <= StreamW'(send_port);
    cnt.amount  <= 16'(send_value);
  end

endmodule
