// Two-step timestamp queues, one per egress port, with the capture order
// across ports kept in a queue of port numbers. A result that finds its
// port's queue full is dropped and flagged on drop. We register the head port
// number and then the outgoing record, so the wide record mux starts at a flop.
// A record on txts still counts in its port's level until it is taken.
module bf_time_txts
  import bf_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst,
    input  logic                                      in_valid,
    input  port_t                                     in_port,
    input  logic          [        15:0]              in_tag,
    input  logic          [  PhcNsW-1:0]              in_ts,
           bf_txts_if.src                             txts,
    output logic          [NumPorts-1:0][LEVEL_W-1:0] level,
    output logic          [NumPorts-1:0]              drop
);

  localparam int TagW = 16;
  localparam int EntryW = TagW + PhcNsW;
  localparam int OrderDepth = NumPorts * DEPTH;
  localparam int OrderLevelW = $clog2(OrderDepth + 1);

  // Port queues
  logic  [   NumPorts-1:0]              queue_push;
  logic  [   NumPorts-1:0]              queue_pop;
  logic  [   NumPorts-1:0][ EntryW-1:0] queue_head;
  logic  [   NumPorts-1:0][LEVEL_W-1:0] queue_level;
  logic  [   NumPorts-1:0]              full;

  // Order queue and the two output stages
  logic                                 accept;
  logic                                 order_valid;
  logic                                 order_pop;
  port_t                                order_port;
  logic                                 head_valid;
  port_t                                head_port;
  logic                                 head_load;
  logic                                 out_valid;
  txts_t                                out_record;
  logic                                 out_load;

  // Ready and level outputs of the queues are observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [   NumPorts-1:0]              queue_wr_ready;
  logic  [   NumPorts-1:0]              queue_valid;
  logic                                 order_wr_ready;
  logic  [OrderLevelW-1:0]              order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Levels and admission
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      level[p] = queue_level[p] + LEVEL_W'(out_valid && (out_record.port == port_t'(p)));
      full[p] = level[p] == LEVEL_W'(DEPTH);
      queue_push[p] = in_valid && (in_port == port_t'(p)) && !full[p];
      drop[p] = in_valid && (in_port == port_t'(p)) && full[p];
    end
  end

  assign accept = |queue_push;

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    bf_fifo #(
        .WIDTH(EntryW),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst     (rst),
        .wr_valid(queue_push[p]),
        .wr_ready(queue_wr_ready[p]),
        .wr_data ({in_tag, in_ts}),
        .rd_valid(queue_valid[p]),
        .rd_ready(queue_pop[p]),
        .rd_data (queue_head[p]),
        .level   (queue_level[p])
    );
  end

  // Capture order across ports. It holds at most one entry per queued
  // record, so it never refuses a push.
  bf_fifo #(
      .WIDTH(PortW),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(accept),
      .wr_ready(order_wr_ready),
      .wr_data (in_port),
      .rd_valid(order_valid),
      .rd_ready(order_pop),
      .rd_data (order_port),
      .level   (order_level)
  );

  // Output stages
  assign out_load  = head_valid && (!out_valid || txts.ready);
  assign head_load = order_valid && (!head_valid || out_load);
  assign order_pop = head_load;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      queue_pop[p] = out_load && (head_port == port_t'(p));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_valid <= 1'b0;
      head_port  <= '0;
      out_valid  <= 1'b0;
    end else begin
      if (head_load) begin
        head_valid <= 1'b1;
        head_port  <= order_port;
      end else if (out_load) begin
        head_valid <= 1'b0;
      end
      if (out_load) begin
        out_valid <= 1'b1;
      end else if (txts.ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_record <= {head_port, queue_head[head_port]};
    end
  end

  assign txts.valid = out_valid;
  assign txts.txts  = out_record;

endmodule
