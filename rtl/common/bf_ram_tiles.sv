// Simple dual-port RAM built from ASAP7 register file tiles, for synthesis.
// Narrow words are packed several to a tile line and written through the bit
// mask, wide words span several tiles side by side, and deep arrays stack
// rows of tiles. We send the write through two registers, one copy per write
// group of rows and then one per row, and a read that would miss one of those
// pending writes takes the word from the write pipeline, so the ports keep
// the timing of the behavioural model. With GROUP_ROWS set, the rows also
// form read groups with their own read inputs and first mux level.
module bf_ram_tiles #(
    parameter int DEPTH        = 1024,
    parameter int WIDTH        = 32,
    parameter int READ_LATENCY = 1,
    parameter int GROUP_ROWS   = 0
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int AddrWidth = $clog2(DEPTH);

  // Tile choice
  // Words per line is a power of two, so that the word index is a slice of
  // the address. A shallow array takes the 32-line tile if it fits there.
  localparam int WideTileWidth = 64;
  localparam int WideFoldLog2 = (WIDTH > WideTileWidth / 2) ? 0 : $clog2(
      WideTileWidth / WIDTH + 1
  ) - 1;
  localparam int WideLines = (DEPTH + (1 << WideFoldLog2) - 1) >> WideFoldLog2;
  localparam int TileDepth = (WideLines >= 128) ? 128 : (WideLines > 32) ? 64 : 32;
  localparam int TileWidth = (TileDepth == 32) ? 46 : WideTileWidth;
  localparam int FoldLog2 = (WIDTH > TileWidth / 2) ? 0 : $clog2(TileWidth / WIDTH + 1) - 1;
  localparam int Fold = 1 << FoldLog2;
  localparam int LineWidth = WIDTH * Fold;
  localparam int Lines = (DEPTH + Fold - 1) >> FoldLog2;
  localparam int TileAddrWidth = $clog2(TileDepth);
  localparam int Rows = (Lines + TileDepth - 1) / TileDepth;
  localparam int Columns = (LineWidth + TileWidth - 1) / TileWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int WordWidth = (Fold > 1) ? FoldLog2 : 1;
  localparam int PaddedWidth = Columns * TileWidth;

  // Read groups and where the read latency goes. A grouped array registers
  // its read inputs per group from READ_LATENCY 3 and its first mux level
  // from READ_LATENCY 2. Whatever latency is left registers the output.
  localparam bit Grouped = (GROUP_ROWS > 1) && (Rows > GROUP_ROWS);
  localparam bit InputRegister = Grouped && (READ_LATENCY >= 3);
  localparam bit SplitMux = Grouped && (READ_LATENCY >= 2);
  localparam int OutputStages = READ_LATENCY - 1 - int'(InputRegister) - int'(SplitMux);
  localparam int GroupRows = Grouped ? GROUP_ROWS : Rows;
  localparam int MemberWidth = (GroupRows > 1) ? $clog2(GroupRows) : 1;
  localparam int Groups = (Rows + GroupRows - 1) / GroupRows;
  localparam int GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;

  if (Grouped && ((1 << MemberWidth) != GroupRows)) begin : g_bad_group
    $error("bf_ram_tiles: GROUP_ROWS must be a power of two");
  end

  // Write distribution
  // A write group has as many rows as keep each data bit at 16 tile pins. The
  // read bypass looks at the write stages that a read issued to the tiles
  // cannot see yet.
  localparam int WriteStages = 2;
  localparam int DataPinsLog2 = 4;
  localparam int WriteGroupLog2 = (FoldLog2 >= DataPinsLog2) ? 0 : DataPinsLog2 - FoldLog2;
  localparam int WriteGroupRows = 1 << WriteGroupLog2;
  localparam int WriteGroups = (Rows + WriteGroupRows - 1) >> WriteGroupLog2;
  localparam int WriteMemberWidth = (WriteGroupLog2 > 0) ? WriteGroupLog2 : 1;
  localparam int IssueStage = int'(InputRegister);

  logic [        RowWidth-1:0] write_row;
  logic [   TileAddrWidth-1:0] write_line;
  logic [       WordWidth-1:0] write_word;
  logic [        RowWidth-1:0] read_row;
  logic [   TileAddrWidth-1:0] read_line;
  logic [       WordWidth-1:0] read_word;

  // Write pipeline, one copy for the bypass
  logic                        pending_we           [WriteStages];
  logic [       AddrWidth-1:0] pending_addr         [WriteStages];
  logic [           WIDTH-1:0] pending_data         [WriteStages];

  // Write pipeline towards the tiles
  logic [     WriteGroups-1:0] write_group_we;
  logic [WriteMemberWidth-1:0] write_group_member   [WriteGroups];
  logic [   TileAddrWidth-1:0] write_group_line     [WriteGroups];
  logic [       WordWidth-1:0] write_group_word     [WriteGroups];
  logic [           WIDTH-1:0] write_group_data     [WriteGroups];
  logic [            Rows-1:0] row_we;
  logic [   TileAddrWidth-1:0] row_write_line       [       Rows];
  logic [            Fold-1:0] row_word_select      [       Rows];

  // Read bypass
  logic [       AddrWidth-1:0] issue_raddr;
  logic                        bypass_hit;
  logic [           WIDTH-1:0] bypass_word;
  logic                        bypass_held;
  logic [           WIDTH-1:0] bypass_word_held;
  logic                        bypass_selected;
  logic [           WIDTH-1:0] bypass_word_selected;

  // Read inputs as each group sees them
  logic [          Groups-1:0] group_re;
  logic [     MemberWidth-1:0] group_read_member    [     Groups];
  logic [   TileAddrWidth-1:0] group_read_line      [     Groups];

  // Read select, as the last mux level sees it
  logic                        select_re;
  logic [      GroupWidth-1:0] select_group;
  logic [       WordWidth-1:0] select_word;
  logic [      GroupWidth-1:0] group_held;
  logic [       WordWidth-1:0] word_held;

  logic [     PaddedWidth-1:0] row_rdata            [       Rows];
  logic [     PaddedWidth-1:0] member_line          [     Groups];
  logic [     PaddedWidth-1:0] selected_line;
  logic [       WordWidth-1:0] selected_word_index;
  logic [           WIDTH-1:0] selected_word;
  logic [           WIDTH-1:0] read_word_out;

  // Address split
  always_comb begin
    logic [AddrWidth+FoldLog2+TileAddrWidth:0] write_line_index;
    logic [AddrWidth+FoldLog2+TileAddrWidth:0] read_line_index;
    write_line_index = (AddrWidth + FoldLog2 + TileAddrWidth + 1)'(waddr) >> FoldLog2;
    read_line_index  = (AddrWidth + FoldLog2 + TileAddrWidth + 1)'(raddr) >> FoldLog2;
    write_line       = write_line_index[TileAddrWidth-1:0];
    read_line        = read_line_index[TileAddrWidth-1:0];
    write_row        = RowWidth'(write_line_index >> TileAddrWidth);
    read_row         = RowWidth'(read_line_index >> TileAddrWidth);
    write_word       = (Fold > 1) ? WordWidth'(waddr) : '0;
    read_word        = (Fold > 1) ? WordWidth'(raddr) : '0;
  end

  // Write stages for the bypass
  // The first stage loads every cycle, so that we does not fan out to an
  // enable on every data bit
  always_ff @(posedge clk) begin
    pending_we[0]   <= we;
    pending_addr[0] <= waddr;
    pending_data[0] <= wdata;
    for (int stage = 1; stage < WriteStages; stage++) begin
      pending_we[stage] <= pending_we[stage-1];
      if (pending_we[stage-1]) begin
        pending_addr[stage] <= pending_addr[stage-1];
        pending_data[stage] <= pending_data[stage-1];
      end
    end
  end

  // Write distribution to groups and rows
  // Each copy loads only for its own group or row. Besides saving power, the
  // different enables keep synthesis from merging the copies back into one
  // register. The data takes its first stage from the bypass copy, because
  // it fans out only at the second.
  for (genvar group = 0; group < WriteGroups; group++) begin : g_write_group
    localparam int FirstRow = group * WriteGroupRows;
    localparam int Members = (Rows - FirstRow < WriteGroupRows) ? Rows - FirstRow : WriteGroupRows;

    logic group_we_next;

    assign group_we_next = we && ((write_row >> WriteGroupLog2) == RowWidth'(group));

    always_ff @(posedge clk) begin
      write_group_we[group] <= group_we_next;
      if (group_we_next) begin
        write_group_member[group] <= WriteMemberWidth'(write_row) & WriteMemberWidth'(WriteGroupRows - 1);
        write_group_line[group] <= write_line;
        write_group_word[group] <= write_word;
      end
      if (write_group_we[group]) begin
        write_group_data[group] <= pending_data[0];
      end
    end

    for (genvar member = 0; member < Members; member++) begin : g_write_row
      logic row_we_next;

      assign row_we_next = write_group_we[group] &&
          (write_group_member[group] == WriteMemberWidth'(member));

      always_ff @(posedge clk) begin
        row_we[FirstRow+member] <= row_we_next;
        if (row_we_next) begin
          row_write_line[FirstRow+member] <= write_group_line[group];
          for (int word = 0; word < Fold; word++) begin
            row_word_select[FirstRow+member][word] <= write_group_word[group] == WordWidth'(word);
          end
        end
      end
    end
  end

  // Read distribution to the groups
  for (genvar group = 0; group < Groups; group++) begin : g_issue
    logic                   re_next;
    logic [MemberWidth-1:0] read_member_next;

    assign re_next = re && (GroupWidth'(read_row >> MemberWidth) == GroupWidth'(group) || !Grouped);
    assign read_member_next = MemberWidth'(read_row);

    // Each group loads only for its own reads, as the write copies do
    if (InputRegister) begin : g_register
      always_ff @(posedge clk) begin
        group_re[group] <= re_next;
        if (re_next) begin
          group_read_member[group] <= read_member_next;
          group_read_line[group]   <= read_line;
        end
      end
    end else begin : g_direct
      assign group_re[group] = re_next;
      assign group_read_member[group] = read_member_next;
      assign group_read_line[group] = read_line;
    end
  end

  if (InputRegister) begin : g_select_register
    always_ff @(posedge clk) begin
      select_re <= re;
      select_group <= GroupWidth'(read_row >> MemberWidth);
      select_word <= read_word;
      if (re) begin
        issue_raddr <= raddr;
      end
    end
  end else begin : g_select_direct
    assign select_re = re;
    assign select_group = GroupWidth'(read_row >> MemberWidth);
    assign select_word = read_word;
    assign issue_raddr = raddr;
  end

  // Read bypass
  // The tiles lack the writes still in the write stages. A read compares its
  // address with the stages it would miss (both, or only the second when its
  // inputs are registered), and the youngest match wins.
  always_comb begin
    bypass_hit  = 1'b0;
    bypass_word = pending_data[WriteStages-1];
    for (int stage = WriteStages - 1; stage >= IssueStage; stage--) begin
      if (pending_we[stage] && (pending_addr[stage] == issue_raddr)) begin
        bypass_hit  = 1'b1;
        bypass_word = pending_data[stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_re) begin
      bypass_held <= bypass_hit;
      bypass_word_held <= bypass_word;
    end
  end

  // Tile groups
  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int FirstRow = group * GroupRows;
    localparam int Members = (Rows - FirstRow < GroupRows) ? Rows - FirstRow : GroupRows;

    logic [MemberWidth-1:0] member_held;

    for (genvar member = 0; member < Members; member++) begin : g_row
      localparam int Row = FirstRow + member;
      localparam int WriteGroup = Row >> WriteGroupLog2;

      logic row_re;
      logic [PaddedWidth-1:0] line_data;
      logic [PaddedWidth-1:0] line_mask;

      assign row_re = group_re[group] && (group_read_member[group] == MemberWidth'(member));

      // Write data and bit mask
      always_comb begin
        line_data = '0;
        line_mask = '0;
        for (int word = 0; word < Fold; word++) begin
          line_data[word*WIDTH+:WIDTH] = write_group_data[WriteGroup];
          line_mask[word*WIDTH+:WIDTH] = {WIDTH{(Fold == 1) || row_word_select[Row][word]}};
        end
      end

      for (genvar column = 0; column < Columns; column++) begin : g_column
        bf_ram_tile #(
            .DEPTH(TileDepth),
            .WIDTH(TileWidth)
        ) u_tile (
            .clk  (clk),
            .we   (row_we[Row]),
            .waddr(row_write_line[Row]),
            .wdata(line_data[column*TileWidth+:TileWidth]),
            .wmask(line_mask[column*TileWidth+:TileWidth]),
            .re   (row_re),
            .raddr(group_read_line[group]),
            .rdata(row_rdata[Row][column*TileWidth+:TileWidth])
        );
      end
    end

    // Held with the tile outputs, so that the group keeps its word while no
    // read reaches it
    always_ff @(posedge clk) begin
      if (group_re[group]) begin
        member_held <= group_read_member[group];
      end
    end

    // Row mux as an AND-OR of one-hot terms. Written as an if-chain it was
    // synthesized as a priority chain as deep as the group has rows.
    always_comb begin
      member_line[group] = '0;
      for (int member = 0; member < Members; member++) begin
        if (member_held == MemberWidth'(member)) begin
          member_line[group] = member_line[group] | row_rdata[FirstRow+member];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_re) begin
      group_held <= select_group;
      word_held  <= select_word;
    end
  end

  // Mux across the groups
  if (SplitMux) begin : g_split
    logic [PaddedWidth-1:0] group_line[Groups];
    logic [GroupWidth-1:0] group_picked;
    logic [WordWidth-1:0] word_picked;

    // First mux level registered, and the selects follow every cycle
    always_ff @(posedge clk) begin
      for (int group = 0; group < Groups; group++) begin
        group_line[group] <= member_line[group];
      end
      group_picked <= group_held;
      word_picked <= word_held;
      bypass_selected <= bypass_held;
      bypass_word_selected <= bypass_word_held;
    end

    assign selected_line = group_line[group_picked];
    assign selected_word_index = word_picked;
  end else begin : g_whole
    assign selected_line = member_line[group_held];
    assign selected_word_index = word_held;
    assign bypass_selected = bypass_held;
    assign bypass_word_selected = bypass_word_held;
  end

  always_comb begin
    selected_word = '0;
    for (int word = 0; word < Fold; word++) begin
      if (selected_word_index == WordWidth'(word)) begin
        selected_word = selected_word | selected_line[word*WIDTH+:WIDTH];
      end
    end
  end

  assign read_word_out = bypass_selected ? bypass_word_selected : selected_word;

  // Output registers
  // The tiles and the held selects keep the word between reads, so these
  // follow the mux every cycle
  if (OutputStages > 0) begin : g_output
    logic [WIDTH-1:0] stage_word[OutputStages];

    always_ff @(posedge clk) begin
      stage_word[0] <= read_word_out;
      for (int stage = 1; stage < OutputStages; stage++) begin
        stage_word[stage] <= stage_word[stage-1];
      end
    end

    assign rdata = stage_word[OutputStages-1];
  end else begin : g_direct
    assign rdata = read_word_out;
  end

endmodule
