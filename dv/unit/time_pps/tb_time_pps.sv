// PPS output of bf_time against a model of the pulse rules on the PHC model
module tb_time_pps;
  // Output arguments of the register tasks and the unit's unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  import bf_pkg::*;
  import tb_time_model_pkg::*;

  localparam string TestName = "time_pps";
  localparam int WatchdogCycles = 100000;
  // Cycles from the ack of a PPS register write to its effect on pps_out,
  // and from a decision to the next one
  localparam longint unsigned PpsWriteDelay = 2;
  localparam longint unsigned PpsSettle = 4;

  `include "bf_unit_tb.svh"
  `include "bf_time_tb.svh"

  // PPS model
  typedef enum int {
    PPS_OFF,
    PPS_ARMED,
    PPS_HIGH
  } pps_state_e;

  typedef struct {
    bit enable;
    logic [63:0] target;
  } pps_write_t;

  pps_state_e state;
  bit level;
  longint unsigned next_decision;
  logic [63:0] target;
  logic [63:0] end_time;
  logic [31:0] width;
  logic [31:0] period;
  pps_write_t writes[longint unsigned];
  int rises;
  int falls;
  int cycles_high;

  initial
    forever begin
      @(posedge clk);
      step_model();
      if (model_running) begin
        logic [63:0] now;
        now = model.phc[95:32];
        if (writes.exists(cycle)) begin
          target = writes[cycle].target;
          level = 1'b0;
          state = writes[cycle].enable ? PPS_ARMED : PPS_OFF;
          next_decision = cycle + PpsSettle;
          writes.delete(cycle);
        end else if (model.changed_at.exists(cycle) && state != PPS_OFF) begin
          level = 1'b0;
          state = PPS_ARMED;
          next_decision = cycle + PpsSettle;
        end else if (state != PPS_OFF && cycle >= next_decision) begin
          if (state == PPS_ARMED && now >= target) begin
            level = 1'b1;
            state = PPS_HIGH;
            end_time = target + 64'(width);
            target = target + 64'(period);
            next_decision = cycle + PpsSettle;
            rises++;
          end else if (state == PPS_HIGH && now >= end_time) begin
            level = 1'b0;
            state = PPS_ARMED;
            next_decision = cycle + PpsSettle;
            falls++;
          end
        end
        if (pps_out !== level) begin
          fail($sformatf(
               "cycle %0d: pps_out %b, model %b (PHC %0d, target %0d)",
               cycle,
               pps_out,
               level,
               now,
               target
               ));
        end
        if (level) cycles_high++;
      end
    end

  task automatic write_target(input logic [63:0] value);
    longint unsigned ack_cycle;
    reg_write(RegPpsTargetLow, value[31:0], ack_cycle);
    reg_write(RegPpsTargetHigh, value[63:32], ack_cycle);
    writes[ack_cycle+PpsWriteDelay] = '{state != PPS_OFF || writes.size() != 0, value};
  endtask

  task automatic write_enable(input bit enable);
    longint unsigned ack_cycle;
    reg_write(RegPpsControl, 32'(enable), ack_cycle);
    writes[ack_cycle+PpsWriteDelay] = '{enable, target};
  endtask

  task automatic wait_ns(input int ns);
    repeat (ns * 10 / 32) @(posedge clk);
  endtask

  initial begin
    longint unsigned ignored;
    logic [31:0] low;
    logic [31:0] high;
    int dummy;
    dummy = $urandom(32'h7115_0003);
    model = new();
    model_running = 1'b0;
    state = PPS_OFF;
    level = 1'b0;
    target = '0;
    end_time = '0;
    rises = 0;
    falls = 0;
    cycles_high = 0;
    reset_unit(20);

    // 100 ns pulses every microsecond
    width  = 32'd100;
    period = 32'd1000;
    reg_write(RegPpsWidth, width, ignored);
    reg_write(RegPpsPeriod, period, ignored);
    reg_write(RegIrqMask, 32'h2, ignored);
    write_target(64'd2000);
    write_enable(1'b1);
    wait_ns(5000);
    if (rises == 0) fail("no pulse");
    if (irq !== 1'b1) fail("no interrupt for a pulse");

    // Rate trims do not move the edges off the PHC
    write_inc(4'd3, 32'h3400_0000);
    wait_ns(3000);
    write_inc(4'd3, 32'h3200_0000);
    wait_ns(3000);

    // Steps: forward inside a period, backward during a pulse, forward past
    // three periods, and a set
    write_step(64'd350);
    wait_ns(2000);
    while (level == 1'b0) @(posedge clk);
    write_step(-64'd5000);
    wait_ns(8000);
    write_step(64'd3500);
    wait_ns(4000);
    write_set(model.phc[95:32] + 64'd20000, 32'd0);
    wait_ns(5000);

    // New target and width, then random trims and steps
    width = 32'd40;
    reg_write(RegPpsWidth, width, ignored);
    write_target(model.phc[95:32] + 64'd1500);
    for (int i = 0; i < 30; i++) begin
      case ($urandom_range(
          2, 0
      ))
        0: write_inc(4'd3, 32'h3333_3333 + 32'($signed($urandom_range(2000000, 0)) - 1000000));
        1: write_step(64'($signed($urandom_range(3000, 0)) - 1500));
        default: ;
      endcase
      wait_ns($urandom_range(3000, 200));
    end

    // The target reads back as it advances
    wait_ns(200);
    while (!(state == PPS_ARMED && cycle > next_decision && target - model.phc[95:32] > 300))
    @(posedge clk);
    reg_read(RegPpsTargetLow, low, ignored);
    reg_read(RegPpsTargetHigh, high, ignored);
    if ({high, low} !== target) fail($sformatf("target reads %0d, model %0d", {high, low}, target));

    // Disable
    write_enable(1'b0);
    wait_ns(3000);

    if (falls < 20) fail($sformatf("only %0d pulses ended", falls));
    $display("time_pps: %0d rising and %0d falling edges, %0d cycles high", rises, falls,
             cycles_high);
    pass();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
