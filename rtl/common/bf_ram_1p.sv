// Single-port RAM with registered read. With BF_RAM_MACROS defined
// (synthesis only), an array over MacroMinBits is built from register file
// tiles with both ports on the one address.
module bf_ram_1p #(
    parameter int DEPTH        = 1024,
    parameter int WIDTH        = 32,
    parameter int READ_LATENCY = 1
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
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

  if ((READ_LATENCY < 1) || (READ_LATENCY > 2)) begin : g_bad_latency
    $error("bf_ram_1p: READ_LATENCY must be 1 or 2");
  end

  if (UseTiles) begin : g_tiles
    bf_ram_tiles #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_tiles (
        .clk  (clk),
        .we   (en && we),
        .waddr(addr),
        .wdata(wdata),
        .re   (en && !we),
        .raddr(addr),
        .rdata(rdata)
    );
  end else begin : g_model
    logic [WIDTH-1:0] read_word;

    // A write leaves rdata unchanged
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_word <= memory[addr];
      end
    end

    // Plain always, because the simulation model also fills the array from
    // an initial block, which always_ff forbids
    always @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    // The read word holds between reads, so the output register follows it
    // every cycle and needs neither a read flag nor a reset
    if (READ_LATENCY == 2) begin : g_output_register
      always_ff @(posedge clk) begin
        rdata <= read_word;
      end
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
