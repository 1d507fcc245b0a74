// Proof harness of the reference count pipeline
module bf_qm_refcount_formal
  import bf_pkg::*;
#(
    parameter int CELLS = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter int REF_ACCEPT_LEVEL = 2,
    parameter int FREE_DEPTH = 4,
    parameter int MAX_COPIES = 9
) (
    input logic clk,
    input logic rst,

    input logic                     any_set_valid,
    input logic [$clog2(CELLS)-1:0] any_set_head,
    input logic [    RefCountW-1:0] any_set_copies,
    input logic                     any_set_writer,
    input logic                     any_release_valid,
    input logic [$clog2(CELLS)-1:0] any_release_head,
    input logic                     any_ref_valid,
    input logic [$clog2(CELLS)-1:0] any_ref_head,
    input logic [    RefCountW-1:0] any_ref_value,
    input logic                     any_free_ready
);

  localparam int HeadW = $clog2(CELLS);
  localparam int ShadowW = RefCountW + 1;
  localparam int PendingW = $clog2(QUEUE_DEPTH + 4) + 1;
  localparam int WaitW = 8;
  // Cycles with free_ready high from a count of zero to the free. Each
  // update ahead needs at most four such cycles when the free queue is
  // full, three in the pipeline and one to leave the free queue.
  localparam int FreeBound = 4 * (QUEUE_DEPTH + FREE_DEPTH + 2);

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Device under test
  logic set_valid;
  cell_t set_head;
  logic [RefCountW-1:0] set_value;
  logic release_valid;
  cell_t release_head;
  logic ref_valid;
  logic ref_ready;
  ref_update_t ref_update;
  logic free_valid;
  logic free_ready;
  cell_t free_head;

  assign set_valid = any_set_valid;
  assign set_head = cell_t'(any_set_head);
  assign set_value = any_set_copies + RefCountW'(any_set_writer);
  assign release_valid = any_release_valid;
  assign release_head = cell_t'(any_release_head);
  assign ref_valid = any_ref_valid;
  assign ref_update = '{op: REF_DECREMENT, head: cell_t'(any_ref_head), value: any_ref_value};
  assign free_ready = any_free_ready;

  bf_qm_refcount #(
      .CELLS(CELLS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .REF_ACCEPT_LEVEL(REF_ACCEPT_LEVEL),
      .FREE_DEPTH(FREE_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst          (rst),
      .set_valid    (set_valid),
      .set_head     (set_head),
      .set_value    (set_value),
      .release_valid(release_valid),
      .release_head (release_head),
      .ref_valid    (ref_valid),
      .ref_ready    (ref_ready),
      .ref_update   (ref_update),
      .free_valid   (free_valid),
      .free_ready   (free_ready),
      .free_head    (free_head)
  );

  // Shadow of every head
  logic live[CELLS];
  logic writer_held[CELLS];
  logic [RefCountW-1:0] copies_left[CELLS];
  logic [ShadowW-1:0] shadow[CELLS];
  logic [PendingW-1:0] pending[CELLS];
  logic [WaitW-1:0] wait_cycles[CELLS];

  logic ref_held;
  ref_update_t held_update;
  logic head_reused;
  logic ref_take;
  logic ref_start;
  logic free_take;
  logic stage_valid;
  cell_t stage_head;
  logic [ShadowW-1:0] stage_result;

  assign ref_take = ref_valid && ref_ready;
  assign ref_start = ref_valid && !ref_held;
  assign free_take = free_valid && free_ready;
  assign stage_valid = u_dut.modify_valid;

  // The write of the last cycle, which the count RAM now holds
  logic  written_valid;
  cell_t written_head;

  always_ff @(posedge clk) begin
    if (rst) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= u_dut.write_valid;
    end
    written_head <= u_dut.write_head;
  end
  assign stage_head   = u_dut.modify_update.head;
  assign stage_result = u_dut.result;

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_held <= 1'b0;
      head_reused <= 1'b0;
    end else begin
      ref_held <= ref_valid && !ref_ready;
      if (free_take && free_head == '0) begin
        head_reused <= 1'b1;
      end
    end
    held_update <= ref_update;
  end

  // Legal updates
  always_comb begin
    if (!rst) begin
      assume (any_set_copies <= RefCountW'(MAX_COPIES));
      if (ref_held) begin
        assume (ref_valid && ref_update == held_update);
      end
      // The rates of bf_qm keep the update queue from overflowing, which
      // is not part of this proof.
      assume (32'(u_dut.queue_level) + 32'(u_dut.push_count) - 32'(u_dut.pop) <= QUEUE_DEPTH);
    end
    for (int head = 0; head < CELLS; head++) begin
      logic set_here;
      set_here = set_valid && any_set_head == HeadW'(head);
      if (!rst && set_here) begin
        assume (!live[head]);
      end
      if (!rst && release_valid && any_release_head == HeadW'(head)) begin
        assume (set_here ? any_set_writer : writer_held[head]);
      end
      if (!rst && ref_start && any_ref_head == HeadW'(head)) begin
        assume (live[head] || set_here);
        assume (any_ref_value != '0);
        assume (any_ref_value <= (set_here ? any_set_copies : copies_left[head]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int head = 0; head < CELLS; head++) begin
      logic set_here;
      logic release_here;
      logic take_here;
      logic [ShadowW-1:0] base;
      set_here = set_valid && any_set_head == HeadW'(head);
      release_here = release_valid && any_release_head == HeadW'(head);
      take_here = ref_take && any_ref_head == HeadW'(head);
      base = set_here ? ShadowW'(set_value) : shadow[head];
      if (rst) begin
        live[head] <= 1'b0;
        writer_held[head] <= 1'b0;
        copies_left[head] <= '0;
        shadow[head] <= '0;
        pending[head] <= '0;
        wait_cycles[head] <= '0;
      end else begin
        if (set_here) begin
          live[head] <= 1'b1;
        end else if (free_take && free_head == cell_t'(head)) begin
          live[head] <= 1'b0;
        end
        writer_held[head] <= (set_here ? any_set_writer : writer_held[head]) && !release_here;
        copies_left[head] <= (set_here ? any_set_copies : copies_left[head]) -
            ((ref_start && any_ref_head == HeadW'(head)) ? any_ref_value : '0);
        shadow[head] <= base - ShadowW'(release_here) - (take_here ? ShadowW'(any_ref_value) : '0);
        pending[head] <= pending[head] + PendingW'(set_here || release_here || take_here) -
            PendingW'(stage_valid && stage_head == cell_t'(head));
        if (live[head] && shadow[head] == '0 && !(free_take && free_head == cell_t'(head))) begin
          wait_cycles[head] <= wait_cycles[head] + WaitW'(free_ready);
        end else begin
          wait_cycles[head] <= '0;
        end
      end
    end
  end

  // Frees: only a live head at zero with nothing in flight, once per set
  always_comb begin
    if (!rst && free_valid) begin
      assert (free_head < cell_t'(CELLS));
      assert (live[HeadW'(free_head)]);
      assert (shadow[HeadW'(free_head)] == '0);
      assert (pending[HeadW'(free_head)] == '0);
    end
  end

  // The last update of a head leaves exactly the shadow count, and no
  // earlier one reaches zero
  always_comb begin
    if (!rst && stage_valid) begin
      assert (stage_head < cell_t'(CELLS));
      if (pending[HeadW'(stage_head)] == PendingW'(1)) begin
        assert (stage_result == shadow[HeadW'(stage_head)]);
      end
      if (u_dut.reaches_zero) begin
        assert (pending[HeadW'(stage_head)] == PendingW'(1));
      end
    end
    if (!rst && u_dut.write_free) begin
      assert (u_dut.free_push_ready);
    end
  end

  // Every head at zero is freed in time. The counters are not inductive, so
  // only the pdr and bounded runs read this.
`ifdef FREE_TIME
  always_comb begin
    if (!rst) begin
      for (int head = 0; head < CELLS; head++) begin
        assert (wait_cycles[head] <= WaitW'(FreeBound));
      end
    end
  end
`endif

  // Induction lemmas. The pipeline state, folded from the count RAM through
  // the write and modify stages and every queued update of a head, gives
  // its shadow count.
  localparam int PtrW = $clog2(QUEUE_DEPTH);
  localparam int FreeLevelW = $clog2(FREE_DEPTH + 1);
  localparam int FreeAddrW = (FREE_DEPTH > 1) ? $clog2(FREE_DEPTH) : 1;

  always_comb begin
    if (!rst) begin
      assert (32'(u_dut.queue_level) <= QUEUE_DEPTH);
      assert (u_dut.queue_wr == u_dut.queue_rd + PtrW'(u_dut.queue_level));
      assert (32'(u_dut.u_free_queue.level) + 32'(u_dut.in_flight) <= FREE_DEPTH);
      assert (32'(u_dut.u_free_queue.wr_addr) ==
          (32'(u_dut.u_free_queue.rd_addr) + 32'(u_dut.u_free_queue.level)) % FREE_DEPTH);
      if (u_dut.write_valid) begin
        assert (u_dut.write_head < cell_t'(CELLS));
        assert (u_dut.write_free == (u_dut.write_value == '0));
        assert (u_dut.forward_value == u_dut.write_value);
      end
      if (written_valid) begin
        assert (written_head < cell_t'(CELLS));
        assert (u_dut.u_count_ram.memory[HeadW'(written_head)] == u_dut.written_value);
      end
      if (stage_valid) begin
        assert (u_dut.forward[0] == (u_dut.write_valid && u_dut.write_head == stage_head));
        assert (u_dut.forward[1] == (!u_dut.forward[0] && written_valid &&
            written_head == stage_head));
        if (!(written_valid && written_head == stage_head)) begin
          assert (u_dut.count_rdata == u_dut.u_count_ram.memory[HeadW'(stage_head)]);
        end
        assert (32'(u_dut.base) >= 32'(u_dut.modify_update.dec));
        assert (u_dut.modify_update.is_set || u_dut.modify_update.dec != '0);
      end
      if (ref_held) begin
        assert (ref_valid);
      end
    end
  end

  always_comb begin
    for (int head = 0; head < CELLS; head++) begin
      logic [ShadowW-1:0] value;
      logic [PendingW-1:0] entries;
      logic [ShadowW-1:0] reserved;
      logic [FreeLevelW-1:0] in_free_queue;
      logic seen;
      value = ShadowW'(u_dut.u_count_ram.memory[head]);
      entries = '0;
      seen = 1'b0;
      if (u_dut.write_valid && u_dut.write_head == cell_t'(head)) begin
        value = ShadowW'(u_dut.write_value);
        seen  = 1'b1;
      end
      if (stage_valid && stage_head == cell_t'(head)) begin
        value = stage_result;
        entries = PendingW'(1);
        seen = 1'b1;
      end
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        logic [PtrW-1:0] slot;
        slot = u_dut.queue_rd + PtrW'(index);
        if (index < 32'(u_dut.queue_level) && u_dut.queue[slot].head == cell_t'(head)) begin
          if (!rst) begin
            if (u_dut.queue[slot].is_set) begin
              assert (!seen);
              assert (32'(u_dut.queue[slot].base) >= 32'(u_dut.queue[slot].dec));
            end else begin
              assert (u_dut.queue[slot].dec != '0);
              assert (32'(value) >= 32'(u_dut.queue[slot].dec));
            end
          end
          value = (u_dut.queue[slot].is_set ? ShadowW'(u_dut.queue[slot].base) : value) -
              ShadowW'(u_dut.queue[slot].dec);
          entries = entries + 1'b1;
          seen = 1'b1;
        end
      end
      in_free_queue = FreeLevelW'(u_dut.write_free && u_dut.write_head == cell_t'(head));
      for (int index = 0; index < FREE_DEPTH; index++) begin
        logic [FreeAddrW-1:0] slot;
        slot = FreeAddrW'((32'(u_dut.u_free_queue.rd_addr) + index) % FREE_DEPTH);
        if (index < 32'(u_dut.u_free_queue.level) &&
            u_dut.u_free_queue.storage[slot] == cell_t'(head)) begin
          in_free_queue = in_free_queue + 1'b1;
        end
      end
      reserved = ShadowW'(copies_left[head]) + ShadowW'(writer_held[head]) +
          ((ref_held && held_update.head == cell_t'(head)) ? ShadowW'(held_update.value) : '0);
      if (!rst) begin
        assert (pending[head] == entries);
        assert (shadow[head] == reserved);
        assert (32'(shadow[head]) <= MAX_COPIES + 1);
        if (live[head]) begin
          assert (value == shadow[head]);
          assert (32'(in_free_queue) == 32'(shadow[head] == '0 && entries == '0));
        end else begin
          assert (entries == '0);
          assert (in_free_queue == '0);
          assert (copies_left[head] == '0);
          assert (!writer_held[head]);
          assert (!(ref_held && held_update.head == cell_t'(head)));
        end
      end
    end
    if (!rst) begin
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (index < 32'(u_dut.queue_level)) begin
          assert (u_dut.queue[u_dut.queue_rd+PtrW'(index)].head < cell_t'(CELLS));
        end
      end
      for (int index = 0; index < FREE_DEPTH; index++) begin
        if (index < 32'(u_dut.u_free_queue.level)) begin
          assert (u_dut.u_free_queue.storage[FreeAddrW'((32'(u_dut.u_free_queue.rd_addr) + index) %
              FREE_DEPTH)] < cell_t'(CELLS));
        end
      end
      if (stage_valid) begin
        assert (stage_head < cell_t'(CELLS));
      end
      if (ref_held) begin
        assert (held_update.head < cell_t'(CELLS));
        assert (held_update.op == REF_DECREMENT);
        assert (held_update.value != '0);
      end
    end
  end

  // Reachability of the hazards
  always_comb begin
    if (!rst) begin
      cover (u_dut.release_into_set);
      cover (u_dut.reader_into_set);
      cover (u_dut.reader_into_release);
      cover (stage_valid && u_dut.forward[0]);
      cover (stage_valid && u_dut.forward[1]);
      cover (u_dut.push_count == 2'd3);
      cover (set_valid && any_set_head == '0 && head_reused);
    end
  end

endmodule
