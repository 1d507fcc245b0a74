// Gate-level testbench of the synthesized bf_bridge, for Icarus
`timescale 1ns / 1fs

module tb_gl;

  localparam int Ports = 8;
  localparam int ResetCycles = 32;
  localparam int CheckCoreCycles = 3000;
  localparam int CheckPortCycles = CheckCoreCycles / 2;
  localparam int WatchdogCycles = 200_000;
  localparam int InitPolls = 2000;
  localparam realtime CoreHalf = 1.6;
  localparam realtime PortHalf = 3.2;

  localparam logic [63:0] IdleData = {8{8'h07}};
  localparam logic [7:0] IdleCtrl = 8'hFF;
  localparam logic [7:0] XgmiiStart = 8'hFB;
  localparam logic [7:0] XgmiiTerminate = 8'hFD;

  // Registers used here
  localparam logic [19:0] RegId = 20'h0_0000;
  localparam logic [19:0] RegInitStatus = 20'h0_0010;
  localparam logic [19:0] RegTableData = 20'h0_0100;
  localparam logic [19:0] RegTableCmd = 20'h0_0140;
  localparam logic [19:0] RegTableStatus = 20'h0_0144;
  localparam logic [31:0] IdValue = 32'h4246_5453;
  localparam int TableVlan = 4;

  logic clk_core = 1'b0;
  logic rst_core = 1'b1;
  logic [Ports-1:0] xgmii_rx_clk = '0;
  logic [Ports-1:0] xgmii_rx_rst = '1;
  logic [Ports*64-1:0] xgmii_rxd = {Ports{IdleData}};
  logic [Ports*8-1:0] xgmii_rxc = {Ports{IdleCtrl}};
  logic [Ports-1:0] xgmii_tx_clk = '0;
  logic [Ports-1:0] xgmii_tx_rst = '1;
  wire [Ports-1:0][63:0] xgmii_txd;
  wire [Ports-1:0][7:0] xgmii_txc;
  logic [63:0] s_axis_tdata = '0;
  logic [7:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  wire [63:0] m_axis_tdata;
  wire [7:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  logic m_axis_tready = 1'b1;
  logic [19:0] s_axil_awaddr = '0;
  logic s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [19:0] s_axil_araddr = '0;
  logic s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  wire irq;
  wire pps_out;

  bf_bridge u_dut (
      .clk_core      (clk_core),
      .rst_core      (rst_core),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst  (xgmii_rx_rst),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst  (xgmii_tx_rst),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tkeep  (s_axis_tkeep),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .pps_out       (pps_out)
  );

  // Clocks
  // Every XGMII clock gets its own phase and an offset of up to 87.5 ppm
  always #(CoreHalf) clk_core = ~clk_core;

  for (genvar p = 0; p < Ports; p++) begin : g_clock
    localparam realtime Offset = 25.0e-6 * (p - 3.5);
    initial begin
      #(0.37 * p + 0.11);
      forever #(PortHalf * (1.0 + Offset)) xgmii_rx_clk[p] = ~xgmii_rx_clk[p];
    end
    initial begin
      #(0.41 * p + 0.23);
      forever #(PortHalf * (1.0 - Offset)) xgmii_tx_clk[p] = ~xgmii_tx_clk[p];
    end
  end

  // Results
  int errors = 0;
  int core_cycle = 0;
  string phase = "reset";

  task automatic fail(input string message);
    if (errors == 0) $display("FAIL gl %s: %s at %0.1f ns", phase, message, $realtime);
    errors++;
  endtask

  always @(posedge clk_core) begin
    core_cycle <= core_cycle + 1;
    if (core_cycle == WatchdogCycles) begin
      fail($sformatf("watchdog after %0d core cycles", WatchdogCycles));
      $finish;
    end
  end

  // Resets
  // Each reset is held for ResetCycles edges of its own clock and released
  // just after an edge, as a synchronous reset would be
  logic core_released = 1'b0;
  logic [Ports-1:0] rx_released = '0;
  logic [Ports-1:0] tx_released = '0;

  initial begin
    repeat (ResetCycles) @(posedge clk_core);
    #0.4 rst_core = 1'b0;
    core_released = 1'b1;
  end

  for (genvar p = 0; p < Ports; p++) begin : g_reset
    initial begin
      repeat (ResetCycles) @(posedge xgmii_rx_clk[p]);
      #0.4 xgmii_rx_rst[p] = 1'b0;
      rx_released[p] = 1'b1;
    end
    initial begin
      repeat (ResetCycles) @(posedge xgmii_tx_clk[p]);
      #0.4 xgmii_tx_rst[p] = 1'b0;
      tx_released[p] = 1'b1;
    end
  end

  // Reset check
  // Outputs are sampled at the falling edge of their clock, where the
  // zero-delay netlist has settled
  int core_checked = 0;
  int port_checked[Ports];
  bit reset_window = 1'b1;

  always @(negedge clk_core) begin
    if (core_released && reset_window && core_checked < CheckCoreCycles) begin
      core_checked <= core_checked + 1;
      if ($isunknown(s_axis_tready)) fail("s_axis_tready unknown");
      if ($isunknown(m_axis_tvalid)) fail("m_axis_tvalid unknown");
      if ($isunknown(s_axil_awready)) fail("s_axil_awready unknown");
      if ($isunknown(s_axil_wready)) fail("s_axil_wready unknown");
      if ($isunknown(s_axil_arready)) fail("s_axil_arready unknown");
      if (s_axil_bvalid !== 1'b0)
        fail($sformatf("s_axil_bvalid is %b without a request", s_axil_bvalid));
      if (s_axil_rvalid !== 1'b0)
        fail($sformatf("s_axil_rvalid is %b without a request", s_axil_rvalid));
      if ($isunknown(irq)) fail("irq unknown");
      if ($isunknown(pps_out)) fail("pps_out unknown");
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_idle_check
    initial port_checked[p] = 0;
    always @(negedge xgmii_tx_clk[p]) begin
      if (tx_released[p] && reset_window && port_checked[p] < CheckPortCycles) begin
        port_checked[p] <= port_checked[p] + 1;
        if ($isunknown(xgmii_txc[p]))
          fail($sformatf("xgmii_txc[%0d] unknown (%b)", p, xgmii_txc[p]));
        else if ($isunknown(xgmii_txd[p])) fail($sformatf("xgmii_txd[%0d] unknown", p));
        else if (xgmii_txc[p] !== IdleCtrl || xgmii_txd[p] !== IdleData) begin
          fail($sformatf("port %0d not idle (txc %h txd %h)", p, xgmii_txc[p], xgmii_txd[p]));
        end
      end
    end
  end

  // Host register access
  // Inputs change 0.4 ns after a rising edge and outputs are sampled at the
  // falling edge, so a handshake seen there completes at the next rising edge
  task automatic core_step();
    @(posedge clk_core);
    #0.4;
  endtask

  task automatic reg_write(input logic [19:0] address, input logic [31:0] data);
    bit address_done = 0;
    bit data_done = 0;
    bit address_taken;
    bit data_taken;
    core_step();
    s_axil_awaddr  = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    while (!(address_done && data_done)) begin
      @(negedge clk_core);
      address_taken = s_axil_awvalid && s_axil_awready === 1'b1;
      data_taken = s_axil_wvalid && s_axil_wready === 1'b1;
      core_step();
      if (address_taken) begin
        s_axil_awvalid = 1'b0;
        address_done   = 1;
      end
      if (data_taken) begin
        s_axil_wvalid = 1'b0;
        data_done = 1;
      end
    end
    s_axil_bready = 1'b1;
    @(negedge clk_core);
    while (s_axil_bvalid !== 1'b1) @(negedge clk_core);
    if (s_axil_bresp !== 2'b00) fail($sformatf("write of %h answered %b", address, s_axil_bresp));
    core_step();
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(input logic [19:0] address, output logic [31:0] data);
    core_step();
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    @(negedge clk_core);
    while (s_axil_arready !== 1'b1) @(negedge clk_core);
    core_step();
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    @(negedge clk_core);
    while (s_axil_rvalid !== 1'b1) @(negedge clk_core);
    data = s_axil_rdata;
    if (s_axil_rresp !== 2'b00) fail($sformatf("read of %h answered %b", address, s_axil_rresp));
    core_step();
    s_axil_rready = 1'b0;
  endtask

  // Frames
  // Every frame goes from port 0 to the seven others, so one list of sent
  // frames is the expectation of every egress port
  localparam int FrameCount = 8;
  localparam int MaxFrame = 1518;

  logic [7:0] sent[FrameCount][MaxFrame];
  int sent_length[FrameCount];
  int sent_count = 0;
  int next_expected[Ports];

  // Ethernet CRC-32, bit by bit, independent of the design's table form
  function automatic logic [31:0] crc_step(input logic [31:0] crc, input logic [7:0] data);
    crc = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic int frame_length(input int serial);
    case (serial)
      0: return 64;
      1: return 65;
      2: return 127;
      3: return 300;
      4: return 1518;
      5: return 64;
      6: return 1000;
      default: return 71;
    endcase
  endfunction

  // Destination 02:00:00:00:00:99 is never learned, so the frame floods
  task automatic make_frame(input int serial);
    logic [95:0] addresses = {48'h0200_0000_0099, 48'h0200_0000_0010};
    logic [31:0] crc = 32'hFFFF_FFFF;
    int length = frame_length(serial);
    for (int k = 0; k < 12; k++) sent[serial][k] = addresses[95-8*k-:8];
    sent[serial][12] = 8'h88;
    sent[serial][13] = 8'hB5;
    sent[serial][14] = 8'(serial);
    for (int k = 15; k < length - 4; k++) sent[serial][k] = 8'($urandom);
    for (int k = 0; k < length - 4; k++) crc = crc_step(crc, sent[serial][k]);
    crc = ~crc;
    for (int k = 0; k < 4; k++) sent[serial][length-4+k] = crc[8*k+:8];
    sent_length[serial] = length;
  endtask

  // Start on lane 0, preamble, frame with FCS, terminate, then idle to the
  // end of the word and at least 12 idle bytes in all
  task automatic send_frame(input int port, input int serial);
    int length = sent_length[serial];
    int total = length + 9;
    int position;
    logic [63:0] word_data;
    logic [7:0] word_ctrl;
    while (total % 8 != 0 || total < length + 8 + 12) total++;
    for (int word = 0; word < total / 8; word++) begin
      for (int lane = 0; lane < 8; lane++) begin
        position = 8 * word + lane;
        if (position == 0) begin
          word_data[8*lane+:8] = XgmiiStart;
          word_ctrl[lane] = 1'b1;
        end else if (position < 8) begin
          word_data[8*lane+:8] = position == 7 ? 8'hD5 : 8'h55;
          word_ctrl[lane] = 1'b0;
        end else if (position < length + 8) begin
          word_data[8*lane+:8] = sent[serial][position-8];
          word_ctrl[lane] = 1'b0;
        end else begin
          word_data[8*lane+:8] = position == length + 8 ? XgmiiTerminate : 8'h07;
          word_ctrl[lane] = 1'b1;
        end
      end
      @(posedge xgmii_rx_clk[port]);
      #0.4;
      xgmii_rxd[64*port+:64] = word_data;
      xgmii_rxc[8*port+:8]   = word_ctrl;
    end
    @(posedge xgmii_rx_clk[port]);
    #0.4;
    xgmii_rxd[64*port+:64] = IdleData;
    xgmii_rxc[8*port+:8]   = IdleCtrl;
  endtask

  // Egress scoreboard
  // A frame starts with a start character on lane 0 or 4 and the seven
  // preamble bytes after it are skipped
  for (genvar p = 0; p < Ports; p++) begin : g_monitor
    logic [7:0] frame[MaxFrame+8];
    int length = 0;
    int skip = 0;
    bit in_frame = 0;
    logic [7:0] data;
    logic ctrl;

    initial next_expected[p] = 0;

    task automatic frame_done();
      logic [31:0] crc = 32'hFFFF_FFFF;
      int serial = next_expected[p];
      int mismatch = -1;
      next_expected[p]++;
      if (length < 64 || length > MaxFrame) begin
        fail($sformatf("port %0d sent a frame of %0d bytes", p, length));
        return;
      end
      for (int k = 0; k < length - 4; k++) crc = crc_step(crc, frame[k]);
      crc = ~crc;
      if (crc !== {frame[length-1], frame[length-2], frame[length-3], frame[length-4]}) begin
        fail($sformatf("port %0d sent a bad FCS", p));
      end
      if (serial >= sent_count) begin
        fail($sformatf("port %0d sent an unexpected frame of %0d bytes", p, length));
        return;
      end
      for (int k = length - 1; k >= 0; k--) if (frame[k] !== sent[serial][k]) mismatch = k;
      if (length != sent_length[serial]) begin
        fail($sformatf(
             "port %0d sent %0d bytes for frame %0d of %0d bytes",
             p,
             length,
             serial,
             sent_length[serial]
             ));
      end else if (mismatch >= 0) begin
        fail($sformatf("port %0d frame %0d differs from byte %0d", p, serial, mismatch));
      end
    endtask

    always @(negedge xgmii_tx_clk[p]) begin
      if (tx_released[p] && !reset_window) begin
        for (int lane = 0; lane < 8; lane++) begin
          data = xgmii_txd[p][8*lane+:8];
          ctrl = xgmii_txc[p][lane];
          if ($isunknown({ctrl, data})) begin
            fail($sformatf("port %0d lane %0d unknown", p, lane));
          end else if (skip > 0) begin
            skip--;
          end else if (in_frame && !ctrl) begin
            if (length < MaxFrame + 8) frame[length] = data;
            length++;
          end else if (in_frame && data == XgmiiTerminate) begin
            in_frame = 0;
            frame_done();
          end else if (in_frame) begin
            fail($sformatf("port %0d ended a frame with control %h", p, data));
            in_frame = 0;
          end else if (ctrl && data == XgmiiStart && (lane == 0 || lane == 4)) begin
            in_frame = 1;
            length = 0;
            skip = 7;
          end else if (!(ctrl && data == 8'h07)) begin
            fail($sformatf("port %0d sent %h (control %b) between frames", p, data, ctrl));
          end
        end
      end
    end
  end

  // Main path
  // VLAN 1 holds the eight ports untagged, with FID 1 and learning on, and
  // every port keeps its reset PVID of 1
  task automatic main_path();
    logic [31:0] value;
    logic [31:0] vlan_entry;
    int polls = 0;
    int pending;

    reg_read(RegId, value);
    if (value !== IdValue) fail($sformatf("ID reads %h", value));
    do begin
      reg_read(RegInitStatus, value);
      polls++;
    end while (value[0] !== 1'b0 && polls < InitPolls);
    if (value[0] !== 1'b0) fail($sformatf("initialization still busy after %0d polls", polls));

    vlan_entry = 32'h0;
    vlan_entry[8:0] = 9'h0FF;
    vlan_entry[16:9] = 8'hFF;
    vlan_entry[28:17] = 12'd1;
    vlan_entry[29] = 1'b1;
    vlan_entry[31] = 1'b1;
    reg_write(RegTableData, vlan_entry);
    for (int k = 1; k < 12; k++) reg_write(RegTableData + 20'(4 * k), 32'h0);
    reg_write(RegTableCmd, {1'b1, 6'd0, 1'b1, 3'd0, 5'(TableVlan), 16'd1});
    polls = 0;
    do begin
      reg_read(RegTableStatus, value);
      polls++;
    end while (value[0] !== 1'b0 && polls < InitPolls);
    if (value[2:0] !== 3'b010) fail($sformatf("VLAN write ended with status %b", value[2:0]));

    for (int serial = 0; serial < FrameCount; serial++) begin
      make_frame(serial);
      sent_count++;
      send_frame(0, serial);
    end

    // Drain
    for (int wait_cycles = 0; wait_cycles < 20000; wait_cycles++) begin
      pending = 0;
      for (int p = 1; p < Ports; p++) pending += sent_count - next_expected[p];
      if (pending == 0) break;
      @(posedge clk_core);
    end
    repeat (500) @(posedge clk_core);
    for (int p = 1; p < Ports; p++) begin
      if (next_expected[p] != sent_count) begin
        fail($sformatf("port %0d sent %0d of %0d frames", p, next_expected[p], sent_count));
      end
    end
    if (next_expected[0] != 0) fail("port 0 sent its own frames back");
    $display(
        "main path: %0d frames sent on port 0, frames out of ports 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
        sent_count, next_expected[0], next_expected[1], next_expected[2], next_expected[3],
        next_expected[4], next_expected[5], next_expected[6], next_expected[7]);
  endtask

  // Sequence
  initial begin
    int done;
    bit frames;
    frames = $test$plusargs("frames");
    do begin
      @(posedge clk_core);
      done = core_checked >= CheckCoreCycles;
      for (int p = 0; p < Ports; p++) done = done && port_checked[p] >= CheckPortCycles;
    end while (!done);
    if (errors == 0) begin
      $display(
          "PASS gl reset: %0d core cycles and %0d cycles of every XGMII clock checked after %0d reset cycles",
          CheckCoreCycles, CheckPortCycles, ResetCycles);
    end else begin
      $display("FAIL gl reset: %0d errors", errors);
    end

    if (frames && errors == 0) begin
      phase = "main path";
      reset_window = 0;
      main_path();
      if (errors == 0) $display("PASS gl main path");
      else $display("FAIL gl main path: %0d errors", errors);
    end
    $finish;
  end

endmodule
