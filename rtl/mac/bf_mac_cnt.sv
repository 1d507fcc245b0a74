// Counter merge of the MAC. Every (index, code) pair has an accumulator, and
// a scan pointer that visits every pair in turn sends a non-zero accumulator
// as one bf_cnt_if event, so no accumulator can overflow. A waiting
// CNT_TX_HOLD count goes out in the first cycle whose scanned pair is zero,
// or after waiting one cycle, because hold keeps rising while software reads
// that count.
module bf_mac_cnt
  import bf_pkg::*;
  import bf_mac_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst,
    input  logic [MacCntIndexes-1:0][MacCntCodes-1:0][CntAddW-1:0] add,
    output logic                                                   valid,
    output logic [              5:0]                               counter,
    output logic [      StreamW-1:0]                               index,
    output logic [             15:0]                               amount
);

  localparam int IndexW = $clog2(MacCntIndexes);
  localparam int CodeW = $clog2(MacCntCodes);
  localparam logic [IndexW-1:0] LastIndex = IndexW'(MacCntIndexes - 1);
  localparam logic [CodeW-1:0] LastCode = CodeW'(MacCntCodes - 1);

  logic [MacCntIndexes-1:0][MacCntCodes-1:0][15:0] total;
  logic [MacCntIndexes-1:0][MacCntCodes-1:0] nonzero;
  logic [MacCntIndexes-1:0][MacCntCodes-1:0] visited;
  logic [IndexW-1:0] scan_index;
  logic [CodeW-1:0] scan_code;
  logic scan_nonzero;
  logic [15:0] scan_value;
  logic [15:0] hold_value;
  logic [15:0] scan_total;
  logic [MacCntIndexes-1:0] hold_waiting;
  logic [IndexW-1:0] hold_index;
  logic [1:0] hold_age;
  logic hold_forced;
  logic hold_turn;
  logic [IndexW-1:0] visit_index;
  logic [CodeW-1:0] visit_code;

  // Lowest port with a hold count waiting
  always_comb begin
    hold_index = '0;
    for (int i = MacCntIndexes - 1; i >= 0; i--) begin
      hold_waiting[i] = nonzero[i][CodeW'(CNT_TX_HOLD)];
      if (hold_waiting[i]) hold_index = IndexW'(i);
    end
  end

  // The turn is decided from the non-zero flags while both totals are read
  assign scan_nonzero = nonzero[scan_index][scan_code];
  assign scan_value   = total[scan_index][scan_code];
  assign hold_value   = total[hold_index][CodeW'(CNT_TX_HOLD)];
  assign hold_forced  = hold_waiting != '0 && hold_age == 2'd1;
  assign hold_turn    = hold_forced || (hold_waiting != '0 && !scan_nonzero);
  assign visit_index  = hold_turn ? hold_index : scan_index;
  assign visit_code   = hold_turn ? CodeW'(CNT_TX_HOLD) : scan_code;
  assign scan_total   = hold_turn ? hold_value : scan_value;

  always_comb begin
    for (int i = 0; i < MacCntIndexes; i++) begin
      for (int k = 0; k < MacCntCodes; k++) begin
        if (hold_turn) begin
          visited[i][k] = k == int'(CNT_TX_HOLD) && IndexW'(i) == hold_index;
        end else begin
          visited[i][k] = IndexW'(i) == scan_index && CodeW'(k) == scan_code;
        end
      end
    end
  end

  // Accumulators
  always_ff @(posedge clk) begin
    if (rst) begin
      total   <= '0;
      nonzero <= '0;
    end else begin
      for (int i = 0; i < MacCntIndexes; i++) begin
        for (int k = 0; k < MacCntCodes; k++) begin
          if (visited[i][k]) begin
            total[i][k]   <= 16'(add[i][k]);
            nonzero[i][k] <= add[i][k] != '0;
          end else begin
            total[i][k]   <= total[i][k] + 16'(add[i][k]);
            nonzero[i][k] <= nonzero[i][k] || add[i][k] != '0;
          end
        end
      end
    end
  end

  // Scan pointer, which stands still only for a forced hold turn
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_age <= '0;
    end else if (hold_waiting == '0 || hold_turn) begin
      hold_age <= '0;
    end else begin
      hold_age <= hold_age + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_index <= '0;
      scan_code  <= '0;
    end else if (!hold_forced) begin
      if (scan_code == LastCode) begin
        scan_code  <= '0;
        scan_index <= (scan_index == LastIndex) ? '0 : scan_index + 1'b1;
      end else begin
        scan_code <= scan_code + 1'b1;
      end
    end
  end

  // Event output
  always_ff @(posedge clk) begin
    if (rst) begin
      valid   <= 1'b0;
      counter <= '0;
      index   <= '0;
      amount  <= '0;
    end else begin
      valid   <= hold_turn || scan_nonzero;
      counter <= 6'(visit_code);
      index   <= StreamW'(visit_index);
      amount  <= scan_total;
    end
  end

endmodule
