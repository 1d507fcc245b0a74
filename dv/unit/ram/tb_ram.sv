// Random read and write test of bf_ram_1r1w and bf_ram_1p against array models
module tb_ram;

  localparam string TestName = "ram";
  localparam int Cycles = 40000;
  localparam int WatchdogCycles = Cycles + 1000;

  // Odd sizes on purpose, to cover a non-power-of-two depth and a width
  // that is not a multiple of 32
  localparam int DualDepth = 48;
  localparam int DualWidth = 45;
  localparam int SingleDepth = 32;
  localparam int SingleWidth = 16;
  localparam int DeepLatency = 4;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  // Dual-port RAM
  logic                         dual_we;
  logic [$clog2(DualDepth)-1:0] dual_waddr;
  logic [        DualWidth-1:0] dual_wdata;
  logic                         dual_re;
  logic [$clog2(DualDepth)-1:0] dual_raddr;
  logic [        DualWidth-1:0] dual_rdata;

  bf_ram_1r1w #(
      .DEPTH(DualDepth),
      .WIDTH(DualWidth)
  ) u_dual (
      .clk  (clk),
      .we   (dual_we),
      .waddr(dual_waddr),
      .wdata(dual_wdata),
      .re   (dual_re),
      .raddr(dual_raddr),
      .rdata(dual_rdata)
  );

  // The same dual-port traffic on the longest read latency
  logic [DualWidth-1:0] deep_rdata;

  bf_ram_1r1w #(
      .DEPTH       (DualDepth),
      .WIDTH       (DualWidth),
      .READ_LATENCY(DeepLatency)
  ) u_deep (
      .clk  (clk),
      .we   (dual_we),
      .waddr(dual_waddr),
      .wdata(dual_wdata),
      .re   (dual_re),
      .raddr(dual_raddr),
      .rdata(deep_rdata)
  );

  // Single-port RAM
  logic                           single_en;
  logic                           single_we;
  logic [$clog2(SingleDepth)-1:0] single_addr;
  logic [        SingleWidth-1:0] single_wdata;
  logic [        SingleWidth-1:0] single_rdata;

  bf_ram_1p #(
      .DEPTH(SingleDepth),
      .WIDTH(SingleWidth)
  ) u_single (
      .clk  (clk),
      .en   (single_en),
      .we   (single_we),
      .addr (single_addr),
      .wdata(single_wdata),
      .rdata(single_rdata)
  );

  // Models
  logic [  DualWidth-1:0] dual_model               [  DualDepth];
  logic                   dual_written             [  DualDepth];
  logic [SingleWidth-1:0] single_model             [SingleDepth];
  logic                   single_written           [SingleDepth];

  int                     dual_checked = 0;
  int                     same_address_checked = 0;
  int                     single_checked = 0;
  int                     deep_checked = 0;

  function automatic logic [DualWidth-1:0] random_dual_word();
    return DualWidth'({$urandom, $urandom});
  endfunction

  initial begin
    logic                   dual_expect_valid;
    logic                   dual_expect_known;
    logic [  DualWidth-1:0] dual_expect;
    logic [  DualWidth-1:0] dual_previous;
    logic                   dual_same;
    logic                   single_expect_valid;
    logic                   single_expect_known;
    logic [SingleWidth-1:0] single_expect;
    logic [SingleWidth-1:0] single_previous;
    logic                   deep_valid          [DeepLatency];
    logic                   deep_known          [DeepLatency];
    logic [  DualWidth-1:0] deep_expect         [DeepLatency];
    logic [  DualWidth-1:0] deep_previous;

    void'($urandom(32'd20261220));
    for (int i = 0; i < DualDepth; i++) dual_written[i] = 1'b0;
    for (int i = 0; i < SingleDepth; i++) single_written[i] = 1'b0;

    dual_we = 1'b0;
    dual_re = 1'b0;
    dual_waddr = '0;
    dual_raddr = '0;
    dual_wdata = '0;
    single_en = 1'b0;
    single_we = 1'b0;
    single_addr = '0;
    single_wdata = '0;
    // The output registers start with no read behind them, so nothing is
    // checked until the first read has come through
    for (int i = 0; i < DeepLatency; i++) begin
      deep_valid[i]  = 1'b1;
      deep_known[i]  = 1'b0;
      deep_expect[i] = '0;
    end
    repeat (2) @(posedge clk);

    for (int step = 0; step < Cycles; step++) begin
      @(negedge clk);
      dual_previous = dual_rdata;
      single_previous = single_rdata;
      deep_previous = deep_rdata;

      // Dual-port stimulus, a third of the cycles on one address
      dual_we = ($urandom % 4) != 0;
      dual_re = ($urandom % 4) != 0;
      dual_waddr = $clog2(DualDepth)'($urandom % DualDepth);
      dual_raddr = $clog2(DualDepth)'($urandom % DualDepth);
      dual_same = ($urandom % 3) == 0;
      if (dual_same) dual_raddr = dual_waddr;
      dual_wdata = random_dual_word();
      dual_expect_valid = dual_re;
      dual_expect_known = dual_re && dual_written[dual_raddr];
      dual_expect = dual_model[dual_raddr];
      for (int i = DeepLatency - 1; i > 0; i--) begin
        deep_valid[i]  = deep_valid[i-1];
        deep_known[i]  = deep_known[i-1];
        deep_expect[i] = deep_expect[i-1];
      end
      deep_valid[0] = dual_expect_valid;
      deep_known[0] = dual_expect_known;
      deep_expect[0] = dual_expect;

      // Single-port stimulus
      single_en = ($urandom % 5) != 0;
      single_we = ($urandom % 2) != 0;
      single_addr = $clog2(SingleDepth)'($urandom % SingleDepth);
      single_wdata = SingleWidth'($urandom);
      single_expect_valid = single_en && !single_we;
      single_expect_known = single_expect_valid && single_written[single_addr];
      single_expect = single_model[single_addr];

      @(posedge clk);
      #1;

      // Dual-port check, old contents on a same-address read
      if (!dual_expect_valid) begin
        if (dual_rdata !== dual_previous)
          fail($sformatf("1r1w rdata changed without re at cycle %0d", step));
      end else if (dual_expect_known) begin
        if (dual_rdata !== dual_expect) begin
          fail($sformatf(
               "1r1w read of %0d gave %h, expected %h", dual_raddr, dual_rdata, dual_expect));
        end
        dual_checked++;
        if (dual_we && (dual_waddr == dual_raddr)) same_address_checked++;
      end
      // Longest latency, the read issued DeepLatency - 1 cycles ago
      if (!deep_valid[DeepLatency-1]) begin
        if (deep_rdata !== deep_previous)
          fail($sformatf("1r1w latency %0d rdata changed without re at cycle %0d", DeepLatency, step
               ));
      end else if (deep_known[DeepLatency-1]) begin
        if (deep_rdata !== deep_expect[DeepLatency-1]) begin
          fail($sformatf(
               "1r1w latency %0d read gave %h, expected %h",
               DeepLatency,
               deep_rdata,
               deep_expect[DeepLatency-1]
               ));
        end
        deep_checked++;
      end

      if (dual_we) begin
        dual_model[dual_waddr]   = dual_wdata;
        dual_written[dual_waddr] = 1'b1;
      end

      // Single-port check, rdata untouched by a write
      if (!single_expect_valid) begin
        if (single_rdata !== single_previous)
          fail($sformatf("1p rdata changed without a read at cycle %0d", step));
      end else if (single_expect_known) begin
        if (single_rdata !== single_expect) begin
          fail($sformatf(
               "1p read of %0d gave %h, expected %h", single_addr, single_rdata, single_expect));
        end
        single_checked++;
      end
      if (single_en && single_we) begin
        single_model[single_addr]   = single_wdata;
        single_written[single_addr] = 1'b1;
      end
    end

    if (dual_checked < Cycles / 4 || same_address_checked < Cycles / 20 ||
        single_checked < Cycles / 10 || deep_checked < Cycles / 4) begin
      fail($sformatf(
           "too few checked reads (%0d, %0d same address, %0d single port, %0d latency %0d)",
           dual_checked,
           same_address_checked,
           single_checked,
           deep_checked,
           DeepLatency
           ));
    end
    $display(
        "ram: %0d 1r1w reads checked (%0d with a write to the same address), %0d at latency %0d, %0d 1p reads checked",
        dual_checked, same_address_checked, deep_checked, DeepLatency, single_checked);
    pass();
  end

endmodule
