// Queue order property of the slice proofs
module bf_qm_order_formal_sva
  import bf_pkg::*;
#(
    parameter int PAYLOAD_W = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   enq,
    input class_t                 enq_class,
    input logic   [PAYLOAD_W-1:0] enq_payload,
    input logic                   out_valid,
    input class_t                 out_class,
    input logic   [PAYLOAD_W-1:0] out_payload
);

  // Payloads in queue order, per class
  logic [PAYLOAD_W-1:0] waiting[NumClasses][$];
  logic out_known;
  logic [PAYLOAD_W-1:0] out_expected;

  always_comb begin
    out_known = waiting[out_class].size() != 0;
    out_expected = out_known ? waiting[out_class][0] : '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NumClasses; c++) begin
        waiting[c].delete();
      end
    end else begin
      if (out_valid && out_known) begin
        void'(waiting[out_class].pop_front());
      end
      if (enq) begin
        waiting[enq_class].push_back(enq_payload);
      end
    end
  end

  a_pop_queued :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_known)
  else $error("bf_qm_order: class %0d hands out a copy that was never queued", out_class);

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (rst) out_valid && out_known |->
                   out_payload == out_expected)
  else $error("bf_qm_order: class %0d hands out a copy out of order", out_class);

endmodule

bind bf_qm_slice bf_qm_order_formal_sva #(
    .PAYLOAD_W(PAYLOAD_W)
) u_order_sva (
    .clk        (clk),
    .rst        (rst),
    .enq        (enq),
    .enq_class  (enq_class),
    .enq_payload(enq_word.payload),
    .out_valid  (out_valid),
    .out_class  (out_class),
    .out_payload(out_payload)
);
