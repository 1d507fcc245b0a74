// Edit cases of one port context and the host context against a byte model
`timescale 1ns / 1ps
module tb_edit;
  import bf_pkg::*;

  localparam string TestName = "edit";
  localparam reg_window_e RegWindow = WIN_EDIT;
  localparam int Ctx = 2;
  // The preemptable context of the same port, run at the same time
  localparam int PreCtx = Ctx + 1;
  localparam int Port = Ctx / 2;
  localparam int WatchdogCycles = 1500000;
  localparam logic [15:0] RtagType = 16'hF1C1;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst = 1'b1;

  bf_eg_if eg[NumEgCtx] ();
  bf_tx_if tx[NumEgCtx] ();
  bf_cfg_if cfg ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();

  bf_edit dut (
      .clk (clk),
      .rst (rst),
      .eg  (eg),
      .tx  (tx),
      .cfg (cfg),
      .regs(regs),
      .cnt (cnt)
  );

  typedef struct {
    byte unsigned payload[$];
    eg_meta_t meta;
    host_rec_t rec;
    bit stomp;
  } frame_t;

  typedef struct {
    byte unsigned bytes[$];
    eg_meta_t meta;
    host_rec_t rec;
    bit stomp;
  } out_t;

  logic [NumClasses-1:0][2:0] remap;
  int stall_percent = 0;
  longint out_words = 0;
  longint busy_cycles = 0;
  longint cycle = 0;
  longint sop_cycles[$];
  longint latency_min = -1;
  longint latency_max = -1;

  // Counter events, and the counts expected from the counter rules of the
  // register map
  longint counted[int];
  longint count_events = 0;
  longint count_amount_max = 0;

  always @(posedge clk) begin : count_monitor
    if (!rst && cnt.valid) begin
      if (cnt.counter < 6'd26 || cnt.counter > 6'd30) begin
        fail($sformatf("counter event of code %0d", cnt.counter));
      end
      if (int'(cnt.index) != Port) fail($sformatf("counter event of index %0d", cnt.index));
      if (cnt.amount == 0) fail("counter event of amount zero");
      counted[int'(cnt.counter)] += longint'(cnt.amount);
      count_events++;
      if (longint'(cnt.amount) > count_amount_max) count_amount_max = longint'(cnt.amount);
    end
  end

  function automatic void expect_counts(input frame_t f, inout longint want[int]);
    bit tag_in = f.meta.vlan_valid;
    bit tag_out = !f.meta.untag;
    if (!tag_in && tag_out) want[26]++;
    if (tag_in && !tag_out) want[27]++;
    if (tag_in && tag_out) want[30]++;
    if (f.meta.rtag_op == RTAG_INSERT) want[28]++;
    if (f.meta.rtag_op == RTAG_STRIP && int'(f.meta.l2_len) >= (tag_in ? 24 : 20)) want[29]++;
  endfunction

  // Expected frame from the edit rules, on the byte list of the received frame
  function automatic void model(input frame_t f, output byte unsigned want[$]);
    int length;
    int rest;
    int strip_from;
    bit tag_in;
    bit tag_out;
    byte unsigned tci[2];
    want = {};
    length = f.payload.size();
    tag_in = f.meta.vlan_valid;
    tag_out = !f.meta.untag;
    rest = tag_in ? 16 : 12;
    strip_from = -1;
    if (f.meta.rtag_op == RTAG_STRIP && int'(f.meta.l2_len) >= (tag_in ? 24 : 20)) begin
      strip_from = int'(f.meta.l2_len) - 8;
    end
    tci[0] = {remap[f.meta.prio], f.meta.yellow, f.meta.vid[11:8]};
    tci[1] = f.meta.vid[7:0];
    for (int i = 0; i < length && i < 12; i++) want.push_back(f.payload[i]);
    if (length > 12) begin
      if (tag_in && tag_out) begin
        // Kept tag: own TPID, remapped PCP, DEI kept or set, classified VID
        for (int i = 12; i < length && i < 16; i++) begin
          if (i == 14) want.push_back(tci[0] | (f.payload[14] & 8'h10));
          else if (i == 15) want.push_back(tci[1]);
          else want.push_back(f.payload[i]);
        end
      end else if (!tag_in && tag_out) begin
        want.push_back(8'h81);
        want.push_back(8'h00);
        want.push_back(tci[0]);
        want.push_back(tci[1]);
      end
      if (f.meta.rtag_op == RTAG_INSERT && length > rest) begin
        want.push_back(RtagType[15:8]);
        want.push_back(RtagType[7:0]);
        want.push_back(8'h00);
        want.push_back(8'h00);
        want.push_back(f.meta.seq[15:8]);
        want.push_back(f.meta.seq[7:0]);
      end
      for (int i = rest; i < length; i++) begin
        if (strip_from >= 0 && i >= strip_from && i < strip_from + 6) continue;
        want.push_back(f.payload[i]);
      end
    end
    while (want.size() < 60) want.push_back(8'h00);
  endfunction

  // Sources, one per driven context
  frame_t port_frames[$];
  frame_t host_frames[$];
  out_t port_out[$];
  out_t host_out[$];
  frame_t pre_frames[$];
  out_t pre_out[$];

  logic src_valid[NumEgCtx];
  logic src_sop[NumEgCtx];
  logic src_eop[NumEgCtx];
  logic [63:0] src_data[NumEgCtx];
  logic [3:0] src_nbytes[NumEgCtx];
  eg_meta_t src_meta[NumEgCtx];
  host_rec_t src_rec[NumEgCtx];
  logic src_stomp[NumEgCtx];
  logic sink_ready[NumEgCtx];
  logic eg_ready[NumEgCtx];
  logic tx_valid[NumEgCtx];

  for (genvar c = 0; c < NumEgCtx; c++) begin : g_bind
    assign eg[c].valid = src_valid[c];
    assign eg[c].sop = src_sop[c];
    assign eg[c].eop = src_eop[c];
    assign eg[c].data = src_data[c];
    assign eg[c].nbytes = src_nbytes[c];
    assign eg[c].meta = src_meta[c];
    assign eg[c].host_rec = src_rec[c];
    assign eg[c].stomp = src_stomp[c];
    assign tx[c].ready = sink_ready[c];
    assign tx[c].active = 1'b1;
    assign eg_ready[c] = eg[c].ready;
    assign tx_valid[c] = tx[c].valid;
  end

  initial begin
    for (int c = 0; c < NumEgCtx; c++) begin
      src_valid[c] = 1'b0;
      src_sop[c] = 1'b0;
      src_eop[c] = 1'b0;
      src_data[c] = '0;
      src_nbytes[c] = '0;
      src_meta[c] = '0;
      src_rec[c] = '0;
      src_stomp[c] = 1'b0;
      sink_ready[c] = 1'b1;
    end
    cfg.global_cfg = '0;
    cfg.global_cfg.rtag_ethertype = RtagType;
    cfg.global_cfg.init_done = 1'b1;
    for (int p = 0; p < NumPorts; p++) cfg.port_cfg[p] = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
  end

  // Inputs change at the falling edge. Ready depends on the sink, which
  // also changes only at the falling edge, so it is stable there.
  task automatic send(input int c, input frame_t f, input int gap_percent);
    int words;
    bit taken;
    words = (f.payload.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      logic [63:0] d;
      int n;
      n = (w == words - 1) ? f.payload.size() - 8 * w : 8;
      d = '0;
      for (int k = 0; k < n; k++) d[8*k+:8] = f.payload[8*w+k];
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        @(negedge clk);
        src_valid[c] = 1'b0;
        @(posedge clk);
      end
      do begin
        @(negedge clk);
        src_valid[c] = 1'b1;
        src_sop[c] = (w == 0);
        src_eop[c] = (w == words - 1);
        src_data[c] = d;
        src_nbytes[c] = 4'(n);
        src_meta[c] = (w == 0) ? f.meta : 'x;
        src_rec[c] = (w == 0) ? f.rec : 'x;
        src_stomp[c] = (w == words - 1) ? f.stomp : 1'bx;
        #0.1;
        taken = eg_ready[c];
        @(posedge clk);
      end while (!taken);
    end
    @(negedge clk);
    src_valid[c] = 1'b0;
  endtask

  // Sinks
  out_t now_port;
  out_t now_host;
  bit   in_port = 0;
  bit   in_host = 0;

  out_t now_pre;
  bit   in_pre = 0;

  always @(negedge clk) begin
    sink_ready[Ctx] = ($urandom_range(0, 99) >= stall_percent);
    sink_ready[PreCtx] = ($urandom_range(0, 99) >= stall_percent);
    sink_ready[HostCtx] = ($urandom_range(0, 99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (!rst && tx[PreCtx].valid && tx[PreCtx].ready) begin
      if (tx[PreCtx].sop) begin
        if (in_pre) fail("sop inside a frame on the preemptable context");
        now_pre.bytes = {};
        now_pre.meta = '0;
        now_pre.meta.ct = tx[PreCtx].ct;
        now_pre.meta.ts_request = tx[PreCtx].ts_request;
        now_pre.meta.ts_tag = tx[PreCtx].ts_tag;
        in_pre = 1;
      end else if (!in_pre) begin
        fail("word outside a frame on the preemptable context");
      end
      for (int k = 0; k < int'(tx[PreCtx].nbytes); k++)
      now_pre.bytes.push_back(tx[PreCtx].data[8*k+:8]);
      if (tx[PreCtx].eop) begin
        now_pre.stomp = tx[PreCtx].stomp;
        pre_out.push_back(now_pre);
        in_pre = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      if (tx[Ctx].valid || in_port) busy_cycles++;
      cycle++;
      if (eg[Ctx].valid && eg_ready[Ctx] && eg[Ctx].sop) sop_cycles.push_back(cycle);
      if (tx[Ctx].valid && tx[Ctx].ready) begin
        out_words++;
        if (tx[Ctx].sop) begin
          longint latency;
          latency = cycle - sop_cycles.pop_front();
          if (latency_min < 0 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (in_port) fail("sop inside a frame");
          now_port.bytes = {};
          now_port.meta = '0;
          now_port.meta.ct = tx[Ctx].ct;
          now_port.meta.ts_request = tx[Ctx].ts_request;
          now_port.meta.ts_tag = tx[Ctx].ts_tag;
          in_port = 1;
        end else if (!in_port) begin
          fail("word outside a frame");
        end
        if (!tx[Ctx].eop && tx[Ctx].nbytes != 8) fail("short word before eop");
        for (int k = 0; k < int'(tx[Ctx].nbytes); k++)
        now_port.bytes.push_back(tx[Ctx].data[8*k+:8]);
        if (tx[Ctx].eop) begin
          now_port.stomp = tx[Ctx].stomp;
          port_out.push_back(now_port);
          in_port = 0;
        end
      end
      if (tx[HostCtx].valid && tx[HostCtx].ready) begin
        if (tx[HostCtx].sop) begin
          now_host.bytes = {};
          now_host.rec = tx[HostCtx].host_rec;
          in_host = 1;
        end
        for (int k = 0; k < int'(tx[HostCtx].nbytes); k++) begin
          now_host.bytes.push_back(tx[HostCtx].data[8*k+:8]);
        end
        if (tx[HostCtx].eop) begin
          now_host.stomp = tx[HostCtx].stomp;
          host_out.push_back(now_host);
          in_host = 0;
        end
      end
      for (int c = 0; c < NumEgCtx; c++) begin
        if (c != Ctx && c != PreCtx && c != HostCtx && tx_valid[c])
          fail("idle context produced a word");
      end
    end
  end

  `include "bf_unit_regs.svh"

  function automatic frame_t make_frame(input bit tag_in, input bit untag, input rtag_op_e op,
                                        input int length);
    frame_t f;
    int l2;
    f.payload = {};
    for (int i = 0; i < length; i++) f.payload.push_back(8'($urandom));
    if (tag_in) begin
      f.payload[12] = 8'h81;
      f.payload[13] = 8'h00;
    end
    l2 = tag_in ? 16 : 12;
    if (op == RTAG_STRIP) begin
      f.payload[l2]   = RtagType[15:8];
      f.payload[l2+1] = RtagType[7:0];
      l2 += 6;
    end
    f.meta = '0;
    f.meta.prio = 3'($urandom);
    f.meta.vid = 12'($urandom);
    f.meta.untag = untag;
    f.meta.vlan_valid = tag_in;
    f.meta.pcp = 3'($urandom);
    // Offset of the L3 header, behind the final EtherType
    f.meta.l2_len = 6'(l2 + 2);
    f.meta.rtag_op = op;
    f.meta.seq = 16'($urandom);
    f.meta.yellow = 1'($urandom);
    f.meta.ct = 1'($urandom);
    f.meta.ts_request = 1'($urandom);
    f.meta.ts_tag = 16'($urandom);
    f.rec = '0;
    f.stomp = ($urandom_range(0, 9) == 0);
    return f;
  endfunction

  function automatic frame_t cut_frame(input frame_t f, input int length);
    frame_t g;
    g = f;
    g.payload = f.payload[0:length-1];
    return g;
  endfunction

  initial begin
    logic [31:0] rdata;
    logic err;
    int cases;
    int sweep_frames;
    longint words_in;

    void'($urandom(32'd7));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    // Remap table: identity after reset, then a permutation
    reg_access(1'b0, 16'(Port * 4), '0, rdata, err);
    if (err || rdata != 32'o76543210) fail("remap reset value");
    for (int k = 0; k < NumClasses; k++) remap[k] = 3'(7 - k);
    reg_access(1'b1, 16'(Port * 4), 32'(remap), rdata, err);
    if (err) fail("remap write refused");
    reg_access(1'b0, 16'(Port * 4), '0, rdata, err);
    if (err || rdata != 32'(remap)) fail("remap read back");
    reg_access(1'b1, 16'(Port * 4), 32'h0100_0000, rdata, err);
    if (!err) fail("reserved bit accepted");
    reg_access(1'b0, 16'(Port * 4), '0, rdata, err);
    if (rdata != 32'(remap)) fail("refused write changed the table");
    reg_access(1'b0, 16'h0020, '0, rdata, err);
    if (!err) fail("unmapped address answered");

    // Every edit case at short and random lengths, with stalls
    cases = 0;
    sweep_frames = 0;
    for (int round = 0; round < 3; round++) begin
      stall_percent = (round == 0) ? 0 : 30;
      for (int tag_in = 0; tag_in < 2; tag_in++) begin
        for (int untag = 0; untag < 2; untag++) begin
          for (int op = 0; op < 3; op++) begin
            for (int r = 0; r < 4; r++) begin
              int length;
              frame_t f;
              length = (r == 0) ? 60 : (r == 1) ? $urandom_range(61, 72) : $urandom_range(60, 1514);
              f = make_frame(1'(tag_in), 1'(untag), rtag_op_e'(op), length);
              port_frames.push_back(f);
              send(Ctx, f, (round == 2) ? 30 : 0);
              cases++;
            end
          end
        end
      end
    end

    // Every splice offset and frame end. All edit cases at every length up to
    // 96 bytes, then R-TAG strips at every l2_len with the frame ending before,
    // inside and behind the R-TAG. The second pass adds stalls and gaps.
    for (int pass = 0; pass < 2; pass++) begin
      stall_percent = (pass == 0) ? 0 : 25;
      for (int tag_in = 0; tag_in < 2; tag_in++) begin
        for (int untag = 0; untag < 2; untag++) begin
          for (int op = 0; op < 3; op++) begin
            for (int length = 1; length <= 96; length++) begin
              frame_t f;
              f = cut_frame(make_frame(1'(tag_in), 1'(untag), rtag_op_e'(op), 96), length);
              port_frames.push_back(f);
              send(Ctx, f, (pass == 0) ? 0 : 20);
              sweep_frames++;
            end
          end
          for (int l2 = 18; l2 < 64; l2++) begin
            for (int length = l2 - 12; length <= l2 + 10; length++) begin
              frame_t f;
              f = make_frame(1'(tag_in), 1'(untag), RTAG_STRIP, 96);
              f.meta.l2_len = 6'(l2);
              f = cut_frame(f, length);
              port_frames.push_back(f);
              send(Ctx, f, (pass == 0) ? 0 : 20);
              sweep_frames++;
            end
          end
        end
      end
    end
    $display("offset sweep: %0d frames of 1 to 96 bytes", sweep_frames);

    // Throughput: back-to-back frames without stalls
    stall_percent = 0;
    while (port_out.size() < port_frames.size()) @(posedge clk);
    repeat (10) @(posedge clk);
    out_words = 0;
    busy_cycles = 0;
    words_in = 0;
    latency_min = -1;
    latency_max = -1;
    for (int i = 0; i < 40; i++) begin
      frame_t f;
      f = make_frame(1'($urandom), 1'($urandom), rtag_op_e'($urandom_range(0, 2)),
                     $urandom_range(60, 300));
      port_frames.push_back(f);
      words_in += longint'((f.payload.size() + 7) / 8);
      send(Ctx, f, 0);
    end
    while (port_out.size() < port_frames.size()) @(posedge clk);
    $display("throughput: %0d words in, %0d words out in %0d busy cycles over 40 frames", words_in,
             out_words, busy_cycles);
    if (busy_cycles > out_words + 2 * 40) fail("more than two idle cycles per frame");
    // The first word of a frame that finds the context idle
    $display("sop latency: %0d to %0d cycles from input to output", latency_min, latency_max);
    if (latency_min != 2) fail("sop latency of an idle context is not two cycles");

    // Both contexts of the port at once, each with its own frames and stalls
    stall_percent = 20;
    fork
      for (int i = 0; i < 30; i++) begin
        frame_t f;
        f = make_frame(1'($urandom), 1'($urandom), rtag_op_e'($urandom_range(0, 2)),
                       $urandom_range(60, 600));
        port_frames.push_back(f);
        send(Ctx, f, 10);
      end
      for (int i = 0; i < 30; i++) begin
        frame_t f;
        f = make_frame(1'($urandom), 1'($urandom), rtag_op_e'($urandom_range(0, 2)),
                       $urandom_range(60, 1514));
        pre_frames.push_back(f);
        send(PreCtx, f, 10);
      end
    join
    while (port_out.size() < port_frames.size() || pre_out.size() < pre_frames.size())
    @(posedge clk);

    // Host context passes through
    for (int i = 0; i < 6; i++) begin
      frame_t f;
      f = make_frame(1'b1, 1'b1, RTAG_STRIP, $urandom_range(60, 200));
      f.rec = host_rec_t'({$urandom, $urandom, $urandom});
      host_frames.push_back(f);
      send(HostCtx, f, 20);
    end
    while (host_out.size() < host_frames.size()) @(posedge clk);

    // Compare
    foreach (port_frames[i]) begin
      byte unsigned want[$];
      model(port_frames[i], want);
      if (port_out[i].bytes.size() != want.size()) begin
        $display("got  %p", port_out[i].bytes);
        $display("want %p", want);
        fail($sformatf(
             "frame %0d length %0d, expected %0d", i, port_out[i].bytes.size(), want.size()));
      end
      foreach (want[k]) begin
        if (port_out[i].bytes[k] != want[k]) begin
          fail($sformatf(
               "frame %0d byte %0d is %h, expected %h", i, k, port_out[i].bytes[k], want[k]));
        end
      end
      if (port_out[i].stomp != port_frames[i].stomp) fail($sformatf("frame %0d stomp", i));
      if (port_out[i].meta.ct != port_frames[i].meta.ct ||
          port_out[i].meta.ts_request != port_frames[i].meta.ts_request ||
          port_out[i].meta.ts_tag != port_frames[i].meta.ts_tag) begin
        fail($sformatf("frame %0d sop fields", i));
      end
    end
    foreach (pre_frames[i]) begin
      byte unsigned want[$];
      model(pre_frames[i], want);
      if (pre_out[i].bytes != want) fail($sformatf("preemptable context frame %0d", i));
      if (pre_out[i].stomp != pre_frames[i].stomp ||
          pre_out[i].meta.ct != pre_frames[i].meta.ct ||
          pre_out[i].meta.ts_request != pre_frames[i].meta.ts_request ||
          pre_out[i].meta.ts_tag != pre_frames[i].meta.ts_tag)
        fail($sformatf("preemptable context frame %0d sop or eop fields", i));
    end
    foreach (host_frames[i]) begin
      if (host_out[i].bytes != host_frames[i].payload) fail($sformatf("host frame %0d", i));
      if (host_out[i].rec != host_frames[i].rec) fail($sformatf("host record %0d", i));
      if (host_out[i].stomp != host_frames[i].stomp) fail($sformatf("host stomp %0d", i));
    end
    $display("checked %0d edit frames, %0d of them on the preemptable context, and %0d host frames",
             port_frames.size() + pre_frames.size(), pre_frames.size(), host_frames.size());

    // Edit counts, read after every register has been sent
    repeat (512) @(posedge clk);
    begin
      longint want[int];
      want.delete();
      for (int k = 26; k <= 30; k++) want[k] = 0;
      foreach (port_frames[i]) expect_counts(port_frames[i], want);
      foreach (pre_frames[i]) expect_counts(pre_frames[i], want);
      for (int k = 26; k <= 30; k++) begin
        longint got;
        got = counted.exists(k) ? counted[k] : 0;
        if (got != want[k]) fail($sformatf("code %0d counts %0d, expected %0d (%0d events)", k, got, want[k], count_events));
        if (want[k] == 0) fail($sformatf("code %0d never counted", k));
      end
      $display("edit counts: %0d, %0d, %0d, %0d, %0d (codes 26 to 30) in %0d events, amounts up to %0d",
               want[26], want[27], want[28], want[29], want[30], count_events, count_amount_max);
    end
    pass();
  end

endmodule
