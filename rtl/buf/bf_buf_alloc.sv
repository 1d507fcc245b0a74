// Cell allocator of the buffer. Never-used cells come from a counter, and
// after that from two free lists threaded through the link RAM, which are
// popped in turn so that one cell per cycle is possible although a pop needs
// a link read before that list can pop again. Frees read their tail from frame
// status, which answers two cycles after the read, wait in the splice queue,
// and are spliced onto the shorter list whenever the writers leave the link
// write port idle.
module bf_buf_alloc
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int CELLS = CellsMax,
    parameter int SPLICE_DEPTH = 8
) (
    input logic clk,
    input logic rst,

    // Pre-allocation requests of the receive contexts
    input logic [NumCtx-1:0] request,
    input logic [NumCtx-1:0] urgent,
    output logic [NumCtx-1:0] grant,
    output cell_t grant_cell,

    // Chain links from the cell writes
    input logic  chain_we,
    input cell_t chain_addr,
    input cell_t chain_data,

    // Frees from the queue manager
    input  logic  free_valid,
    input  cell_t free_head,
    output logic  free_ready,

    // Frame status read, shared with the buffer stage
    output logic    status_re,
    output cell_t   status_raddr,
    input  logic    status_grant,
    // Only length and tail are needed from the status word
    /* verilator lint_off UNUSEDSIGNAL */
    input  status_t status_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accounting
    input logic [CtxW-1:0] cells_taken,
    output logic [CellW:0] cells_in_use,
    output logic [CellW:0] cells_high_water,
    input logic high_water_clear
);

  localparam int AddrW = $clog2(CELLS);
  localparam int SpliceW = CellW + CellW + CellCountW;
  localparam int SpliceLevelW = $clog2(SPLICE_DEPTH + 1);

  // Fresh cells and the two lists
  logic [CellW:0] fresh_next;
  logic [1:0] list_empty_n;
  cell_t list_head[2];
  cell_t list_tail[2];
  logic [CellW:0] list_count[2];
  logic [1:0] pop_in_flight;
  logic [1:0] pop_usable;

  logic link_re;
  // Upper cell bits stay zero in reduced builds
  /* verilator lint_off UNUSEDSIGNAL */
  cell_t link_raddr;
  logic link_we;
  cell_t link_waddr;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_t link_wdata;
  cell_t link_rdata;

  pick_e pick;
  logic pop_list;
  logic pop_reads;
  logic grant_any;
  logic [NumCtx-1:0] urgent_grant;
  logic [NumCtx-1:0] normal_grant;
  logic urgent_any;
  logic normal_any;
  // Only the one-hot grants of the two arbiters are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumCtx)-1:0] urgent_index;
  logic [$clog2(NumCtx)-1:0] normal_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free front and splice queue
  logic hold_valid;
  cell_t hold_head;
  logic read_issued;
  cell_t issued_head;
  logic read_in_flight;
  cell_t read_head;
  // The free front leaves room for every read in flight, so the queue never
  // refuses a push. The bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic splice_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic splice_out_valid;
  logic [SpliceW-1:0] splice_out_data;
  logic [SpliceLevelW-1:0] splice_level;
  cell_t splice_out_head;
  cell_t splice_out_tail;
  logic [CellCountW-1:0] splice_out_cells;
  logic splice_take;
  logic splice_target;
  logic [CellCountW-1:0] freed_cells;
  logic [CellW:0] in_use_next;

  for (genvar list = 0; list < 2; list++) begin : g_usable
    assign list_empty_n[list] = list_count[list] != '0;
    assign pop_usable[list]   = list_empty_n[list] && !pop_in_flight[list];
  end

  // Requests with an empty pre-allocation go first
  bf_rr_arb #(
      .N(NumCtx)
  ) u_urgent_arb (
      .clk(clk),
      .rst(rst),
      .req(request & urgent),
      .accept(grant_any && urgent_any),
      .grant(urgent_grant),
      .grant_index(urgent_index),
      .grant_valid(urgent_any)
  );

  bf_rr_arb #(
      .N(NumCtx)
  ) u_normal_arb (
      .clk(clk),
      .rst(rst),
      .req(request),
      .accept(grant_any && !urgent_any),
      .grant(normal_grant),
      .grant_index(normal_index),
      .grant_valid(normal_any)
  );

  // Source of the next cell
  always_comb begin
    pick = PICK_NONE;
    if (fresh_next != (CellW + 1)'(CELLS)) begin
      pick = PICK_FRESH;
    end else if (pop_usable[0] && (!pop_usable[1] || list_count[0] >= list_count[1])) begin
      pick = PICK_LIST0;
    end else if (pop_usable[1]) begin
      pick = PICK_LIST1;
    end
  end

  assign grant_any = (urgent_any || normal_any) && pick != PICK_NONE;
  assign grant = grant_any ? (urgent_any ? urgent_grant : normal_grant) : '0;
  assign pop_list = pick == PICK_LIST1;
  assign grant_cell = pick == PICK_FRESH ? fresh_next[CellW-1:0] : list_head[pop_list];
  assign pop_reads = grant_any && pick != PICK_FRESH && list_count[pop_list] > (CellW + 1)'(1);

  assign link_re = pop_reads;
  assign link_raddr = list_head[pop_list];

  bf_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CellW)
  ) u_link (
      .clk(clk),
      .we(link_we),
      .waddr(link_waddr[AddrW-1:0]),
      .wdata(link_wdata),
      .re(link_re),
      .raddr(link_raddr[AddrW-1:0]),
      .rdata(link_rdata)
  );

  // Free front
  assign status_re = hold_valid;
  assign status_raddr = hold_head;
  assign free_ready = !rst && splice_level + SpliceLevelW'(hold_valid) +
      SpliceLevelW'(read_issued) + SpliceLevelW'(read_in_flight) < SpliceLevelW'(SPLICE_DEPTH) &&
      (!hold_valid || status_grant);

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_valid <= 1'b0;
      read_issued <= 1'b0;
      read_in_flight <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        hold_valid <= 1'b1;
      end else if (status_grant) begin
        hold_valid <= 1'b0;
      end
      read_issued <= hold_valid && status_grant;
      read_in_flight <= read_issued;
    end
  end

  // The held head is the status read address, which leaves reset known
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_head <= '0;
    end else if (free_valid && free_ready) begin
      hold_head <= free_head;
    end
    if (hold_valid && status_grant) begin
      issued_head <= hold_head;
    end
    if (read_issued) begin
      read_head <= issued_head;
    end
  end

  assign freed_cells = cells_of(status_rdata.len);

  bf_fifo #(
      .WIDTH(SpliceW),
      .DEPTH(SPLICE_DEPTH)
  ) u_splice (
      .clk(clk),
      .rst(rst),
      .wr_valid(read_in_flight),
      .wr_ready(splice_in_ready),
      .wr_data({read_head, status_rdata.tail, freed_cells}),
      .rd_valid(splice_out_valid),
      .rd_ready(splice_take),
      .rd_data(splice_out_data),
      .level(splice_level)
  );

  assign {splice_out_head, splice_out_tail, splice_out_cells} = splice_out_data;

  // Splice when the writers leave the link port idle, onto a list not popped now
  assign splice_take = splice_out_valid && !chain_we;

  always_comb begin
    if (grant_any && pick != PICK_FRESH) begin
      splice_target = !pop_list;
    end else begin
      splice_target = list_count[1] < list_count[0];
    end
  end

  always_comb begin
    link_we = chain_we;
    link_waddr = chain_addr;
    link_wdata = chain_data;
    if (splice_take && list_empty_n[splice_target]) begin
      link_we = 1'b1;
      link_waddr = list_tail[splice_target];
      link_wdata = splice_out_head;
    end
  end

  // List state
  always_ff @(posedge clk) begin
    if (rst) begin
      fresh_next <= (CellW + 1)'(2 * NumCtx);
      pop_in_flight <= '0;
      for (int list = 0; list < 2; list++) begin
        list_count[list] <= '0;
      end
    end else begin
      if (grant_any && pick == PICK_FRESH) begin
        fresh_next <= fresh_next + 1'b1;
      end
      for (int list = 0; list < 2; list++) begin
        logic popped;
        logic spliced;
        popped  = grant_any && pick != PICK_FRESH && pop_list == 1'(list);
        spliced = splice_take && splice_target == 1'(list);
        pop_in_flight[list] <= popped && list_count[list] > (CellW + 1)'(1);
        list_count[list] <= list_count[list] - (CellW + 1)'(popped) +
            (CellW + 1)'(spliced ? splice_out_cells : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int list = 0; list < 2; list++) begin
      if (pop_in_flight[list]) begin
        list_head[list] <= link_rdata;
      end
      if (splice_take && splice_target == 1'(list)) begin
        list_tail[list] <= splice_out_tail;
        if (!list_empty_n[list]) begin
          list_head[list] <= splice_out_head;
        end
      end
    end
  end

  // Cells held by frames
  assign in_use_next = cells_in_use + (CellW + 1)'(cells_taken) -
      (CellW + 1)'(read_in_flight ? freed_cells : '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      cells_in_use <= '0;
      cells_high_water <= '0;
    end else begin
      cells_in_use <= in_use_next;
      // The high-water mark compares the registered count and lags it by one
      // cycle, because the sum of the takes and the compare do not fit one cycle
      if (high_water_clear || cells_in_use > cells_high_water) begin
        cells_high_water <= cells_in_use;
      end
    end
  end

endmodule
