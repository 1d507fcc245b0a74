// bf_time with its clock and register commands, after bf_unit_tb.svh

`BF_UNIT_CLOCK(clk, 3.2ns)
`BF_UNIT_WATCHDOG(clk, WatchdogCycles)

logic rst;
logic pps_out;
logic irq;

bf_time_if time_base ();
bf_tsmap_if tsmap ();
bf_txcap_if txcap ();
bf_txts_if txts ();
bf_reg_if regs ();

bf_time dut (
    .clk      (clk),
    .rst      (rst),
    .time_base(time_base),
    .tsmap    (tsmap),
    .txcap    (txcap),
    .txts     (txts),
    .regs     (regs),
    .pps_out  (pps_out),
    .irq      (irq)
);

longint unsigned cycle;
phc_model model;
bit model_running;

// The count moves at the falling edge, so at a rising edge every process
// sees the number of the cycle that just ended.
initial begin
  cycle = 0;
  forever begin
    @(negedge clk);
    cycle++;
  end
end

// Register access, returns the cycle in which ack was seen
task automatic reg_access(input logic we, input logic [15:0] offset, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err,
                          output longint unsigned ack_cycle, input logic [3:0] strobe = 4'hF);
  regs.req   <= 1'b1;
  regs.we    <= we;
  regs.addr  <= {4'(WIN_TIME), offset};
  regs.wdata <= wdata;
  regs.wstrb <= strobe;
  do begin
    @(posedge clk);
  end while (!regs.ack);
  ack_cycle = cycle;
  rdata = regs.rdata;
  err = regs.err;
  regs.req <= 1'b0;
  @(posedge clk);
endtask

task automatic reg_write(input logic [15:0] offset, input logic [31:0] wdata,
                         output longint unsigned ack_cycle);
  logic [31:0] rdata;
  logic err;
  reg_access(1'b1, offset, wdata, rdata, err, ack_cycle);
  if (err) fail($sformatf("write of %h to %h refused", wdata, offset));
endtask

task automatic reg_read(input logic [15:0] offset, output logic [31:0] rdata,
                        output longint unsigned ack_cycle);
  logic err;
  reg_access(1'b0, offset, '0, rdata, err, ack_cycle);
  if (err) fail($sformatf("read of %h refused", offset));
endtask

// Commands, applied to the model in the cycle of their last ack
task automatic write_inc(input logic [3:0] ns, input logic [31:0] frac);
  longint unsigned ack_cycle;
  reg_write(RegIncFrac, frac, ack_cycle);
  reg_write(RegIncNs, 32'(ns), ack_cycle);
  model.write_inc(ack_cycle, ns, frac);
endtask

task automatic write_step(input logic [63:0] delta);
  longint unsigned ack_cycle;
  reg_write(RegStepLow, delta[31:0], ack_cycle);
  reg_write(RegStepHigh, delta[63:32], ack_cycle);
  model.write_step(ack_cycle, delta);
endtask

task automatic write_set(input logic [63:0] ns, input logic [31:0] frac);
  longint unsigned ack_cycle;
  reg_write(RegSetFrac, frac, ack_cycle);
  reg_write(RegSetLow, ns[31:0], ack_cycle);
  reg_write(RegSetHigh, ns[63:32], ack_cycle);
  model.write_set(ack_cycle, ns, frac);
endtask

// Inputs idle, then a reset of five cycles and the given settling time
task automatic reset_unit(input int settle_cycles);
  regs.req = 1'b0;
  regs.we = 1'b0;
  regs.addr = '0;
  regs.wdata = '0;
  regs.wstrb = '0;
  tsmap.req_valid = 1'b0;
  tsmap.req_port = '0;
  tsmap.req_cap = '0;
  txcap.valid = 1'b0;
  txcap.txcap = '0;
  txts.ready = 1'b1;
  rst = 1'b1;
  repeat (5) @(posedge clk);
  rst <= 1'b0;
  repeat (settle_cycles) @(posedge clk);
endtask

// Starts the model in the first cycle out of reset, then advances it
function automatic void step_model();
  if (!rst && !model_running) begin
    model.start(cycle);
    model_running = 1'b1;
  end else if (model_running) begin
    model.advance(cycle);
  end
endfunction
