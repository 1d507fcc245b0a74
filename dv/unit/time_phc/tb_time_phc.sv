// PHC, look-ahead, step pulse, tick and snapshot of bf_time against a cycle model
module tb_time_phc;
  // Output arguments of the register tasks and the unit's unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  import bf_pkg::*;
  import tb_time_model_pkg::*;

  localparam string TestName = "time_phc";
  localparam int WatchdogCycles = 200000;
  localparam int RandomCommands = 400;

  `include "bf_unit_tb.svh"
  `include "bf_time_tb.svh"

  int checked_cycles;
  int step_pulses;
  logic [63:0] ahead_seen[longint unsigned];

  // Per-cycle comparison, sampled at the edge that ends each cycle
  initial
    forever begin
      @(posedge clk);
      if (rst) begin
        model_running = 1'b0;
        ahead_seen.delete();
      end else if (!model_running) begin
        model.start(cycle);
        model_running = 1'b1;
      end else begin
        model.advance(cycle);
      end
      if (model_running) begin
        if ({time_base.phc_ns, time_base.phc_frac} !== model.phc) begin
          fail($sformatf(
               "cycle %0d: PHC %h.%h, model %h.%h",
               cycle,
               time_base.phc_ns,
               time_base.phc_frac,
               model.phc[95:32],
               model.phc[31:0]
               ));
        end
        if (time_base.step !== model.step_expected(cycle)) begin
          fail($sformatf(
               "cycle %0d: step %b, model %b", cycle, time_base.step, model.step_expected(cycle)));
        end
        if (time_base.step) step_pulses++;
        if (time_base.tick !== 32'(cycle - model.reset_cycle)) begin
          fail($sformatf(
               "cycle %0d: tick %0d, expected %0d", cycle, time_base.tick, cycle - model.reset_cycle
               ));
        end
        if (time_base.tick_gray !== (time_base.tick ^ (time_base.tick >> 1))) begin
          fail($sformatf(
               "cycle %0d: tick_gray %h for tick %h", cycle, time_base.tick_gray, time_base.tick));
        end
        ahead_seen[cycle] = time_base.phc_ahead_ns;
        if (ahead_seen.exists(cycle - LookAhead)) begin
          if (ahead_seen[cycle-LookAhead] !== time_base.phc_ns) begin
            fail($sformatf(
                 "cycle %0d: look-ahead of cycle %0d was %h, PHC is %h",
                 cycle,
                 cycle - LookAhead,
                 ahead_seen[cycle-LookAhead],
                 time_base.phc_ns
                 ));
          end
          ahead_seen.delete(cycle - LookAhead);
        end
        checked_cycles++;
      end
    end

  task automatic expect_refused(input logic we, input logic [15:0] offset,
                                input logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    longint unsigned ack_cycle;
    reg_access(we, offset, wdata, rdata, err, ack_cycle);
    if (!err) fail($sformatf("access %0b to %h with %h not refused", we, offset, wdata));
  endtask

  // The PHC read and the snapshot both give the time of the access cycle,
  // one before the ack
  task automatic check_reads();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] frac;
    logic [95:0] expected;
    longint unsigned ack_cycle;
    longint unsigned ignored;
    reg_read(RegPhcLow, low, ack_cycle);
    expected = model.phc_of[ack_cycle-1];
    reg_read(RegPhcHigh, high, ignored);
    if ({high, low} !== expected[95:32]) begin
      fail($sformatf("PHC read %h, model %h", {high, low}, expected[95:32]));
    end
    reg_write(RegSnapshot, 32'd1, ack_cycle);
    expected = model.phc_of[ack_cycle-1];
    repeat ($urandom_range(5, 0)) @(posedge clk);
    reg_read(RegSnapLow, low, ignored);
    reg_read(RegSnapHigh, high, ignored);
    reg_read(RegSnapFrac, frac, ignored);
    if ({high, low, frac} !== expected) begin
      fail($sformatf("snapshot %h.%h, model %h", {high, low}, frac, expected));
    end
  endtask

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    logic [31:0] value;
    longint unsigned ignored;
    int dummy;
    dummy = $urandom(32'h7115_0001);
    model = new();
    model_running = 1'b0;
    checked_cycles = 0;
    step_pulses = 0;
    reset_unit(50);

    // Refused and unmapped accesses
    expect_refused(1'b1, RegPhcLow, 32'd1);
    expect_refused(1'b1, RegIncNs, 32'd16);
    expect_refused(1'b1, RegTxtsLevelBase + 16'(8 * 3), 32'd0);
    expect_refused(1'b1, RegTxtsDropsBase + 16'(8 * 7), 32'd0);
    // Unmapped offsets below the PPS registers
    expect_refused(1'b0, 16'h0050, 32'd0);
    expect_refused(1'b0, 16'h0054, 32'd0);
    // Past the last port's pair
    expect_refused(1'b0, RegTxtsLevelBase + 16'(8 * NumPorts), 32'd0);
    expect_refused(1'b0, 16'h0fc0, 32'd0);
    expect_refused(1'b1, 16'h0fc0, 32'd0);
    reg_read(RegIncNs, value, ignored);
    if (value != 32'd3) fail($sformatf("increment ns after refused write: %0d", value));
    check_reads();

    // Directed: trims, steps both ways, sets at lane carries
    write_inc(4'd3, 32'h3333_3400);
    repeat (20) @(posedge clk);
    write_inc(4'd3, 32'h3333_3200);
    repeat (20) @(posedge clk);
    write_step(64'd1_000_000_123);
    repeat (20) @(posedge clk);
    write_step(-64'd5000);
    repeat (20) @(posedge clk);
    write_set(64'h0000_0000_FFFF_FFFE, 32'hFFFF_FF00);
    repeat (30) @(posedge clk);
    write_set(64'hFFFF_FFFF_FFFF_FFF0, 32'h8000_0000);
    repeat (30) @(posedge clk);
    write_step(-64'd100);
    repeat (20) @(posedge clk);
    write_inc(4'd15, 32'hFFFF_FFFF);
    repeat (20) @(posedge clk);
    write_inc(4'd0, 32'd0);
    repeat (20) @(posedge clk);
    write_inc(4'd3, 32'h3333_3333);
    check_reads();

    // The high word of a PHC read is the one of the low word's cycle, also
    // when the low word carries between the two reads
    write_set({32'h0000_0010, 32'hFFFF_FFFA}, 32'd0);
    repeat (8) @(posedge clk);
    check_reads();

    // Random commands, some back to back
    for (int i = 0; i < RandomCommands; i++) begin
      case ($urandom_range(
          4, 0
      ))
        0: write_inc(4'($urandom_range(4, 2)), $urandom());
        1: write_step(64'($signed($urandom_range(2000000, 0)) - 1000000));
        2: write_step(random64());
        3: write_set(random64(), $urandom());
        default: check_reads();
      endcase
      repeat ($urandom_range(12, 0)) @(posedge clk);
    end
    repeat (40) @(posedge clk);

    // Command writes with no strobed byte change nothing, and a partial
    // write of STEP_HI steps by the word merged with the high word before
    begin
      logic [31:0] rdata;
      logic err;
      logic [31:0] high;
      longint unsigned ack_cycle;
      write_step(64'd1000);
      reg_write(RegStepLow, 32'd5000, ignored);
      reg_access(1'b1, RegStepHigh, 32'hFFFF_FFFF, rdata, err, ignored, 4'h0);
      if (err) fail("STEP_HI write without strobes refused");
      reg_access(1'b1, RegSetHigh, 32'h0000_1234, rdata, err, ignored, 4'h0);
      if (err) fail("SET_NS_HI write without strobes refused");
      reg_access(1'b1, RegIncNs, 32'd7, rdata, err, ignored, 4'h0);
      if (err) fail("INC_NS write without strobes refused");
      repeat (20) @(posedge clk);
      check_reads();
      reg_access(1'b1, RegStepHigh, 32'hFFFF_FFFF, rdata, err, ack_cycle, 4'hE);
      if (err) fail("STEP_HI write of bytes 3 to 1 refused");
      // Byte merge onto the high word 0 of the step of 1,000
      for (int b = 0; b < 4; b++) high[8*b+:8] = (4'hE >> b) & 1 ? 8'hFF : 8'h00;
      model.write_step(ack_cycle, {high, 32'd5000});
      repeat (20) @(posedge clk);
      check_reads();
    end

    // Core reset with a step in the PHC pipeline, then a PHC read and a step
    // requested in the first cycle after the reset
    reg_write(RegStepLow, 32'd777, ignored);
    reg_write(RegStepHigh, 32'd0, ignored);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    begin
      logic [31:0] low;
      logic [31:0] high;
      longint unsigned ack_cycle;
      reg_read(RegPhcLow, low, ack_cycle);
      reg_read(RegPhcHigh, high, ignored);
      if ({high, low} !== model.phc_of[ack_cycle-1][95:32]) begin
        fail($sformatf(
             "PHC read after reset %h, model %h", {high, low}, model.phc_of[ack_cycle-1][95:32]));
      end
    end
    reg_read(RegIncNs, value, ignored);
    if (value != 32'd3) fail("increment not reset");
    rst <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    write_step(64'd1_000_000);
    repeat (40) @(posedge clk);
    check_reads();

    if (step_pulses == 0) fail("no step pulse seen");
    $display("time_phc: %0d cycles compared, %0d step pulses", checked_cycles, step_pulses);
    pass();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
