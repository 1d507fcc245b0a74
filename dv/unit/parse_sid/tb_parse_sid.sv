// Stream identification through bf_parse against the tables of gen.py
module tb_parse_sid;
  import bf_pkg::*;

  localparam string TestName = "parse_sid";
  localparam int Watchdog = 3_000_000;
  localparam int WayDepth = 64;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 2)

  logic rst = 1'b1;
  int   cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  bf_rx_if rx[NumCtx] ();
  bf_ctxhead_if ctxhead ();
  bf_mgmt_if mgmt_host ();
  bf_mgmt_if mgmt_fdb ();
  bf_mgmt_if mgmt_frer ();
  bf_tsmap_if tsmap ();
  bf_beat_if beat_out ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic init_busy;

  bf_parse #(
      .SID_WAY_DEPTH(WayDepth)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .rx       (rx),
      .ctxhead  (ctxhead),
      .mgmt_host(mgmt_host),
      .mgmt_fdb (mgmt_fdb),
      .mgmt_frer(mgmt_frer),
      .tsmap    (tsmap),
      .beat_out (beat_out),
      .cfg      (cfg),
      .pstate   (pstate),
      .regs     (regs),
      .cnt      (cnt),
      .init_busy(init_busy)
  );

  // Race frames of a round: the lead leaves the pipeline before the
  // command is issued and the trail starts after the command has left, so
  // every round has both outcomes. The frames between them meet the
  // command and are judged by the order of the beats.
  typedef enum int {
    RACE_NONE,
    RACE_FREE,
    RACE_LEAD,
    RACE_TRAIL
  } race_e;

  class tb_frame;
    int ctx;
    int head;
    byte unsigned data[$];
    cap_t cap;
    race_e race;
  endclass

  class tb_cmd;
    mgmt_t mgmt;
    logic [MgmtDataW-1:0] expect_data;
    bit check_data;
    bit expect_error;
    bit race;
    int delay;
  endclass

  typedef struct {
    int   ctx;
    cap_t cap;
    bit   init_drop;
    bit   exp_valid;
    int   exp_sid;
    race_e race;
    bit   alt_valid;
    int   alt_sid;
    int   req_cycle;
  } expect_t;

  tb_frame ctx_queue[NumCtx][$];
  int port_owner[NumDest] = '{default: -1};
  tb_cmd cmd_queue[$];
  tb_cmd cmd_expect[$];
  expect_t pending[int];
  int match_expected[int];
  int match_counted[int];
  int init_expected[int];
  int init_counted[int];
  bit race_written = 0;
  bit race_lead_out = 0;
  int race_old = 0;
  int race_new = 0;
  int race_free_old = 0;
  int race_free_new = 0;
  int frames_checked = 0;
  int hits = 0;
  int cmds_checked = 0;
  bit init_done = 0;

  // Static inputs
  initial begin
    mgmt_frer.valid = 1'b0;
    mgmt_frer.mgmt = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    cfg.global_cfg.rtag_ethertype = 16'hF1C1;
    cfg.global_cfg.host_pvid = vid_t'(1);
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      pstate.state[p] = '0;
    end
  end

  assign cfg.global_cfg.init_done = init_done;

  // Receive context drivers
  for (genvar c = 0; c < NumCtx; c++) begin : g_rx
    initial begin
      tb_frame f;
      bit paced;
      rx[c].valid = 1'b0;
      rx[c].sop = 1'b0;
      rx[c].eop = 1'b0;
      rx[c].data = '0;
      rx[c].nbytes = '0;
      rx[c].status = '0;
      rx[c].cap = '0;
      rx[c].host = '0;
      rx[c].active = 1'b1;
      ctxhead.head[c] = '0;
      ctxhead.head_valid[c] = 1'b0;
      forever begin
        wait (ctx_queue[c].size() > 0);
        @(posedge clk);
        if (ctx_queue[c][0].race == RACE_TRAIL) begin
          wait (race_written);
          @(posedge clk);
        end
        // The two contexts of a port share its wire
        while (port_owner[c/2] != -1) @(posedge clk);
        port_owner[c/2] = c;
        f = ctx_queue[c].pop_front();
        for (int w = 0; w * 8 < f.data.size(); w++) begin
          logic [63:0] word;
          while (w != 0 && (!paced || $urandom_range(
              0, 4
          ) == 0)) begin
            paced = 1;
            rx[c].valid <= 1'b0;
            ctxhead.head_valid[c] <= 1'b0;
            @(posedge clk);
          end
          for (int k = 0; k < 8; k++) begin
            word[k*8+:8] = (w * 8 + k < f.data.size()) ? f.data[w*8+k] : 8'h00;
          end
          rx[c].valid <= 1'b1;
          rx[c].sop <= w == 0;
          rx[c].eop <= (w + 1) * 8 >= f.data.size();
          rx[c].nbytes <= ((w + 1) * 8 >= f.data.size()) ? 4'(f.data.size() - w * 8) : 4'd8;
          rx[c].data <= word;
          rx[c].cap <= f.cap;
          rx[c].host <= '0;
          ctxhead.head[c] <= cell_t'(f.head);
          ctxhead.head_valid[c] <= w == 0;
          paced = 0;
          @(posedge clk);
        end
        rx[c].valid <= 1'b0;
        ctxhead.head_valid[c] <= 1'b0;
        // Preamble and inter-frame gap at line rate
        repeat (5) @(posedge clk);
        port_owner[c/2] = -1;
      end
    end
  end

  // Beats of another unit's table from the learn source, passed through
  mgmt_t other_queue[$];
  mgmt_t other_expect[$];
  int others_checked = 0;

  initial begin
    mgmt_fdb.valid = 1'b0;
    mgmt_fdb.mgmt  = '0;
    forever begin
      mgmt_t m;
      wait (other_queue.size() > 0);
      m = other_queue.pop_front();
      repeat ($urandom_range(0, 20)) @(posedge clk);
      mgmt_fdb.valid <= 1'b1;
      mgmt_fdb.mgmt  <= m;
      other_expect.push_back(m);
      @(posedge clk);
      while (!mgmt_fdb.ready) @(posedge clk);
      mgmt_fdb.valid <= 1'b0;
      @(posedge clk);
    end
  end

  // Host table commands
  initial begin
    tb_cmd cmd;
    mgmt_host.valid = 1'b0;
    mgmt_host.mgmt  = '0;
    forever begin
      wait (cmd_queue.size() > 0);
      cmd = cmd_queue.pop_front();
      if (cmd.race) begin
        wait (race_lead_out);
        @(posedge clk);
      end
      repeat (cmd.delay) @(posedge clk);
      mgmt_host.valid <= 1'b1;
      mgmt_host.mgmt  <= cmd.mgmt;
      cmd_expect.push_back(cmd);
      @(posedge clk);
      while (!mgmt_host.ready) @(posedge clk);
      mgmt_host.valid <= 1'b0;
      @(posedge clk);
    end
  end

  always @(posedge clk) begin
    if (!rst && mgmt_host.ready && !init_done) fail("host command taken before init_done");
  end

  // Capture mapping with the documented latency
  logic [PhcNsW-1:0] ts_pipe[TsMapLatency];
  logic [TsMapLatency-1:0] ts_valid;

  function automatic logic [PhcNsW-1:0] ts_of(cap_t cap, port_t port);
    return PhcNsW'({cap.tick, cap.frac}) * 5 + PhcNsW'(port);
  endfunction

  always @(posedge clk) begin
    ts_valid   <= {ts_valid[TsMapLatency-2:0], tsmap.req_valid};
    ts_pipe[0] <= ts_of(tsmap.req_cap, tsmap.req_port);
    for (int i = 1; i < TsMapLatency; i++) ts_pipe[i] <= ts_pipe[i-1];
  end

  assign tsmap.rsp_valid = ts_valid[TsMapLatency-1];
  assign tsmap.rsp_ts = ts_pipe[TsMapLatency-1];

  // Capture delay of 15.25 ticks, so that the quarter carries into the tick
  localparam logic [7:0] CaptureDelay = 8'd61;
  assign tsmap.rx_delay = CaptureDelay;

  // Arrival capture of a frame: a port frame's capture moved by the capture
  // delay in quarter ticks, a host frame's as taken
  function automatic cap_t arrival_of(cap_t cap, int ctx);
    cap_t arrival = cap;
    if (ctx != HostCtx) {arrival.tick, arrival.frac} = {cap.tick, cap.frac} + 34'(CaptureDelay);
    return arrival;
  endfunction

  // Request time of every frame, to check the stage latency
  int req_cycle_of[int];

  always @(posedge clk) begin
    if (tsmap.req_valid) begin
      req_cycle_of[{tsmap.req_cap.tick, tsmap.req_cap.frac}] = cycle;
    end
  end

  // Output checks
  int last_out = -10;

  always @(posedge clk) begin
    if (!rst && cnt.valid) begin
      if (cnt.counter == CNT_STREAM_MATCH) begin
        match_counted[int'(cnt.index)] = match_counted[int'(cnt.index)] + int'(cnt.amount);
      end else if (cnt.counter == CNT_DROP_INIT) begin
        init_counted[int'(cnt.index)] = init_counted[int'(cnt.index)] + int'(cnt.amount);
      end else begin
        fail($sformatf("unexpected counter %0d", cnt.counter));
      end
    end
    if (!rst && beat_out.valid) begin
      beat_t b;
      b = beat_out.beat;
      if (cycle - last_out < 2) fail("beats closer than two cycles");
      last_out = cycle;
      if (b.mgmt_valid && b.mgmt.table_id == TBL_LEARN) begin
        mgmt_t want;
        if (other_expect.size() == 0) fail("learn beat with none expected");
        want = other_expect.pop_front();
        if (b.mgmt !== want) fail("a beat of another unit's table was changed");
        others_checked++;
      end else if (b.mgmt_valid) begin
        tb_cmd cmd;
        if (cmd_expect.size() == 0) fail("management beat with none expected");
        cmd = cmd_expect.pop_front();
        if (b.mgmt.table_id != cmd.mgmt.table_id || b.mgmt.index != cmd.mgmt.index)
          fail("management beat out of order");
        if (b.mgmt.error != cmd.expect_error || b.mgmt.done == cmd.expect_error)
          fail($sformatf(
               "command table %0d index %h: done %b error %b",
               cmd.mgmt.table_id,
               cmd.mgmt.index,
               b.mgmt.done,
               b.mgmt.error
               ));
        if (cmd.check_data && b.mgmt.data !== cmd.expect_data) begin
          $display(" got %h\n exp %h", b.mgmt.data, cmd.expect_data);
          fail($sformatf("read of table %0d index %h", cmd.mgmt.table_id, cmd.mgmt.index));
        end
        if (cmd.race) race_written = 1;
        cmds_checked++;
      end else begin
        expect_t e;
        int key;
        bit want_valid;
        int want_sid;
        key = int'(b.frame.head);
        if (!pending.exists(key)) fail($sformatf("frame beat with unknown head %h", key));
        e = pending[key];
        pending.delete(key);
        if (int'(b.frame.ctx) != e.ctx) fail("frame beat with wrong context");
        if (b.frame.rx_ts != ts_of(e.cap, port_t'(e.ctx / 2)))
          fail($sformatf("head %h: receive time %h", key, b.frame.rx_ts));
        if (b.frame.cap !== arrival_of(e.cap, e.ctx))
          fail($sformatf("head %h context %0d: arrival tick %h.%0d, expected %h.%0d", key, e.ctx,
                         b.frame.cap.tick, b.frame.cap.frac, arrival_of(e.cap, e.ctx).tick,
                         arrival_of(e.cap, e.ctx).frac));
        if (!req_cycle_of.exists(
                {e.cap.tick, e.cap.frac}
            ) || cycle - req_cycle_of[{e.cap.tick, e.cap.frac}] != 7)
          fail($sformatf("head %h: stage latency is not eight cycles", key));
        want_valid = e.exp_valid;
        want_sid   = e.exp_sid;
        if (e.race == RACE_LEAD && race_written) fail($sformatf("head %h: lead frame after its command", key));
        if (e.race == RACE_TRAIL && !race_written) fail($sformatf("head %h: trail frame before its command", key));
        if (e.race != RACE_NONE) begin
          if (race_written) begin
            want_valid = e.alt_valid;
            want_sid   = e.alt_sid;
            race_new++;
            race_free_new += e.race == RACE_FREE;
          end else begin
            race_old++;
            race_free_old += e.race == RACE_FREE;
          end
        end
        if (e.race == RACE_LEAD) race_lead_out = 1;
        if (e.init_drop) begin
          if (b.frame.drop != DROP_INIT || b.frame.sid_valid)
            fail($sformatf("head %h: frame during initialization not dropped", key));
          init_expected[e.ctx==HostCtx?HostDest : e.ctx/2]++;
        end else begin
          if (b.frame.drop != DROP_NONE) fail($sformatf("head %h: dropped", key));
          if (b.frame.sid_valid != want_valid || (want_valid && int'(b.frame.sid) != want_sid))
            fail($sformatf(
                 "head %h ctx %0d: sid %b %0d, expected %b %0d",
                 key,
                 e.ctx,
                 b.frame.sid_valid,
                 b.frame.sid,
                 want_valid,
                 want_sid
                 ));
          if (want_valid) begin
            match_expected[want_sid]++;
            hits++;
          end
        end
        frames_checked++;
      end
    end
  end

  // Register access
  task automatic reg_read(input logic [15:0] offset, output logic [31:0] value, output logic error);
    regs.req  <= 1'b1;
    regs.we   <= 1'b0;
    regs.addr <= {4'(WIN_PARSE), offset};
    @(posedge clk);
    regs.req <= 1'b0;
    while (!regs.ack) @(posedge clk);
    value = regs.rdata;
    error = regs.err;
  endtask

  task automatic barrier(bit frames_only = 0);
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet++;
      for (int c = 0; c < NumCtx; c++) if (ctx_queue[c].size() != 0) quiet = 0;
      if (pending.size() != 0) quiet = 0;
      if (!frames_only && (cmd_queue.size() != 0 || cmd_expect.size() != 0)) quiet = 0;
      if (!frames_only && (other_queue.size() != 0 || other_expect.size() != 0)) quiet = 0;
    end
  endtask

  // Key hashes of the package against zlib, all 32 bits
  int hashes_checked = 0;

  initial begin
    int fd;
    string tag;
    fd = $fopen("hashes.txt", "r");
    if (fd == 0) fail("no hashes.txt");
    forever begin
      logic [31:0] expected;
      logic [31:0] actual;
      logic [1:0] kind;
      logic [127:0] src;
      logic [127:0] dst;
      logic [47:0] mac;
      logic [7:0] proto;
      logic [15:0] sport;
      logic [15:0] dport;
      vid_t vid;
      if ($fscanf(fd, "%s", tag) != 1) fail("hash file ends without END");
      if (tag == "END") break;
      if (tag == "M") begin
        bf_parse_pkg::sid_mac_key_t key;
        if ($fscanf(fd, "%h %h %h %h", kind, mac, vid, expected) != 4) fail("bad M line");
        key = '{kind: bf_parse_pkg::sid_mac_kind_e'(kind[0]), mac: mac, vid: vid};
        actual = bf_parse_pkg::mac_key_crc(key);
      end else if (tag == "I") begin
        bf_parse_pkg::sid_ip_key_t key;
        if ($fscanf(fd, "%h %h %h %h %h %h %h %h", kind, src, dst, proto, sport, dport, vid,
                    expected) != 8)
          fail("bad I line");
        key = '{
            kind: ip_kind_e'(kind),
            src: src,
            dst: dst,
            proto: proto,
            sport: sport,
            dport: dport,
            vid: vid
        };
        actual = bf_parse_pkg::ip_key_crc(key);
      end else begin
        fail({"bad hash tag ", tag});
      end
      if (actual !== expected)
        fail($sformatf("%s key hash %08x, zlib gives %08x (line %0d)", tag, actual, expected,
                       hashes_checked + 1));
      hashes_checked++;
    end
    $fclose(fd);
    if (hashes_checked < 61 + 310) fail("too few hash vectors");
  end

  // Vector player
  initial begin
    int fd;
    string tag;
    bit next_init;
    int head_count;
    bit lead_wanted;
    int last_race_head;
    tb_frame last_race_frame;
    lead_wanted = 0;
    last_race_frame = null;
    fd = $fopen("vectors.txt", "r");
    if (fd == 0) fail("no vectors.txt");
    next_init = 0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    begin
      tb_cmd cmd;
      cmd = new();
      cmd.mgmt = '0;
      cmd.mgmt.table_id = TBL_SID_STASH;
      cmd.mgmt.op = MGMT_WRITE;
      cmd.mgmt.index = 16'h0007;
      cmd_queue.push_back(cmd);
    end
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) fail("vector file ends without END");
      if (tag != "F" && last_race_frame != null) begin
        if (last_race_frame.race == RACE_FREE) begin
          last_race_frame.race = RACE_TRAIL;
          pending[last_race_head].race = RACE_TRAIL;
        end
        last_race_frame = null;
      end
      if (tag == "END") break;
      if (tag == "P") begin
        int p, ip, smac, nul, pvid, ct;
        void'($fscanf(fd, "%d %d %d %d %d %d", p, ip, smac, nul, pvid, ct));
        cfg.port_cfg[p].sid_ip_enable = ip[0];
        cfg.port_cfg[p].sid_smac_enable = smac[0];
        cfg.port_cfg[p].sid_null_enable = nul[0];
        cfg.port_cfg[p].pvid = vid_t'(pvid);
        cfg.port_cfg[p].ct_enable = ct[0];
      end else if (tag == "H") begin
        int pvid;
        void'($fscanf(fd, "%d", pvid));
        cfg.global_cfg.host_pvid = vid_t'(pvid);
      end else if (tag == "L") begin
        mgmt_t m;
        m = '0;
        m.table_id = TBL_LEARN;
        m.op = MGMT_LEARN;
        m.index = MgmtIndexW'($urandom);
        m.data = {12{$urandom}};
        other_queue.push_back(m);
      end else if (tag == "I") begin
        next_init = 1;
      end else if (tag == "D") begin
        wait (!init_busy);
        @(posedge clk);
        init_done <= 1'b1;
      end else if (tag == "S") begin
        barrier();
      end else if (tag == "Q") begin
        barrier(1);
      end else if (tag == "W" || tag == "X" || tag == "R") begin
        tb_cmd cmd;
        int table_id, index, delay, err;
        logic [MgmtDataW-1:0] data;
        cmd   = new();
        delay = 0;
        err   = 0;
        if (tag == "X") void'($fscanf(fd, "%d", delay));
        if (tag == "R") begin
          if ($fscanf(fd, "%d %h %h %d", table_id, index, data, err) != 4) fail("bad R line");
        end else begin
          if ($fscanf(fd, "%d %h %h", table_id, index, data) != 3) fail("bad W line");
        end
        cmd.mgmt = '0;
        cmd.mgmt.table_id = table_e'(table_id);
        cmd.mgmt.op = (tag == "R") ? MGMT_READ : MGMT_WRITE;
        cmd.mgmt.index = MgmtIndexW'(index);
        cmd.mgmt.data = (tag == "R") ? '0 : data;
        cmd.expect_data = data;
        cmd.check_data = tag == "R" && err == 0;
        cmd.expect_error = err[0];
        cmd.race = tag == "X";
        cmd.delay = tag == "X" ? delay % 4 : delay;
        if (tag == "X") begin
          race_written  = 0;
          race_lead_out = 0;
          lead_wanted   = 1;
        end
        cmd_queue.push_back(cmd);
      end else if (tag == "F") begin
        tb_frame f;
        expect_t e;
        int ctx, head, ev, es, race, av, as_, length;
        if ($fscanf(fd, "%d %h %d %d %d %d %d %d", ctx, head, ev, es, race, av, as_, length) != 8)
          fail("bad F line");
        f = new();
        f.ctx = ctx;
        f.head = head;
        f.cap = {$urandom, 2'($urandom)};
        f.race = race == 0 ? RACE_NONE : lead_wanted ? RACE_LEAD : RACE_FREE;
        if (f.race == RACE_LEAD) lead_wanted = 0;
        if (f.race == RACE_FREE) begin
          last_race_frame = f;
          last_race_head  = head;
        end
        for (int i = 0; i < length; i++) begin
          logic [7:0] value;
          void'($fscanf(fd, "%h", value));
          f.data.push_back(value);
        end
        e = '{ctx, f.cap, next_init, ev[0], es, f.race, av[0], as_, 0};
        next_init = 0;
        pending[head] = e;
        ctx_queue[ctx].push_back(f);
        head_count++;
      end else begin
        fail({"bad vector tag ", tag});
      end
    end
    $fclose(fd);
    barrier();

    // Counters against the model
    foreach (match_expected[h]) begin
      if (!match_counted.exists(h) || match_counted[h] != match_expected[h])
        fail($sformatf("match counter of handle %0d", h));
    end
    foreach (match_counted[h]) begin
      if (!match_expected.exists(h)) fail($sformatf("match counted for handle %0d", h));
    end
    foreach (init_expected[p]) begin
      if (!init_counted.exists(p) || init_counted[p] != init_expected[p])
        fail($sformatf("initialization drop counter of port %0d", p));
    end

    // High-water marks, and an unmapped address
    begin
      logic [31:0] value;
      logic error;
      int busiest;
      busiest = 0;
      for (int c = 0; c < NumCtx; c++) begin
        reg_read(16'h0100 + 16'(4 * c), value, error);
        if (error || value > 4) fail("high-water mark register");
        if (int'(value) > busiest) busiest = int'(value);
      end
      if (busiest == 0) fail("no record ever queued");
      reg_read(16'h0200, value, error);
      if (!error) fail("unmapped register answered without error");
    end

    if (others_checked < 50) fail("too few beats of other tables");
    if (race_old == 0 || race_new == 0)
      fail($sformatf("race not exercised (%0d old, %0d new)", race_old, race_new));
    $display("checked %0d key hashes against zlib", hashes_checked);
    $display(
        "checked %0d frames (%0d hits), %0d commands, %0d passed through, race %0d old %0d new (%0d old and %0d new between lead and trail)",
        frames_checked, hits, cmds_checked, others_checked, race_old, race_new, race_free_old,
        race_free_new);
    pass();
  end

endmodule
