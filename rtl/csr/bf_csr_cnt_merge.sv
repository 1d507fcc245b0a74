// Merge registers of one port index and the scan that empties them.
// Each register adds the owned forwarding events of its code and this index
// in the cycle, two for codes 6, 14 and 17. A scan pointer moves one register
// per cycle unless the bank is held, and a non-zero register under it goes to
// the forwarding bank whole while it restarts from that cycle's amounts.
module bf_csr_cnt_merge
  import bf_pkg::*;
  import bf_csr_pkg::*;
#(
    parameter int INDEX = 0
) (
    input  logic                       clk,
    input  logic                       rst,
    // Sources that own no merge code are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [NumCntSrc-1:0] event_valid,
    input  cnt_event_t [NumCntSrc-1:0] event_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       scan_hold,
    output logic       [CntMergeW-1:0] head_amount,
    output logic       [          5:0] head_code
);

  localparam logic [CntSlotW-1:0] LastSlot = CntSlotW'(CntMergeSlots - 1);

  logic [CntMergeSlots-1:0][CntMergeW-1:0] merge_value;
  logic [CntMergeSlots-1:0][CntMergeW-1:0] merge_add;
  logic [CntMergeSlots-1:0][NumCntSrc-1:0] merge_hit;
  logic [CntMergeSlots-1:0]                merge_taken;
  logic [     CntSlotW-1:0]                scan_slot;
  logic                                    scan_send;

  // Owned events of this index
  // An owner's event of a merge code and a legal index is always a merged
  // event of bf_csr_counters, so the owner test alone selects it here and
  // the legality decode stays off the path into the registers.
  for (genvar j = 0; j < CntMergeSlots; j++) begin : g_slot
    for (genvar s = 0; s < NumCntSrc; s++) begin : g_source
      if (cnt_owns(s, CntMergeCode[j])) begin : g_owner
        assign merge_hit[j][s] = event_valid[s] && event_data[s].counter == CntMergeCode[j] &&
            event_data[s].index == StreamW'(INDEX);
      end else begin : g_other
        assign merge_hit[j][s] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < CntMergeSlots; j++) begin
      merge_add[j] = '0;
      for (int s = 0; s < NumCntSrc; s++) begin
        if (merge_hit[j][s]) begin
          merge_add[j] = merge_add[j] + CntMergeW'(event_data[s].amount);
        end
      end
      merge_taken[j] = scan_send && scan_slot == CntSlotW'(j);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_value <= '0;
    end else begin
      for (int j = 0; j < CntMergeSlots; j++) begin
        merge_value[j] <= (merge_taken[j] ? '0 : merge_value[j]) + merge_add[j];
      end
    end
  end

  // Scan
  assign head_amount = merge_value[scan_slot];
  assign head_code   = CntMergeCode[scan_slot];
  assign scan_send   = !scan_hold && head_amount != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_slot <= '0;
    end else if (!scan_hold) begin
      scan_slot <= (scan_slot == LastSlot) ? '0 : scan_slot + 1'b1;
    end
  end

endmodule
