// Simple dual-port RAM built from ASAP7 register file tiles, for synthesis.
// Narrow words are packed several to a tile line and written through the bit
// mask, wide words span several tiles side by side, and deep arrays stack
// rows of tiles. With GROUP_ROWS set, the rows form groups that each get
// their own copy of the write and read inputs and their own first mux level,
// so that no net crosses the whole array in one cycle.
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

  // Row groups and where the read latency goes. A grouped array registers
  // its inputs per group from READ_LATENCY 3 and its first mux level from
  // READ_LATENCY 2. Whatever latency is left registers the output.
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

  logic [     RowWidth-1:0] write_row;
  logic [TileAddrWidth-1:0] write_line;
  logic [    WordWidth-1:0] write_word;
  logic [     RowWidth-1:0] read_row;
  logic [TileAddrWidth-1:0] read_line;
  logic [    WordWidth-1:0] read_word;

  // Inputs as each group sees them
  logic [       Groups-1:0] group_we;
  logic [  MemberWidth-1:0] group_write_member  [Groups];
  logic [TileAddrWidth-1:0] group_write_line    [Groups];
  logic [    WordWidth-1:0] group_write_word    [Groups];
  logic [        WIDTH-1:0] group_wdata         [Groups];
  logic [       Groups-1:0] group_re;
  logic [  MemberWidth-1:0] group_read_member   [Groups];
  logic [TileAddrWidth-1:0] group_read_line     [Groups];

  // Read select, as the last mux level sees it
  logic                     select_re;
  logic [   GroupWidth-1:0] select_group;
  logic [    WordWidth-1:0] select_word;
  logic [   GroupWidth-1:0] group_held;
  logic [    WordWidth-1:0] word_held;

  logic [  PaddedWidth-1:0] row_rdata           [  Rows];
  logic [  PaddedWidth-1:0] member_line         [Groups];
  logic [  PaddedWidth-1:0] selected_line;
  logic [    WordWidth-1:0] selected_word_index;
  logic [        WIDTH-1:0] selected_word;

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

  // Distribution to the groups
  // Write and read go through the same number of registers, so a read still
  // sees every write issued before it and the old word of a write issued with
  // it, as the behavioural model does.
  for (genvar group = 0; group < Groups; group++) begin : g_issue
    logic                   we_next;
    logic                   re_next;
    logic [MemberWidth-1:0] write_member_next;
    logic [MemberWidth-1:0] read_member_next;

    assign we_next = we && (GroupWidth'(write_row >> MemberWidth) == GroupWidth'(group) || !Grouped);
    assign re_next = re && (GroupWidth'(read_row >> MemberWidth) == GroupWidth'(group) || !Grouped);
    assign write_member_next = MemberWidth'(write_row);
    assign read_member_next = MemberWidth'(read_row);

    // Each group loads only for its own accesses. Besides saving power, the
    // different enables keep synthesis from merging the group copies back
    // into one register.
    if (InputRegister) begin : g_register
      always_ff @(posedge clk) begin
        group_we[group] <= we_next;
        group_re[group] <= re_next;
        if (we_next) begin
          group_write_member[group] <= write_member_next;
          group_write_line[group] <= write_line;
          group_write_word[group] <= write_word;
          group_wdata[group] <= wdata;
        end
        if (re_next) begin
          group_read_member[group] <= read_member_next;
          group_read_line[group]   <= read_line;
        end
      end
    end else begin : g_direct
      assign group_we[group] = we_next;
      assign group_re[group] = re_next;
      assign group_write_member[group] = write_member_next;
      assign group_write_line[group] = write_line;
      assign group_write_word[group] = write_word;
      assign group_wdata[group] = wdata;
      assign group_read_member[group] = read_member_next;
      assign group_read_line[group] = read_line;
    end
  end

  if (InputRegister) begin : g_select_register
    always_ff @(posedge clk) begin
      select_re <= re;
      select_group <= GroupWidth'(read_row >> MemberWidth);
      select_word <= read_word;
    end
  end else begin : g_select_direct
    assign select_re = re;
    assign select_group = GroupWidth'(read_row >> MemberWidth);
    assign select_word = read_word;
  end

  // Tile groups
  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int FirstRow = group * GroupRows;
    localparam int Members = (Rows - FirstRow < GroupRows) ? Rows - FirstRow : GroupRows;

    logic [PaddedWidth-1:0] line_data;
    logic [PaddedWidth-1:0] line_mask;
    logic [MemberWidth-1:0] member_held;

    // Write data and bit mask
    always_comb begin
      line_data = '0;
      line_mask = '0;
      for (int word = 0; word < Fold; word++) begin
        line_data[word*WIDTH+:WIDTH] = group_wdata[group];
        if ((Fold == 1) || (group_write_word[group] == WordWidth'(word))) begin
          line_mask[word*WIDTH+:WIDTH] = '1;
        end
      end
    end

    for (genvar member = 0; member < Members; member++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = group_we[group] && (group_write_member[group] == MemberWidth'(member));
      assign row_re = group_re[group] && (group_read_member[group] == MemberWidth'(member));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        bf_ram_tile #(
            .DEPTH(TileDepth),
            .WIDTH(TileWidth)
        ) u_tile (
            .clk  (clk),
            .we   (row_we),
            .waddr(group_write_line[group]),
            .wdata(line_data[column*TileWidth+:TileWidth]),
            .wmask(line_mask[column*TileWidth+:TileWidth]),
            .re   (row_re),
            .raddr(group_read_line[group]),
            .rdata(row_rdata[FirstRow+member][column*TileWidth+:TileWidth])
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

    always_comb begin
      member_line[group] = row_rdata[FirstRow];
      for (int member = 1; member < Members; member++) begin
        if (member_held == MemberWidth'(member)) begin
          member_line[group] = row_rdata[FirstRow+member];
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
      word_picked  <= word_held;
    end

    assign selected_line = group_line[group_picked];
    assign selected_word_index = word_picked;
  end else begin : g_whole
    assign selected_line = member_line[group_held];
    assign selected_word_index = word_held;
  end

  always_comb begin
    selected_word = selected_line[WIDTH-1:0];
    for (int word = 1; word < Fold; word++) begin
      if (selected_word_index == WordWidth'(word)) begin
        selected_word = selected_line[word*WIDTH+:WIDTH];
      end
    end
  end

  // Output registers
  // The tiles and the held selects keep the word between reads, so these
  // follow the mux every cycle
  if (OutputStages > 0) begin : g_output
    logic [WIDTH-1:0] stage_word[OutputStages];

    always_ff @(posedge clk) begin
      stage_word[0] <= selected_word;
      for (int stage = 1; stage < OutputStages; stage++) begin
        stage_word[stage] <= stage_word[stage-1];
      end
    end

    assign rdata = stage_word[OutputStages-1];
  end else begin : g_direct
    assign rdata = selected_word;
  end

endmodule
