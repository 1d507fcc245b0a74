// Frame path through bf_buf with models of the pipeline and of bf_qm
module tb_buf_path;
  // The models keep their state in class objects and in blocking variables of
  // clocked blocks. Verilator does not follow class members and flags the
  // intended blocking order, so these checks are off for this file.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off PROCASSINIT */
  import bf_pkg::*;

  localparam string TestName = "buf_path";
  localparam int CELLS = 256;
  localparam int PipeDelay = 29;
  localparam int Watchdog = 400000;
  localparam int TestPorts = 3;
  localparam int HeaderWords = 3;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 2)
  `BF_UNIT_WATCHDOG(clk, Watchdog)

  logic   rst;
  longint cycle;

  initial begin
    rst   = 1'b1;
    cycle = 0;
  end

  // Interfaces
  bf_rx_if rx[NumCtx] ();
  bf_ctxhead_if ctxhead ();
  logic [NumCtx-1:0] record_room;
  assign ctxhead.rec_room = record_room;
  bf_beat_if beat_in ();
  bf_desc_if desc_out ();
  bf_beat_if mgmt_done ();
  bf_eof_if eof ();
  bf_eof_if eof_notice ();
  bf_ref_if ref_out ();
  bf_free_if free_in ();
  bf_egress_if egress[NumDest] ();
  bf_eg_if eg[NumEgCtx] ();
  bf_event_if sdu_viol ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic init_busy;

  bf_buf #(
      .CELLS(CELLS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .rx(rx),
      .ctxhead(ctxhead),
      .beat_in(beat_in),
      .desc_out(desc_out),
      .mgmt_done(mgmt_done),
      .eof(eof),
      .eof_notice(eof_notice),
      .ref_out(ref_out),
      .free_in(free_in),
      .egress(egress),
      .eg(eg),
      .sdu_viol(sdu_viol),
      .cfg(cfg),
      .pstate(pstate),
      .regs(regs),
      .cnt(cnt),
      .init_busy(init_busy)
  );

  // Flat driving arrays
  // Unpacked, because several driver processes write these in the same cycle
  logic rx_valid[NumCtx];
  logic rx_sop[NumCtx];
  logic rx_eop[NumCtx];
  logic [63:0] rx_data[NumCtx];
  logic [3:0] rx_nbytes[NumCtx];
  rx_status_t rx_status[NumCtx];
  logic [NumEgCtx-1:0] eg_ready;
  logic [NumDest-1:0] out_valid;
  logic [NumDest-1:0] out_preemptable;
  entry_t out_entry[NumDest];
  logic [NumPorts-1:0] tx_active;
  logic [NumEgCtx-1:0] eg_valid;
  logic [NumEgCtx-1:0] eg_sop;
  logic [NumEgCtx-1:0] eg_eop;
  logic [NumEgCtx-1:0] eg_stomp;
  logic [63:0] eg_data[NumEgCtx];
  logic [3:0] eg_nbytes[NumEgCtx];
  eg_meta_t eg_meta[NumEgCtx];
  logic [NumEgCtx-1:0] reader_idle;
  logic [NumEgCtx-1:0] copy_end;
  len_t copy_len[NumEgCtx];

  for (genvar c = 0; c < NumCtx; c++) begin : g_rx
    assign rx[c].valid = rx_valid[c];
    assign rx[c].sop = rx_sop[c];
    assign rx[c].eop = rx_eop[c];
    assign rx[c].data = rx_data[c];
    assign rx[c].nbytes = rx_nbytes[c];
    assign rx[c].status = rx_status[c];
    assign rx[c].cap = '0;
    assign rx[c].host = '0;
    assign rx[c].active = 1'b1;
    assign eg[c].ready = eg_ready[c];
    assign eg_valid[c] = eg[c].valid;
    assign eg_sop[c] = eg[c].sop;
    assign eg_eop[c] = eg[c].eop;
    assign eg_stomp[c] = eg[c].stomp;
    assign eg_data[c] = eg[c].data;
    assign eg_nbytes[c] = eg[c].nbytes;
    assign eg_meta[c] = eg[c].meta;
  end

  for (genvar d = 0; d < NumDest; d++) begin : g_dest
    assign egress[d].out_valid = out_valid[d];
    assign egress[d].out_preemptable = out_preemptable[d];
    assign egress[d].out_entry = out_entry[d];
    assign egress[d].out_host = '0;
    assign egress[d].deq_valid = 1'b0;
    assign egress[d].deq_class = '0;
    assign egress[d].deq_preemptable = 1'b0;
    assign egress[d].head_valid = '0;
    for (genvar k = 0; k < NumClasses; k++) begin : g_head
      assign egress[d].head[k] = '0;
    end
    if (d == HostDest) begin : g_host
      assign reader_idle[HostCtx] = egress[d].reader_idle[0];
      assign copy_end[HostCtx] = egress[d].copy_end[0];
      assign copy_len[HostCtx] = egress[d].copy_len[0];
    end else begin : g_port
      assign reader_idle[2*d+:2] = egress[d].reader_idle;
      assign copy_end[2*d+:2] = egress[d].copy_end;
      assign copy_len[2*d] = egress[d].copy_len[0];
      assign copy_len[2*d+1] = egress[d].copy_len[1];
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_cfg
    assign pstate.state[p].tx_active = tx_active[p];
    assign pstate.state[p].rx_active = 1'b1;
    assign pstate.state[p].preempt_active = 1'b0;
    always_comb begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].ct_enable = p < TestPorts;
    end
  end
  assign cfg.global_cfg = '0;

  // Frame model

  class frame_c;
    int id;
    int port;
    int ctx;
    int len;
    byte unsigned data[];
    bit fcs_bad;
    bit no_room;
    bit ct_cand;
    bit record_at_eof;
    logic [NumDest-1:0] dest;
    drop_e drop;
    bit sdu_check;
    int max_sdu;
    int sid;
    int head;
    bit head_valid;
    longint eop_cycle;
    longint desc_cycle;
    bit sent_done;
    bit desc_seen;
    bit writer_ref;
    bit eof_seen;
    bit exp_sdu;
    bit may_cut;
    bit cut;
    int stored_len;
    bit result_known;
    bit result_good;
    bit abandoned;
    int refs;
    int ct_started_early;
    int lane;
    bit length_seen;
    bit runt;
    int pause[];
  endclass

  frame_c frames[$];
  frame_c by_head[int];
  int next_id = 0;
  int next_sid = 1;
  int failures = 0;
  bit exhaustion = 1'b0;
  string first_failure = "";

  // Errors are counted and the test goes on, so one run shows them all
  function automatic void report_error(string message);
    if (failures == 0) first_failure = message;
    failures++;
    $display("ERROR @%0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Receive side and pipeline model

  typedef struct {
    frame_c frame;
    bit mgmt;
    int tag;
  } record_t;

  record_t records[$];
  beat_t beat_line[longint];
  int mgmt_sent = 0;
  int mgmt_seen = 0;
  int sdu_events[int];
  frame_c sdu_frame[int];

  function automatic frame_c make_frame(int port, bit express, int len);
    frame_c f = new();
    f.id   = next_id++;
    f.port = port;
    f.ctx  = port == 8 ? HostCtx : 2 * port + (express ? 0 : 1);
    f.len  = len;
    f.data = new[len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    f.fcs_bad = 1'b0;
    f.no_room = 1'b0;
    f.dest = '0;
    f.drop = DROP_NONE;
    f.sdu_check = 1'b0;
    f.max_sdu = 2000;
    f.sid = 0;
    f.record_at_eof = !(port < TestPorts && express) || len <= 8 * HeaderWords;
    f.ct_cand = !f.record_at_eof;
    f.lane = -1;
    f.runt = 1'b0;
    return f;
  endfunction

  function automatic void randomize_frame(frame_c f);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 6) f.fcs_bad = 1'b1;

    // Half of port 2's frames end bad while the buffer runs out, so that some
    // frame is cut for want of a cell and then fails its FCS
    if (exhaustion && f.port == 2 && pick >= 50) f.fcs_bad = 1'b1;
    for (int p = 0; p < TestPorts; p++) begin
      if ($urandom_range(0, 2) == 0) f.dest[p] = 1'b1;
    end
    if ($urandom_range(0, 7) == 0) f.dest[HostDest] = 1'b1;
    pick = $urandom_range(0, 99);
    if (pick < 8 || (f.port >= TestPorts && f.port < NumPorts)) begin
      f.drop = DROP_METER;
      f.dest = '0;
    end else if (pick < 14 && !exhaustion) begin
      f.sdu_check = 1'b1;
      f.max_sdu = $urandom_range(64, 1200);
      f.sid = next_sid++;
    end
  endfunction

  // An open frame is cut by the writer whatever its FCS turns out to be,
  // while an ended bad frame is dropped as bad before its length is judged.
  function automatic void finish_model(frame_c f);
    f.exp_sdu = f.sdu_check && f.drop == DROP_NONE && f.len > f.max_sdu;
    if (f.exp_sdu) begin
      sdu_events[f.sid] = 0;
      sdu_frame[f.sid]  = f;
    end
  endfunction

  function automatic void settle_sdu(frame_c f, bit writer_ref);
    if (f.exp_sdu && f.fcs_bad && !writer_ref) begin
      f.exp_sdu = 1'b0;
      sdu_events.delete(f.sid);
    end
  endfunction

  // Buffer pressure from the testbench's own count of cells held by frames.
  // Counting every open frame at its full length makes this an upper bound, so
  // a cut is accepted whenever the buffer could have been short of cells.
  int held_cells = 0;
  int recent_free[$];
  int recent_sum = 0;
  frame_c open_frames[$];
  bit pressure;

  always @(posedge clk) begin
    pressure = held_cells + recent_sum + 2 * NumCtx + 16 >= CELLS;
    for (int i = open_frames.size() - 1; i >= 0; i--) begin
      if (pressure) open_frames[i].may_cut = 1'b1;
      if (open_frames[i].sent_done && open_frames[i].eop_cycle + 64 < cycle) open_frames.delete(i);
    end
  end

  int recent_cells[$];

  task automatic send_frame(frame_c f);
    int words;
    words = (f.len + 7) / 8;
    finish_model(f);
    for (int w = 0; w < words; w++) begin
      int count;
      logic [63:0] word;
      count = (w == words - 1) ? f.len - 8 * w : 8;
      word  = '0;
      if (w < f.pause.size()) repeat (f.pause[w]) @(posedge clk);
      for (int k = 0; k < count; k++) word[8*k+:8] = f.data[8*w+k];
      @(posedge clk);
      rx_valid[f.ctx] <= 1'b1;
      rx_sop[f.ctx] <= w == 0;
      rx_eop[f.ctx] <= w == words - 1;
      rx_data[f.ctx] <= word;
      rx_nbytes[f.ctx] <= 4'(count);
      rx_status[f.ctx] <= '0;
      rx_status[f.ctx].fcs_bad <= f.fcs_bad && !f.runt && w == words - 1;
      rx_status[f.ctx].runt <= f.runt && w == words - 1;
      @(posedge clk);
      rx_valid[f.ctx] <= 1'b0;
      if (w == 0) begin
        f.head = int'(ctxhead.head[f.ctx]);
        f.head_valid = ctxhead.head_valid[f.ctx];
        frames.push_back(f);
        open_frames.push_back(f);
        if (f.no_room && f.head_valid)
          report_error($sformatf("frame %0d got a head cell without record room", f.id));
        if (f.head_valid) begin
          if (by_head.exists(f.head))
            report_error($sformatf(
                         "head %0d handed out twice (frame %0d ctx %0d, earlier %0d ctx %0d sent %0d desc %0d refs %0d)",
                         f.head,
                         f.id,
                         f.ctx,
                         by_head[f.head].id,
                         by_head[f.head].ctx,
                         by_head[f.head].sent_done,
                         by_head[f.head].desc_seen,
                         by_head[f.head].refs
                         ));
          by_head[f.head] = f;
          held_cells += (f.len + 63) / 64;
        end else begin
          no_cell_expected[f.port]++;
          if (!pressure && !f.no_room)
            report_error($sformatf("frame %0d got no head cell without pressure", f.id));
        end
      end
      if (f.head_valid && f.ct_cand && w == HeaderWords - 1) begin
        records.push_back('{frame: f, mgmt: 1'b0, tag: 0});
      end
    end
    f.eop_cycle = cycle;
    f.sent_done = 1'b1;
    if (f.head_valid && f.record_at_eof) records.push_back('{frame: f, mgmt: 1'b0, tag: 0});
  endtask

  int no_cell_expected[NumDest];

  // One beat every other cycle, a fixed delay to the buffer stage
  always @(posedge clk) begin
    beat_in.valid <= 1'b0;
    if (cycle % 2 == 0 && records.size() != 0) begin
      record_t r;
      beat_t   b;
      frame_c  f;
      r = records.pop_front();
      b = '0;
      if (r.mgmt) begin
        b.mgmt_valid = 1'b1;
        b.mgmt.index = 16'(r.tag);
        b.mgmt.table_id = TBL_METER;
      end else begin
        f = r.frame;
        b.frame.ctx = ctx_t'(f.ctx);
        b.frame.head = cell_t'(f.head);
        b.frame.at_eof = f.record_at_eof;
        b.frame.len_valid = f.record_at_eof;
        b.frame.len = f.record_at_eof ? len_t'(f.len) : '0;
        b.frame.good = f.record_at_eof && !f.fcs_bad;
        b.frame.ct_candidate = f.ct_cand;
        b.frame.dest = f.dest;
        b.frame.drop = f.drop;
        b.frame.sdu_check = f.sdu_check;
        b.frame.max_sdu = len_t'(f.max_sdu);
        b.frame.sid = stream_t'(f.sid);
        b.frame.seq = seq_t'(f.id);
        b.frame.vid = vid_t'(f.id);
      end
      beat_line[cycle+longint'(PipeDelay)] = b;
    end
    if (beat_line.exists(cycle)) begin
      beat_in.valid <= 1'b1;
      beat_in.beat  <= beat_line[cycle];
      beat_line.delete(cycle);
    end
  end

  // Queue manager model

  typedef struct {
    frame_c frame;
    entry_t entry;
  } copy_t;

  copy_t queue[NumEgCtx][$];
  copy_t active[NumEgCtx][$];
  int blocked[NumEgCtx];
  bit copy_tx_down[NumEgCtx][$];
  int free_queue[$];
  int tx_reset_expected[NumDest];
  int truncated_expected[NumDest];
  int bad_frame_descs[NumDest];
  int desc_count = 0;
  int eof_count = 0;
  int frees_sent = 0;
  int ct_early = 0;
  int ct_deep = 0;
  int ct_no_copy_release = 0;
  int tx_down_during_write = 0;
  int cut_frames = 0;
  int cut_bad_frames = 0;
  int sdu_ended = 0;
  int sdu_unended = 0;
  int stomped = 0;
  int discarded_bad = 0;
  int copies_done = 0;
  int status_bypassed = 0;
  int status_after_write = 0;
  int carried_words = 0;
  int carried_before;
  int carried_most = 0;

  // Stage lookups next to the status write of the same frame, and cells that
  // arrive while the last word of the cell before still waits. Their results
  // are checked with every other descriptor and word.
  logic status_we_before = 1'b0;
  cell_t status_waddr_before;
  logic [NumEgCtx-1:0] carried;
  int carried_count[NumEgCtx];

  always @(posedge clk) begin
    if (!rst) begin
      if (dut.u_stage.frame_beat && dut.u_stage.ending) status_bypassed++;
      if (dut.u_stage.status_re && status_we_before &&
          status_waddr_before == dut.u_stage.status_raddr)
        status_after_write++;
      for (int c = 0; c < NumEgCtx; c++) begin
        if (carried[c]) begin
          carried_words += carried_count[c];
          if (carried_count[c] > carried_most) carried_most = carried_count[c];
        end
      end
    end
    status_we_before <= !rst && dut.status_we;
    status_waddr_before <= dut.status_waddr;
  end

  for (genvar c = 0; c < NumEgCtx; c++) begin : g_carry
    assign carried[c] = dut.g_reader[c].u_reader.read_arrive &&
        dut.g_reader[c].u_reader.buffer_words != '0 && !dut.g_reader[c].u_reader.word_out;
    assign carried_count[c] = int'(dut.g_reader[c].u_reader.buffer_words);
  end

  function automatic int port_index(int ctx);
    return ctx == HostCtx ? HostDest : ctx / 2;
  endfunction

  // A frame stored shorter than sent was cut for want of a cell, unless its
  // maximum SDU cut it while open. Only a frame that ended good on the wire
  // counts in CNT_RX_TRUNCATED, whatever its lookup decided.
  function automatic void note_length(frame_c f, int len, bit ended);
    if (f.length_seen) return;
    f.length_seen = 1'b1;
    if (len >= f.len || (f.exp_sdu && !ended)) return;
    if (f.fcs_bad) cut_bad_frames++;
    else truncated_expected[port_index(f.ctx)]++;
  endfunction

  function automatic void drop_ref(frame_c f, string why);
    if (f.refs <= 0) begin
      report_error($sformatf("frame %0d head %0d: %s with no reference left", f.id, f.head, why));
      return;
    end
    f.refs--;
    if (f.refs == 0) begin
      free_queue.push_back(f.head);
    end
  endfunction

  function automatic void check_result(frame_c f, bit good, int len, bit ended, string where);
    if (f.result_known) begin
      if (good != f.result_good || len != f.stored_len)
        report_error($sformatf("frame %0d: %s result differs from earlier report", f.id, where));
      return;
    end
    f.result_known = 1'b1;
    f.result_good  = good;
    f.stored_len   = len;
    if (f.exp_sdu && ended) begin
      if (!good || len != f.len) begin
        if (!f.may_cut)
          report_error($sformatf("frame %0d: ended SDU frame stored as %0d/%0d", f.id, good, len));
        else begin
          cut_frames++;
        end
      end
    end else if (f.exp_sdu) begin
      if (good)
        report_error($sformatf("frame %0d over its SDU limit reported good (%s)", f.id, where));
      // The stage claims the frame three cycles before its descriptor. A frame
      // whose last word came well after that, and which still had two words
      // to go past its limit, must have been cut short.
      if (f.eop_cycle > f.desc_cycle + 1 && f.len > f.max_sdu + 16 && len == f.len)
        report_error($sformatf("frame %0d: open SDU violation not cut", f.id));
      if (len <= f.max_sdu || len > f.len)
        report_error($sformatf(
                     "frame %0d: cut length %0d outside (%0d, %0d]", f.id, len, f.max_sdu, f.len));
    end else if (f.fcs_bad) begin
      if (good || len > f.len || (len != f.len && !f.may_cut))
        report_error($sformatf("frame %0d: bad frame reported as %0d/%0d", f.id, good, len));
    end else if (!good || len != f.len) begin
      if (!f.may_cut)
        report_error($sformatf("frame %0d: good frame cut to %0d bytes (%s)", f.id, len, where));
      else if (good || len > f.len || len == 0)
        report_error($sformatf("frame %0d: bad truncation", f.id));
      else begin
        cut_frames++;
      end
    end
  endfunction

  always @(posedge clk) begin
    while (recent_free.size() != 0 && longint'(recent_free[0]) + 64 < cycle) begin
      void'(recent_free.pop_front());
      recent_sum -= recent_cells.pop_front();
    end
    if (!rst) begin
      // Descriptors
      if (desc_out.valid) begin
        desc_t  d;
        frame_c f;
        d = desc_out.desc;
        desc_count++;
        if (!by_head.exists(int'(d.head))) begin
          report_error($sformatf("descriptor for unknown head %0d", d.head));
        end else begin
          f = by_head[int'(d.head)];
          if (f.desc_seen) report_error($sformatf("second descriptor for frame %0d", f.id));
          f.desc_seen  = 1'b1;
          f.desc_cycle = cycle;
          f.writer_ref = d.writer_ref;
          if (int'(d.ctx) != f.ctx) report_error($sformatf("frame %0d: descriptor context", f.id));
          if (d.seq != seq_t'(f.id))
            report_error($sformatf("frame %0d: descriptor sequence", f.id));
          settle_sdu(f, d.writer_ref);
          if (!d.writer_ref) begin
            if (!f.sent_done && !f.may_cut)
              report_error($sformatf("frame %0d ended before its last word", f.id));
            if (!d.len_valid) report_error($sformatf("frame %0d ended without length", f.id));
          end
          if (d.ct != '0 && !d.writer_ref)
            report_error($sformatf("frame %0d: cut-through bit on an ended frame", f.id));
          for (int p = 0; p < NumPorts; p++) begin
            bit want;
            want = d.writer_ref && f.ct_cand && d.dest[p] && p < TestPorts;
            if (d.ct[p] != want) report_error($sformatf("frame %0d: ct bit of port %0d", f.id, p));
          end
          if (d.ct[HostDest]) report_error($sformatf("frame %0d: ct bit on the host", f.id));
          if (f.drop != DROP_NONE) begin
            if (d.reason != f.drop || d.dest != '0)
              report_error($sformatf("frame %0d: dropped frame descriptor", f.id));
          end else if (!d.writer_ref) begin
            check_result(f, d.reason != DROP_BAD_FRAME, int'(d.len), 1'b1, "desc");
            if (f.exp_sdu && f.result_good) begin
              sdu_ended++;
              if (d.reason != DROP_SDU || d.dest != '0)
                report_error($sformatf("frame %0d: ended SDU violation not dropped", f.id));
              f.result_good = 1'b0;
            end else if (!f.result_good) begin
              if (d.reason != DROP_BAD_FRAME || d.dest != '0)
                report_error($sformatf("frame %0d: ended bad frame not dropped", f.id));
            end else if (d.reason != DROP_NONE || d.dest != f.dest) begin
              report_error($sformatf("frame %0d: good ended frame lost its destinations", f.id));
            end
          end else if (d.reason != DROP_NONE || d.dest != f.dest) begin
            report_error($sformatf("frame %0d: open frame descriptor changed", f.id));
          end
          if (d.reason == DROP_BAD_FRAME) bad_frame_descs[port_index(f.ctx)]++;
          if (!d.writer_ref) note_length(f, int'(d.len), 1'b1);
          if (d.writer_ref && f.exp_sdu) sdu_unended++;
          if (d.writer_ref && f.ct_cand && d.dest == '0) ct_no_copy_release++;

          f.refs = $countones(d.dest) + int'(d.writer_ref);
          for (int p = 0; p < NumDest; p++) begin
            if (d.dest[p]) begin
              copy_t c;
              int ctx;
              c.frame = f;
              c.entry = '0;
              c.entry.head = d.head;
              c.entry.ctx = d.ctx;
              c.entry.len_valid = d.len_valid;
              c.entry.len = d.len;
              c.entry.ct = d.ct[p];
              c.entry.seq = d.seq;
              c.entry.vid = d.vid;
              ctx = p == HostDest ? HostCtx : 2 * p + (d.ct[p] ? 0 : int'($urandom_range(0, 1)));
              if (p != HostDest && f.lane >= 0) ctx = 2 * p + f.lane;
              queue[ctx].push_back(c);
            end
          end
          if (f.refs == 0) begin
            free_queue.push_back(f.head);
          end
        end
      end

      // Writer releases
      if (eof.valid) begin
        frame_c f;
        eof_count++;
        if (!by_head.exists(int'(eof.eof.head))) begin
          report_error($sformatf("release for unknown head %0d", eof.eof.head));
        end else begin
          f = by_head[int'(eof.eof.head)];
          if (!f.desc_seen || !f.writer_ref || f.desc_cycle >= cycle)
            report_error($sformatf("frame %0d: release not after an open descriptor", f.id));
          if (f.eof_seen) report_error($sformatf("frame %0d: second release", f.id));
          f.eof_seen = 1'b1;
          if (int'(eof.eof.ctx) != f.ctx)
            report_error($sformatf("frame %0d: release context", f.id));
          if (int'(eof.eof.cells) != (int'(eof.eof.len) + 63) / 64)
            report_error($sformatf("frame %0d: release cell count", f.id));
          if (f.drop == DROP_NONE)
            check_result(f, eof.eof.good, int'(eof.eof.len), 1'b0, "release");
          note_length(f, int'(eof.eof.len), 1'b0);
          drop_ref(f, "release");
        end
      end

      // Decrements
      if (ref_out.valid && ref_out.ready) begin
        if (ref_out.update.op != REF_DECREMENT || ref_out.update.value != 1)
          report_error("reference update is not a decrement of one");
        if (!by_head.exists(int'(ref_out.update.head))) begin
          report_error($sformatf("decrement for unknown head %0d", ref_out.update.head));
        end else begin
          drop_ref(by_head[int'(ref_out.update.head)], "decrement");
        end
      end
      ref_out.ready <= $urandom_range(0, 4) != 0;

      // Frees
      if (free_in.valid && free_in.ready) begin
        if (by_head.exists(int'(free_in.head))) begin
          held_cells -= (by_head[int'(free_in.head)].len + 63) / 64;
          recent_free.push_back(int'(cycle));
          recent_cells.push_back((by_head[int'(free_in.head)].len + 63) / 64);
          recent_sum += (by_head[int'(free_in.head)].len + 63) / 64;
        end
        by_head.delete(int'(free_in.head));
        void'(free_queue.pop_front());
        frees_sent++;
      end
      free_in.valid <= 1'b0;
      if (free_queue.size() != 0 && !(free_in.valid && free_in.ready && free_queue.size() == 0))
        begin
        free_in.valid <= 1'b1;
        free_in.head  <= cell_t'(free_queue[0]);
      end

      // Management beats
      if (mgmt_done.valid) begin
        if (!mgmt_done.beat.mgmt_valid || int'(mgmt_done.beat.mgmt.index) != mgmt_seen)
          report_error("management beat out of order");
        mgmt_seen++;
      end

      // Late SDU events
      if (sdu_viol.valid) begin
        if (!sdu_events.exists(int'(sdu_viol.index)))
          report_error($sformatf("SDU event for stream %0d that has no violation", sdu_viol.index));
        else sdu_events[int'(sdu_viol.index)]++;
      end
    end
  end

  // Dequeue to the readers, one lane per destination and cycle
  always @(posedge clk) begin
    out_valid <= '0;
    if (!rst) begin
      for (int d = 0; d < NumDest; d++) begin
        int first_lane;
        bit done;
        done = 1'b0;
        first_lane = $urandom_range(0, 1);
        for (int k = 0; k < 2; k++) begin
          int ctx;
          int lane;
          lane = (first_lane + k) % 2;
          ctx  = d == HostDest ? HostCtx : 2 * d + lane;
          if (d == HostDest && lane == 1) continue;
          if (blocked[ctx] > 0) begin
            blocked[ctx]--;
            continue;
          end
          if (!done && reader_idle[ctx] && queue[ctx].size() != 0) begin
            copy_t c;
            c = queue[ctx].pop_front();
            out_valid[d] <= 1'b1;
            out_preemptable[d] <= 1'(lane);
            out_entry[d] <= c.entry;
            active[ctx].push_back(c);
            copy_tx_down[ctx].push_back(d != HostDest && !tx_active[d]);
            if (d != HostDest && !tx_active[d]) tx_reset_expected[d]++;
            blocked[ctx] = 1;
            done = 1'b1;
          end
        end
      end
    end
  end

  // Egress capture

  byte unsigned got[NumEgCtx][$];
  bit got_sop[NumEgCtx];
  bit got_stomp[NumEgCtx];
  bit got_copy_end[NumEgCtx];
  longint sop_cycle[NumEgCtx];
  longint deep_cycle[NumEgCtx];
  bit prev_idle[NumEgCtx];
  bit ready_hold = 1'b0;
  bit ready_slow = 1'b0;
  bit ready_draw;
  int ready_wait[NumEgCtx];

  task automatic resolve(int ctx);
    copy_t c;
    frame_c f;
    bit down;
    if (active[ctx].size() == 0) begin
      report_error($sformatf("reader %0d went idle with no copy", ctx));
      return;
    end
    c = active[ctx].pop_front();
    down = copy_tx_down[ctx].pop_front();
    f = c.frame;
    copies_done++;
    if (!got_sop[ctx]) begin
      if (down) begin
        if (c.entry.ct && !f.sent_done) tx_down_during_write++;
      end else if (!f.fcs_bad && !f.exp_sdu && !f.may_cut) begin
        report_error($sformatf("copy of good frame %0d on context %0d discarded", f.id, ctx));
      end else begin
        discarded_bad++;
      end
    end else begin
      if (down) report_error($sformatf("copy of frame %0d sent although transmit was down", f.id));
      if (!f.result_known) report_error($sformatf("frame %0d copy ended before its result", f.id));
      if (got[ctx].size() != f.stored_len)
        report_error(
            $sformatf(
            "frame %0d copy on %0d: %0d bytes, stored %0d", f.id, ctx, got[ctx].size(), f.stored_len
            ));
      foreach (got[ctx][i]) begin
        if (i < f.len && got[ctx][i] != f.data[i]) begin
          report_error($sformatf("frame %0d copy on %0d: byte %0d differs", f.id, ctx, i));
          break;
        end
      end
      if (got_stomp[ctx] != !f.result_good)
        report_error($sformatf("frame %0d copy on %0d: stomp %0d", f.id, ctx, got_stomp[ctx]));
      if (got_stomp[ctx]) stomped++;
      if (c.entry.ct && sop_cycle[ctx] < f.eop_cycle && f.len >= 512) ct_early++;
      if (c.entry.ct && deep_cycle[ctx] != 0 && deep_cycle[ctx] < f.eop_cycle && f.len >= 512)
        ct_deep++;
    end
    if (got_copy_end[ctx] == c.entry.len_valid)
      report_error($sformatf(
                   "frame %0d copy on %0d: copy_end %0d for len_valid %0d",
                   f.id,
                   ctx,
                   got_copy_end[ctx],
                   c.entry.len_valid
                   ));
    got[ctx].delete();
    deep_cycle[ctx] = 0;
    got_sop[ctx] = 1'b0;
    got_stomp[ctx] = 1'b0;
    got_copy_end[ctx] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      for (int ctx = 0; ctx < NumEgCtx; ctx++) begin
        if (eg_valid[ctx] && eg_ready[ctx]) begin
          if (eg_sop[ctx] != !got_sop[ctx])
            report_error($sformatf("sop framing on context %0d", ctx));
          if (eg_sop[ctx]) begin
            got_sop[ctx]   = 1'b1;
            sop_cycle[ctx] = cycle;
            if (active[ctx].size() != 0 &&
                (eg_meta[ctx].seq != active[ctx][0].entry.seq ||
                 eg_meta[ctx].ct != active[ctx][0].entry.ct))
              report_error($sformatf("edit metadata on context %0d", ctx));
          end
          for (int k = 0; k < int'(eg_nbytes[ctx]); k++) got[ctx].push_back(eg_data[ctx][8*k+:8]);
          if (deep_cycle[ctx] == 0 && got[ctx].size() >= 3 * 64) deep_cycle[ctx] = cycle;
          if (eg_nbytes[ctx] != 8 && !eg_eop[ctx]) report_error("short word before eop");
          if (eg_eop[ctx]) got_stomp[ctx] = eg_stomp[ctx];
        end
        if (copy_end[ctx]) begin
          if (got_copy_end[ctx]) report_error($sformatf("second copy_end on context %0d", ctx));
          got_copy_end[ctx] = 1'b1;
          if (active[ctx].size() == 0 || active[ctx][0].entry.len_valid)
            report_error($sformatf("copy_end on context %0d for a copy of known length", ctx));
          else if (int'(copy_len[ctx]) != got[ctx].size())
            report_error(
                $sformatf(
                "copy_len %0d on context %0d, sent %0d", copy_len[ctx], ctx, got[ctx].size()));
        end
        if (reader_idle[ctx] && !prev_idle[ctx]) resolve(ctx);
        prev_idle[ctx] = reader_idle[ctx];
        ready_draw = $urandom_range(0, 9) != 0;
        if (ready_wait[ctx] != 0) ready_wait[ctx]--;
        else if (ready_slow && eg_valid[ctx] && eg_ready[ctx] &&
                 (got[ctx].size() % 256 == 104 || got[ctx].size() % 256 == 248))
          ready_wait[ctx] = 12;
        eg_ready[ctx] <= !ready_hold && (ready_slow ? ready_wait[ctx] == 0 : ready_draw);
      end
    end
  end

  // Counters and registers

  int cnt_no_cell  [NumDest];
  int cnt_tx_reset [NumDest];
  int cnt_truncated[NumDest];
  int cnt_bad_frame[NumDest];

  always @(posedge clk) begin
    if (!rst && cnt.valid) begin
      case (cnt.counter)
        CNT_DROP_NO_CELL: cnt_no_cell[int'(cnt.index)] += int'(cnt.amount);
        CNT_DROP_TX_RESET: cnt_tx_reset[int'(cnt.index)] += int'(cnt.amount);
        CNT_DROP_BAD_FRAME: cnt_bad_frame[int'(cnt.index)] += int'(cnt.amount);
        CNT_RX_TRUNCATED: cnt_truncated[int'(cnt.index)] += int'(cnt.amount);
        default: report_error($sformatf("unexpected counter code %0d", cnt.counter));
      endcase
    end
  end

  task automatic reg_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit err);
    @(posedge clk);
    regs.req <= 1'b1;
    regs.we <= write;
    regs.addr <= RegAddrW'(32'h7_0000 + addr);
    regs.wdata <= wdata;
    regs.wstrb <= 4'hF;
    @(posedge clk);
    regs.req <= 1'b0;
    while (!regs.ack) @(posedge clk);
    rdata = int'(regs.rdata);
    err   = regs.err;
  endtask

  // Traffic

  task automatic port_traffic(int port, int count, int min_len, int max_len);
    for (int n = 0; n < count; n++) begin
      frame_c f;
      int gap;
      f = make_frame(port, port == 8 ? 1'b1 : $urandom_range(0, 3) != 0,
                     $urandom_range(min_len, max_len));
      randomize_frame(f);
      send_frame(f);
      gap = 6 + $urandom_range(0, 3);
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic check_counters();
    for (int p = 0; p < NumDest; p++) begin
      if (cnt_no_cell[p] != no_cell_expected[p])
        report_error($sformatf("no-cell count of port %0d", p));
      if (cnt_tx_reset[p] != tx_reset_expected[p])
        report_error($sformatf("tx reset count of port %0d", p));
      if (cnt_bad_frame[p] != bad_frame_descs[p])
        report_error($sformatf("bad frame count of port %0d", p));
      if (cnt_truncated[p] != truncated_expected[p])
        report_error($sformatf(
                     "truncated count of port %0d is %0d, expected %0d",
                     p,
                     cnt_truncated[p],
                     truncated_expected[p]
                     ));
    end
  endtask

  // Everything in flight is forgotten by the core reset, and so by the models
  task automatic core_reset();
    for (int c = 0; c < NumCtx; c++) rx_valid[c] <= 1'b0;
    @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    free_in.valid <= 1'b0;
    foreach (frames[i]) frames[i].abandoned = 1'b1;
    by_head.delete();
    records.delete();
    beat_line.delete();
    free_queue.delete();
    open_frames.delete();
    recent_free.delete();
    recent_cells.delete();
    recent_sum = 0;
    held_cells = 0;
    sdu_events.delete();
    for (int c = 0; c < NumEgCtx; c++) begin
      queue[c].delete();
      active[c].delete();
      copy_tx_down[c].delete();
      got[c].delete();
      deep_cycle[c] = 0;
      got_sop[c] = 1'b0;
      got_stomp[c] = 1'b0;
      got_copy_end[c] = 1'b0;
      blocked[c] = 0;
      prev_idle[c] = 1'b1;
    end
    for (int d = 0; d < NumDest; d++) begin
      no_cell_expected[d] = 0;
      tx_reset_expected[d] = 0;
      truncated_expected[d] = 0;
      bad_frame_descs[d] = 0;
      cnt_no_cell[d] = 0;
      cnt_tx_reset[d] = 0;
      cnt_truncated[d] = 0;
      cnt_bad_frame[d] = 0;
    end
    mgmt_seen = mgmt_sent;
    rst <= 1'b0;
  endtask

  task automatic idle_wait(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    longint start;
    start = cycle;
    while (cycle - start < 60000) begin
      bit busy;
      busy = records.size() != 0 || beat_line.size() != 0 || free_queue.size() != 0;
      for (int c = 0; c < NumEgCtx; c++) begin
        if (queue[c].size() != 0 || active[c].size() != 0) busy = 1'b1;
      end
      foreach (frames[i]) begin
        if (!frames[i].abandoned && frames[i].head_valid &&
            (!frames[i].desc_seen || frames[i].refs != 0))
          busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
    end
    idle_wait(100);
  endtask

  // Cut-through frame whose only copy is refused: the release frees it
  task automatic case_ct_no_copy();
    frame_c f;
    f = make_frame(0, 1'b1, 1400);
    f.drop = DROP_METER;
    send_frame(f);
  endtask

  // Transmit side down on port 2 while a cut-through frame to it is written
  task automatic case_tx_down();
    frame_c f;
    f = make_frame(1, 1'b1, 1500);
    f.dest = 9'b000000100;
    fork
      send_frame(f);
      begin
        idle_wait(20);
        tx_active[2] <= 1'b0;
        idle_wait(120);
        tx_active[2] <= 1'b1;
      end
    join
  endtask

  // Both egress contexts of port 2 at once. A long store-and-forward copy is
  // mid-read on the preemptable context when a short one is dequeued on the
  // express context, which takes the port's next read slot, so its first word
  // leaves within one wheel revolution plus the status read and cell read.
  localparam int ExpressStartBound = 16;
  int express_first_worst = 0;

  task automatic case_express_first();
    for (int trial = 0; trial < 12; trial++) begin
      frame_c slow;
      frame_c quick;
      longint taken;
      int waited;
      slow = make_frame(1, 1'b0, 1500);
      slow.dest = 9'b000000100;
      slow.lane = 1;
      send_frame(slow);
      while (got[5].size() < 256 + 8 * trial) @(posedge clk);
      quick = make_frame(0, 1'b0, 100 + 8 * trial);
      quick.dest = 9'b000000100;
      quick.lane = 0;
      send_frame(quick);
      while (reader_idle[4]) @(posedge clk);
      taken = cycle;
      while (!(eg_valid[4] && eg_ready[4] && eg_sop[4])) @(posedge clk);
      waited = int'(cycle - taken);
      if (waited > express_first_worst) express_first_worst = waited;
      if (waited > ExpressStartBound)
        report_error($sformatf("express copy started %0d cycles after its dequeue", waited));
      if (got[5].size() == 0 || got[5].size() >= slow.len)
        report_error("preemptable copy not mid-read when the express copy started");
      drain();
    end
    $display("express first: worst %0d cycles from dequeue to first word", express_first_worst);
  endtask

  // One-word host frame refused at sop while the parser has no record room.
  // The refusal is counted as no cell, and the next frame on the context must
  // still be written, which a one-word frame can upset because its sop is also
  // its eop.
  task automatic case_refused_runt();
    frame_c runt;
    frame_c next;
    runt = make_frame(8, 1'b1, 6);
    runt.dest = 9'b000000001;
    runt.no_room = 1'b1;
    record_room[HostCtx] <= 1'b0;
    send_frame(runt);
    record_room[HostCtx] <= 1'b1;
    idle_wait(6);

    next = make_frame(8, 1'b1, 200);
    next.dest = 9'b000000001;
    send_frame(next);
    drain();

    if (runt.head_valid) report_error("one-word frame written without record room");
    if (!next.head_valid || !next.desc_seen)
      report_error($sformatf("frame %0d after a refused one-word frame got no descriptor", next.id
                   ));
    if (cnt_no_cell[HostDest] != no_cell_expected[HostDest])
      report_error($sformatf(
                   "host no-cell count %0d after a refused one-word frame, expected %0d",
                   cnt_no_cell[HostDest],
                   no_cell_expected[HostDest]
                   ));
  endtask

  // Runts of 19 bytes every 9 cycles on the express contexts of ports 0 and
  // 1, host frames of 1 to 7 bytes every 4 cycles, and good frames on the
  // preemptable context of port 1 meanwhile. The runts come faster than the
  // wheel writes one cell per context, so they must retire without a write
  // and leave the staging cells free. Each run ends with a good frame right
  // behind the last runt, which must be kept.
  int unwritten_retires = 0;

  always @(posedge clk) begin
    if (!rst && dut.drop_take != '0) unwritten_retires++;
  end

  task automatic runt_run(int port, bit express, int count, int min_len, int max_len, int gap);
    frame_c f;
    for (int n = 0; n < count; n++) begin
      f = make_frame(port, express, $urandom_range(min_len, max_len));
      f.fcs_bad = 1'b1;
      send_frame(f);
      repeat (gap) @(posedge clk);
    end
    f = make_frame(port, express, 60);
    f.dest = 9'b000000100;
    send_frame(f);
  endtask

  task automatic case_runt_flood();
    int retires_before;
    int first;
    retires_before = unwritten_retires;
    first = frames.size();
    fork
      runt_run(0, 1'b1, 60, 19, 19, 3);
      runt_run(1, 1'b1, 60, 19, 19, 3);
      runt_run(8, 1'b1, 60, 1, 7, 2);
      for (int n = 0; n < 8; n++) begin
        frame_c f;
        f = make_frame(1, 1'b0, 200);
        f.dest = 9'b000000100;
        send_frame(f);
        idle_wait(6);
      end
    join
    drain();
    for (int i = first; i < frames.size(); i++) begin
      if (!frames[i].head_valid)
        report_error($sformatf("frame %0d of %0d bytes refused in the runt flood", frames[i].id,
                               frames[i].len));
    end
    $display("runt flood: %0d frames, %0d retired without a write", frames.size() - first,
             unwritten_retires - retires_before);
    if (unwritten_retires - retires_before != 180)
      report_error($sformatf("%0d runts retired without a write, expected 180",
                             unwritten_retires - retires_before));
  endtask

  // Frames back to back on XGMII at the smallest gap: the terminate, then
  // five bytes to the next start, which goes on lane 0 or 4. A word is passed
  // on once the byte after it has arrived (the last one after the
  // terminate), at most one per receive cycle (two core cycles), and an eop
  // and the next sop are three cycles apart at least. Lengths are frame
  // bytes without the FCS.
  function automatic void wire_pace(frame_c group[$]);
    int start;
    longint prev;
    start = 0;
    prev  = 0;
    foreach (group[i]) begin
      int words;
      int term;
      words = (group[i].len + 7) / 8;
      term = start + 8 + group[i].len + 4;
      group[i].pause = new[words];
      for (int w = 0; w < words; w++) begin
        int need;
        longint at;
        need = w == words - 1 ? term : start + 16 + 8 * w;
        at   = 2 * longint'(need / 8) + 2;
        if (i == 0 && w == 0) prev = at - 2;
        if (at < prev + 2) at = prev + 2;
        if (w == 0 && i != 0 && at < prev + 3) at = prev + 3;
        group[i].pause[w] = int'(at - prev - 2);
        prev = at;
      end
      start = (term + 5 + 3) / 4 * 4;
    end
  endfunction

  function automatic frame_c wire_frame(int port, bit express, int len, bit runt);
    frame_c f;
    f = make_frame(port, express, len);
    f.ct_cand = 1'b0;
    f.record_at_eof = 1'b1;
    f.runt = runt;
    f.fcs_bad = runt;
    f.dest = 9'b000000010;
    f.lane = $urandom_range(0, 1);
    return f;
  endfunction

  // Runts behind a good frame whose last cell waits for its write slot, on
  // one store-and-forward context with every other context idle: forty
  // groups of a two-cell frame, two runts of 1 to 8 bytes and a 60-byte
  // frame, then 1,200 frames that mix runts of 1 to 59 bytes with good frames
  // of 60 to 91 bytes. No frame may be refused, every runt retires without a
  // cell write and is dropped as bad, and every good frame is forwarded.
  localparam int RuntGroups = 40;
  localparam int MixBursts = 40;
  localparam int MixBurstFrames = 30;

  task automatic runt_staging_run(int port, bit express);
    frame_c group[$];
    int first;
    int runts;
    int retires_before;
    int no_cell_before;
    first = frames.size();
    runts = 0;
    retires_before = unwritten_retires;
    no_cell_before = cnt_no_cell[port];

    for (int n = 0; n < RuntGroups; n++) begin
      group.delete();
      group.push_back(wire_frame(port, express, $urandom_range(68, 116), 1'b0));
      group.push_back(wire_frame(port, express, $urandom_range(1, 8), 1'b1));
      group.push_back(wire_frame(port, express, $urandom_range(1, 8), 1'b1));
      group.push_back(wire_frame(port, express, 60, 1'b0));
      runts += 2;
      wire_pace(group);
      foreach (group[i]) send_frame(group[i]);
      idle_wait($urandom_range(200, 400));
    end

    for (int n = 0; n < MixBursts; n++) begin
      group.delete();
      for (int k = 0; k < MixBurstFrames; k++) begin
        if ($urandom_range(0, 1) == 0) begin
          group.push_back(wire_frame(port, express, $urandom_range(1, 59), 1'b1));
          runts++;
        end else begin
          group.push_back(wire_frame(port, express, $urandom_range(60, 91), 1'b0));
        end
      end
      wire_pace(group);
      foreach (group[i]) send_frame(group[i]);
      idle_wait($urandom_range(20, 200));
    end
    drain();

    for (int i = first; i < frames.size(); i++) begin
      frame_c f;
      f = frames[i];
      if (!f.head_valid) begin
        report_error($sformatf(
                     "runt staging: frame %0d (%0d bytes, runt %0d) on context %0d refused",
                     f.id,
                     f.len,
                     f.runt,
                     f.ctx
                     ));
      end else if (!f.desc_seen || !f.result_known) begin
        report_error($sformatf("runt staging: frame %0d has no result", f.id));
      end else if (f.result_good == f.runt || f.stored_len != f.len) begin
        report_error($sformatf(
                     "runt staging: frame %0d (runt %0d) stored as %0d/%0d",
                     f.id,
                     f.runt,
                     f.result_good,
                     f.stored_len
                     ));
      end
    end
    if (cnt_no_cell[port] != no_cell_before)
      report_error($sformatf("runt staging: CNT_DROP_NO_CELL of port %0d moved", port));
    if (unwritten_retires - retires_before != runts)
      report_error($sformatf(
                   "runt staging: %0d of %0d runts retired without a write",
                   unwritten_retires - retires_before,
                   runts
                   ));
    $display("runt staging, port %0d %s: %0d frames, %0d runts", port,
             port == 8 ? "host" : express ? "express" : "preemptable", frames.size() - first,
             runts);
  endtask

  task automatic case_runt_staging();
    runt_staging_run(0, 1'b1);
    runt_staging_run(0, 1'b0);
    runt_staging_run(8, 1'b1);
  endtask

  // Maximum SDU on a frame that has ended and on one that has not
  task automatic case_sdu();
    frame_c f;
    f = make_frame(2, 1'b1, 200);
    f.ct_cand = 1'b0;
    f.record_at_eof = 1'b1;
    f.dest = 9'b000000011;
    f.sdu_check = 1'b1;
    f.max_sdu = 150;
    f.sid = next_sid++;
    send_frame(f);
    idle_wait(200);
    f = make_frame(2, 1'b1, 1500);
    f.dest = 9'b000000011;
    f.sdu_check = 1'b1;
    f.max_sdu = 700;
    f.sid = next_sid++;
    send_frame(f);
  endtask

  initial begin
    int rdata;
    bit err;
    for (int c = 0; c < NumEgCtx; c++) begin
      got_copy_end[c] = 1'b0;
      deep_cycle[c]   = 0;
    end
    for (int c = 0; c < NumCtx; c++) begin
      rx_valid[c] = 1'b0;
      rx_sop[c] = 1'b0;
      rx_eop[c] = 1'b0;
      rx_data[c] = '0;
      rx_nbytes[c] = '0;
      rx_status[c] = '0;
      blocked[c] = 0;
      prev_idle[c] = 1'b1;
    end
    for (int d = 0; d < NumDest; d++) out_entry[d] = '0;
    eg_ready = '0;
    out_valid = '0;
    out_preemptable = '0;
    tx_active = '1;
    record_room = '1;
    beat_in.valid = 1'b0;
    beat_in.beat = '0;
    free_in.valid = 1'b0;
    free_in.head = '0;
    ref_out.ready = 1'b0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (init_busy) report_error("init_busy after reset");

    // Directed cases on a quiet buffer
    case_ct_no_copy();
    idle_wait(300);
    case_tx_down();
    idle_wait(300);
    case_sdu();
    drain();
    case_express_first();

    // Cut-through start after three written cells for the random traffic
    reg_access(1'b0, 'h10, 0, rdata, err);
    if (err || rdata != 1) report_error($sformatf("cut-through start %0d after reset", rdata));
    reg_access(1'b1, 'h10, 0, rdata, err);
    if (!err) report_error("cut-through start of 0 accepted");
    reg_access(1'b1, 'h10, 5, rdata, err);
    if (!err) report_error("cut-through start of 5 accepted");
    reg_access(1'b1, 'h10, 3, rdata, err);
    if (err) report_error("cut-through start of 3 refused");
    reg_access(1'b0, 'h10, 0, rdata, err);
    if (err || rdata != 3) report_error($sformatf("cut-through start reads %0d", rdata));

    // Random traffic on three ports and the host at line rate
    fork
      port_traffic(0, 60, 60, 1514);
      port_traffic(1, 60, 60, 1514);
      port_traffic(2, 80, 60, 300);
      port_traffic(8, 20, 60, 1514);
      begin
        for (int n = 0; n < 8; n++) begin
          idle_wait(500);
          records.push_back('{frame: null, mgmt: 1'b1, tag: mgmt_sent++});
        end
      end
    join
    drain();

    // Egress ready held low for 12 cycles when the sixth word of the second
    // cell in every four of a copy is next, and when the last word of the
    // fourth is next. The next cell is read in the port's slot and arrives
    // while three words, or one, still wait.
    carried_before = carried_words;
    ready_slow = 1'b1;
    fork
      port_traffic(0, 10, 600, 1514);
      port_traffic(1, 10, 600, 1514);
    join
    drain();
    ready_slow = 1'b0;
    $display("slow egress: %0d words carried, at most %0d at once", carried_words - carried_before,
             carried_most);
    if (carried_words == carried_before) report_error("no word carried with egress held");
    if (carried_most < 3) report_error("never three words carried at once");

    reg_access(1'b1, 'h10, 1, rdata, err);
    if (err) report_error("cut-through start of 1 refused");

    // Buffer exhaustion with egress held
    exhaustion = 1'b1;
    ready_hold = 1'b1;
    fork
      port_traffic(0, 12, 1000, 1514);
      port_traffic(1, 12, 1000, 1514);
      port_traffic(2, 12, 1000, 1514);
    join
    ready_hold = 1'b0;
    drain();
    exhaustion = 1'b0;

    // The buffer was full, less the cells held for pre-allocation
    reg_access(1'b0, 'h8, 0, rdata, err);
    if (err || rdata < CELLS - 2 * NumCtx) report_error($sformatf("high-water mark %0d", rdata));
    reg_access(1'b1, 'h8, 0, rdata, err);
    if (err) report_error("high-water clear refused");
    reg_access(1'b0, 'h8, 0, rdata, err);
    if (err || rdata != 0) report_error("high-water mark not cleared");
    if (cnt_no_cell[0] + cnt_no_cell[1] + cnt_no_cell[2] == 0)
      report_error("no frame dropped for no cell");
    $display("cut for want of a cell: %0d good on the wire, %0d bad",
             truncated_expected[0] + truncated_expected[1] + truncated_expected[2], cut_bad_frames);
    if (truncated_expected[0] + truncated_expected[1] + truncated_expected[2] == 0)
      report_error("no good frame cut for want of a cell");
    if (cut_bad_frames == 0) report_error("no bad frame cut for want of a cell");
    check_counters();

    // Short frames after the buffer has been through its free lists
    fork
      port_traffic(0, 40, 60, 70);
      port_traffic(1, 40, 60, 70);
      port_traffic(2, 40, 60, 130);
    join
    drain();

    check_counters();

    // Core reset in mid-traffic, then a frame and a register read in the first
    // cycle after it
    fork
      begin
        fork
          port_traffic(0, 20, 60, 1514);
          port_traffic(1, 20, 60, 1514);
          port_traffic(2, 20, 60, 300);
        join
      end
      begin
        idle_wait(3000);
      end
    join_any
    disable fork;
    core_reset();
    fork
      port_traffic(0, 10, 60, 1514);
      begin
        reg_access(1'b0, 'h4, 0, rdata, err);
        if (err || rdata != 0) report_error($sformatf("cells in use %0d right after reset", rdata));
      end
    join
    drain();

    // Every port and the host at line rate with two-cell frames. Ports without
    // an egress model in this bench drop theirs in the pipeline.
    fork
      for (int p = 0; p < NumPorts; p++) begin
        automatic int port = p;
        fork
          port_traffic(port, 60, 65, 69);
        join_none
      end
      port_traffic(8, 60, 65, 69);
    join
    wait fork;
    drain();

    case_runt_flood();
    check_counters();

    case_runt_staging();
    check_counters();

    // Record room taken away from the host context for one frame
    case_refused_runt();

    // Final accounting
    foreach (frames[i]) begin
      frame_c f;
      f = frames[i];
      if (!f.head_valid || f.abandoned) continue;
      if (!f.desc_seen) report_error($sformatf("frame %0d never got a descriptor", f.id));
      if (f.writer_ref && !f.eof_seen) report_error($sformatf("frame %0d never released", f.id));
      if (f.refs != 0)
        report_error($sformatf("frame %0d still holds %0d references", f.id, f.refs));
    end
    if (by_head.size() != 0) report_error($sformatf("%0d frames never freed", by_head.size()));
    foreach (sdu_events[sid]) begin
      if (sdu_events[sid] != 1 && !(sdu_events[sid] == 0 && sdu_frame[sid].may_cut))
        report_error($sformatf("stream %0d: %0d SDU events", sid, sdu_events[sid]));
    end
    check_counters();
    if (mgmt_seen != mgmt_sent) report_error("management beats lost");

    reg_access(1'b0, 'h0, 0, rdata, err);
    if (err || rdata != CELLS) report_error($sformatf("free cells %0d after drain", rdata));
    reg_access(1'b0, 'h4, 0, rdata, err);
    if (err || rdata != 0) report_error($sformatf("cells in use %0d after drain", rdata));
    reg_access(1'b1, 'h0, 5, rdata, err);
    if (!err) report_error("write to free cells accepted");
    reg_access(1'b0, 'h40, 0, rdata, err);
    if (!err) report_error("unmapped read accepted");

    // Every case must have happened
    if (ct_early == 0) report_error("no cut-through copy started before its frame ended");
    if (ct_deep == 0)
      report_error("no cut-through copy past its third cell before its frame ended");
    if (ct_no_copy_release == 0) report_error("no cut-through frame freed by its release alone");
    if (tx_down_during_write == 0)
      report_error("no copy discarded for transmit down during the write");
    if (cut_frames == 0) report_error("no frame truncated when the buffer ran out");
    if (sdu_ended == 0 || sdu_unended == 0)
      report_error("SDU check missed on ended or open frames");
    if (stomped == 0) report_error("no stomped copy");
    if (status_bypassed == 0) report_error("no lookup in the cycle its frame ended");
    if (status_after_write == 0) report_error("no status read in the cycle after its write");

    $display("frames %0d, descriptors %0d, releases %0d, frees %0d, copies %0d", frames.size(),
             desc_count, eof_count, frees_sent, copies_done);
    $display("cut-through early %0d, truncated %0d, stomped %0d, discarded %0d", ct_early,
             cut_frames, stomped, discarded_bad);
    $display("status from the writer %0d, status read after its write %0d, words carried %0d",
             status_bypassed, status_after_write, carried_words);
    if (failures == 0) pass();
    else fail($sformatf("%0d errors, first: %s", failures, first_failure));
  end

endmodule
