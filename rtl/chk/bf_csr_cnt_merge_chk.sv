// Assertions for bf_csr_cnt_merge
module bf_csr_cnt_merge_chk
  import bf_csr_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst,
    input logic [CntMergeSlots-1:0][CntMergeW-1:0] merge_value,
    input logic [CntMergeSlots-1:0][CntMergeW-1:0] merge_add,
    input logic [CntMergeSlots-1:0]                merge_taken,
    input logic [     CntSlotW-1:0]                scan_slot
);

  // Scan pointer in range
  a_slot_range :
  assert property (@(posedge clk) disable iff (rst) scan_slot < CntSlotW'(CntMergeSlots))
  else $error("bf_csr_cnt_merge: scan pointer past the last register");

  // No register wraps, which would lose counts
  for (genvar j = 0; j < CntMergeSlots; j++) begin : g_slot
    logic [CntMergeW:0] next_value;

    assign next_value = {1'b0, merge_taken[j] ? CntMergeW'(0) : merge_value[j]} +
        {1'b0, merge_add[j]};

    a_no_wrap :
    assert property (@(posedge clk) disable iff (rst) !next_value[CntMergeW])
    else $error("bf_csr_cnt_merge: merge register %0d wrapped", j);
  end

endmodule
