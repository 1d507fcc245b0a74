// Assertions for the two-step queues and their order queue
module bf_time_txts_chk
  import bf_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int LEVEL_W = 3
) (
    input logic                                              clk,
    input logic                                              rst,
    input logic                                              in_valid,
    input port_t                                             in_port,
    input logic  [                        15:0]              in_tag,
    input logic  [                  PhcNsW-1:0]              in_ts,
    input logic                                              txts_valid,
    input logic                                              txts_ready,
    input txts_t                                             txts_record,
    input logic  [                NumPorts-1:0][LEVEL_W-1:0] level,
    input logic  [                NumPorts-1:0]              drop,
    input logic  [                NumPorts-1:0]              queue_push,
    input logic  [                NumPorts-1:0]              queue_wr_ready,
    input logic  [                NumPorts-1:0]              queue_valid,
    input logic  [                NumPorts-1:0]              queue_pop,
    input logic  [                NumPorts-1:0][LEVEL_W-1:0] queue_level,
    input logic                                              accept,
    input logic                                              order_wr_ready,
    input logic                                              order_valid,
    input logic                                              order_pop,
    input port_t                                             order_port,
    input logic  [$clog2(NumPorts*DEPTH+1)-1:0]              order_level,
    input logic                                              head_valid,
    input port_t                                             head_port
);

  localparam int OrderDepth = NumPorts * DEPTH;
  // Room for every record held, with slack so that a lost pop shows up as
  // a mismatch and not as an index wrap
  localparam int ShadowDepth = 2 * OrderDepth;

  // Shadow of the records accepted and not yet taken, in capture order
  txts_t shadow[ShadowDepth];
  int unsigned shadow_wr;
  int unsigned shadow_rd;

  // Port numbers in the order queue, counted per port
  int order_count[NumPorts];
  int level_sum;

  logic taken;

  assign taken = txts_valid && txts_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_wr <= 0;
      shadow_rd <= 0;
      for (int p = 0; p < NumPorts; p++) begin
        order_count[p] <= 0;
      end
    end else begin
      if (accept) begin
        shadow[shadow_wr%ShadowDepth] <= '{port: in_port, tag: in_tag, ts: in_ts};
        shadow_wr <= shadow_wr + 1;
      end
      if (taken) begin
        shadow_rd <= shadow_rd + 1;
      end
      for (int p = 0; p < NumPorts; p++) begin
        order_count[p] <= order_count[p] + ((accept && in_port == port_t'(p)) ? 1 : 0) -
            ((order_pop && order_port == port_t'(p)) ? 1 : 0);
      end
    end
  end

  always_comb begin
    level_sum = 0;
    for (int p = 0; p < NumPorts; p++) begin
      level_sum += int'(level[p]);
    end
  end

  // Admission
  a_push_not_full :
  assert property (@(posedge clk) disable iff (rst)
                   (queue_push != '0) |-> ((queue_push & ~queue_wr_ready) == '0))
  else $error("bf_time_txts: push into a full port queue");

  a_one_push :
  assert property (@(posedge clk) disable iff (rst) $onehot0(queue_push))
  else $error("bf_time_txts: two port queues pushed in one cycle");

  a_order_room :
  assert property (@(posedge clk) disable iff (rst) accept |-> order_wr_ready)
  else $error("bf_time_txts: order queue full with room in the port queues");

  a_push_or_drop :
  assert property (@(posedge clk) disable iff (rst)
                   in_valid |-> (queue_push[in_port] != drop[in_port]) &&
                   (drop[in_port] == (32'(level[in_port]) == DEPTH)))
  else $error("bf_time_txts: result on port %0d neither queued nor dropped as full", in_port);

  a_drop_on_own_port :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      drop
  ) && (drop == '0 || (in_valid && drop[in_port])))
  else $error("bf_time_txts: drop flagged for a port without a result");

  // Levels
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_level_bound :
    assert property (@(posedge clk) disable iff (rst) 32'(level[p]) <= DEPTH)
    else $error("bf_time_txts: port %0d holds %0d records", p, level[p]);

    a_level_matches_order :
    assert property (@(posedge clk) disable iff (rst)
                     32'(queue_level[p]) ==
                     order_count[p] + ((head_valid && head_port == port_t'(p)) ? 1 : 0))
    else
      $error(
          "bf_time_txts: port %0d queue holds %0d records, order queue names it %0d times",
          p,
          queue_level[p],
          order_count[p]
      );
  end

  a_levels_agree :
  assert property (@(posedge clk) disable iff (rst)
                   level_sum == 32'(order_level) + (head_valid ? 1 : 0) + (txts_valid ? 1 : 0))
  else
    $error(
        "bf_time_txts: port levels add up to %0d, order stages hold %0d",
        level_sum,
        32'(order_level) + (head_valid ? 1 : 0) + (txts_valid ? 1 : 0)
    );

  a_levels_match_shadow :
  assert property (@(posedge clk) disable iff (rst) level_sum == int'(shadow_wr - shadow_rd))
  else
    $error(
        "bf_time_txts: levels add up to %0d, %0d records accepted and not taken",
        level_sum,
        shadow_wr - shadow_rd
    );

  // Head of the order
  a_head_has_record :
  assert property (@(posedge clk) disable iff (rst) head_valid |-> queue_valid[head_port])
  else $error("bf_time_txts: head port %0d has no record", head_port);

  a_order_head_has_record :
  assert property (@(posedge clk) disable iff (rst)
                   order_valid |-> 32'(queue_level[order_port]) >
                   ((head_valid && head_port == order_port) ? 1 : 0))
  else $error("bf_time_txts: order queue names port %0d without a record behind it", order_port);

  a_pop_from_head :
  assert property (@(posedge clk) disable iff (rst)
                   (queue_pop != '0) |-> head_valid && (queue_pop == (NumPorts'(1) << head_port)))
  else $error("bf_time_txts: port queue read other than the head port's");

  // Output
  a_capture_order :
  assert property (@(posedge clk) disable iff (rst)
                   taken |-> shadow_wr != shadow_rd &&
                   txts_record == shadow[shadow_rd%ShadowDepth])
  else
    $error(
        "bf_time_txts: record port %0d tag %h out of capture order",
        txts_record.port,
        txts_record.tag
    );

  a_txts_stable :
  assert property (@(posedge clk) disable iff (rst)
                   txts_valid && !txts_ready |=> txts_valid && $stable(
      txts_record
  ))
  else $error("bf_time_txts: record changed or withdrawn before it was taken");

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> !txts_valid)
  else $error("bf_time_txts: record offered during reset");

endmodule
