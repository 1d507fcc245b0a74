// Lane-4 receive captures whose lane offset spans a PHC step
module tb_time_lane_step;
  // Output arguments of the register tasks and the unit's unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  import bf_pkg::*;
  import tb_time_model_pkg::*;

  localparam string TestName = "time_lane_step";
  localparam int WatchdogCycles = 20000;
  localparam int Steps = 20;
  localparam longint unsigned RxSampleCycles = 4;
  localparam real TargetNs = 3.2;

  `include "bf_unit_tb.svh"
  `include "bf_time_tb.svh"

  initial
    forever begin
      @(posedge clk);
      step_model();
    end

  initial begin
    longint unsigned ack_cycle;
    longint unsigned step_cycle;
    longint unsigned sampled_cycle;
    longint unsigned request_cycle;
    real fraction;
    real ideal;
    real error;
    logic [63:0] base;
    int position;
    int wrong;
    int dummy;
    dummy = $urandom(32'h7115_0004);
    model = new();
    model_running = 1'b0;
    wrong = 0;
    reset_unit(200);

    for (int i = 0; i < Steps; i++) begin
      reg_write(RegStepLow, 32'd1000, ack_cycle);
      reg_write(RegStepHigh, 32'd0, ack_cycle);
      model.write_step(ack_cycle, 64'd1000);
      step_cycle = ack_cycle + PhcDelay;
      repeat (30) @(posedge clk);

      // Start word on lane 4, its edge in the last cycle before the step
      sampled_cycle = step_cycle - 1 - RxSampleCycles;
      fraction = real'($urandom_range(1000, 1)) / 1000.0;
      position = 4 * int'(sampled_cycle - model.reset_cycle);
      request_cycle = cycle + 1;
      tsmap.req_valid <= 1'b1;
      tsmap.req_port  <= '0;
      tsmap.req_cap   <= '{tick: tick_t'(position >> 2), frac: position[1:0], lane4: 1'b1};
      @(posedge clk);
      tsmap.req_valid <= 1'b0;
      repeat (TsMapLatency - 1) @(posedge clk);
      if (cycle != request_cycle + longint'(TsMapLatency) - 1 || tsmap.rsp_valid !== 1'b0) begin
        fail("result timing");
      end
      @(posedge clk);
      if (tsmap.rsp_valid !== 1'b1) fail("result missing");
      base  = model.phc_of[step_cycle-1][95:32];
      // Lane 4 starts 3.2 ns after the edge (Interface, section Timestamps)
      ideal = model.time_at(step_cycle - 1, fraction, base) + 3.2;
      error = real'($signed(tsmap.rsp_ts - base)) - ideal;
      if (error > TargetNs || error < -TargetNs) begin
        $display("time_lane_step: step %0d, timestamp off by %.3f ns", i, error);
        wrong++;
      end
    end

    if (wrong != 0) fail($sformatf("%0d of %0d lane-4 captures off by the step", wrong, Steps));
    pass();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
