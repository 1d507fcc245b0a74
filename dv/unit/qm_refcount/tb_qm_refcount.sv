// Random test of the reference count pipeline against a count per head
module tb_qm_refcount;
  import bf_pkg::*;

  localparam string TestName = "qm_refcount";
  localparam int Cells = 64;
  localparam int Frames = 20000;
  localparam int WatchdogCycles = 400000;
  localparam int FreeDeadline = 200;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst;
  int cycle;
  `BF_UNIT_CYCLES(clk, cycle)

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

  bf_qm_refcount #(
      .CELLS(Cells)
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

  // Model: a head is idle, live (count above zero) or owed a free
  typedef enum int {
    HEAD_IDLE,
    HEAD_LIVE,
    HEAD_OWED
  } head_state_e;

  head_state_e state[Cells];
  int count[Cells];
  int pending_release[Cells];
  int pending_reader[Cells];
  int owed_since[Cells];
  int started;
  int freed;
  int merged_cycles;
  int back_to_back;
  int zero_sets;
  int last_ref_head;
  int ready_low_cycles;
  int resets;
  int abandoned;
  bit force_set;

  function automatic int pick_head(input head_state_e want, input bit need_release,
                                   input bit need_reader);
    int start;
    start = $urandom_range(Cells - 1);
    for (int k = 0; k < Cells; k++) begin
      int h;
      h = (start + k) % Cells;
      if (state[h] == want && (!need_release || pending_release[h] > 0) &&
          (!need_reader || pending_reader[h] > 0)) begin
        return h;
      end
    end
    return -1;
  endfunction

  task automatic decrement(input int h, input int amount, input string source);
    if (state[h] != HEAD_LIVE)
      fail($sformatf("%s update for head %0d that is not live", source, h));
    count[h] -= amount;
    if (count[h] < 0) fail($sformatf("model count of head %0d below zero", h));
    if (count[h] == 0) begin
      state[h] = HEAD_OWED;
      owed_since[h] = cycle;
    end
  endtask

  initial begin
    int set_h;
    int release_h;
    int ref_h;
    int ref_amount;
    bit ref_hold;

    rst = 1'b1;
    set_valid = 1'b0;
    release_valid = 1'b0;
    ref_valid = 1'b0;
    ref_update = '0;
    free_ready = 1'b0;
    set_head = '0;
    set_value = '0;
    release_head = '0;
    for (int h = 0; h < Cells; h++) begin
      state[h] = HEAD_IDLE;
      count[h] = 0;
      pending_release[h] = 0;
      pending_reader[h] = 0;
    end
    started = 0;
    freed = 0;
    merged_cycles = 0;
    back_to_back = 0;
    zero_sets = 0;
    last_ref_head = -1;
    ready_low_cycles = 0;
    resets = 0;
    abandoned = 0;
    force_set = 1'b0;
    ref_hold = 1'b0;
    ref_h = -1;
    ref_amount = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;

    while (freed < Frames) begin
      @(negedge clk);

      // Reset in mid-traffic, with a set in the first cycle after it
      if (resets == 0 && freed >= Frames / 2) begin
        rst = 1'b1;
        set_valid = 1'b0;
        release_valid = 1'b0;
        ref_valid = 1'b0;
        ref_hold = 1'b0;
        last_ref_head = -1;
        for (int h = 0; h < Cells; h++) begin
          if (state[h] != HEAD_IDLE) begin
            freed++;
            abandoned++;
          end
          state[h] = HEAD_IDLE;
          count[h] = 0;
          pending_release[h] = 0;
          pending_reader[h] = 0;
        end
        resets++;
        repeat (3) @(negedge clk);
        rst = 1'b0;
        // Let ref_ready follow the reset before the inputs are chosen
        #1;
        force_set = 1'b1;
      end

      // Frees leave the queue at this edge
      free_ready = ($urandom_range(99) < 80);
      if (free_valid && free_ready) begin
        int h;
        h = int'(free_head);
        if (h >= Cells) fail($sformatf("free of head %0d outside the buffer", h));
        if (state[h] != HEAD_OWED) begin
          fail($sformatf("head %0d freed with model count %0d (state %0d)", h, count[h], state[h]));
        end
        state[h] = HEAD_IDLE;
        freed++;
      end
      for (int h = 0; h < Cells; h++) begin
        if (state[h] == HEAD_OWED && cycle - owed_since[h] > FreeDeadline) begin
          fail($sformatf("head %0d reached zero in cycle %0d and was not freed", h, owed_since[h]));
        end
      end

      // New frame
      set_h = -1;
      if (started < Frames && (force_set || $urandom_range(99) < 45)) begin
        set_h = pick_head(HEAD_IDLE, 1'b0, 1'b0);
      end
      if (force_set && set_h < 0) fail("no set in the first cycle after reset");
      force_set = 1'b0;
      set_valid = (set_h >= 0);
      if (set_h >= 0) begin
        int copies;
        int writer;
        copies = ($urandom_range(9) < 2) ? 0 : $urandom_range(NumDest);
        writer = $urandom_range(1);
        set_head = cell_t'(set_h);
        set_value = RefCountW'(copies + writer);
        count[set_h] = copies + writer;
        pending_release[set_h] = writer;
        pending_reader[set_h] = copies;
        started++;
        if (copies + writer == 0) begin
          state[set_h] = HEAD_OWED;
          owed_since[set_h] = cycle;
          zero_sets++;
        end else begin
          state[set_h] = HEAD_LIVE;
        end
      end

      // Writer release, often for the head just set
      release_h = -1;
      if ($urandom_range(99) < 40) begin
        if (set_h >= 0 && pending_release[set_h] > 0 && $urandom_range(2) == 0) begin
          release_h = set_h;
        end else begin
          release_h = pick_head(HEAD_LIVE, 1'b1, 1'b0);
        end
      end
      release_valid = (release_h >= 0);
      if (release_h >= 0) begin
        release_head = cell_t'(release_h);
        pending_release[release_h]--;
      end

      // Reader decrement, held until taken, often colliding with the others
      if (!ref_hold) begin
        ref_h = -1;
        if ($urandom_range(99) < 70) begin
          int choice;
          choice = $urandom_range(3);
          if (choice == 0 && release_h >= 0 && pending_reader[release_h] > 0) begin
            ref_h = release_h;
          end else if (choice == 1 && set_h >= 0 && pending_reader[set_h] > 0) begin
            ref_h = set_h;
          end else if (choice == 2 && last_ref_head >= 0 && state[last_ref_head] == HEAD_LIVE &&
                       pending_reader[last_ref_head] > 0) begin
            ref_h = last_ref_head;
          end else begin
            ref_h = pick_head(HEAD_LIVE, 1'b0, 1'b1);
          end
        end
        if (ref_h >= 0) begin
          ref_amount = (pending_reader[ref_h] >= 2 && $urandom_range(4) == 0) ? 2 : 1;
          pending_reader[ref_h] -= ref_amount;
        end
      end
      ref_valid = (ref_h >= 0);
      ref_update.op = REF_DECREMENT;
      ref_update.head = cell_t'((ref_h >= 0) ? ref_h : 0);
      ref_update.value = RefCountW'(ref_amount);
      ref_hold = ref_valid && !ref_ready;
      if (ref_valid && !ref_ready) ready_low_cycles++;

      // Model order inside a cycle: the set, then every decrement
      if (release_h >= 0) decrement(release_h, 1, "release");
      if (ref_valid && ref_ready) begin
        decrement(ref_h, ref_amount, "reader");
        if (ref_h == last_ref_head) back_to_back++;
        if (ref_h == release_h || ref_h == set_h) merged_cycles++;
        last_ref_head = ref_h;
      end else if (!ref_valid) begin
        last_ref_head = -1;
      end
    end

    if (started != Frames) fail($sformatf("started %0d frames, expected %0d", started, Frames));
    if (merged_cycles < 500) fail($sformatf("only %0d same-cycle updates", merged_cycles));
    if (back_to_back < 500) fail($sformatf("only %0d back-to-back updates", back_to_back));
    if (ready_low_cycles == 0) fail("reader updates never waited");
    if (resets != 1) fail("the reset in mid-traffic did not happen");
    $display(
        "qm_refcount: %0d frames freed, %0d dropped by the reset, %0d same-cycle, %0d back-to-back",
        freed - abandoned, abandoned, merged_cycles, back_to_back);
    $display("qm_refcount: %0d sets of zero", zero_sets);
    pass();
  end

endmodule
