// Assertions for bf_mac_cnt
module bf_mac_cnt_chk
  import bf_mac_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst,
    input logic [MacCntIndexes-1:0][MacCntCodes-1:0][CntAddW-1:0] add,
    input logic [MacCntIndexes-1:0][MacCntCodes-1:0][       15:0] total,
    input logic [MacCntIndexes-1:0][MacCntCodes-1:0]              nonzero
);

  logic [MacCntIndexes-1:0][MacCntCodes-1:0] wraps;

  always_comb begin
    for (int i = 0; i < MacCntIndexes; i++) begin
      for (int k = 0; k < MacCntCodes; k++) begin
        wraps[i][k] = (17'(total[i][k]) + 17'(add[i][k])) > 17'h0FFFF;
      end
    end
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (rst) wraps == '0)
  else $error("bf_mac_cnt: accumulator would wrap");

  for (genvar i = 0; i < MacCntIndexes; i++) begin : g_index
    for (genvar k = 0; k < MacCntCodes; k++) begin : g_code
      a_nonzero_flag :
      assert property (@(posedge clk) disable iff (rst) nonzero[i][k] == (total[i][k] != '0))
      else $error("bf_mac_cnt: flag of index %0d code %0d is %0b", i, k, nonzero[i][k]);
    end
  end

endmodule
