// Random test of bf_qm at reduced size against its model
module tb_qm_queues;
  import bf_pkg::*;

  localparam string TestName = "qm_queues";
  localparam int Cells = 128;
  localparam int QueueEntries = 16;
  localparam int Descriptors = 6000;
  localparam int WatchdogCycles = 200000;
  localparam int FreeDeadline = 100;
  localparam int DrainCycles = 4000;
  localparam int TrimDelay = 3;
  localparam logic [19:0] QmBase = 20'h80000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst;
  int cycle;
  `BF_UNIT_CYCLES(clk, cycle)

  // Device under test
  bf_desc_if desc_in ();
  bf_eof_if eof ();
  bf_ref_if ref_in ();
  bf_free_if free_out ();
  bf_egress_if egress[NumDest] ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic init_busy;

  bf_qm #(
      .CELLS        (Cells),
      .QUEUE_ENTRIES(QueueEntries)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .desc_in  (desc_in),
      .eof      (eof),
      .ref_in   (ref_in),
      .free_out (free_out),
      .egress   (egress),
      .cfg      (cfg),
      .pstate   (pstate),
      .regs     (regs),
      .cnt      (cnt),
      .init_busy(init_busy)
  );

  // Egress signals as arrays, so that loops can reach them
  logic [NumClasses-1:0] head_valid[NumDest];
  entry_t head_entry[NumDest][NumClasses];
  logic [NumDest-1:0] out_valid;
  logic [NumDest-1:0] out_preemptable;
  entry_t out_entry[NumDest];
  host_entry_t out_host;
  logic [NumDest-1:0] deq_valid;
  class_t deq_class[NumDest];
  logic [NumDest-1:0] deq_preemptable;

  for (genvar d = 0; d < NumDest; d++) begin : g_egress
    assign head_valid[d] = egress[d].head_valid;
    assign out_valid[d] = egress[d].out_valid;
    assign out_preemptable[d] = egress[d].out_preemptable;
    assign out_entry[d] = egress[d].out_entry;
    assign egress[d].deq_valid = deq_valid[d];
    assign egress[d].deq_class = deq_class[d];
    assign egress[d].deq_preemptable = deq_preemptable[d];
    assign egress[d].reader_idle = 2'b11;
    assign egress[d].copy_end = '0;
    assign egress[d].copy_unknown_len = '0;
    assign egress[d].copy_len = '{default: '0};
    assign egress[d].length_found = '0;
    assign egress[d].found_length = '{default: '0};
    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      assign head_entry[d][c] = egress[d].head[c];
    end
  end
  assign out_host = egress[HostDest].out_host;

  // Register access
  task automatic reg_access(input logic write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = write;
    regs.addr = QmBase | 20'(offset);
    regs.wdata = data;
    regs.wstrb = 4'hF;
    @(negedge clk);
    regs.req = 1'b0;
    for (int k = 0; k < 10 && !regs.ack; k++) @(negedge clk);
    if (!regs.ack) fail($sformatf("no ack for register 0x%04h", offset));
    rdata = regs.rdata;
    err   = regs.err;
  endtask

  task automatic reg_write(input logic [15:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, offset, data, rdata, err);
    if (err) fail($sformatf("write of 0x%08h to 0x%04h refused", data, offset));
    if (rdata != '0) fail("write returned read data");
  endtask

  task automatic reg_expect(input logic [15:0] offset, input logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b0, offset, '0, rdata, err);
    if (err) fail($sformatf("read of 0x%04h refused", offset));
    if (rdata != expected) begin
      fail($sformatf("register 0x%04h reads 0x%08h, expected 0x%08h", offset, rdata, expected));
    end
  endtask

  task automatic reg_expect_error(input logic write, input logic [15:0] offset,
                                  input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    reg_access(write, offset, data, rdata, err);
    if (!err) fail($sformatf("access to 0x%04h (write %0b) not refused", offset, write));
    if (rdata != '0) fail("refused access returned read data");
  endtask

  // Model thresholds
  int class_min[NumDest][NumClasses];
  int class_max[NumDest][NumClasses];
  int port_max[NumDest];
  int shared_size;
  int ingress_cells[NumPorts];

  // Copies offered to and admitted by classes whose thresholds are both zero
  int closed_offered;
  int closed_admitted;

  // Model usage
  int class_used[NumDest][NumClasses];
  int port_used[NumDest];
  int shared_used;
  int entries_used[NumDest];

  // Copies and frames
  typedef struct {
    int frame;
    int dest;
    int tclass;
    int charge;
    bit charged_max;
    bit trimmed;
    int deq_cycle;
    int enq_cycle;
    entry_t entry;
    host_entry_t host;
  } copy_t;

  typedef struct {
    int head;
    int ctx;
    int count;
    bit eof_sent;
    int actual;
    int copies[$];
    int zero_cycle;
    bit freed;
  } frame_t;

  copy_t copies[$];
  frame_t frames[$];
  int queue[NumDest][NumClasses][$];
  int last_deq_cycle[NumDest][NumClasses];
  int head_frame[Cells];
  int ctx_busy_until[NumCtx];

  typedef struct {
    int due;
    int frame;
    int actual;
  } eof_plan_t;

  typedef struct {
    int due;
    int frame;
  } decrement_t;

  // A change of the usage counters, and the cycle from which they show it
  typedef struct {
    int due;
    int dest;
    int tclass;
    int cells;
    int entries;
  } usage_t;

  eof_plan_t eof_plans[$];
  int trim_due[$];
  int trim_frame[$];
  usage_t usage_events[$];
  decrement_t decrements[$];
  int last_pop[NumDest];
  int refused[NumDest];
  longint counted[NumDest];
  int refused_class[NumDest][NumClasses];
  longint counted_class[NumDest][NumClasses];
  int class_events;
  int admitted_total;
  int refused_total;
  int trims;
  int frees;
  int pool_full_refusals;
  int last_desc_cycle;
  int deq_percent;
  bit traffic_on;
  bit ref_taken;
  bit force_desc;
  int resets;

  function automatic void add_usage(input int due, input int dest, input int tclass,
                                    input int cells, input int entries);
    usage_t u;
    u.due = due;
    u.dest = dest;
    u.tclass = tclass;
    u.cells = cells;
    u.entries = entries;
    usage_events.push_back(u);
  endfunction

  function automatic void apply_usage(input int last_cycle);
    for (int i = 0; i < usage_events.size(); i++) begin
      if (usage_events[i].due <= last_cycle) begin
        usage_t u;
        u = usage_events[i];
        class_used[u.dest][u.tclass] += u.cells;
        port_used[u.dest] += u.cells;
        shared_used += u.cells;
        entries_used[u.dest] += u.entries;
        usage_events.delete(i);
        i--;
      end
    end
  endfunction

  // A core reset empties the queues and forgets every frame in the buffer
  function automatic void model_reset();
    foreach (frames[f]) frames[f].freed = 1'b1;
    for (int h = 0; h < Cells; h++) head_frame[h] = -1;
    for (int k = 0; k < NumCtx; k++) ctx_busy_until[k] = 0;
    for (int d = 0; d < NumDest; d++) begin
      last_pop[d] = -1;
      refused[d] = 0;
      port_used[d] = 0;
      entries_used[d] = 0;
      port_max[d] = 8192;
      for (int c = 0; c < NumClasses; c++) begin
        refused_class[d][c] = 0;
        queue[d][c].delete();
        class_used[d][c] = 0;
        last_deq_cycle[d][c] = -10;
        class_min[d][c] = 32;
        class_max[d][c] = 4096;
      end
    end
    shared_used = 0;
    shared_size = 32768;
    usage_events.delete();
    eof_plans.delete();
    trim_due.delete();
    trim_frame.delete();
    decrements.delete();
    ref_taken = 1'b0;
    resets++;
  endfunction

  function automatic int charge_of(input int ctx, input bit len_valid, input int cells);
    if (len_valid) return cells;
    if (ctx == HostCtx) return MaxFrameCells;
    return ingress_cells[ctx/2];
  endfunction

  // Counter events
  always @(negedge clk) begin
    if (!rst && cnt.valid) begin
      if (int'(cnt.index) >= NumDest) fail($sformatf("counter index %0d", cnt.index));
      if (cnt.amount == 0) fail("counter event of amount zero");
      if (cnt.counter == CNT_DROP_ADMISSION) begin
        counted[int'(cnt.index)] <= counted[int'(cnt.index)] + longint'(cnt.amount);
      end else if (cnt.counter >= 6'd48 && cnt.counter <= 6'd55 && int'(cnt.index) < NumDest) begin
        counted_class[int'(cnt.index)][int'(cnt.counter)-48] <=
            counted_class[int'(cnt.index)][int'(cnt.counter)-48] + longint'(cnt.amount);
        class_events <= class_events + 1;
      end else begin
        fail($sformatf("unexpected counter %0d", cnt.counter));
      end
    end
  end

  // One cycle of stimulus and checks, at the falling edge
  task automatic step();
    int t;
    t = cycle;

    // Dequeued entries leave one cycle after the pop
    for (int d = 0; d < NumDest; d++) begin
      if (out_valid[d] !== (last_pop[d] >= 0)) begin
        fail($sformatf("dest %0d: out_valid %0b, pop pending %0d", d, out_valid[d], last_pop[d]));
      end
      if (last_pop[d] >= 0) begin
        copy_t k;
        decrement_t dec;
        k = copies[last_pop[d]];
        if (out_entry[d] !== k.entry) begin
          fail($sformatf(
               "dest %0d: popped entry of head %0d, expected head %0d (frame %0d)",
               d,
               out_entry[d].head,
               k.entry.head,
               k.frame
               ));
        end
        if (d == HostDest && out_host !== k.host) fail("host entry fields differ");
        if (out_preemptable[d] !== deq_preemptable[d]) fail("out_preemptable not echoed");
        dec.due   = t + $urandom_range(15);
        dec.frame = k.frame;
        decrements.push_back(dec);
      end
    end

    // Heads shown by the queues
    for (int d = 0; d < NumDest; d++) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (head_valid[d][c]) begin
          if (queue[d][c].size() == 0)
            fail($sformatf("dest %0d class %0d: head of an empty queue", d, c));
          if (head_entry[d][c] !== copies[queue[d][c][0]].entry) begin
            fail($sformatf(
                 "dest %0d class %0d: head %0d, expected %0d",
                 d,
                 c,
                 head_entry[d][c].head,
                 copies[queue[d][c][0]].entry.head
                 ));
          end
        end else if (queue[d][c].size() != 0 && copies[queue[d][c][0]].enq_cycle <= t - 3 &&
                     last_deq_cycle[d][c] <= t - 2) begin
          fail($sformatf("dest %0d class %0d: head missing", d, c));
        end
      end
    end

    // Frees
    free_out.ready = ($urandom_range(99) < 85);
    if (free_out.valid && free_out.ready) begin
      int f;
      f = head_frame[int'(free_out.head)];
      if (f < 0) fail($sformatf("free of head %0d that holds no frame", free_out.head));
      if (frames[f].count != 0) fail($sformatf("frame %0d freed at count %0d", f, frames[f].count));
      frames[f].freed = 1'b1;
      head_frame[int'(free_out.head)] = -1;
      frees++;
    end
    foreach (frames[f]) begin
      if (!frames[f].freed && frames[f].count == 0 && t - frames[f].zero_cycle > FreeDeadline) begin
        fail($sformatf("frame %0d at head %0d not freed", f, frames[f].head));
      end
    end

    // Usage as the counters show it in this cycle, then as the next
    // descriptor stage sees it
    apply_usage(t);
    for (int d = 0; d < NumDest; d++) begin
      if (int'(u_dut.port_used[d]) != port_used[d] || int'(u_dut.entries_used[d]) != entries_used[d]) begin
        fail($sformatf(
             "dest %0d: port use %0d and %0d entries, model %0d and %0d",
             d,
             u_dut.port_used[d],
             u_dut.entries_used[d],
             port_used[d],
             entries_used[d]
             ));
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (int'(u_dut.class_used[d][c]) != class_used[d][c]) begin
          fail($sformatf(
               "dest %0d class %0d: use %0d, model %0d",
               d,
               c,
               u_dut.class_used[d][c],
               class_used[d][c]
               ));
        end
      end
    end
    if (int'(u_dut.shared_used) != shared_used) begin
      fail($sformatf("shared use %0d, model %0d", u_dut.shared_used, shared_used));
    end
    apply_usage(t + 1);

    // Ends of frame sent three cycles ago trim the copies not dequeued yet
    while (trim_due.size() > 0 && trim_due[0] <= t) begin
      int f;
      f = trim_frame[0];
      void'(trim_due.pop_front());
      void'(trim_frame.pop_front());
      foreach (frames[f].copies[i]) begin
        int id;
        id = frames[f].copies[i];
        if (copies[id].charged_max && copies[id].deq_cycle < 0) begin
          add_usage(t + 2, copies[id].dest, copies[id].tclass, frames[f].actual - copies[id].charge,
                    0);
          copies[id].trimmed = 1'b1;
          copies[id].charge  = frames[f].actual;
          trims++;
        end
      end
    end

    // Descriptor
    desc_in.valid = 1'b0;
    if (traffic_on && t - last_desc_cycle >= 2 && (force_desc || $urandom_range(99) < 40)) begin
      int ctx;
      int head;
      ctx  = $urandom_range(NumCtx - 1);
      head = $urandom_range(Cells - 1);
      for (int k = 0; k < Cells && head_frame[head] >= 0; k++) head = (head + 1) % Cells;
      if (ctx_busy_until[ctx] <= t && head_frame[head] < 0) begin
        desc_t desc;
        frame_t fr;
        int f;
        int n;
        int copy_count;
        int shared_before;
        for (int b = 0; b < $bits(desc_t); b++) desc[b] = 1'($urandom);
        desc.head = cell_t'(head);
        desc.ctx = ctx_t'(ctx);
        desc.len_valid = (ctx == HostCtx) || ($urandom_range(1) == 0);
        desc.writer_ref = !desc.len_valid;
        desc.rtag_op = rtag_op_e'($urandom_range(2));
        desc.reason = drop_e'($urandom_range(11));
        case ($urandom_range(
            3
        ))
          0: desc.dest = '0;
          1: desc.dest = dest_t'(1 << $urandom_range(NumDest - 1));
          default: desc.dest = dest_t'($urandom);
        endcase
        if (desc.len_valid) begin
          desc.cells = CellCountW
              '($urandom_range(1, (ctx == HostCtx) ? MaxFrameCells : ingress_cells[ctx/2]));
        end else begin
          desc.cells = '0;
        end
        desc.len = len_t'(int'(desc.cells) * CellBytes);
        n = charge_of(ctx, desc.len_valid, int'(desc.cells));

        f = frames.size();
        fr.head = head;
        fr.ctx = ctx;
        fr.eof_sent = 1'b0;
        fr.actual = 0;
        fr.freed = 1'b0;
        fr.zero_cycle = t;
        copy_count = 0;
        // Every copy of one descriptor sees the shared use from before it
        shared_before = shared_used;
        for (int d = 0; d < NumDest; d++) begin
          if (desc.dest[d]) begin
            int c;
            int need;
            bit admit;
            c = (d == HostDest) ? int'(desc.prio) : int'(desc.tclass[ClassW*d+:ClassW]);
            need = class_used[d][c] + n;
            admit = entries_used[d] < QueueEntries &&
                (need <= class_min[d][c] ||
                 (need <= class_max[d][c] && port_used[d] + n <= port_max[d] &&
                  shared_before + n <= shared_size));
            if (entries_used[d] >= QueueEntries) pool_full_refusals++;
            if (class_min[d][c] == 0 && class_max[d][c] == 0) begin
              closed_offered++;
              closed_admitted += admit;
            end
            if (admit) begin
              copy_t k;
              k.frame = f;
              k.dest = d;
              k.tclass = c;
              k.charge = n;
              k.charged_max = !desc.len_valid;
              k.trimmed = 1'b0;
              k.deq_cycle = -1;
              k.enq_cycle = t;
              k.entry = '{
                  head: desc.head,
                  ctx: desc.ctx,
                  len_valid: desc.len_valid,
                  len: desc.len,
                  ct: desc.ct[d],
                  elig: desc.elig,
                  prio: desc.prio,
                  vid: desc.vid,
                  untag: (d < NumPorts) ? desc.untag[d] : 1'b0,
                  vlan_valid: desc.vlan_valid,
                  pcp: desc.pcp,
                  yellow: desc.yellow,
                  l2_len: desc.l2_len,
                  rtag_op: desc.rtag_op,
                  seq: desc.seq,
                  ts_request: desc.ts_request,
                  ts_tag: desc.ts_tag
              };
              k.host = '{
                  entry: k.entry,
                  rx_ts: desc.rx_ts,
                  sid_valid: desc.sid_valid,
                  sid: desc.sid,
                  reason: desc.reason
              };
              fr.copies.push_back(copies.size());
              queue[d][c].push_back(copies.size());
              copies.push_back(k);
              add_usage(t + 3, d, c, n, 1);
              copy_count++;
              admitted_total++;
            end else begin
              refused[d]++;
              refused_class[d][c]++;
              refused_total++;
            end
          end
        end
        fr.count = copy_count + int'(desc.writer_ref);
        frames.push_back(fr);
        head_frame[head] = f;
        desc_in.valid = 1'b1;
        desc_in.desc = desc;
        last_desc_cycle = t;
        if (desc.writer_ref) begin
          eof_plan_t plan;
          plan.due = t + 1 + $urandom_range(60);
          plan.frame = f;
          plan.actual = $urandom_range(1, n);
          eof_plans.push_back(plan);
          ctx_busy_until[ctx] = 1 << 30;
        end else begin
          ctx_busy_until[ctx] = t + 2;
        end
      end
    end

    // Dequeues, in any order the heads allow
    for (int d = 0; d < NumDest; d++) begin
      int c;
      deq_valid[d] = 1'b0;
      last_pop[d]  = -1;
      if (head_valid[d] != '0 && $urandom_range(99) < deq_percent) begin
        c = $urandom_range(NumClasses - 1);
        while (!head_valid[d][c]) c = (c + 1) % NumClasses;
        deq_valid[d] = 1'b1;
        deq_class[d] = class_t'(c);
        deq_preemptable[d] = 1'($urandom_range(1));
        last_pop[d] = queue[d][c].pop_front();
        last_deq_cycle[d][c] = t;
        copies[last_pop[d]].deq_cycle = t;
        add_usage(t + 2, d, c, -copies[last_pop[d]].charge, -1);
      end
    end

    // End of frame, one per cycle
    eof.valid = 1'b0;
    for (int i = 0; i < eof_plans.size(); i++) begin
      if (eof_plans[i].due <= t) begin
        int f;
        f = eof_plans[i].frame;
        eof.valid = 1'b1;
        eof.eof.ctx = ctx_t'(frames[f].ctx);
        eof.eof.head = cell_t'(frames[f].head);
        eof.eof.good = 1'($urandom_range(1));
        eof.eof.cells = CellCountW'(eof_plans[i].actual);
        eof.eof.len = len_t'(eof_plans[i].actual * CellBytes - $urandom_range(63));
        frames[f].actual = eof_plans[i].actual;
        frames[f].eof_sent = 1'b1;
        frames[f].count--;
        if (frames[f].count == 0) frames[f].zero_cycle = t;
        trim_due.push_back(t + TrimDelay);
        trim_frame.push_back(f);
        ctx_busy_until[frames[f].ctx] = t + 4;
        eof_plans.delete(i);
        break;
      end
    end

    // Reader decrements, held until taken
    if (!ref_in.valid || ref_taken) begin
      ref_in.valid = 1'b0;
      for (int i = 0; i < decrements.size(); i++) begin
        if (decrements[i].due <= t) begin
          ref_in.valid = 1'b1;
          ref_in.update.op = REF_DECREMENT;
          ref_in.update.head = cell_t'(frames[decrements[i].frame].head);
          ref_in.update.value = RefCountW'(1);
          decrements.delete(i);
          break;
        end
      end
    end
    ref_taken = ref_in.valid && ref_in.ready;
    if (ref_taken) begin
      int f;
      f = head_frame[int'(ref_in.update.head)];
      frames[f].count--;
      if (frames[f].count < 0) fail("model count below zero");
      if (frames[f].count == 0) frames[f].zero_cycle = t;
    end
  endtask

  initial begin
    rst = 1'b1;
    desc_in.valid = 1'b0;
    desc_in.desc = '0;
    eof.valid = 1'b0;
    eof.eof = '0;
    ref_in.valid = 1'b0;
    ref_in.update = '0;
    free_out.ready = 1'b0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    deq_valid = '0;
    deq_preemptable = '0;
    for (int d = 0; d < NumDest; d++) deq_class[d] = '0;
    cfg.global_cfg = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      ingress_cells[p] = $urandom_range(1, 12);
      cfg.port_cfg[p].max_frame_len = (LenW + 1)
          '(ingress_cells[p] * CellBytes - $urandom_range(63));
      pstate.state[p] = '0;
    end
    for (int h = 0; h < Cells; h++) head_frame[h] = -1;
    for (int k = 0; k < NumCtx; k++) begin
      ctx_busy_until[k] = 0;
    end
    for (int d = 0; d < NumDest; d++) begin
      last_pop[d] = -1;
      refused[d] = 0;
      counted[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        refused_class[d][c] = 0;
        counted_class[d][c] = 0;
      end
      port_used[d] = 0;
      entries_used[d] = 0;
      for (int c = 0; c < NumClasses; c++) begin
        class_used[d][c] = 0;
        last_deq_cycle[d][c] = -10;
      end
    end
    shared_used = 0;
    admitted_total = 0;
    refused_total = 0;
    trims = 0;
    frees = 0;
    pool_full_refusals = 0;
    closed_offered = 0;
    closed_admitted = 0;
    last_desc_cycle = -10;
    traffic_on = 1'b0;
    ref_taken = 1'b0;
    force_desc = 1'b0;
    resets = 0;
    deq_percent = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (init_busy) fail("init_busy high after the first cycle");

    // Reset values, refused accesses
    reg_expect(16'h0000, 32'd32);
    reg_expect(16'h0820, 32'd4096);
    reg_expect(16'h0340, 32'd8192);
    reg_expect(16'h0900, 32'd32768);
    reg_expect(16'h0844, 32'd0);
    reg_expect_error(1'b1, 16'h0004, 32'h0001_0000);
    reg_expect_error(1'b1, 16'h0044, 32'd1);
    reg_expect_error(1'b1, 16'h0904, 32'd1);
    reg_expect_error(1'b0, 16'h0a00, 32'd0);
    reg_expect_error(1'b0, 16'h0050, 32'd0);
    reg_expect(16'h0004, 32'd32);

    // Small thresholds
    shared_size = $urandom_range(150, 300);
    reg_write(16'h0900, 32'(shared_size));
    for (int d = 0; d < NumDest; d++) begin
      port_max[d] = $urandom_range(20, 80);
      reg_write(16'(d * 256 + 'h40), 32'(port_max[d]));
      for (int c = 0; c < NumClasses; c++) begin
        // Destinations 0 and 8 admit on their minimum alone and run into the entry pool
        class_min[d][c] = (d == 0 || d == HostDest) ? 500 : $urandom_range(0, 6);
        class_max[d][c] = $urandom_range(4, 40);
        // Zero thresholds: class 6 keeps its minimum alone, class 7 admits nothing
        if (d != 0 && d != HostDest && c == 6) class_max[d][c] = 0;
        if (d != 0 && d != HostDest && c == 7) begin
          class_min[d][c] = 0;
          class_max[d][c] = 0;
        end
        reg_write(16'(d * 256 + 4 * c), 32'(class_min[d][c]));
        reg_write(16'(d * 256 + 'h20 + 4 * c), 32'(class_max[d][c]));
      end
    end
    reg_expect(16'(8 * 256 + 'h3c), 32'(class_max[8][7]));

    // Traffic, alternating congestion and drain
    traffic_on = 1'b1;
    while (frames.size() < Descriptors / 2) begin
      @(negedge clk);
      deq_percent = ((cycle / 1500) % 2 == 0) ? 6 : 70;
      step();
    end

    // Reset in mid-traffic, then a register read and a descriptor in the
    // first cycle after it, with the thresholds back at their reset values
    @(negedge clk);
    rst = 1'b1;
    desc_in.valid = 1'b0;
    eof.valid = 1'b0;
    ref_in.valid = 1'b0;
    deq_valid = '0;
    model_reset();
    repeat (3) @(negedge clk);
    for (int d = 0; d < NumDest; d++) begin
      counted[d] = 0;
      for (int c = 0; c < NumClasses; c++) counted_class[d][c] = 0;
    end
    rst = 1'b0;
    #1;
    regs.req = 1'b1;
    regs.we = 1'b0;
    regs.addr = QmBase | 20'h0004;
    force_desc = 1'b1;
    step();
    if (!desc_in.valid) fail("no descriptor in the first cycle after reset");
    force_desc = 1'b0;
    @(negedge clk);
    regs.req = 1'b0;
    if (!regs.ack || regs.err || regs.rdata != 32'd32) begin
      fail("register read in the first cycle after reset");
    end
    step();
    while (frames.size() < Descriptors) begin
      @(negedge clk);
      deq_percent = ((cycle / 1500) % 2 == 0) ? 6 : 70;
      step();
    end

    // Drain
    traffic_on  = 1'b0;
    deq_percent = 100;
    for (int k = 0; k < DrainCycles; k++) begin
      @(negedge clk);
      step();
    end
    desc_in.valid = 1'b0;
    eof.valid = 1'b0;
    deq_valid = '0;
    ref_in.valid = 1'b0;
    repeat (20) @(negedge clk);

    foreach (frames[f]) begin
      if (!frames[f].freed) fail($sformatf("frame %0d at head %0d never freed", f, frames[f].head));
    end
    for (int d = 0; d < NumDest; d++) begin
      if (counted[d] != longint'(refused[d])) begin
        fail($sformatf("dest %0d: %0d admission drops counted, model %0d", d, counted[d], refused[d]
             ));
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (counted_class[d][c] != longint'(refused_class[d][c])) begin
          fail($sformatf("dest %0d class %0d: %0d refused copies counted, model %0d", d, c,
                         counted_class[d][c], refused_class[d][c]));
        end
      end
      reg_expect(16'(d * 256 + 'h44), 32'd0);
      reg_expect(16'(d * 256 + 'h48), 32'd0);
      for (int c = 0; c < NumClasses; c++) begin
        reg_expect(16'(d * 256 + 'h60 + 4 * c), 32'd0);
      end
    end
    reg_expect(16'h0904, 32'd0);

    if (admitted_total < Descriptors) fail($sformatf("only %0d copies admitted", admitted_total));
    if (refused_total < Descriptors / 10) fail($sformatf("only %0d copies refused", refused_total));
    begin
      int pairs = 0;
      for (int d = 0; d < NumDest; d++) begin
        for (int c = 0; c < NumClasses; c++) pairs += (refused_class[d][c] != 0);
      end
      if (pairs < 16) fail($sformatf("refusals in only %0d destination and class pairs", pairs));
      $display("qm_queues: refusals in %0d of %0d destination and class pairs, %0d class events",
               pairs, NumDest * NumClasses, class_events);
    end
    if (trims < 500) fail($sformatf("only %0d trims", trims));
    if (resets != 1) fail("the reset in mid-traffic did not happen");
    if (pool_full_refusals < 50)
      fail($sformatf("only %0d refusals at a full pool", pool_full_refusals));
    if (closed_offered < 20)
      fail($sformatf("only %0d copies offered to classes with zero thresholds", closed_offered));
    if (closed_admitted != 0)
      fail($sformatf("the model admitted %0d copies at zero thresholds", closed_admitted));
    $display(
        "qm_queues: %0d frames, %0d copies admitted, %0d refused (%0d at a full pool, %0d at zero thresholds), %0d trims",
        frames.size(), admitted_total, refused_total, pool_full_refusals, closed_offered, trims);
    pass();
  end

endmodule
