// Simple dual-port RAM, one registered read port and one write port. With
// BF_RAM_MACROS defined (synthesis only), an array over MacroMinBits is built
// from register file tiles, otherwise from the behavioural model below.
// GROUP_ROWS only decides where the tiled array places the registers of its
// read latency (see bf_ram_tiles), never the timing seen at the ports.
module bf_ram_1r1w #(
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

  // At module level, where the proofs look for it
  logic [WIDTH-1:0] memory[DEPTH];

`ifdef BF_RAM_MACROS
  localparam int MacroMinBits = 4096;
  localparam bit UseTiles = (DEPTH * WIDTH) > MacroMinBits;
`else
  localparam bit UseTiles = 1'b0;
`endif

  if ((READ_LATENCY < 1) || (READ_LATENCY > 4)) begin : g_bad_latency
    $error("bf_ram_1r1w: READ_LATENCY must be 1 to 4");
  end

  if ((GROUP_ROWS != 0) && ((GROUP_ROWS < 2) || ((GROUP_ROWS & (GROUP_ROWS - 1)) != 0))) begin : g_bad_group
    $error("bf_ram_1r1w: GROUP_ROWS must be 0 or a power of two");
  end

  if (UseTiles) begin : g_tiles
    bf_ram_tiles #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY),
        .GROUP_ROWS  (GROUP_ROWS)
    ) u_tiles (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_model
    logic [WIDTH-1:0] read_word;

    // A read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        read_word <= memory[raddr];
      end
    end

    // Plain always, because the simulation model also fills the array from
    // an initial block, which always_ff forbids
    always @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    // The read word holds between reads, so the output registers follow it
    // every cycle and need neither a read flag nor a reset
    if (READ_LATENCY > 1) begin : g_output_register
      logic [WIDTH-1:0] stage_word[READ_LATENCY-1];

      always_ff @(posedge clk) begin
        stage_word[0] <= read_word;
        for (int stage = 1; stage < READ_LATENCY - 1; stage++) begin
          stage_word[stage] <= stage_word[stage-1];
        end
      end

      assign rdata = stage_word[READ_LATENCY-2];
    end else begin : g_direct
      assign rdata = read_word;
    end

`ifndef SYNTHESIS
    // Random contents at start, so that nothing comes to rely on them
    initial begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
          logic [31:0] random_word;
          random_word = $urandom;
          for (int k = 0; k < 32; k++) begin
            if (bit_index + k < WIDTH) begin
              memory[entry][bit_index+k] = random_word[k];
            end
          end
        end
      end
    end
`endif
  end

endmodule
