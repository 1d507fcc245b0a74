// VLAN and MAC lookup stage of the ingress pipeline.
// A frame beat reads its VLAN and static stream entries, then the MAC bucket
// of its destination and of its source in two adjacent cycles, and leaves six
// cycles later with its destination set, priority and learn decision. Learn,
// aging and table commands come through the pipeline as management beats and
// rewrite a whole bucket two cycles after reading it, with a bypass for a
// read in the cycle of the write. The lookup pipeline is a module of its
// own, so that it can be laid out alone.
module bf_fdb
  import bf_pkg::*;
  import bf_fdb_pkg::*;
#(
    parameter int MAC_BUCKETS = MacBuckets,
    parameter int VLANS = VlansMax,
    parameter int STREAMS = StreamsMax
) (
    input logic clk,
    input logic rst,
    bf_beat_if.dst beat_in,
    bf_beat_if.src beat_out,
    bf_mgmt_if.src mgmt_req,
    bf_eof_if.dst eof,
    bf_eof_if.dst eof_notice,
    bf_time_if.dst time_base,
    bf_cfg_if.dst cfg,
    bf_reg_if.dev regs,
    bf_cnt_if.src cnt,
    output logic init_busy
);

  // Lookup and table access
  logic                f6_valid;
  beat_t               f6_beat;
  logic  [        3:0] f6_ingress_index;
  logic                f4_learned;
  logic                f4_moved;
  logic  [        2:0] f4_aged;
  logic                f5_event;
  logic  [        5:0] f5_event_counter;
  logic  [StreamW-1:0] f5_event_index;

  bf_fdb_lookup #(
      .MAC_BUCKETS(MAC_BUCKETS),
      .VLANS      (VLANS),
      .STREAMS    (STREAMS)
  ) u_lookup (
      .clk              (clk),
      .rst              (rst),
      .in_valid         (beat_in.valid),
      .in_beat          (beat_in.beat),
      .host_pvid        (cfg.global_cfg.host_pvid),
      .port_cfg         (cfg.port_cfg),
      .out_valid        (f6_valid),
      .out_beat         (f6_beat),
      .out_ingress_index(f6_ingress_index),
      .learned          (f4_learned),
      .moved            (f4_moved),
      .aged             (f4_aged),
      .event_valid      (f5_event),
      .event_counter    (f5_event_counter),
      .event_index      (f5_event_index),
      .init_busy        (init_busy)
  );

  assign beat_out.valid = f6_valid;
  assign beat_out.beat  = f6_beat;

  // Learn queues and aging
  logic [TickW-1:0] age_interval;
  logic drop_valid;
  logic [StreamW-1:0] drop_index;
  logic [1:0] drop_amount;
  learn_req_t f6_request;

  always_comb begin
    f6_request.port = f6_ingress_index;
    f6_request.fid  = f6_beat.frame.fid;
    f6_request.mac  = f6_beat.frame.smac;
  end

  bf_fdb_learn #(
      .MAC_BUCKETS(MAC_BUCKETS)
  ) u_learn (
      .clk         (clk),
      .rst         (rst),
      .rec_valid   (f6_valid && !f6_beat.mgmt_valid),
      .rec_ctx     (f6_beat.frame.ctx),
      .rec_head    (f6_beat.frame.head),
      .rec_learn   (f6_beat.frame.learn),
      .rec_wait    (!f6_beat.frame.at_eof),
      .rec_request (f6_request),
      .eof_valid   (eof.valid),
      .eof         (eof.eof),
      .notice_valid(eof_notice.valid),
      .notice      (eof_notice.eof),
      .tick        (time_base.tick),
      .age_interval(age_interval),
      .init_busy   (init_busy),
      .req_valid   (mgmt_req.valid),
      .req_ready   (mgmt_req.ready),
      .req_mgmt    (mgmt_req.mgmt),
      .drop_valid  (drop_valid),
      .drop_index  (drop_index),
      .drop_amount (drop_amount)
  );

  // Counter events, at most one per cycle because beats are two cycles apart
  always_ff @(posedge clk) begin
    if (rst) begin
      cnt.valid <= 1'b0;
    end else begin
      cnt.valid <= f5_event || drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (f5_event) begin
      cnt.counter <= f5_event_counter;
      cnt.index   <= f5_event_index;
      cnt.amount  <= 16'd1;
    end else begin
      cnt.counter <= CNT_LEARN_DROP;
      cnt.index   <= drop_index;
      cnt.amount  <= 16'(drop_amount);
    end
  end

  // Registers
  bf_fdb_regs u_regs (
      .clk         (clk),
      .rst         (rst),
      .req         (regs.req),
      .we          (regs.we),
      .addr        (regs.addr),
      .wdata       (regs.wdata),
      .wstrb       (regs.wstrb),
      .ack         (regs.ack),
      .rdata       (regs.rdata),
      .err         (regs.err),
      .learned     (f4_learned),
      .moved       (f4_moved),
      .aged        (f4_aged),
      .age_interval(age_interval)
  );

endmodule
