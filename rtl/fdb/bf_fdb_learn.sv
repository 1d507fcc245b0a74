// Learn request queues, aging pacer and the management request port.
// A request of a frame that was not complete at lookup waits in one of its
// context's two slots until the writer's release or the buffer stage's end
// notice shows the frame good. Requests of complete good frames, released
// slots and aging visits leave one at a time as management beats, which the
// pipeline performs in order with lookups. Visits and requests alternate
// when both wait.
module bf_fdb_learn
  import bf_pkg::*;
  import bf_fdb_pkg::*;
#(
    parameter int MAC_BUCKETS = MacBuckets,
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     rec_valid,
    input  ctx_t                     rec_ctx,
    input  cell_t                    rec_head,
    input  logic                     rec_learn,
    input  logic                     rec_wait,
    input  learn_req_t               rec_request,
    input  logic                     eof_valid,
    // Length and cell count of the release are not needed for learning
    /* verilator lint_off UNUSEDSIGNAL */
    input  eof_t                     eof,
    input  logic                     notice_valid,
    input  eof_t                     notice,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tick_t                    tick,
    input  logic       [  TickW-1:0] age_interval,
    input  logic                     init_busy,
    output logic                     req_valid,
    input  logic                     req_ready,
    output mgmt_t                    req_mgmt,
    output logic                     drop_valid,
    output logic       [StreamW-1:0] drop_index,
    output logic       [        1:0] drop_amount
);

  localparam int BucketW = $clog2(MAC_BUCKETS);
  localparam int Sources = NumCtx + 1;
  localparam int FifoSource = NumCtx;
  localparam logic [BucketW-1:0] LastBucket = BucketW'(MAC_BUCKETS - 1);

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_WAIT,
    SLOT_READY
  } slot_state_e;

  // Two slots per context, slot 0 the older. The end notice of a short
  // cut-through frame can come after the next record of its context has
  // passed, so a second slot keeps the first request until its notice.
  localparam int Slots = 2;

  slot_state_e slot_state[NumCtx][Slots];
  cell_t slot_head[NumCtx][Slots];
  learn_req_t slot_request[NumCtx][Slots];

  // Requests of complete frames
  logic fifo_push;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  learn_req_t fifo_request;
  // The level is seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_push = rec_valid && rec_learn && !rec_wait;

  bf_fifo #(
      .WIDTH($bits(learn_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_ready_queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(fifo_push),
      .wr_ready(fifo_ready),
      .wr_data (rec_request),
      .rd_valid(fifo_valid),
      .rd_ready(fifo_pop),
      .rd_data (fifo_request),
      .level   (fifo_level)
  );

  // Aging pacer
  logic age_pending;
  logic [BucketW-1:0] age_bucket;
  tick_t last_visit;
  tick_t since_visit;

  // Unsigned elapsed time against the interval, so that every 32-bit
  // interval paces correctly
  assign since_visit = tick - last_visit;

  // Output selection
  logic [NumCtx-1:0] leaving;
  logic load;
  logic [Sources-1:0] source_ready;
  logic [Sources-1:0] grant;
  // The one-hot grant selects the request, so the index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Sources)-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_valid;
  logic take_age;
  logic take_source;
  learn_req_t chosen;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      source_ready[c] = slot_state[c][0] == SLOT_READY || slot_state[c][1] == SLOT_READY;
    end
    source_ready[FifoSource] = fifo_valid;
  end

  bf_rr_arb #(
      .N(Sources)
  ) u_source_arb (
      .clk        (clk),
      .rst        (rst),
      .req        (source_ready),
      .accept     (take_source),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // The older ready slot leaves first
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      leaving[c] = slot_state[c][0] != SLOT_READY;
    end
  end

  // Aging visits and learn requests take turns while both wait. A visit can
  // be due every cycle, so a fixed priority for either would starve the other.
  logic age_first;

  assign load = !req_valid || req_ready;
  assign take_age = load && age_pending && (age_first || !grant_valid);
  assign take_source = load && grant_valid && !take_age;
  assign fifo_pop = take_source && grant[FifoSource];

  always_ff @(posedge clk) begin
    if (rst) begin
      age_first <= 1'b1;
    end else if (take_age) begin
      age_first <= 1'b0;
    end else if (take_source) begin
      age_first <= 1'b1;
    end
  end

  always_comb begin
    chosen = fifo_request;
    for (int c = 0; c < NumCtx; c++) begin
      if (grant[c]) begin
        chosen = slot_request[c][leaving[c]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      req_valid <= 1'b0;
    end else if (load) begin
      req_valid <= take_age || take_source;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_mgmt <= '0;
      if (take_age) begin
        req_mgmt.table_id <= TBL_AGE;
        req_mgmt.op <= MGMT_SCAN;
        req_mgmt.index <= MgmtIndexW'(age_bucket);
      end else begin
        req_mgmt.table_id <= TBL_LEARN;
        req_mgmt.op <= MGMT_LEARN;
        req_mgmt.data <= learn_to_data(chosen);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      age_pending <= 1'b0;
      age_bucket  <= '0;
      last_visit  <= '0;
    end else begin
      if (age_interval == '0 || init_busy) begin
        age_pending <= 1'b0;
        last_visit  <= tick;
      end else if (take_age) begin
        age_pending <= 1'b0;
        age_bucket  <= (age_bucket == LastBucket) ? '0 : age_bucket + 1'b1;
      end else if (!age_pending && since_visit >= age_interval) begin
        age_pending <= 1'b1;
        last_visit  <= tick;
      end
    end
  end

  // Context slots
  slot_state_e slot_next[NumCtx][Slots];
  cell_t head_next[NumCtx][Slots];
  learn_req_t request_next[NumCtx][Slots];
  logic [NumCtx-1:0] refuse_now;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      refuse_now[c] = 1'b0;

      // Releases, end notices and the slot that leaves
      for (int k = 0; k < Slots; k++) begin
        slot_next[c][k] = slot_state[c][k];
        head_next[c][k] = slot_head[c][k];
        request_next[c][k] = slot_request[c][k];
        if (slot_state[c][k] == SLOT_WAIT && eof_valid && eof.ctx == ctx_t'(c) &&
            eof.head == slot_head[c][k]) begin
          slot_next[c][k] = eof.good ? SLOT_READY : SLOT_EMPTY;
        end
        if (slot_state[c][k] == SLOT_WAIT && notice_valid && notice.ctx == ctx_t'(c) &&
            notice.head == slot_head[c][k]) begin
          slot_next[c][k] = notice.good ? SLOT_READY : SLOT_EMPTY;
        end
        if (take_source && grant[c] && leaving[c] == 1'(k)) begin
          slot_next[c][k] = SLOT_EMPTY;
        end
      end

      // Keep the older request in slot 0
      if (slot_next[c][0] == SLOT_EMPTY && slot_next[c][1] != SLOT_EMPTY) begin
        slot_next[c][0] = slot_next[c][1];
        head_next[c][0] = head_next[c][1];
        request_next[c][0] = request_next[c][1];
        slot_next[c][1] = SLOT_EMPTY;
      end

      // A new waiting request takes the first free slot
      if (rec_valid && rec_ctx == ctx_t'(c) && rec_learn && rec_wait) begin
        if (slot_next[c][0] == SLOT_EMPTY) begin
          slot_next[c][0] = SLOT_WAIT;
          head_next[c][0] = rec_head;
          request_next[c][0] = rec_request;
        end else if (slot_next[c][1] == SLOT_EMPTY) begin
          slot_next[c][1] = SLOT_WAIT;
          head_next[c][1] = rec_head;
          request_next[c][1] = rec_request;
        end else begin
          refuse_now[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NumCtx; c++) begin
        for (int k = 0; k < Slots; k++) begin
          slot_state[c][k] <= SLOT_EMPTY;
        end
      end
    end else begin
      slot_state <= slot_next;
    end
  end

  always_ff @(posedge clk) begin
    slot_head    <= head_next;
    slot_request <= request_next;
  end

  // Drops, in the cycle of the record so that they never meet the stage's own
  // counter events
  always_comb begin
    drop_amount = 2'(refuse_now != '0) + 2'(fifo_push && !fifo_ready);
    drop_valid  = drop_amount != '0;
    drop_index  = (rec_ctx == ctx_t'(HostCtx)) ? StreamW'(HostDest) : StreamW'(rec_ctx[PortW:1]);
  end

endmodule
