// Proof harness of the class queues of one slice
module bf_qm_slice_formal
  import bf_pkg::*;
  import bf_qm_pkg::*;
#(
    parameter int QUEUE_ENTRIES = 4,
    parameter int PAYLOAD_W = 3
) (
    input logic clk,
    input logic rst,

    input logic                           any_admit_valid,
    input class_t                         any_admit_class,
    input logic   [          ChargeW-1:0] any_admit_charge,
    input logic                           any_admit_complete,
    input ctx_t                           any_admit_ctx,
    input cell_t                          any_admit_head,
    input logic   [        PAYLOAD_W-1:0] any_admit_payload,
    input logic                           any_shared_room,
    input logic   [NumClasses*LimitW-1:0] any_class_min,
    input logic   [NumClasses*LimitW-1:0] any_class_max,
    input logic   [           LimitW-1:0] any_port_max,
    input logic                           any_trim_valid,
    input ctx_t                           any_trim_ctx,
    input cell_t                          any_trim_head,
    input logic   [       CellCountW-1:0] any_trim_cells,
    input logic                           any_deq_valid,
    input class_t                         any_deq_class,
    input logic                           any_deq_preemptable,
    input class_t                         any_watch,
    input class_t                         any_other
);

  // Reset in the first cycle, and one class watched throughout
  logic   started = 1'b0;
  class_t watch;
  class_t watch_kept;
  class_t other_kept;

  assign watch = any_watch;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_kept <= any_watch;
    other_kept <= any_other;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end else begin
      assume (any_watch == watch_kept);
      assume (any_other == other_kept);
    end
    assume (any_other != any_watch);
  end

  // Two classes are in play, which share the RAM ports and the entry pool.
  // Copies of incomplete frames and their trims change charges only and are
  // left out.
  always_comb begin
    if (!rst) begin
      assume (any_admit_complete);
      assume (any_admit_class == any_watch || any_admit_class == any_other);
      assume (!any_deq_valid || any_deq_class == any_watch || any_deq_class == any_other);
      assume (!any_trim_valid);
    end
  end

  // Device under test
  logic [LimitW-1:0] class_min[NumClasses];
  logic [LimitW-1:0] class_max[NumClasses];
  logic enq_admitted;
  logic enq_refused;
  logic [NumClasses-1:0] head_valid;
  logic [PAYLOAD_W-1:0] head_payload[NumClasses];
  logic out_valid;
  logic out_preemptable;
  logic [PAYLOAD_W-1:0] out_payload;
  logic signed [ChargeDeltaW-1:0] shared_delta;
  logic [ClassUsedW-1:0] class_used[NumClasses];
  logic [PortUsedW-1:0] port_used;
  logic [$clog2(QUEUE_ENTRIES):0] entries_used;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_min[c] = any_class_min[c*LimitW+:LimitW];
      class_max[c] = any_class_max[c*LimitW+:LimitW];
    end
  end

  bf_qm_slice #(
      .QUEUE_ENTRIES(QUEUE_ENTRIES),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .admit_valid    (any_admit_valid),
      .admit_class    (any_admit_class),
      .admit_charge   (any_admit_charge),
      .admit_complete (any_admit_complete),
      .admit_ctx      (any_admit_ctx),
      .admit_head     (any_admit_head),
      .admit_payload  (any_admit_payload),
      .shared_room    (any_shared_room),
      .class_min      (class_min),
      .class_max      (class_max),
      .port_max       (any_port_max),
      .enq_admitted   (enq_admitted),
      .enq_refused    (enq_refused),
      .trim_valid     (any_trim_valid),
      .trim_ctx       (any_trim_ctx),
      .trim_head      (any_trim_head),
      .trim_cells     (any_trim_cells),
      .deq_valid      (any_deq_valid),
      .deq_class      (any_deq_class),
      .deq_preemptable(any_deq_preemptable),
      .head_valid     (head_valid),
      .head_payload   (head_payload),
      .out_valid      (out_valid),
      .out_preemptable(out_preemptable),
      .out_payload    (out_payload),
      .shared_delta   (shared_delta),
      .class_used     (class_used),
      .port_used      (port_used),
      .entries_used   (entries_used)
  );

  // Copies of the watched class are numbered in admission order
  logic [PAYLOAD_W-1:0] admitted;
  logic [PAYLOAD_W-1:0] popped;
  logic [PAYLOAD_W-1:0] queued;
  logic admit_watch;
  logic pop_watch;
  logic out_watch;
  logic [1:0] quiet;
  logic admit_last;

  assign admit_watch = u_dut.admit && any_admit_class == watch;
  assign pop_watch = any_deq_valid && any_deq_class == watch;
  assign queued = admitted - popped;

  always_ff @(posedge clk) begin
    if (rst) begin
      admitted <= '0;
      popped <= '0;
      out_watch <= 1'b0;
      quiet <= '0;
      admit_last <= 1'b0;
    end else begin
      admit_last <= any_admit_valid;
      admitted <= admitted + PAYLOAD_W'(admit_watch);
      popped <= popped + PAYLOAD_W'(pop_watch);
      out_watch <= pop_watch;
      quiet <= (admit_watch || pop_watch) ? '0 : quiet + 2'(quiet != 2'd3);
    end
  end

  // Descriptors come at most every other cycle, and the scheduler pops
  // only a class that shows a head
  always_comb begin
    if (!rst && admit_last) begin
      assume (!any_admit_valid);
    end
    if (!rst && any_deq_valid) begin
      assume (head_valid[any_deq_class]);
    end
    if (!rst && any_admit_valid && any_admit_class == watch) begin
      assume (any_admit_payload == admitted);
    end
  end

  // The numbers leave in order, each once, and none is held back
  always_comb begin
    if (!rst && out_watch) begin
      assert (out_payload == popped - 1'b1);
    end
    if (!rst && pop_watch) begin
      assert (head_payload[watch] == popped);
    end
    if (!rst) begin
      assert (32'(queued) <= QUEUE_ENTRIES + 1);
    end
    if (!rst && queued != '0 && quiet >= 2'd2) begin
      assert (head_valid[watch]);
    end
  end

`ifdef COVER
  always_comb begin
    if (!rst) begin
      cover (out_watch && out_payload == PAYLOAD_W'(QUEUE_ENTRIES + 1));
      cover (pop_watch && u_dut.append[watch] && u_dut.list_count[watch] != '0);
      cover (u_dut.fetching[watch] && u_dut.last_link_valid && u_dut.last_link_addr ==
             u_dut.fetch_index);
    end
  end
`endif

endmodule
