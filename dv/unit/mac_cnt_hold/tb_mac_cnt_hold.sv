// Counter merge of the MAC under load
`timescale 1ns / 1ps
module tb_mac_cnt_hold;
  import bf_pkg::*;
  import bf_mac_pkg::*;

  localparam string TestName = "mac_cnt_hold";
  localparam int Cycles = 40_000;
  // Hold rise to event on bf_cnt_if. The CSR queues and the wait of a read
  // for its bank take the rest of the 64 cycles of the Interface.
  localparam int HoldDelayLimit = 40;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, Cycles + 2_000)

  logic rst = 1'b1;
  logic [MacCntIndexes-1:0][MacCntCodes-1:0][CntAddW-1:0] add = '0;
  logic valid;
  logic [5:0] counter;
  logic [StreamW-1:0] index;
  logic [15:0] amount;

  bf_mac_cnt u_dut (
      .clk    (clk),
      .rst    (rst),
      .add    (add),
      .valid  (valid),
      .counter(counter),
      .index  (index),
      .amount (amount)
  );

  longint added[MacCntIndexes][MacCntCodes];
  longint seen[MacCntIndexes][MacCntCodes];
  int hold_waiting[MacCntIndexes][$];
  int cycle = 0;
  int worst_hold = 0;
  int hold_rises = 0;

  initial begin
    repeat (4) @(posedge clk);
    rst = 1'b0;
    for (int n = 0; n < Cycles; n++) begin
      @(negedge clk);
      cycle = n;
      take_event(n);
      // Every code of every index busy, bytes up to 16 a cycle, and hold
      // rising at most every 20 cycles per port
      for (int i = 0; i < MacCntIndexes; i++) begin
        for (int k = 0; k < MacCntCodes; k++) begin
          add[i][k] = '0;
          if (k == int'(CNT_TX_HOLD)) begin
            if (i < NumPorts && (hold_waiting[i].size() == 0 || n - hold_waiting[i][$] >= 20) &&
                $urandom_range(0, 29) == 0) begin
              add[i][k] = 1;
              hold_waiting[i].push_back(n);
              hold_rises++;
            end
          end else if ($urandom_range(0, 3) == 0) begin
            add[i][k] = CntAddW'($urandom_range(1, 16));
          end
          added[i][k] += longint'(add[i][k]);
        end
      end
    end
    for (int n = Cycles; n < Cycles + 2 * MacCntIndexes * MacCntCodes; n++) begin
      @(negedge clk);
      take_event(n);
      add = '0;
    end
    for (int i = 0; i < MacCntIndexes; i++) begin
      for (int k = 0; k < MacCntCodes; k++) begin
        if (seen[i][k] != added[i][k]) begin
          fail($sformatf("index %0d code %0d counted %0d of %0d", i, k, seen[i][k], added[i][k]));
        end
      end
    end
    $display("%0d hold rises, longest wait for its event %0d cycles (limit %0d)", hold_rises,
             worst_hold, HoldDelayLimit);
    if (hold_rises < 1000) fail("too few hold rises");
    pass();
  end

  // Called at a falling edge before new increments are driven. The event
  // then shown left its accumulator in the cycle before the last rising
  // edge, which held what was driven two falling edges back and earlier.
  task automatic take_event(input int now);
    if (valid) begin
      seen[index][counter] += longint'(amount);
      if (counter == 6'(CNT_TX_HOLD)) begin
        int taken;
        taken = 0;
        while (hold_waiting[index].size() != 0 && hold_waiting[index][0] <= now - 2) begin
          int waited;
          waited = now - hold_waiting[index].pop_front();
          if (waited > worst_hold) worst_hold = waited;
          taken++;
        end
        if (taken != int'(amount)) begin
          fail($sformatf("hold event of %0d for %0d rises", amount, taken));
        end
      end
    end
    foreach (hold_waiting[i]) begin
      if (hold_waiting[i].size() != 0 && now - hold_waiting[i][0] > HoldDelayLimit) begin
        fail($sformatf("hold rise of index %0d waited more than %0d cycles", i, HoldDelayLimit));
      end
    end
  endtask

endmodule
