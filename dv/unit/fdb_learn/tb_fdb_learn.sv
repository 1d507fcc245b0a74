// VLAN and MAC lookup, learning and aging of bf_fdb against a model
module tb_fdb_learn;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  localparam string TestName = "fdb_learn";
  localparam int Watchdog = 400_000;
  localparam int Buckets = 16;
  localparam int Ways = 4;
  localparam int Stations = 40;
  localparam int Frames = 6000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 2)
  `BF_UNIT_WATCHDOG(clk, Watchdog)

  logic rst = 1'b1;
  int   cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  bf_beat_if beat_in ();
  bf_beat_if beat_out ();
  bf_mgmt_if mgmt_req ();
  bf_eof_if eof ();
  bf_eof_if eof_notice ();
  bf_time_if time_base ();
  bf_cfg_if cfg ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic init_busy;

  bf_fdb #(
      .MAC_BUCKETS(Buckets),
      .VLANS      (VlansMax),
      .STREAMS    (StreamsMax)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .beat_in  (beat_in),
      .beat_out (beat_out),
      .mgmt_req (mgmt_req),
      .eof      (eof),
      .eof_notice(eof_notice),
      .time_base(time_base),
      .cfg      (cfg),
      .regs     (regs),
      .cnt      (cnt),
      .init_busy(init_busy)
  );

  assign time_base.tick = tick_t'(cycle);
  assign time_base.phc_ns = '0;
  assign time_base.phc_frac = '0;
  assign time_base.phc_ahead_ns = '0;
  assign time_base.tick_gray = '0;
  assign time_base.step = 1'b0;

  // Model

  // Table-driven CRC-32, checked against the standard check value
  logic [31:0] crc_table[256];

  function automatic logic [31:0] crc32(byte unsigned bytes[]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) crc = (crc >> 8) ^ crc_table[(crc^bytes[i])&8'hFF];
    return ~crc;
  endfunction

  function automatic int bucket_of(int fid, logic [47:0] mac);
    byte unsigned key[];
    key = new[8];
    key[0] = 8'(fid >> 8);
    key[1] = 8'(fid);
    for (int i = 0; i < 6; i++) key[2+i] = mac[47-i*8-:8];
    return int'(crc32(key) % Buckets);
  endfunction

  typedef struct {
    bit valid;
    bit learn;
    int fid;
    logic [7:0] untag;
    logic [8:0] member;
  } vlan_m;

  typedef struct {
    bit valid;
    bit static_entry;
    bit age;
    bit mcast;
    int dest;
    int fid;
    logic [47:0] mac;
  } mac_m;

  typedef struct {
    bit valid;
    bit mcast;
    int value;
  } static_m;

  typedef struct {
    int port;
    int fid;
    logic [47:0] mac;
  } learn_m;

  vlan_m vlan_tab[VlansMax];
  mac_m mac_tab[Buckets][Ways];
  static_m static_tab[StreamsMax];
  logic [8:0] mcast_tab[McastSets];
  // Requests of each context that wait for their frame's end or, once
  // released good, for their learn beat, oldest first, at most two
  typedef struct {
    int head;
    learn_m request;
    bit released;
  } waiting_m;
  waiting_m waiting[NumCtx][$];
  int waiting_pairs = 0;
  learn_m learn_expected[$];
  int counts_expected[string];
  int counts_seen[string];
  int learned = 0;
  int moved = 0;
  int aged = 0;
  int next_age_bucket = 0;
  bit learn_hold = 0;
  int learn_hold_pushed = 0;
  beat_t expected[$];

  function automatic string cnt_key(int counter, int index);
    return $sformatf("%0d/%0d", counter, index);
  endfunction

  function automatic void count(int counter, int index, int amount = 1);
    string key;
    key = cnt_key(counter, index);
    if (!counts_expected.exists(key)) counts_expected[key] = 0;
    counts_expected[key] += amount;
  endfunction

  function automatic int find(int fid, logic [47:0] mac, output mac_m entry);
    int b;
    b = bucket_of(fid, mac);
    for (int w = 0; w < Ways; w++) begin
      if (mac_tab[b][w].valid && mac_tab[b][w].fid == fid && mac_tab[b][w].mac == mac) begin
        entry = mac_tab[b][w];
        return w;
      end
    end
    entry = '{default: 0};
    return -1;
  endfunction

  function automatic logic [8:0] onehot(int value);
    return (value >= 0 && value < 9) ? 9'(1 << value) : 9'h0;
  endfunction

  function automatic logic [MgmtDataW-1:0] mac_data(mac_m e);
    logic [MgmtDataW-1:0] d;
    d = '0;
    d[47:0] = e.mac;
    d[59:48] = 12'(e.fid);
    d[73:64] = 10'(e.dest);
    d[74] = e.mcast;
    d[93] = e.age;
    d[94] = e.static_entry;
    d[95] = e.valid;
    return d;
  endfunction

  function automatic logic [MgmtDataW-1:0] vlan_data(vlan_m e);
    logic [MgmtDataW-1:0] d;
    d = '0;
    d[8:0] = e.member;
    d[16:9] = e.untag;
    d[28:17] = 12'(e.fid);
    d[29] = e.learn;
    d[31] = e.valid;
    return d;
  endfunction

  function automatic logic [MgmtDataW-1:0] static_data(static_m e);
    logic [MgmtDataW-1:0] d;
    d = '0;
    d[9:0] = 10'(e.value);
    d[14] = e.mcast;
    d[15] = e.valid;
    return d;
  endfunction

  // Expected output of one beat, with the model updated in pipeline order
  function automatic beat_t model_beat(beat_t b);
    beat_t o;
    o = b;
    if (b.mgmt_valid) begin
      mgmt_t m;
      m = b.mgmt;
      o.mgmt.done = 1'b1;
      case (m.table_id)
        TBL_VLAN: begin
          if (m.op == MGMT_WRITE) begin
            vlan_tab[m.index] = '{
                m.data[31],
                m.data[29],
                int'(m.data[28:17]),
                m.data[16:9],
                m.data[8:0]
            };
          end else begin
            o.mgmt.data = vlan_data(vlan_tab[m.index]);
          end
        end
        TBL_STATIC: begin
          if (m.op == MGMT_WRITE) begin
            static_tab[m.index] = '{m.data[15], m.data[14], int'(m.data[9:0])};
          end else begin
            o.mgmt.data = static_data(static_tab[m.index]);
          end
        end
        TBL_MCAST: begin
          if (m.op == MGMT_WRITE) mcast_tab[m.index] = m.data[8:0];
          else o.mgmt.data = MgmtDataW'(mcast_tab[m.index]);
        end
        TBL_MAC: begin
          int bk, wy;
          bk = int'(m.index) / Ways;
          wy = int'(m.index) % Ways;
          if (bk >= Buckets) begin
            o.mgmt.done  = 1'b0;
            o.mgmt.error = 1'b1;
          end else if (m.op == MGMT_WRITE) begin
            mac_tab[bk][wy] = '{
                m.data[95],
                m.data[94],
                m.data[93],
                m.data[74],
                int'(m.data[73:64]),
                int'(m.data[59:48]),
                m.data[47:0]
            };
          end else begin
            o.mgmt.data = mac_data(mac_tab[bk][wy]);
          end
        end
        TBL_LEARN: begin
          learn_m r;
          mac_m   e;
          int w, bk;
          r  = '{int'(m.data[67:64]), int'(m.data[59:48]), m.data[47:0]};
          w  = find(r.fid, r.mac, e);
          bk = bucket_of(r.fid, r.mac);
          if (w >= 0) begin
            if (!e.static_entry) begin
              if (e.mcast || e.dest != r.port) moved++;
              mac_tab[bk][w] = '{1, 0, 0, 0, r.port, r.fid, r.mac};
            end
          end else begin
            int free_way;
            free_way = -1;
            for (int k = Ways - 1; k >= 0; k--) if (!mac_tab[bk][k].valid) free_way = k;
            if (free_way >= 0) begin
              mac_tab[bk][free_way] = '{1, 0, 0, 0, r.port, r.fid, r.mac};
              learned++;
            end else begin
              count(CNT_LEARN_DROP, r.port);
            end
          end
        end
        TBL_AGE: begin
          int bk;
          bk = int'(m.index);
          if (bk != next_age_bucket)
            fail($sformatf("aging visits bucket %0d, expected %0d", bk, next_age_bucket));
          next_age_bucket = (next_age_bucket + 1) % Buckets;
          for (int w = 0; w < Ways; w++) begin
            if (mac_tab[bk][w].valid && !mac_tab[bk][w].static_entry) begin
              if (mac_tab[bk][w].age) begin
                mac_tab[bk][w].valid = 0;
                aged++;
              end else begin
                mac_tab[bk][w].age = 1;
              end
            end
          end
        end
        default: o.mgmt.done = 1'b0;
      endcase
      return o;
    end

    // Frame beats
    if (b.frame.drop != DROP_NONE) return o;
    begin
      frame_t f;
      bit host;
      int ingress;
      int vid;
      vlan_m v;
      mac_m d;
      mac_m s;
      logic [8:0] base;
      bit learn;
      f = b.frame;
      host = f.ctx == HostCtx;
      ingress = host ? 8 : int'(f.ctx) / 2;
      if (host && f.host.direct) begin
        o.frame.dest = {1'b0, f.host.ports};
        o.frame.prio = f.host.tclass;
        o.frame.untag = {NumPorts{!f.vlan_valid}};
        return o;
      end
      vid = (f.vlan_valid && f.vid != 0) ? int'(f.vid) :
          (host ? int'(cfg.global_cfg.host_pvid) : int'(cfg.port_cfg[ingress].pvid));
      v = vlan_tab[vid];
      o.frame.vid = vid_t'(vid);
      o.frame.fid = 12'(v.fid);
      o.frame.untag = v.untag;
      if (!f.vlan_valid && !host) o.frame.pcp = cfg.port_cfg[ingress].default_pcp;
      o.frame.prio = o.frame.pcp;
      if (!v.valid || !v.member[ingress]) begin
        o.frame.drop = DROP_VLAN;
        o.frame.dest = '0;
        count(CNT_DROP_VLAN, ingress);
        return o;
      end
      if (f.sid_valid && static_tab[f.sid].valid) begin
        base = static_tab[f.sid].mcast ? mcast_tab[static_tab[f.sid].value] :
            9'(static_tab[f.sid].value);
      end else if (find(v.fid, f.dmac, d) >= 0) begin
        base = d.mcast ? mcast_tab[d.dest] : onehot(d.dest);
      end else begin
        base = v.member;
      end
      o.frame.dest = base & v.member & ~onehot(ingress);
      if (o.frame.dest == '0) begin
        o.frame.drop = DROP_NO_DEST;
        count(CNT_DROP_NO_DEST, ingress);
      end
      learn = 0;
      if (v.learn && !f.smac[40] && (!f.at_eof || f.good)) begin
        if (find(v.fid, f.smac, s) < 0) learn = 1;
        else if (!s.static_entry) learn = s.mcast || s.age || s.dest != ingress;
      end
      o.frame.learn = learn;
      return o;
    end
  endfunction

  // Slot model at the output, after any release or notice of the same cycle
  function automatic void model_record(frame_t f);
    int c;
    learn_m r;
    c = int'(f.ctx);
    if (!f.learn) return;
    r = '{c == HostCtx ? 8 : c / 2, int'(f.fid), f.smac};
    if (f.at_eof) begin
      if (learn_hold) learn_hold_pushed++;
      learn_expected.push_back(r);
    end else if (waiting[c].size() < 2) begin
      if (waiting[c].size() == 1) waiting_pairs++;
      waiting[c].push_back('{int'(f.head), r, 0});
    end else begin
      count(CNT_LEARN_DROP, c == HostCtx ? 8 : c / 2);
    end
  endfunction

  function automatic void model_eof(eof_t e);
    int c;
    c = int'(e.ctx);
    foreach (waiting[c][i]) begin
      if (!waiting[c][i].released && waiting[c][i].head == int'(e.head)) begin
        if (e.good) begin
          learn_expected.push_back(waiting[c][i].request);
          waiting[c][i].released = 1;
        end else begin
          waiting[c].delete(i);
        end
        break;
      end
    end
  endfunction

  // A released request frees its slot when its learn beat leaves
  function automatic void model_learn_sent(learn_m r);
    int contexts[2];
    contexts = r.port == 8 ? '{HostCtx, HostCtx} : '{2 * r.port, 2 * r.port + 1};
    foreach (contexts[k]) begin
      foreach (waiting[contexts[k]][i]) begin
        if (waiting[contexts[k]][i].released && waiting[contexts[k]][i].request == r) begin
          waiting[contexts[k]].delete(i);
          return;
        end
      end
    end
  endfunction

  // Stimulus

  beat_t inject_queue[$];
  beat_t learn_queue[$];
  int last_inject = -10;
  bit hold_req = 0;
  typedef struct {
    int   due;
    eof_t e;
  } eof_event_t;
  eof_event_t eof_queue[$];
  eof_event_t notice_queue[$];
  int ctx_free_at[NumCtx];
  int next_head = 1;
  logic [47:0] station[Stations];
  int vids[8] = '{1, 10, 20, 1, 10, 20, 30, 4095};
  int frames_checked = 0;
  localparam int FullQueueFrames = 20;
  int learn_beats = 0;
  int learn_beats_fast = 0;
  int learned_before_fast = 0;
  bit fast_aging = 0;
  int race_lookups = 0;

  // Arbiter stand-in: one beat in two cycles, management and frame beats in
  // turn while both wait
  bit mgmt_turn = 1;

  always @(posedge clk) begin
    if (rst) begin
      beat_in.valid  <= 1'b0;
      mgmt_req.ready <= 1'b0;
    end else begin
      beat_t b;
      bit send;
      if (mgmt_req.valid && mgmt_req.ready) begin
        b = '0;
        b.mgmt_valid = 1'b1;
        b.mgmt = mgmt_req.mgmt;
        if (b.mgmt.table_id == TBL_LEARN) begin
          learn_m r;
          int idx;
          r   = '{int'(b.mgmt.data[67:64]), int'(b.mgmt.data[59:48]), b.mgmt.data[47:0]};
          idx = -1;
          foreach (learn_expected[i]) if (idx < 0 && learn_expected[i] == r) idx = i;
          if (idx < 0)
            fail($sformatf("unexpected learn request %h fid %0d port %0d", r.mac, r.fid, r.port));
          learn_expected.delete(idx);
          learn_beats++;
          if (fast_aging) learn_beats_fast++;
        end else if (b.mgmt.table_id != TBL_AGE) begin
          fail("unexpected management request");
        end
        learn_queue.push_back(b);
      end
      mgmt_req.ready <= !hold_req && $urandom_range(0, 3) != 0;
      send = 0;
      if (cycle - last_inject >= 2 + ($urandom_range(0, 3) == 0)) begin
        if (learn_queue.size() > 0 && (mgmt_turn || inject_queue.size() == 0)) begin
          b = learn_queue.pop_front();
          send = 1;
          mgmt_turn = 0;
          // A lookup of the address being learnt, right behind the learn
          if (b.mgmt.table_id == TBL_LEARN && $urandom_range(0, 1) == 1) begin
            beat_t f;
            f = make_frame(0, 1);
            f.frame.dmac = b.mgmt.data[47:0];
            f.frame.vlan_valid = 1'b1;
            f.frame.vid = 12'(b.mgmt.data[59:48] == 5 ? 10 : b.mgmt.data[59:48]);
            f.frame.sid_valid = 1'b0;
            f.frame.drop = DROP_NONE;
            inject_queue.push_front(f);
            race_lookups++;
          end
        end else if (inject_queue.size() > 0) begin
          b = inject_queue.pop_front();
          send = 1;
          mgmt_turn = 1;
        end
      end
      if (send) begin
        beat_in.valid <= 1'b1;
        beat_in.beat  <= b;
        expected.push_back(model_beat(b));
        last_inject = cycle;
      end else begin
        beat_in.valid <= 1'b0;
      end
    end
  end

  // Output, releases and counters
  bit request_before = 0;
  bit request_taken_before = 0;
  bit late_eof_valid = 0;
  bit late_notice_valid = 0;
  bit late_record_valid = 0;
  eof_t late_eof;
  eof_t late_notice;
  frame_t late_record;

  always @(posedge clk) begin
    if (rst) begin
      eof.valid <= 1'b0;
      eof_notice.valid <= 1'b0;
      late_eof_valid = 1'b0;
      late_notice_valid = 1'b0;
      late_record_valid = 1'b0;
      request_before = 1'b0;
      request_taken_before = 1'b0;
    end else begin
      // A slot is freed in the cycle its request is loaded into the output
      // register, which we see one cycle later, so the slot decisions of a
      // cycle are made one cycle late, after that load.
      if (mgmt_req.valid && (!request_before || request_taken_before) &&
          mgmt_req.mgmt.table_id == TBL_LEARN) begin
        model_learn_sent('{int'(mgmt_req.mgmt.data[67:64]), int'(mgmt_req.mgmt.data[59:48]),
                           mgmt_req.mgmt.data[47:0]});
      end
      request_before = mgmt_req.valid;
      request_taken_before = mgmt_req.valid && mgmt_req.ready;
      if (late_eof_valid) model_eof(late_eof);
      if (late_notice_valid) model_eof(late_notice);
      if (late_record_valid) model_record(late_record);
      late_eof_valid = eof.valid;
      late_eof = eof.eof;
      late_notice_valid = eof_notice.valid;
      late_notice = eof_notice.eof;
      late_record_valid = 1'b0;
      if (beat_out.valid) begin
        beat_t want;
        if (expected.size() == 0) fail("beat with none expected");
        want = expected.pop_front();
        if (beat_out.beat !== want) begin
          $display(" got  %h\n want %h", beat_out.beat, want);
          fail($sformatf(
               "beat differs (mgmt %b table %0d head %h)",
               want.mgmt_valid,
               want.mgmt.table_id,
               want.frame.head
               ));
        end
        if (!want.mgmt_valid) begin
          late_record_valid = 1'b1;
          late_record = want.frame;
          frames_checked++;
          if (!want.frame.at_eof) begin
            eof_event_t ev;
            ev.due = cycle + $urandom_range(3, 30);
            ev.e   = '{want.frame.ctx, want.frame.head, $urandom_range(0, 4) != 0, 11'd100, 6'd2};
            // Some frames end before the buffer stage, which sends an end
            // notice late enough to come after the next record
            if ($urandom_range(0, 5) != 0) begin
              eof_queue.push_back(ev);
            end else begin
              ev.due = cycle + $urandom_range(20, 80);
              notice_queue.push_back(ev);
            end
          end
        end
      end
      if (cnt.valid) begin
        string key;
        key = cnt_key(int'(cnt.counter), int'(cnt.index));
        if (!counts_seen.exists(key)) counts_seen[key] = 0;
        counts_seen[key] += int'(cnt.amount);
      end
      eof.valid <= 1'b0;
      if (eof_queue.size() > 0 && eof_queue[0].due <= cycle) begin
        eof_event_t ev;
        ev = eof_queue.pop_front();
        eof.valid <= 1'b1;
        eof.eof   <= ev.e;
      end
      eof_notice.valid <= 1'b0;
      if (notice_queue.size() > 0 && notice_queue[0].due <= cycle) begin
        eof_event_t ev;
        ev = notice_queue.pop_front();
        eof_notice.valid <= 1'b1;
        eof_notice.eof   <= ev.e;
      end
    end
  end

  function automatic logic [47:0] random_unicast();
    return {$urandom, 16'($urandom)} & ~48'h0100_0000_0000;
  endfunction

  function automatic beat_t make_frame(int ctx, bit plain);
    beat_t b;
    int r;
    b = '0;
    b.frame.ctx = ctx_t'(ctx);
    b.frame.head = cell_t'(next_head);
    next_head = (next_head + 1) % 32768;
    b.frame.at_eof = $urandom_range(0, 1);
    b.frame.len_valid = b.frame.at_eof;
    b.frame.len = b.frame.at_eof ? 11'($urandom_range(64, 1500)) : '0;
    b.frame.good = b.frame.at_eof && $urandom_range(0, 9) != 0;
    b.frame.cap = {$urandom, 2'($urandom)};
    b.frame.pcp = 3'($urandom);
    r = $urandom_range(0, 9);
    if (r < 3) begin
      b.frame.vlan_valid = 1'b0;
      b.frame.pcp = '0;
    end else if (r == 3) begin
      b.frame.vlan_valid = 1'b1;
      b.frame.vid = '0;
    end else begin
      b.frame.vlan_valid = 1'b1;
      b.frame.vid = 12'(vids[$urandom_range(0, 7)]);
      if ($urandom_range(0, 19) == 0) b.frame.vid = 12'(77);
    end
    r = $urandom_range(0, 9);
    if (r < 5) b.frame.dmac = station[$urandom_range(0, Stations-1)];
    else if (r == 5) b.frame.dmac = '1;
    else if (r == 6) b.frame.dmac = 48'h0100_5E00_0001;
    else if (r == 7) b.frame.dmac = 48'h0100_5E00_0002;
    else b.frame.dmac = random_unicast();
    r = $urandom_range(0, 19);
    if (r < 17) b.frame.smac = station[$urandom_range(0, Stations-1)];
    else if (r < 19) b.frame.smac = random_unicast();
    else b.frame.smac = 48'h0300_0000_0001;
    if (!plain && $urandom_range(0, 6) == 0) begin
      b.frame.sid_valid = 1'b1;
      b.frame.sid = stream_t'($urandom_range(4, 8));
    end
    if (ctx == HostCtx) begin
      b.frame.host.direct = $urandom_range(0, 3) == 0;
      b.frame.host.ports  = 8'($urandom);
      b.frame.host.tclass = 3'($urandom);
    end
    if (!plain && $urandom_range(0, 19) == 0) b.frame.drop = DROP_INIT;
    b.frame.tclass  = '1;
    b.frame.max_sdu = 11'h7AB;
    return b;
  endfunction

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      quiet++;
      if (inject_queue.size() != 0 || learn_queue.size() != 0 || expected.size() != 0 ||
          eof_queue.size() != 0 || notice_queue.size() != 0 || mgmt_req.valid)
        quiet = 0;
    end
  endtask

  task automatic reg_access(input bit write, input logic [15:0] offset, input logic [31:0] wdata,
                            output logic [31:0] value, output logic error);
    @(posedge clk);
    regs.req <= 1'b1;
    regs.we <= write;
    regs.addr <= {4'(WIN_FDB), offset};
    regs.wdata <= wdata;
    regs.wstrb <= 4'hF;
    @(posedge clk);
    regs.req <= 1'b0;
    while (!regs.ack) @(posedge clk);
    value = regs.rdata;
    error = regs.err;
  endtask

  function automatic void check_counts();
    foreach (counts_expected[k]) begin
      if (counts_expected[k] != 0 && (!counts_seen.exists(
              k
          ) || counts_seen[k] != counts_expected[k]))
        fail($sformatf(
             "counter %s: %0d, expected %0d",
             k,
             counts_seen.exists(
                 k
             ) ? counts_seen[k] : 0,
             counts_expected[k]
             ));
    end
    foreach (counts_seen[k]) begin
      if (!counts_expected.exists(k) || counts_seen[k] != counts_expected[k])
        fail($sformatf(
             "counter %s counted %0d, expected %0d",
             k,
             counts_seen[k],
             counts_expected.exists(
                 k
             ) ? counts_expected[k] : 0
             ));
    end
  endfunction

  // Main sequence
  initial begin
    logic [31:0] value;
    logic error;
    begin
      logic [31:0] c;
      for (int n = 0; n < 256; n++) begin
        c = 32'(n);
        for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
        crc_table[n] = c;
      end
    end
    begin
      byte unsigned check[];
      check = new[9];
      foreach (check[i]) check[i] = 8'h31 + 8'(i);
      if (crc32(check) != 32'hCBF4_3926) fail("model CRC-32");
    end
    for (int i = 0; i < Stations; i++) station[i] = random_unicast();
    for (int c = 0; c < NumCtx; c++) waiting[c].delete();
    for (int i = 0; i < VlansMax; i++) vlan_tab[i] = '{default: 0};
    for (int b = 0; b < Buckets; b++) for (int w = 0; w < Ways; w++) mac_tab[b][w] = '{default: 0};
    for (int i = 0; i < StreamsMax; i++) static_tab[i] = '{default: 0};
    for (int i = 0; i < McastSets; i++) mcast_tab[i] = '0;

    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    eof.eof = '0;
    beat_in.beat = '0;
    cfg.global_cfg.rtag_ethertype = 16'hF1C1;
    cfg.global_cfg.host_pvid = 12'(10);
    cfg.global_cfg.init_done = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].pvid = 12'(vids[p]);
      cfg.port_cfg[p].default_pcp = 3'($urandom);
    end
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    wait (!init_busy);
    @(posedge clk);

    // Tables: VLANs 10 and 20 share FID 5, VLAN 30 does not learn
    foreach (vids[i]) begin
      int vid;
      logic [MgmtDataW-1:0] d;
      vid = vids[i];
      d = '0;
      d[8:0] = 9'($urandom) | 9'h003 | (vid == 10 ? 9'h100 : 9'h0);
      d[16:9] = 8'($urandom);
      d[28:17] = (vid == 10 || vid == 20) ? 12'd5 : 12'(vid);
      d[29] = vid != 30;
      d[31] = 1'b1;
      inject_queue.push_back(mgmt_request(TBL_VLAN, MGMT_WRITE, vid, d));
    end
    inject_queue.push_back(mgmt_request(TBL_STATIC, MGMT_WRITE, 5, MgmtDataW'(16'h801E)));
    inject_queue.push_back(mgmt_request(TBL_STATIC, MGMT_WRITE, 6, MgmtDataW'(16'hC003)));
    inject_queue.push_back(mgmt_request(TBL_STATIC, MGMT_WRITE, 7, MgmtDataW'(16'h41FF)));
    inject_queue.push_back(mgmt_request(TBL_MCAST, MGMT_WRITE, 3, MgmtDataW'(9'h1F0)));
    inject_queue.push_back(mgmt_request(TBL_MCAST, MGMT_WRITE, 7, MgmtDataW'(9'h0AA)));
    begin
      mac_m e;
      e = '{1, 1, 0, 0, 3, 1, station[0]};
      inject_queue.push_back(
          mgmt_request(TBL_MAC, MGMT_WRITE, bucket_of(1, station[0]) * Ways + 3, mac_data(e)));
      e = '{1, 1, 0, 1, 7, 5, 48'h0100_5E00_0001};
      inject_queue.push_back(
          mgmt_request(TBL_MAC, MGMT_WRITE, bucket_of(5, 48'h0100_5E00_0001) * Ways + 3, mac_data(e)));
    end
    foreach (vids[i]) inject_queue.push_back(mgmt_request(TBL_VLAN, MGMT_READ, vids[i], '0));
    inject_queue.push_back(mgmt_request(TBL_VLAN, MGMT_READ, 77, '0));
    inject_queue.push_back(mgmt_request(TBL_STATIC, MGMT_READ, 6, '0));
    inject_queue.push_back(mgmt_request(TBL_MCAST, MGMT_READ, 7, '0));
    inject_queue.push_back(mgmt_request(TBL_MAC, MGMT_READ, bucket_of(1, station[0]) * Ways + 3, '0));
    inject_queue.push_back(mgmt_request(TBL_MAC, MGMT_READ, Buckets * Ways, '0));
    drain();

    // Random traffic, one frame per context at a time
    for (int n = 0; n < Frames; n++) begin
      int ctx;
      do begin
        ctx = $urandom_range(0, NumCtx - 1);
        if (ctx_free_at[ctx] > cycle) @(posedge clk);
      end while (ctx_free_at[ctx] > cycle);
      ctx_free_at[ctx] = cycle + 100;
      inject_queue.push_back(make_frame(ctx, 0));
      while (inject_queue.size() > 2) @(posedge clk);
      if (n % 500 == 0) begin
        for (int b = 0; b < Buckets * Ways; b += 7) begin
          inject_queue.push_back(mgmt_request(TBL_MAC, MGMT_READ, b, '0));
        end
      end
      if (n == Frames / 2) begin
        // Aging from here on, fast enough to remove idle stations
        drain();
        reg_access(1, 16'h0000, 32'd40, value, error);
        if (error) fail("aging interval write refused");
      end
      if (n == 3 * Frames / 4) begin
        // A visit due at every beat, which learning must still get through
        learned_before_fast = learned;
        fast_aging = 1;
        reg_access(1, 16'h0000, 32'd2, value, error);
        if (error) fail("aging interval write refused");
      end
    end
    reg_access(1, 16'h0000, 32'd0, value, error);
    fast_aging = 0;
    drain();
    if (learned - learned_before_fast < 20 || learn_beats_fast < 100)
      fail($sformatf("aging at interval 2: only %0d addresses learnt, %0d learn beats",
                     learned - learned_before_fast, learn_beats_fast));

    // A full queue of learn requests drops the rest
    hold_req = 1;
    repeat (4) @(posedge clk);
    begin
      int queued;
      logic [MgmtDataW-1:0] d;
      d = '0;
      d[8:0] = 9'h1FF;
      d[28:17] = 12'd1;
      d[29] = 1'b1;
      d[31] = 1'b1;
      inject_queue.push_back(mgmt_request(TBL_VLAN, MGMT_WRITE, 1, d));
      queued = learn_expected.size();
      for (int i = 0; i < FullQueueFrames; i++) begin
        beat_t f;
        f = make_frame(2 * (i % 8), 1);
        f.frame.at_eof = 1'b1;
        f.frame.good = 1'b1;
        f.frame.len_valid = 1'b1;
        f.frame.vlan_valid = 1'b1;
        f.frame.vid = 12'd1;
        f.frame.smac = random_unicast();
        inject_queue.push_back(f);
      end
      repeat (100) @(posedge clk);
      if (learn_expected.size() != queued + FullQueueFrames)
        fail("learn requests of the full-queue case");
      // One request sits in the output register, sixteen in the queue
      repeat (FullQueueFrames - 17) void'(learn_expected.pop_back());
      for (int i = 17; i < FullQueueFrames; i++) count(CNT_LEARN_DROP, i % 8);
    end
    hold_req = 0;
    drain();

    if (learn_expected.size() != 0)
      fail($sformatf("%0d learn requests never sent", learn_expected.size()));
    check_counts();
    reg_access(0, 16'h0004, 0, value, error);
    if (error || int'(value) != learned)
      fail($sformatf("learned %0d, expected %0d", value, learned));
    reg_access(0, 16'h0008, 0, value, error);
    if (error || int'(value) != moved) fail($sformatf("moved %0d, expected %0d", value, moved));
    reg_access(0, 16'h000C, 0, value, error);
    if (error || int'(value) != aged) fail($sformatf("aged %0d, expected %0d", value, aged));
    reg_access(1, 16'h0004, 1, value, error);
    if (!error) fail("write to a read-only register accepted");
    reg_access(0, 16'h0040, 0, value, error);
    if (!error) fail("unmapped register answered");
    if (learned < 20 || aged < 10 || moved < 5 || race_lookups < 20)
      fail($sformatf(
           "too little exercised: %0d learned %0d moved %0d aged %0d races",
           learned,
           moved,
           aged,
           race_lookups
           ));
    if (waiting_pairs < 5)
      fail($sformatf("only %0d requests waited behind another of their context", waiting_pairs));
    $display(
        "checked %0d frames, %0d learn beats, %0d learned, %0d moved, %0d aged, %0d races, %0d second waits",
        frames_checked, learn_beats, learned, moved, aged, race_lookups, waiting_pairs);
    pass();
  end

endmodule
