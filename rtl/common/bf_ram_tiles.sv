// Simple dual-port RAM built from ASAP7 register file tiles, for synthesis.
// Narrow words are packed several to a tile line and written through the bit
// mask, wide words span several tiles side by side, and deep arrays stack
// rows of tiles. The read mux across rows sits behind the tile outputs.
// READ_LATENCY 2 registers its output, or, with GROUP_ROWS set, registers a
// first mux level of GROUP_ROWS rows each and leaves the mux across the
// groups to the next cycle.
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

  // Registered row groups, a power of two rows each
  localparam bit SplitMux = (READ_LATENCY == 2) && (GROUP_ROWS > 1) && (Rows > GROUP_ROWS);
  localparam int GroupRows = SplitMux ? GROUP_ROWS : Rows;
  localparam int GroupRowWidth = (GroupRows > 1) ? $clog2(GroupRows) : 1;
  localparam int Groups = (Rows + GroupRows - 1) / GroupRows;
  localparam int GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;

  logic [     RowWidth-1:0] write_row;
  logic [TileAddrWidth-1:0] write_line;
  logic [    WordWidth-1:0] write_word;
  logic [     RowWidth-1:0] read_row;
  logic [TileAddrWidth-1:0] read_line;
  logic [    WordWidth-1:0] read_word;
  logic [  PaddedWidth-1:0] line_data;
  logic [  PaddedWidth-1:0] line_mask;
  logic [  PaddedWidth-1:0] row_rdata           [Rows];
  logic [     RowWidth-1:0] read_row_held;
  logic [    WordWidth-1:0] read_word_held;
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

  // Write data and bit mask
  always_comb begin
    line_data = '0;
    line_mask = '0;
    for (int word = 0; word < Fold; word++) begin
      line_data[word*WIDTH+:WIDTH] = wdata;
      if ((Fold == 1) || (write_word == WordWidth'(word))) begin
        line_mask[word*WIDTH+:WIDTH] = '1;
      end
    end
  end

  // Tile array
  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic row_we;
    logic row_re;

    assign row_we = we && (write_row == RowWidth'(row));
    assign row_re = re && (read_row == RowWidth'(row));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      bf_ram_tile #(
          .DEPTH(TileDepth),
          .WIDTH(TileWidth)
      ) u_tile (
          .clk  (clk),
          .we   (row_we),
          .waddr(write_line),
          .wdata(line_data[column*TileWidth+:TileWidth]),
          .wmask(line_mask[column*TileWidth+:TileWidth]),
          .re   (row_re),
          .raddr(read_line),
          .rdata(row_rdata[row][column*TileWidth+:TileWidth])
      );
    end
  end

  // Read select
  // Held with the tile outputs, so that rdata keeps its word while re is low
  always_ff @(posedge clk) begin
    if (re) begin
      read_row_held  <= read_row;
      read_word_held <= read_word;
    end
  end

  if (SplitMux) begin : g_split
    logic [PaddedWidth-1:0] group_line[Groups];
    logic [GroupWidth-1:0] group_held;
    logic [WordWidth-1:0] group_word_held;

    if ((1 << GroupRowWidth) != GroupRows) begin : g_bad_group
      $error("bf_ram_tiles: GROUP_ROWS must be a power of two");
    end

    // First mux level, one register per group
    for (genvar group = 0; group < Groups; group++) begin : g_group
      localparam int FirstRow = group * GroupRows;
      localparam int Members = (Rows - FirstRow < GroupRows) ? Rows - FirstRow : GroupRows;

      logic [PaddedWidth-1:0] member_line;

      always_comb begin
        member_line = row_rdata[FirstRow];
        for (int member = 1; member < Members; member++) begin
          if (read_row_held[GroupRowWidth-1:0] == GroupRowWidth'(member)) begin
            member_line = row_rdata[FirstRow+member];
          end
        end
      end

      always_ff @(posedge clk) begin
        group_line[group] <= member_line;
      end
    end

    // Selects follow the held row every cycle, like the group registers
    always_ff @(posedge clk) begin
      group_held <= GroupWidth'(read_row_held >> GroupRowWidth);
      group_word_held <= read_word_held;
    end

    assign selected_line = group_line[group_held];
    assign selected_word_index = group_word_held;
  end else begin : g_whole
    assign selected_line = row_rdata[read_row_held];
    assign selected_word_index = read_word_held;
  end

  always_comb begin
    selected_word = selected_line[WIDTH-1:0];
    for (int word = 1; word < Fold; word++) begin
      if (selected_word_index == WordWidth'(word)) begin
        selected_word = selected_line[word*WIDTH+:WIDTH];
      end
    end
  end

  // The tiles and the held select keep the word between reads, so the
  // output register follows the mux every cycle
  if ((READ_LATENCY == 2) && !SplitMux) begin : g_output_register
    always_ff @(posedge clk) begin
      rdata <= selected_word;
    end
  end else begin : g_direct
    assign rdata = selected_word;
  end

endmodule
