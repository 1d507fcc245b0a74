// Partial writes to the buffer registers against a byte merge model
`timescale 1ns / 1ps
module tb_buf_regs;
  import bf_pkg::*;

  localparam string TestName = "buf_regs";
  localparam int Cells = 4096;
  localparam logic [15:0] AddrFree = 16'h0000;
  localparam logic [15:0] AddrHighWater = 16'h0008;
  localparam logic [15:0] AddrCtStart = 16'h0010;
  // Cut-through start threshold of the specification, 1 to 4 cells
  localparam int CtStartMax = 4;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, 100_000)

  logic rst;
  logic reg_req;
  logic reg_we;
  logic [15:0] reg_addr;
  logic [RegDataW-1:0] reg_wdata;
  logic [3:0] reg_wstrb;
  logic reg_ack;
  logic [RegDataW-1:0] reg_rdata;
  logic reg_err;
  logic [CellW:0] cells_in_use;
  logic [CellW:0] cells_high_water;
  logic high_water_clear;
  logic [2:0] ct_start_cells;
  // The drop counter output is not looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  logic cnt_valid;
  logic [5:0] cnt_counter;
  logic [StreamW-1:0] cnt_index;
  logic [15:0] cnt_amount;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_buf_regs #(
      .CELLS(Cells)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .reg_req         (reg_req),
      .reg_we          (reg_we),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_wstrb       (reg_wstrb),
      .reg_ack         (reg_ack),
      .reg_rdata       (reg_rdata),
      .reg_err         (reg_err),
      .cells_in_use    (cells_in_use),
      .cells_high_water(cells_high_water),
      .high_water_clear(high_water_clear),
      .ct_start_cells  (ct_start_cells),
      .no_cell         ('0),
      .cut_short       ('0),
      .tx_discard      ('0),
      .bad_frame       (1'b0),
      .bad_frame_ctx   ('0),
      .cnt_valid       (cnt_valid),
      .cnt_counter     (cnt_counter),
      .cnt_index       (cnt_index),
      .cnt_amount      (cnt_amount)
  );

  int clears;

  always @(posedge clk) begin
    if (!rst && high_water_clear) clears++;
  end

  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  // Bytes that are mostly 0 or a small count, so that many merges land in range
  function automatic logic [31:0] random_word();
    logic [31:0] word;
    for (int b = 0; b < 4; b++) begin
      unique case ($urandom_range(0, 3))
        0, 1: word[8*b+:8] = 8'd0;
        2: word[8*b+:8] = 8'($urandom_range(0, 5));
        default: word[8*b+:8] = 8'($urandom);
      endcase
    end
    return word;
  endfunction

  task automatic access(bit write, logic [15:0] offset, logic [31:0] data, logic [3:0] strobe,
                        output logic [31:0] rdata, output logic error);
    @(negedge clk);
    reg_req = 1'b1;
    reg_we = write;
    reg_addr = offset;
    reg_wdata = data;
    reg_wstrb = strobe;
    // Sampled just after the edge, where the answer of this cycle shows
    do begin
      @(posedge clk);
      #0.1;
    end while (!reg_ack);
    rdata = reg_rdata;
    error = reg_err;
    @(negedge clk);
    reg_req = 1'b0;
    reg_wstrb = 4'hF;
    @(negedge clk);
  endtask

  task automatic write_ct(logic [31:0] data, logic [3:0] strobe, inout logic [31:0] value);
    logic [31:0] rdata;
    logic error;
    logic [31:0] merged;
    bit refused;
    merged = merge_bytes(value, data, strobe);
    refused = merged == 0 || merged > CtStartMax;
    access(1'b1, AddrCtStart, data, strobe, rdata, error);
    if (error !== refused)
      fail($sformatf("CT_START_CELLS 0x%08h with strobes %h onto %0d: err %b, expected %b", data,
                     strobe, value, error, refused));
    if (!refused) value = merged;
    access(1'b0, AddrCtStart, '0, 4'hF, rdata, error);
    if (error || rdata !== value || 32'(ct_start_cells) !== value)
      fail($sformatf("CT_START_CELLS reads %0d and drives %0d, expected %0d", rdata, ct_start_cells,
                     value));
  endtask

  task automatic write_high_water(logic [3:0] strobe);
    logic [31:0] rdata;
    logic error;
    int clears_before;
    clears_before = clears;
    access(1'b1, AddrHighWater, $urandom, strobe, rdata, error);
    if (error) fail($sformatf("HIGH_WATER write with strobes %h refused", strobe));
    if (clears - clears_before != ((strobe != 0) ? 1 : 0))
      fail($sformatf("HIGH_WATER write with strobes %h gave %0d restarts", strobe, clears - clears_before));
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] rdata;
    logic error;
    int accepted;
    int refused_count;

    clears = 0;
    reg_req = 1'b0;
    reg_we = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    reg_wstrb = 4'hF;
    cells_in_use = (CellW + 1)'(123);
    cells_high_water = (CellW + 1)'(456);
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Reset value, then a write of byte 1 alone leaves byte 0
    value = 1;
    access(1'b0, AddrCtStart, '0, 4'hF, rdata, error);
    if (error || rdata !== value) fail($sformatf("CT_START_CELLS resets to %0d", rdata));
    write_ct(32'd3, 4'hF, value);
    write_ct(32'h0000_0002, 4'h2, value);
    if (value != 3) fail("model lost byte 0");

    // Bits above the field in an unstrobed byte do not matter, in a strobed one they refuse
    write_ct(32'hFFFF_FF02, 4'h1, value);
    write_ct(32'h0001_0004, 4'h5, value);
    write_ct(32'h0000_0000, 4'h0, value);

    // Random values and strobes
    accepted = 0;
    refused_count = 0;
    for (int n = 0; n < 400; n++) begin
      logic [31:0] data;
      logic [3:0] strobe;
      logic [31:0] merged;
      data = random_word();
      strobe = 4'($urandom_range(0, 15));
      merged = merge_bytes(value, data, strobe);
      if (merged == 0 || merged > CtStartMax) refused_count++;
      else accepted++;
      write_ct(data, strobe, value);
    end
    if (accepted < 50 || refused_count < 50)
      fail($sformatf("random writes: %0d accepted, %0d refused", accepted, refused_count));

    // HIGH_WATER restarts on a write with any byte strobed, whatever the value
    for (int strobe = 0; strobe < 16; strobe++) write_high_water(4'(strobe));
    access(1'b0, AddrHighWater, '0, 4'hF, rdata, error);
    if (error || rdata !== 32'(cells_high_water)) fail("HIGH_WATER read");

    // Read-only registers refuse every write, and one with no strobes
    access(1'b1, AddrFree, '1, 4'h0, rdata, error);
    if (!error) fail("write without strobes to FREE_CELLS accepted");
    access(1'b0, AddrFree, '0, 4'hF, rdata, error);
    if (error || rdata !== 32'(Cells - 123)) fail($sformatf("FREE_CELLS reads %0d", rdata));

    $display("CT_START_CELLS: %0d writes accepted, %0d refused", accepted, refused_count);
    pass();
  end

endmodule
