// XGMII MACs of the eight ports, the host stream adapter, the transmit
// capture merge, counters and the register window of the MAC.
module bf_mac
  import bf_pkg::*;
  import bf_mac_pkg::*;
#(
    parameter int TX_FIFO_DEPTH_LOG2 = 5,
    parameter int RX_FIFO_DEPTH_LOG2 = 3
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic            [NumPorts-1:0]       xgmii_rx_clk,
    input  logic            [NumPorts-1:0]       xgmii_rx_rst,
    input  logic            [NumPorts-1:0][63:0] xgmii_rxd,
    input  logic            [NumPorts-1:0][ 7:0] xgmii_rxc,
    input  logic            [NumPorts-1:0]       xgmii_tx_clk,
    input  logic            [NumPorts-1:0]       xgmii_tx_rst,
    output logic            [NumPorts-1:0][63:0] xgmii_txd,
    output logic            [NumPorts-1:0][ 7:0] xgmii_txc,
    input  logic            [        63:0]       s_axis_tdata,
    input  logic            [         7:0]       s_axis_tkeep,
    input  logic                                 s_axis_tlast,
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    output logic            [        63:0]       m_axis_tdata,
    output logic            [         7:0]       m_axis_tkeep,
    output logic                                 m_axis_tlast,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    input  logic            [NumPorts-1:0]       hold,
           bf_rx_if.mac                          rx           [  NumCtx],
           bf_tx_if.mac                          tx           [NumEgCtx],
           bf_txcap_if.src                       txcap,
           bf_txts_if.dst                        txts,
           bf_time_if.dst                        time_base,
           bf_cfg_if.dst                         cfg,
           bf_pstate_if.src                      pstate,
           bf_reg_if.dev                         regs,
           bf_cnt_if.src                         cnt,
    output logic                                 irq
);

  // Cut-through start threshold of the transmit FIFO in words
  localparam int CtStartWords = 12;

  logic [MacCntIndexes-1:0][MacCntCodes-1:0][CntAddW-1:0] cnt_add;
  logic [NumPorts-1:0] cap_valid;
  logic [NumPorts-1:0] cap_ready;
  logic [NumPorts-1:0][15:0] cap_tag;
  cap_t [NumPorts-1:0] cap_value;
  logic [NumPorts-1:0] link_seen;
  logic [NumPorts-1:0] port_rx_active;
  logic [NumPorts-1:0] port_tx_active;
  logic [NumPorts-1:0] preempt_active;
  logic [NumPorts-1:0] held_rest;
  logic [NumPorts-1:0][1:0] verify_status;
  logic [NumPorts-1:0] verify_changed;
  logic [VerifyTimeW-1:0] verify_time;

  // Ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic       [1:0]       rx_valid;
    logic       [1:0]       rx_sop;
    logic       [1:0]       rx_eop;
    logic       [1:0][63:0] rx_data;
    logic       [1:0][ 3:0] rx_nbytes;
    rx_status_t [1:0]       rx_status;
    cap_t       [1:0]       rx_cap;
    logic       [1:0]       rx_active;
    logic       [1:0]       tx_valid;
    logic       [1:0]       tx_ready;
    logic       [1:0]       tx_sop;
    logic       [1:0]       tx_eop;
    logic       [1:0][63:0] tx_data;
    logic       [1:0][ 3:0] tx_nbytes;
    logic       [1:0]       tx_stomp;
    logic       [1:0]       tx_ct;
    logic       [1:0]       tx_ts_request;
    logic       [1:0][15:0] tx_ts_tag;
    logic       [1:0]       tx_active;
    logic       [1:0]       tx_busy;
    logic       [1:0]       tx_idle;

    bf_mac_port #(
        .TX_FIFO_DEPTH_LOG2(TX_FIFO_DEPTH_LOG2),
        .RX_FIFO_DEPTH_LOG2(RX_FIFO_DEPTH_LOG2),
        .CT_START_WORDS    (CtStartWords)
    ) u_port (
        .clk           (clk),
        .rst           (rst),
        .rx_clk        (xgmii_rx_clk[p]),
        .rx_rst        (xgmii_rx_rst[p]),
        .rxd           (xgmii_rxd[p]),
        .rxc           (xgmii_rxc[p]),
        .tx_clk        (xgmii_tx_clk[p]),
        .tx_rst        (xgmii_tx_rst[p]),
        .txd           (xgmii_txd[p]),
        .txc           (xgmii_txc[p]),
        .tick_gray     (time_base.tick_gray),
        .max_frame_len (cfg.port_cfg[p].max_frame_len),
        .rx_enable     (cfg.port_cfg[p].rx_enable),
        .tx_enable     (cfg.port_cfg[p].tx_enable),
        .preempt_enable(cfg.port_cfg[p].preempt_enable),
        .verify_enable (cfg.port_cfg[p].verify_enable),
        .add_frag_size (cfg.port_cfg[p].add_frag_size),
        .verify_time   (verify_time),
        .hold          (hold[p]),
        .held_rest     (held_rest[p]),
        .preempt_active(preempt_active[p]),
        .verify_status (verify_status[p]),
        .verify_changed(verify_changed[p]),
        .rx_valid      (rx_valid),
        .rx_sop        (rx_sop),
        .rx_eop        (rx_eop),
        .rx_data       (rx_data),
        .rx_nbytes     (rx_nbytes),
        .rx_status     (rx_status),
        .rx_cap        (rx_cap),
        .rx_active     (rx_active),
        .tx_valid      (tx_valid),
        .tx_ready      (tx_ready),
        .tx_sop        (tx_sop),
        .tx_eop        (tx_eop),
        .tx_data       (tx_data),
        .tx_nbytes     (tx_nbytes),
        .tx_stomp      (tx_stomp),
        .tx_ct         (tx_ct),
        .tx_ts_request (tx_ts_request),
        .tx_ts_tag     (tx_ts_tag),
        .tx_busy       (tx_busy),
        .tx_active     (tx_active),
        .tx_idle       (tx_idle),
        .cap_valid     (cap_valid[p]),
        .cap_ready     (cap_ready[p]),
        .cap_tag       (cap_tag[p]),
        .cap_value     (cap_value[p]),
        .link_seen     (link_seen[p]),
        .cnt_add       (cnt_add[p])
    );

    for (genvar c = 0; c < 2; c++) begin : g_ctx
      assign rx[2*p+c].valid = rx_valid[c];
      assign rx[2*p+c].sop = rx_sop[c];
      assign rx[2*p+c].eop = rx_eop[c];
      assign rx[2*p+c].data = rx_data[c];
      assign rx[2*p+c].nbytes = rx_nbytes[c];
      assign rx[2*p+c].status = rx_status[c];
      assign rx[2*p+c].cap = rx_cap[c];
      assign rx[2*p+c].host = '0;
      assign rx[2*p+c].active = rx_active[c];

      assign tx_valid[c] = tx[2*p+c].valid;
      assign tx_sop[c] = tx[2*p+c].sop;
      assign tx_eop[c] = tx[2*p+c].eop;
      assign tx_data[c] = tx[2*p+c].data;
      assign tx_nbytes[c] = tx[2*p+c].nbytes;
      assign tx_stomp[c] = tx[2*p+c].stomp;
      assign tx_ct[c] = tx[2*p+c].ct;
      assign tx_ts_request[c] = tx[2*p+c].ts_request;
      assign tx_ts_tag[c] = tx[2*p+c].ts_tag;
      assign tx_busy[c] = tx[2*p+c].busy;
      assign tx[2*p+c].ready = tx_ready[c];
      assign tx[2*p+c].active = tx_active[c];
    end

    assign port_rx_active[p] = rx_active[0];
    assign port_tx_active[p] = tx_active[0];
    assign pstate.state[p] = '{
            rx_active: rx_active[0],
            tx_active: tx_active[0],
            preempt_active: preempt_active[p],
            held_rest: held_rest[p],
            tx_idle: tx_idle
        };
  end

  // Host stream, receive
  logic host_rx_busy;
  logic host_tx_busy;
  logic [MacCntCodes-1:0][CntAddW-1:0] host_rx_add;
  logic [MacCntCodes-1:0][CntAddW-1:0] host_tx_add;

  bf_mac_host_rx u_host_rx (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .tick         (time_base.tick),
      .valid        (rx[HostCtx].valid),
      .sop          (rx[HostCtx].sop),
      .eop          (rx[HostCtx].eop),
      .data         (rx[HostCtx].data),
      .nbytes       (rx[HostCtx].nbytes),
      .status       (rx[HostCtx].status),
      .cap          (rx[HostCtx].cap),
      .host         (rx[HostCtx].host),
      .active       (rx[HostCtx].active),
      .busy         (host_rx_busy),
      .cnt_add      (host_rx_add)
  );

  // Host stream, transmit
  logic host_rst_hold;

  always_ff @(posedge clk) begin
    if (rst) begin
      host_rst_hold <= 1'b0;
    end else begin
      host_rst_hold <= 1'b1;
    end
  end

  assign tx[HostCtx].active = host_rst_hold;

  // Skid buffer on the frame input, because the adapter's frame ready follows
  // m_axis_tready and the sop offered within the cycle. The timestamp ready
  // must follow m_axis_tready, since a record leaves its queue in bf_time in
  // the cycle its first beat is taken.
  typedef struct packed {
    logic sop;
    logic eop;
    logic [63:0] data;
    logic [3:0] nbytes;
    host_rec_t rec;
  } host_word_t;

  host_word_t host_word;
  logic host_frame_valid;
  logic host_frame_ready;
  host_word_t host_frame;

  assign host_word = '{
          sop: tx[HostCtx].sop,
          eop: tx[HostCtx].eop,
          data: tx[HostCtx].data,
          nbytes: tx[HostCtx].nbytes,
          rec: tx[HostCtx].host_rec
      };

  bf_skid #(
      .WIDTH($bits(host_word_t))
  ) u_frame_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (tx[HostCtx].valid),
      .in_ready (tx[HostCtx].ready),
      .in_data  (host_word),
      .out_valid(host_frame_valid),
      .out_ready(host_frame_ready),
      .out_data (host_frame)
  );

  bf_mac_host_tx u_host_tx (
      .clk          (clk),
      .rst          (rst),
      .frame_valid  (host_frame_valid),
      .frame_ready  (host_frame_ready),
      .frame_sop    (host_frame.sop),
      .frame_eop    (host_frame.eop),
      .frame_data   (host_frame.data),
      .frame_nbytes (host_frame.nbytes),
      .frame_rec    (host_frame.rec),
      .ts_valid     (txts.valid),
      .ts_ready     (txts.ready),
      .ts           (txts.txts),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .busy         (host_tx_busy),
      .cnt_add      (host_tx_add)
  );

  // Host counters, receive and transmit codes
  for (genvar k = 0; k < MacCntCodes; k++) begin : g_host_cnt
    assign cnt_add[NumPorts][k] = host_rx_add[k] + host_tx_add[k];
  end

  // Transmit capture merge
  logic [NumPorts-1:0] cap_grant;
  logic [PortW-1:0] cap_index;
  logic cap_any;

  bf_rr_arb #(
      .N(NumPorts)
  ) u_cap_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (cap_valid),
      .accept     (1'b1),
      .grant      (cap_grant),
      .grant_index(cap_index),
      .grant_valid(cap_any)
  );

  assign cap_ready = cap_grant;

  always_ff @(posedge clk) begin
    if (rst) begin
      txcap.valid <= 1'b0;
      txcap.txcap <= '0;
    end else begin
      txcap.valid <= cap_any;
      txcap.txcap <= '{port: cap_index, tag: cap_tag[cap_index], cap: cap_value[cap_index]};
    end
  end

  // Counters
  bf_mac_cnt u_cnt (
      .clk    (clk),
      .rst    (rst),
      .add    (cnt_add),
      .valid  (cnt.valid),
      .counter(cnt.counter),
      .index  (cnt.index),
      .amount (cnt.amount)
  );

  // Registers
  bf_mac_regs u_regs (
      .clk           (clk),
      .rst           (rst),
      .req           (regs.req),
      .we            (regs.we),
      .addr          (regs.addr),
      .ack           (regs.ack),
      .rdata         (regs.rdata),
      .err           (regs.err),
      .rx_active     (port_rx_active),
      .tx_active     (port_tx_active),
      .link_seen     (link_seen),
      .host_rx_busy  (host_rx_busy),
      .host_tx_busy  (host_tx_busy),
      .wdata         (regs.wdata),
      .wstrb         (regs.wstrb),
      .preempt_active(preempt_active),
      .verify_status (verify_status),
      .verify_changed(verify_changed),
      .verify_time   (verify_time),
      .irq           (irq)
  );

endmodule
