// Register window and drop counters of the buffer unit
module bf_buf_regs
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int CELLS = CellsMax
) (
    input logic clk,
    input logic rst,

    // Register access
    input logic reg_req,
    input logic reg_we,
    input logic [15:0] reg_addr,
    input logic [RegDataW-1:0] reg_wdata,
    input logic [3:0] reg_wstrb,
    output logic reg_ack,
    output logic [RegDataW-1:0] reg_rdata,
    output logic reg_err,

    input logic [CellW:0] cells_in_use,
    input logic [CellW:0] cells_high_water,
    output logic high_water_clear,
    output logic [2:0] ct_start_cells,

    // Drop events
    input logic [NumCtx-1:0] no_cell,
    input logic [NumCtx-1:0] cut_short,
    input logic [NumEgCtx-1:0] tx_discard,
    input logic bad_frame,
    input ctx_t bad_frame_ctx,

    output logic cnt_valid,
    output logic [5:0] cnt_counter,
    output logic [StreamW-1:0] cnt_index,
    output logic [15:0] cnt_amount
);

  localparam int Sources = 4 * NumDest;
  localparam int AccW = 8;
  localparam logic [15:0] AddrFree = 16'h0000;
  localparam logic [15:0] AddrInUse = 16'h0004;
  localparam logic [15:0] AddrHighWater = 16'h0008;
  localparam logic [15:0] AddrCells = 16'h000C;
  localparam logic [15:0] AddrCtStart = 16'h0010;
  localparam logic [2:0] CtStartMax = 3'd4;

  logic [AccW-1:0] pending[Sources];
  logic [Sources-1:0] pending_any;
  logic [Sources-1:0] pick;
  logic [$clog2(Sources)-1:0] pick_index;
  logic pick_valid;
  logic [1:0] added[Sources];
  logic [15:0] offset;
  logic [RegDataW-1:0] ct_start_current;
  logic [RegDataW-1:0] ct_start_merged;

  // Partial writes keep the bytes not strobed
  assign ct_start_current = RegDataW'(ct_start_cells);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      ct_start_merged[8*b+:8] = reg_wstrb[b] ? reg_wdata[8*b+:8] : ct_start_current[8*b+:8];
    end
  end

  // Registers
  always_ff @(posedge clk) begin
    if (rst) begin
      reg_ack <= 1'b0;
      reg_err <= 1'b0;
      high_water_clear <= 1'b0;
      ct_start_cells <= 3'd1;
    end else begin
      reg_ack <= reg_req && !reg_ack;
      reg_err <= 1'b0;
      high_water_clear <= 1'b0;
      reg_rdata <= '0;
      if (reg_req && !reg_ack) begin
        case (reg_addr)
          AddrFree: begin
            reg_rdata <= RegDataW'((CellW + 1)'(CELLS) - cells_in_use);
            reg_err   <= reg_we;
          end
          AddrInUse: begin
            reg_rdata <= RegDataW'(cells_in_use);
            reg_err   <= reg_we;
          end
          AddrHighWater: begin
            reg_rdata <= RegDataW'(cells_high_water);
            high_water_clear <= reg_we && reg_wstrb != '0;
          end
          AddrCells: begin
            reg_rdata <= RegDataW'(CELLS);
            reg_err   <= reg_we;
          end
          AddrCtStart: begin
            reg_rdata <= RegDataW'(ct_start_cells);
            if (reg_we) begin
              if (ct_start_merged == '0 || ct_start_merged > RegDataW'(CtStartMax)) begin
                reg_err <= 1'b1;
              end else begin
                ct_start_cells <= ct_start_merged[2:0];
              end
            end
          end
          default: reg_err <= 1'b1;
        endcase
      end
    end
  end

  // Drop and truncation events per port and host, sent one per cycle
  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      added[source] = '0;
    end
    for (int port = 0; port < NumPorts; port++) begin
      added[port] = 2'(no_cell[2*port]) + 2'(no_cell[2*port+1]);
      added[NumDest+port] = 2'(tx_discard[2*port]) + 2'(tx_discard[2*port+1]);
      added[3*NumDest+port] = 2'(cut_short[2*port]) + 2'(cut_short[2*port+1]);
    end
    added[HostDest] = 2'(no_cell[HostCtx]);
    added[NumDest+HostDest] = 2'(tx_discard[HostCtx]);
    added[3*NumDest+HostDest] = 2'(cut_short[HostCtx]);
    if (bad_frame) begin
      if (bad_frame_ctx == ctx_t'(HostCtx)) begin
        added[2*NumDest+HostDest] = 2'd1;
      end else begin
        added[2*NumDest+int'(port_of_ctx(bad_frame_ctx))] = 2'd1;
      end
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_pending
    assign pending_any[source] = pending[source] != '0;
  end

  bf_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .req(pending_any),
      .accept(pick_valid),
      .grant(pick),
      .grant_index(pick_index),
      .grant_valid(pick_valid)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_valid <= 1'b0;
      for (int source = 0; source < Sources; source++) begin
        pending[source] <= '0;
      end
    end else begin
      cnt_valid <= pick_valid;
      for (int source = 0; source < Sources; source++) begin
        pending[source] <= (pick[source] ? '0 : pending[source]) + AccW'(added[source]);
      end
    end
  end

  assign offset = 16'(pick_index);
  always_ff @(posedge clk) begin
    cnt_amount <= 16'(pending[pick_index]);
    if (offset < 16'(NumDest)) begin
      cnt_counter <= CNT_DROP_NO_CELL;
      cnt_index   <= StreamW'(offset);
    end else if (offset < 16'(2 * NumDest)) begin
      cnt_counter <= CNT_DROP_TX_RESET;
      cnt_index   <= StreamW'(offset - 16'(NumDest));
    end else if (offset < 16'(3 * NumDest)) begin
      cnt_counter <= CNT_DROP_BAD_FRAME;
      cnt_index   <= StreamW'(offset - 16'(2 * NumDest));
    end else begin
      cnt_counter <= CNT_RX_TRUNCATED;
      cnt_index   <= StreamW'(offset - 16'(3 * NumDest));
    end
  end

endmodule
