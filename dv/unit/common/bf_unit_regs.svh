// Register access on bf_reg_if, after clk, regs and RegWindow

task automatic reg_access(input bit write, input logic [15:0] offset, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
  @(negedge clk);
  regs.req = 1'b1;
  regs.we = write;
  regs.addr = {RegWindow, offset};
  regs.wdata = wdata;
  regs.wstrb = 4'hF;
  do @(posedge clk); while (!regs.ack);
  rdata = regs.rdata;
  err   = regs.err;
  @(negedge clk);
  regs.req = 1'b0;
endtask

task automatic reg_write(input logic [15:0] offset, input logic [31:0] wdata, output logic err);
  // A write returns no read data
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_access(1'b1, offset, wdata, rdata, err);
endtask
