// Tiled RAM arrays on the register file models against the behavioural RAMs
module tb_ram_tiles;

  localparam int Cycles = 20000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int Shapes = 15;
  localparam int RecentWrites = 3;

  // Shapes cover every tile kind, packed narrow words, several columns, a
  // depth that is not a multiple of the tile, read latencies 1 to 4, and the
  // row groups with registered inputs and first mux level, among them a short
  // last group. Shape 6 is driven as a one-port RAM. Shape 12 has the cell
  // RAM's word and grouping at an eighth of its depth.
  localparam int ShapeDepth[Shapes] = '{
      1024,
      300,
      4096,
      64,
      32,
      2048,
      200,
      2048,
      1500,
      4096,
      2048,
      1500,
      4096,
      300,
      4096
  };
  localparam int ShapeWidth[Shapes] = '{
      9,
      150,
      6,
      100,
      140,
      33,
      40,
      33,
      70,
      6,
      33,
      70,
      527,
      150,
      6
  };
  localparam int ShapeLatency[Shapes] = '{1, 1, 2, 1, 2, 2, 1, 2, 2, 2, 3, 4, 4, 3, 1};
  localparam int ShapeGroupRows[Shapes] = '{0, 0, 0, 0, 0, 0, 0, 4, 8, 2, 4, 8, 16, 0, 2};
  localparam bit ShapeSinglePort[Shapes] = '{0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0};

  logic clk;
  int   cycle;
  int   checked       [Shapes];
  int   same_checked  [Shapes];
  int   recent_checked[Shapes] [1:RecentWrites];
  bit   done          [Shapes];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string reason);
    $display("FAIL ram_tiles: %s", reason);
    $fatal(1);
  endtask

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
    end
  end

  for (genvar shape = 0; shape < Shapes; shape++) begin : g_shape
    localparam int Depth = ShapeDepth[shape];
    localparam int Width = ShapeWidth[shape];
    localparam int Latency = ShapeLatency[shape];
    localparam int GroupRows = ShapeGroupRows[shape];
    localparam int AddrWidth = $clog2(Depth);

    logic                 we;
    logic [AddrWidth-1:0] waddr;
    logic [    Width-1:0] wdata;
    logic                 re;
    logic [AddrWidth-1:0] raddr;
    logic [    Width-1:0] tiled_rdata;
    logic [    Width-1:0] model_rdata;
    logic                 written     [Depth];

    bf_ram_tiles #(
        .DEPTH       (Depth),
        .WIDTH       (Width),
        .READ_LATENCY(Latency),
        .GROUP_ROWS  (GroupRows)
    ) u_tiled (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(tiled_rdata)
    );

    if (ShapeSinglePort[shape]) begin : g_single
      logic en;
      logic single_we;

      assign en = we || re;
      assign single_we = we;

      bf_ram_1p #(
          .DEPTH       (Depth),
          .WIDTH       (Width),
          .READ_LATENCY(Latency)
      ) u_model (
          .clk  (clk),
          .en   (en),
          .we   (single_we),
          .addr (waddr),
          .wdata(wdata),
          .rdata(model_rdata)
      );
    end else begin : g_dual
      bf_ram_1r1w #(
          .DEPTH       (Depth),
          .WIDTH       (Width),
          .READ_LATENCY(Latency)
      ) u_model (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(model_rdata)
      );
    end

    // Random traffic, a third of the dual-port cycles on one address, and a
    // quarter of the reads on a word written one to three cycles before
    initial begin
      logic [    Width-1:0] word;
      logic                 known       [     Latency+1];
      logic                 same        [     Latency+1];
      int                   recent      [     Latency+1];
      logic                 history_we  [RecentWrites+1];
      logic [AddrWidth-1:0] history_addr[RecentWrites+1];
      int                   distance;
      bit                   recent_read;

      void'($urandom(32'd20261220 + shape));
      checked[shape] = 0;
      same_checked[shape] = 0;
      done[shape] = 1'b0;
      for (int i = 0; i < Depth; i++) written[i] = 1'b0;
      for (int i = 0; i <= Latency; i++) begin
        known[i]  = 1'b0;
        same[i]   = 1'b0;
        recent[i] = 0;
      end
      for (int i = 0; i <= RecentWrites; i++) begin
        history_we[i]   = 1'b0;
        history_addr[i] = '0;
      end
      for (int i = 1; i <= RecentWrites; i++) recent_checked[shape][i] = 0;
      we    = 1'b0;
      re    = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      repeat (2) @(posedge clk);

      for (int step = 0; step < Cycles; step++) begin
        @(negedge clk);

        for (int i = Latency; i > 0; i--) begin
          known[i]  = known[i-1];
          same[i]   = same[i-1];
          recent[i] = recent[i-1];
        end
        for (int i = RecentWrites; i > 0; i--) begin
          history_we[i]   = history_we[i-1];
          history_addr[i] = history_addr[i-1];
        end

        // The word seen now was read Latency cycles ago
        if (known[Latency]) begin
          if (tiled_rdata !== model_rdata) begin
            fail($sformatf(
                 "shape %0d (%0d x %0d) step %0d: tiled %h, behavioural %h",
                 shape,
                 Depth,
                 Width,
                 step,
                 tiled_rdata,
                 model_rdata
                 ));
          end
          checked[shape]++;
          if (same[Latency]) same_checked[shape]++;
          if (recent[Latency] > 0) recent_checked[shape][recent[Latency]]++;
        end

        we = ($urandom % 3) != 0;
        re = ($urandom % 4) != 0;
        waddr = AddrWidth'($urandom % Depth);
        raddr = AddrWidth'($urandom % Depth);
        if (!ShapeSinglePort[shape] && (($urandom % 3) == 0)) raddr = waddr;
        distance = 1 + ($urandom % RecentWrites);
        recent_read = (($urandom % 4) == 0) && history_we[distance];
        if (recent_read) begin
          raddr = history_addr[distance];
          re = 1'b1;
        end
        if (ShapeSinglePort[shape]) begin
          if (recent_read) begin
            we = 1'b0;
            waddr = raddr;
          end else begin
            raddr = waddr;
            if (we) re = 1'b0;
          end
        end
        for (int bit_index = 0; bit_index < Width; bit_index++) word[bit_index] = 1'($urandom);
        wdata = word;

        // A word that is not read keeps the last known comparison
        if (re) begin
          known[0]  = written[raddr];
          same[0]   = we && (waddr == raddr);
          recent[0] = 0;
          for (int i = RecentWrites; i > 0; i--) begin
            if (history_we[i] && (history_addr[i] == raddr)) recent[0] = i;
          end
        end else begin
          known[0]  = known[1];
          same[0]   = 1'b0;
          recent[0] = 0;
        end
        if (we) written[waddr] = 1'b1;
        history_we[0]   = we;
        history_addr[0] = waddr;
      end

      done[shape] = 1'b1;
    end
  end

  // Results
  initial begin
    bit all_done;

    do begin
      @(posedge clk);
      all_done = 1'b1;
      for (int shape = 0; shape < Shapes; shape++) all_done &= done[shape];
    end while (!all_done);

    for (int shape = 0; shape < Shapes; shape++) begin
      $display(
          "ram_tiles: shape %0d (%0d x %0d, latency %0d, groups of %0d rows): %0d reads compared, %0d on a word being written",
          shape, ShapeDepth[shape], ShapeWidth[shape], ShapeLatency[shape], ShapeGroupRows[shape],
          checked[shape], same_checked[shape]);
      if (checked[shape] < Cycles / 4)
        fail($sformatf("too few reads compared on shape %0d", shape));
      if (!ShapeSinglePort[shape] && (same_checked[shape] < Cycles / 50)) begin
        fail($sformatf("too few same-address reads on shape %0d", shape));
      end
      for (int i = 1; i <= RecentWrites; i++) begin
        $display("ram_tiles: shape %0d: %0d reads of a word written %0d cycles before", shape,
                 recent_checked[shape][i], i);
        if (recent_checked[shape][i] < Cycles / 100)
          fail($sformatf("too few reads %0d cycles after a write on shape %0d", i, shape));
      end
    end
    $display("PASS ram_tiles");
    $finish;
  end

endmodule
