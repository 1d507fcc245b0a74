// Reference counts of the frames in the buffer, indexed by head cell.
// Sets from enqueue, writer releases and reader decrements land in one small
// queue, merged when they name the same head in the same cycle. A three-stage
// read-modify-write pipeline (pop and read, modify, write) takes one queued
// update per cycle and forwards the two writes the read missed, and a count
// that reaches zero sends its head to the free queue.
module bf_qm_refcount
  import bf_pkg::*;
#(
    parameter int CELLS = CellsMax,
    parameter int QUEUE_DEPTH = 16,
    parameter int REF_ACCEPT_LEVEL = 8,
    parameter int FREE_DEPTH = 8
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        set_valid,
    input  cell_t                       set_head,
    input  logic        [RefCountW-1:0] set_value,
    input  logic                        release_valid,
    input  cell_t                       release_head,
    input  logic                        ref_valid,
    output logic                        ref_ready,
    input  ref_update_t                 ref_update,
    output logic                        free_valid,
    input  logic                        free_ready,
    output cell_t                       free_head
);

  localparam int CellAddrW = $clog2(CELLS);
  localparam int PtrW = $clog2(QUEUE_DEPTH);
  localparam int LevelW = $clog2(QUEUE_DEPTH + 1);
  localparam int FreeLevelW = $clog2(FREE_DEPTH + 1);
  // Up to one reader decrement of RefCountW bits and one writer release
  localparam int DecW = RefCountW + 1;

  typedef struct packed {
    cell_t head;
    logic is_set;
    logic [RefCountW-1:0] base;
    logic [DecW-1:0] dec;
  } update_t;

  // Incoming updates
  update_t set_update;
  update_t release_update;
  update_t reader_update;
  logic reader_take;

  assign reader_take = ref_valid && ref_ready;

  always_comb begin
    set_update = '{head: set_head, is_set: 1'b1, base: set_value, dec: '0};
    release_update = '{head: release_head, is_set: 1'b0, base: '0, dec: DecW'(1)};
    reader_update = '{
        head: ref_update.head,
        is_set: ref_update.op == REF_SET,
        base: ref_update.value,
        dec: (ref_update.op == REF_SET) ? '0 : DecW'(ref_update.value)
    };
  end

  // Same-cycle merge
  logic release_into_set;
  logic reader_into_set;
  logic reader_into_release;
  update_t merged[3];
  logic [2:0] merged_valid;

  assign release_into_set = set_valid && release_valid && (release_head == set_head);
  assign reader_into_set = set_valid && reader_take && (ref_update.head == set_head);
  assign reader_into_release = release_valid && reader_take && !release_into_set &&
      !reader_into_set && (ref_update.head == release_head);

  always_comb begin
    merged[0] = set_update;
    if (release_into_set) begin
      merged[0].dec = merged[0].dec + release_update.dec;
    end
    if (reader_into_set) begin
      merged[0].dec = merged[0].dec + reader_update.dec;
    end
    merged[1] = release_update;
    if (reader_into_release) begin
      merged[1].is_set = reader_update.is_set;
      merged[1].base = reader_update.base;
      merged[1].dec = merged[1].dec + reader_update.dec;
    end
    merged[2] = reader_update;
    merged_valid[0] = set_valid;
    merged_valid[1] = release_valid && !release_into_set;
    merged_valid[2] = reader_take && !reader_into_set && !reader_into_release;
  end

  // Update queue
  update_t queue[QUEUE_DEPTH];
  logic [PtrW-1:0] queue_wr;
  logic [PtrW-1:0] queue_rd;
  logic [LevelW-1:0] queue_level;
  logic [1:0] push_count;
  logic pop;
  logic [FreeLevelW-1:0] free_level;
  logic [1:0] in_flight;

  assign push_count = 2'(merged_valid[0]) + 2'(merged_valid[1]) + 2'(merged_valid[2]);

  // Readers hold their decrements while the queue is half full, which keeps
  // room for the sets and writer releases that cannot wait.
  assign ref_ready = !rst && (32'(queue_level) < REF_ACCEPT_LEVEL);

  // Pop only with room in the free queue for this update and those ahead
  assign pop = (queue_level != '0) && (32'(free_level) + 32'(in_flight) < FREE_DEPTH);

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_level <= '0;
    end else begin
      queue_wr <= queue_wr + PtrW'(push_count);
      queue_rd <= queue_rd + PtrW'(pop);
      queue_level <= queue_level + LevelW'(push_count) - LevelW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [PtrW-1:0] slot;
    slot = queue_wr;
    for (int i = 0; i < 3; i++) begin
      if (merged_valid[i]) begin
        queue[slot] <= merged[i];
        slot = slot + 1'b1;
      end
    end
  end

  // Pipeline stages
  // A read in the pop cycle misses the writes of the two updates ahead, one
  // in the modify stage and one in the write stage. The pop compares its head
  // with both, and the modify stage takes the younger match instead of the
  // RAM word, so back-to-back updates of one head stay exact without a
  // compare in series with the add.
  localparam int ForwardWrite = 0;
  localparam int ForwardWritten = 1;

  cell_t pop_head;
  logic [1:0] forward_next;

  logic modify_valid;
  update_t modify_update;
  logic [1:0] forward;
  logic [RefCountW-1:0] count_rdata;

  logic write_valid;
  cell_t write_head;
  logic [RefCountW-1:0] write_value;
  logic write_free;

  logic [RefCountW-1:0] forward_value;
  logic [RefCountW-1:0] written_value;

  assign in_flight = 2'(modify_valid) + 2'(write_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      modify_valid <= 1'b0;
      write_valid  <= 1'b0;
    end else begin
      modify_valid <= pop;
      write_valid  <= modify_valid;
    end
  end

  // Pop and read
  assign pop_head = queue[queue_rd].head;

  always_comb begin
    forward_next = '0;
    if (modify_valid && modify_update.head == pop_head) begin
      forward_next[ForwardWrite] = 1'b1;
    end else if (write_valid && write_head == pop_head) begin
      forward_next[ForwardWritten] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      modify_update <= queue[queue_rd];
      forward <= forward_next;
    end
  end

  // Modify
  logic [RefCountW-1:0] current;
  logic [RefCountW-1:0] base;
  logic [DecW-1:0] result;
  logic reaches_zero;

  always_comb begin
    current = count_rdata;
    if (forward[ForwardWrite]) begin
      current = forward_value;
    end else if (forward[ForwardWritten]) begin
      current = written_value;
    end
  end

  assign base = modify_update.is_set ? modify_update.base : current;
  assign result = DecW'(base) - modify_update.dec;
  assign reaches_zero = modify_valid && (result == '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      write_free <= 1'b0;
    end else begin
      write_free <= reaches_zero;
    end
  end

  always_ff @(posedge clk) begin
    if (modify_valid) begin
      write_head  <= modify_update.head;
      write_value <= result[RefCountW-1:0];
    end
  end

  // The forwarding path keeps its own copy of the result, because the RAM
  // write data fans out to every tile of the count RAM. The copies load
  // every cycle and are read only when the pop stage saw a valid match.
  always_ff @(posedge clk) begin
    forward_value <= result[RefCountW-1:0];
    written_value <= forward_value;
  end

  // Write
  bf_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(RefCountW)
  ) u_count_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_head[CellAddrW-1:0]),
      .wdata(write_value),
      .re   (pop),
      .raddr(pop_head[CellAddrW-1:0]),
      .rdata(count_rdata)
  );

  // Free queue. A pop waits for room in it, so its ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bf_fifo #(
      .WIDTH(CellW),
      .DEPTH(FREE_DEPTH)
  ) u_free_queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(write_free),
      .wr_ready(free_push_ready),
      .wr_data (write_head),
      .rd_valid(free_valid),
      .rd_ready(free_ready),
      .rd_data (free_head),
      .level   (free_level)
  );

endmodule
