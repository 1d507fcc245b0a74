// Transaction-level reference model of forwarding
`timescale 1ps / 1fs
package bf_ref_pkg;
  import bf_tb_pkg::*;
  import bf_ref_psfp_pkg::*;
  import bf_ref_frer_pkg::*;

  localparam int HostPort = 8;
  localparam int NumDest = 9;
  localparam int NumClasses = 8;
  localparam int MinFrameLen = 64;
  localparam int HostMaxFrameLen = 2000;

  typedef enum {
    DROP_NONE,
    DROP_RX_DISABLED,
    DROP_FCS,
    DROP_XGMII_ERROR,
    DROP_RUNT,
    DROP_OVERSIZE,
    DROP_VLAN,
    DROP_NO_DEST
  } drop_e;

  // What the scoreboard may see for an expected copy
  typedef enum {
    EXPECT_EXACT,
    // exact frame, or nothing
    EXPECT_MAYBE,
    // stomped frame (a prefix of the copy with an inverted FCS), or nothing
    EXPECT_STOMP_OR_NONE,
    // exact, stomped, or nothing, for copies caught by a reset
    EXPECT_ANY
  } expect_e;

  // Stream gate check of a frame placed at a gate change
  typedef struct {
    bf_frame frame;
    int handle;
    int gate;
    bit decided;
    bit pass;
  } gate_decision_t;

  class bf_ref_port;
    bit rx_enable = 1;
    bit tx_enable = 1;
    bit ct_enable = 0;
    int max_frame_len = 1522;
    bit [11:0] pvid = 12'd1;
    bit [2:0] default_pcp = 3'd0;
    bit [2:0] pcp_remap[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    bit [2:0] class_of_prio[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    bit sid_null_enable = 0;
    bit sid_smac_enable = 0;
    bit sid_ip_enable = 0;
    bit preempt_enable = 0;
    bit verify_enable = 0;
    int add_frag_size = 0;
    bit [7:0] express_classes = 8'hFF;
  endclass

  // Express wait bound: a preemptable frame one byte too short to cut, from
  // its preamble to the end of its gap
  localparam int PreambleBytes = 8;
  localparam int GapBytes = 12;
  localparam int FinalFragmentBytes = 64;

  function automatic int min_fragment_bytes(int add_frag_size);
    return 64 * (1 + add_frag_size);
  endfunction

  function automatic int longest_uncut_frame(int add_frag_size);
    return min_fragment_bytes(add_frag_size) + FinalFragmentBytes - 4 - 1;
  endfunction

  function automatic real express_wait_bound_ps(int add_frag_size);
    int longest = longest_uncut_frame(add_frag_size);
    int fresh_fragment = min_fragment_bytes(add_frag_size);
    int stretch = longest > fresh_fragment ? longest : fresh_fragment;
    return real'(PreambleBytes + stretch + GapBytes) * ByteTimePs;
  endfunction

  class bf_ref_filter;
    bit valid = 1;
    bit block_on_oversize = 0;
    bit blocked = 0;
    bit priority_override = 0;
    bit [2:0] priority_code = 0;
    int max_sdu = 2047;
    bit meter_enable = 0;
    int meter_id = 0;
    bit gate_enable = 0;
    int gate_id = 0;
    bit ats_enable = 0;
    int ats_id = 0;
  endclass

  // Stream identification key bytes, from the Interface document, section
  // Hash functions
  function automatic void sid_mac_key(bit kind, bit [47:0] mac, bit [11:0] vid,
                                      ref byte unsigned key[$]);
    key.delete();
    key.push_back(8'(kind));
    for (int k = 0; k < 6; k++) key.push_back(mac[47-8*k-:8]);
    key.push_back(8'(vid >> 8));
    key.push_back(8'(vid));
  endfunction

  function automatic bit is_vlan_tpid(bit [15:0] tpid);
    return tpid == 16'h8100 || tpid == 16'h88A8;
  endfunction

  // IP key of a frame, or 0 when it has no complete IPv4 or IPv6 header.
  // Only TCP and UDP are taken to carry L4 ports.
  function automatic bit sid_ip_key(bf_frame frame, bit [11:0] vid, ref byte unsigned key[$]);
    int offset = 12;
    int length = frame.data.size() - 4;
    bit [15:0] ethertype;
    int version;
    int header_len;
    int protocol;
    int address_len;
    int source_at;
    int ports_at;
    key.delete();
    while (offset + 2 <= length && is_vlan_tpid(frame.ethertype_at(offset))) offset += 4;
    if (offset + 2 > length) return 0;
    ethertype = frame.ethertype_at(offset);
    offset += 2;
    if (ethertype == 16'h0800) begin
      if (offset + 20 > length || frame.data[offset][7:4] != 4) return 0;
      header_len = 4 * int'(frame.data[offset][3:0]);
      if (header_len < 20 || offset + header_len > length) return 0;
      version = 1;
      protocol = frame.data[offset+9];
      address_len = 4;
      source_at = offset + 12;
      ports_at = offset + header_len;
    end else if (ethertype == 16'h86DD) begin
      if (offset + 40 > length) return 0;
      version = 2;
      protocol = frame.data[offset+6];
      address_len = 16;
      source_at = offset + 8;
      ports_at = offset + 40;
    end else begin
      return 0;
    end
    key.push_back(8'(version));
    for (int a = 0; a < 2; a++) begin
      repeat (16 - address_len) key.push_back(8'h00);
      for (int k = 0; k < address_len; k++) key.push_back(frame.data[source_at+a*address_len+k]);
    end
    key.push_back(8'(protocol));
    if ((protocol == 6 || protocol == 17) && ports_at + 4 <= length) begin
      for (int k = 0; k < 4; k++) key.push_back(frame.data[ports_at+k]);
    end else begin
      repeat (4) key.push_back(8'h00);
    end
    key.push_back(8'(vid >> 8));
    key.push_back(8'(vid));
    return 1;
  endfunction

  function automatic string key_text(const ref byte unsigned key[$]);
    string text = "";
    foreach (key[i]) text = {text, $sformatf("%02x", key[i])};
    return text;
  endfunction

  class bf_ref_vlan;
    bit valid = 0;
    bit [NumDest-1:0] members = 0;
    bit [7:0] untagged = 0;
    bit [11:0] fid = 0;
    bit learn = 1;
  endclass

  class bf_ref_mac_entry;
    bit is_static = 0;
    // A dynamic entry names one port, a static entry a port set
    bit [NumDest-1:0] ports = 0;
    real learned_ps = 0.0;
  endclass

  // One copy of a frame that an egress port must send
  class bf_ref_copy;
    bf_frame frame;
    bf_frame original;
    int egress = 0;
    int ingress = 0;
    int traffic_class = 0;
    bit cut_through = 0;
    // Enqueued at the header pass of a cut-through candidate, not at the
    // frame's end
    bit header_queued = 0;
    expect_e expect_kind = EXPECT_EXACT;
    // Ingress times of the original frame
    real ingress_start_ps = 0.0;
    real ingress_end_ps = 0.0;
    int serial = 0;
    // Stream handle, sequence number and ATS eligibility time, or -1
    int handle = -1;
    int sequence_number = -1;
    real eligible_ps = -1.0;
    // Egress edit of the copy, for the edit counters
    bit edit_known = 0;
    bit arrived_tagged = 0;
    bit leaves_tagged = 0;
    bit rtag_inserted = 0;
    bit rtag_stripped = 0;
  endclass

  // Edit counter codes of the Interface document, section Counters
  localparam int CodeEditTagInsert = 26;
  localparam int CodeEditTagStrip = 27;
  localparam int CodeEditRtagInsert = 28;
  localparam int CodeEditRtagStrip = 29;
  localparam int CodeEditTagRewrite = 30;

  // Whether a copy that entered its egress context counts in an edit code.
  // Copies to the host are not edited and count nothing.
  function automatic bit copy_counts_edit(bf_ref_copy copy, int code);
    if (copy.egress >= HostPort) return 0;
    case (code)
      CodeEditTagInsert: return !copy.arrived_tagged && copy.leaves_tagged;
      CodeEditTagStrip: return copy.arrived_tagged && !copy.leaves_tagged;
      CodeEditRtagInsert: return copy.rtag_inserted;
      CodeEditRtagStrip: return copy.rtag_stripped;
      CodeEditTagRewrite: return copy.arrived_tagged && copy.leaves_tagged;
      default: return 0;
    endcase
  endfunction

  class bf_ref_model;
    bf_ref_port ports[NumDest];
    bf_ref_vlan vlans[int];
    bf_ref_mac_entry mac_table[bit [59:0]];
    int serial = 0;

    // Per-port tallies of what the model decided
    int rx_frames[NumDest];
    int learn_inserts = 0;
    int learn_moves = 0;
    int learn_drops[NumDest];
    int mac_buckets = 2048;

    // Aging: every write of FDB_AGE_INTERVAL with its time. A dynamic entry
    // is in the table for one pass after its last frame and gone two passes
    // after it, and either in between. Visits may come at half the written
    // rate, because management beats are at least two cycles apart and
    // share the pipeline with learning.
    int age_intervals[$];
    real age_written_ps[$];
    real age_present_margin_ps = 1_000_000.0;
    real age_absent_margin_ps = 5_000_000.0;
    int aged_removed = 0;
    int aging_ambiguous = 0;
    int drops[NumDest][drop_e];
    int forwarded_copies[NumDest];

    // Streams: identification keys (key_text of the key bytes), static
    // stream entries, filters and sequence generation, all by handle
    int sid_keys[string];
    bit [NumDest-1:0] static_ports[int];
    bf_ref_filter filters[int];
    bit [15:0] sequence_next[int];
    bit [15:0] rtag_ethertype = 16'hF1C1;
    int stream_match[int];
    int stream_pass[int];
    int stream_sdu[int];
    int stream_filtered[int];
    int sequence_taken[int];

    // Stream policing: meters, stream gates and ATS schedulers by id, the
    // group eligibility times, and the per-handle counts
    bf_ref_meter meters[int];
    bf_ref_stream_gate gates[int];
    bf_ref_ats ats[int];
    longint ats_group_time[8];
    int stream_gate[int];
    int stream_meter[int];
    int stream_yellow[int];
    int ats_discard[int];
    // Uncertainty of a frame's arrival tick, and the least distance of a
    // frame's arrival from a gate change that is decided with certainty
    int tick_slack = 3;
    longint gate_margin_ns = 500;
    int policing_ambiguous = 0;
    // PHC time at a simulation time, from a snapshot
    real phc_origin_ps = 0.0;
    longint phc_origin_ns = 0;
    // Stream gate states that a frame may be judged by, for tests that place
    // frames at a gate change: any state from gate_before_ps before the edge
    // of its start character to gate_after_ps after the character, both
    // moved by arrival_shift_ps. Where these differ the frame may go either
    // way, its copies are optional and the test settles its counts with
    // resolve_gate once it has seen the outcome.
    real gate_before_ps = 0.0;
    real gate_after_ps = 0.0;
    real arrival_shift_ps = 0.0;
    gate_decision_t gate_decisions[$];
    bit gate_undecided = 0;

    // Sequence recovery instances by handle and their global registers
    bf_ref_recovery recovery[int];
    int frer_history_length = 32;
    int frer_reset_timeout = 76294;
    int frer_paths = 2;
    // Copies to these ports may be missing, for a table write that races
    // the frames it steers
    bit [NumDest-1:0] optional_egress = 0;

    function new();
      foreach (ports[p]) ports[p] = new;
      foreach (ats_group_time[g]) ats_group_time[g] = -(longint'(1) << 45);
    endfunction

    function automatic longint arrival_tick(bf_frame frame);
      return longint'($floor(frame.start_ps / TickPs));
    endfunction

    function automatic longint phc_at(real when_ps);
      return phc_origin_ns + longint'((when_ps - phc_origin_ps) / 1000.0);
    endfunction

    // R-TAG position (after the VLAN tags) or -1
    function automatic int rtag_offset(bf_frame frame);
      int offset = 12;
      while (offset + 2 <= frame.data.size() && is_vlan_tpid(frame.ethertype_at(offset))) begin
        offset += 4;
      end
      if (offset + 6 <= frame.data.size() && frame.ethertype_at(offset) == rtag_ethertype)
        return offset;
      return -1;
    endfunction

    function automatic bit [15:0] rtag_number(bf_frame frame);
      int offset = rtag_offset(frame);
      return offset < 0 ? 16'd0 : frame.ethertype_at(offset + 4);
    endfunction

    // Silent recovery instances reset by the timer scan up to a time
    function automatic void frer_scan(real now_ps, real round_ps);
      foreach (recovery[h]) begin
        if (recovery[h].enable) recovery[h].scan(now_ps, frer_reset_timeout, round_ps);
      end
    endfunction

    function automatic bf_ref_vlan vlan(int vid);
      if (!vlans.exists(vid)) vlans[vid] = new;
      return vlans[vid];
    endfunction

    function automatic void set_vlan(int vid, bit [NumDest-1:0] members, bit [7:0] untagged,
                                     int fid, bit learn = 1);
      bf_ref_vlan entry = vlan(vid);
      entry.valid = 1;
      entry.members = members;
      entry.untagged = untagged;
      entry.fid = 12'(fid);
      entry.learn = learn;
    endfunction

    function automatic void set_static_mac(int fid, bit [47:0] mac, bit [NumDest-1:0] ports_set);
      bf_ref_mac_entry entry = new;
      entry.is_static = 1;
      entry.ports = ports_set;
      mac_table[{12'(fid), mac}] = entry;
    endfunction

    function automatic void set_sid_mac(bit kind, bit [47:0] mac, bit [11:0] vid, int handle);
      byte unsigned key[$];
      sid_mac_key(kind, mac, vid, key);
      sid_keys[key_text(key)] = handle;
    endfunction

    // Handle of a frame, or -1: IP key, then source MAC, then destination MAC
    function automatic int identify(bf_frame frame, int ingress, bit [11:0] vid);
      byte unsigned key[$];
      bit host = ingress == HostPort;
      if ((host || ports[ingress].sid_ip_enable) && sid_ip_key(frame, vid, key)) begin
        if (sid_keys.exists(key_text(key))) return sid_keys[key_text(key)];
      end
      if (host || ports[ingress].sid_smac_enable) begin
        sid_mac_key(1, frame.smac(), vid, key);
        if (sid_keys.exists(key_text(key))) return sid_keys[key_text(key)];
      end
      if (host || ports[ingress].sid_null_enable) begin
        sid_mac_key(0, frame.dmac(), vid, key);
        if (sid_keys.exists(key_text(key))) return sid_keys[key_text(key)];
      end
      return -1;
    endfunction

    function automatic bit has_rtag(bf_frame frame);
      int offset = 12;
      while (offset + 2 <= frame.data.size() && is_vlan_tpid(
          frame.ethertype_at(offset)
      )) begin
        offset += 4;
      end
      return offset + 2 <= frame.data.size() && frame.ethertype_at(offset) == rtag_ethertype;
    endfunction

    // Core reset: learned addresses and table valid bits are lost
    function automatic void core_reset();
      sid_keys.delete();
      static_ports.delete();
      filters.delete();
      sequence_next.delete();
      rtag_ethertype = 16'hF1C1;
      vlans.delete();
      mac_table.delete();
      learn_inserts = 0;
      learn_moves   = 0;
      foreach (learn_drops[p]) learn_drops[p] = 0;
      foreach (ports[p]) ports[p] = new;
    endfunction

    // Bucket of (FID, MAC): CRC-32 over the FID as two bytes and the MAC
    function automatic int mac_bucket_of(bit [59:0] key);
      byte unsigned bytes[$];
      bytes.push_back(8'(key[59:56]));
      bytes.push_back(key[55:48]);
      for (int k = 0; k < 6; k++) bytes.push_back(key[47-8*k-:8]);
      return int'(crc32(bytes, 8) % mac_buckets);
    endfunction

    function automatic int bucket_fill(bit [59:0] key);
      int bucket = mac_bucket_of(key);
      int count = 0;
      foreach (mac_table[other]) if (other != key && mac_bucket_of(other) == bucket) count++;
      return count;
    endfunction

    function automatic void set_age_interval(int interval, real now_ps);
      age_intervals.push_back(interval);
      age_written_ps.push_back(now_ps);
    endfunction

    // 0 in the table, 1 removed by aging, 2 either
    function automatic int age_state(bf_ref_mac_entry entry, real now_ps);
      real aging_ps = 0.0;
      real shortest_ps = 0.0;
      real longest_ps = 0.0;
      if (entry.is_static) return 0;
      foreach (age_intervals[i]) begin
        real from_ps = age_written_ps[i] > entry.learned_ps ? age_written_ps[i] : entry.learned_ps;
        real to_ps = i + 1 < age_intervals.size() ? age_written_ps[i+1] : now_ps;
        real pass_ps = real'(age_intervals[i]) * real'(mac_buckets) * CorePeriodPs;
        if (age_intervals[i] == 0 || to_ps <= from_ps) continue;
        aging_ps += to_ps - from_ps;
        if (shortest_ps == 0.0 || pass_ps < shortest_ps) shortest_ps = pass_ps;
        if (pass_ps > longest_ps) longest_ps = pass_ps;
      end
      if (aging_ps == 0.0 || aging_ps < shortest_ps - age_present_margin_ps) return 0;
      if (aging_ps > 4.0 * longest_ps + age_absent_margin_ps) return 1;
      return 2;
    endfunction

    // Entries that aging has removed for certain leave the model's table
    function automatic void prune_aged(real now_ps);
      bit [59:0] gone[$];
      if (age_intervals.size() == 0) return;
      foreach (mac_table[key]) if (age_state(mac_table[key], now_ps) == 1) gone.push_back(key);
      foreach (gone[i]) mac_table.delete(gone[i]);
      aged_removed += gone.size();
    endfunction

    // A lookup or learn of an entry that aging may or may not have removed
    // cannot be predicted, and the test must avoid it
    function automatic bit mac_known(bit [59:0] key, real now_ps);
      prune_aged(now_ps);
      if (!mac_table.exists(key)) return 0;
      if (age_state(mac_table[key], now_ps) == 2) aging_ambiguous++;
      return 1;
    endfunction

    // FDB_AGED at a read: removals so far and the entries that are gone or
    // may be gone now
    function automatic void aged_range(real now_ps, output int low, output int high);
      low = aged_removed;
      high = aged_removed;
      foreach (mac_table[key]) begin
        int state = age_state(mac_table[key], now_ps);
        if (state == 1) low++;
        if (state != 0) high++;
      end
    endfunction

    // A new address whose bucket holds four other entries is not learnt,
    // and the request counts as a learn drop of its port
    function automatic void learn(int fid, bit [47:0] mac, int port, real now_ps);
      bit [59:0] key = {12'(fid), mac};
      if (mac[40]) return;
      void'(mac_known(key, now_ps));
      if (mac_table.exists(key) && mac_table[key].is_static) return;
      if (!mac_table.exists(key) && bucket_fill(key) >= 4) begin
        learn_drops[port]++;
        return;
      end
      if (!mac_table.exists(key)) begin
        mac_table[key] = new;
        learn_inserts++;
      end else if (!mac_table[key].ports[port]) begin
        learn_moves++;
      end
      mac_table[key].ports = 0;
      mac_table[key].ports[port] = 1;
      mac_table[key].learned_ps = now_ps;
    endfunction

    // Receive checks, in the order the Interface document lists them
    function automatic drop_e check_received(bf_frame frame, int ingress);
      int length = frame.data.size();
      if (ingress < HostPort) begin
        if (!ports[ingress].rx_enable) return DROP_RX_DISABLED;
        if (frame.xgmii_error || (frame.error_at >= 0 && frame.error_at < length)) begin
          return DROP_XGMII_ERROR;
        end
        if (length < 5 || !frame.fcs_good()) return DROP_FCS;
        if (length < MinFrameLen) return DROP_RUNT;
        if (length > ports[ingress].max_frame_len) return DROP_OVERSIZE;
      end else begin
        // Host frames come without FCS, so the limits are 60 and 1,996
        // frame bytes
        if (length < MinFrameLen) return DROP_RUNT;
        if (length > HostMaxFrameLen) return DROP_OVERSIZE;
      end
      return DROP_NONE;
    endfunction

    // Egress form of a frame: tag per the VLAN's untagged set, PCP through
    // the egress port's remap table, new FCS
    function automatic bf_frame edit(bf_frame frame, int egress, int vid, bit [2:0] priority_code,
                                     int sequence_number = -1, bit yellow = 0);
      bf_frame out = frame.copy();
      void'(out.data.pop_back());
      void'(out.data.pop_back());
      void'(out.data.pop_back());
      void'(out.data.pop_back());
      if (egress == HostPort) begin
        // host records carry the frame as received, without FCS
      end else if (vlans[vid].untagged[egress]) begin
        out.strip_tag();
      end else begin
        bit [15:0] tpid = 16'h8100;
        bit dei = 0;
        if (out.has_tag()) begin
          tpid = out.ethertype_at(12);
          dei  = out.data[14][4];
        end
        out.set_tag(tpid, ports[egress].pcp_remap[priority_code], dei | yellow, 12'(vid));
      end
      // R-TAG: EtherType, two reserved bytes, sequence number, behind the tag
      if (egress != HostPort && sequence_number >= 0) begin
        byte unsigned rtag[6];
        int at = out.has_tag() ? 16 : 12;
        rtag = '{
            rtag_ethertype[15:8],
            rtag_ethertype[7:0],
            8'h00,
            8'h00,
            8'(sequence_number >> 8),
            8'(sequence_number)
        };
        for (int k = 5; k >= 0; k--) out.data.insert(at, rtag[k]);
      end
      if (egress != HostPort) begin
        while (out.data.size() < MinFrameLen - 4) out.data.push_back(8'h00);
        out.append_fcs();
      end
      out.port = egress;
      return out;
    endfunction

    // Length that policing charges: the frame without FCS, or the maximum
    // SDU for a cut-through candidate, whose length the header pass lacks
    function automatic bit length_known(bf_frame frame, int ingress);
      return ingress >= HostPort || !ports[ingress].ct_enable || rtag_offset(frame) >= 0;
    endfunction

    function automatic int policed_length(bf_frame frame, int ingress, bf_ref_filter filter);
      return length_known(frame, ingress) ? frame.data.size() - 4 : filter.max_sdu;
    endfunction

    function automatic void count(ref int counts[int], input int handle);
      counts[handle] = counts.exists(handle) ? counts[handle] + 1 : 1;
    endfunction

    // Filter, stream gate, maximum SDU and meter. Returns 1 on a drop.
    function automatic bit police(bf_frame frame, int ingress, int handle, bf_ref_filter filter,
                                  ref bit [2:0] priority_code, ref int ipv, ref bit yellow,
                                  ref bit late_sdu);
      int length = policed_length(frame, ingress, filter);
      int actual = frame.data.size() - 4;
      bit ipv_valid = 0;
      bit [2:0] gate_ipv = 0;

      if (filter.blocked) begin
        count(stream_filtered, handle);
        return 1;
      end

      if (filter.gate_enable && gates.exists(filter.gate_id) && gates[filter.gate_id].enable) begin
        bf_ref_stream_gate gate = gates[filter.gate_id];
        longint phc = phc_at(frame.start_ps);
        if (gate_before_ps > 0.0 || gate_after_ps > 0.0) begin
          real edge_ps = frame.start_ps - real'(frame.start_lane) * ByteTimePs + arrival_shift_ps;
          gate_decision_t decision;
          decision.frame = frame;
          decision.handle = handle;
          decision.gate = filter.gate_id;
          decision.pass = gate.open_at(phc_at(edge_ps - gate_before_ps));
          decision.decided = decision.pass ==
              gate.open_at(phc_at(frame.start_ps + arrival_shift_ps + gate_after_ps));
          gate_decisions.push_back(decision);
          gate_undecided = !decision.decided;
          phc = phc_at(frame.start_ps + arrival_shift_ps);
        end else if (gate.edge_distance(phc) < gate_margin_ns) begin
          policing_ambiguous++;
        end
        if (!gate_undecided && !gate.check(length, phc, ipv_valid, gate_ipv)) begin
          count(stream_gate, handle);
          return 1;
        end
      end

      if (length_known(frame, ingress) && actual > filter.max_sdu) begin
        count(stream_sdu, handle);
        if (filter.block_on_oversize) filter.blocked = 1;
        return 1;
      end

      if (filter.meter_enable && meters.exists(filter.meter_id)) begin
        bit ambiguous;
        bit dei = frame.has_tag() && frame.data[14][4];
        color_e color = meters[filter.meter_id].meter(length, dei, arrival_tick(frame), tick_slack,
                                                      ambiguous);
        if (ambiguous) policing_ambiguous++;
        if (color == COLOR_RED || (color == COLOR_YELLOW && meters[filter.meter_id].drop_yellow))
        begin
          count(stream_meter, handle);
          return 1;
        end
        if (color == COLOR_YELLOW) begin
          yellow = 1;
          count(stream_yellow, handle);
        end
      end

      if (!gate_undecided) count(stream_pass, handle);
      // An IPV selects the class only, the PCP keeps the other priority
      if (filter.priority_override) priority_code = filter.priority_code;
      if (ipv_valid) ipv = int'(gate_ipv);

      // A cut-through frame is checked against its maximum SDU once it ends
      if (!length_known(frame, ingress) && actual > filter.max_sdu) begin
        count(stream_sdu, handle);
        if (filter.block_on_oversize) filter.blocked = 1;
        late_sdu = 1;
      end
      return 0;
    endfunction

    // Whether copies of a frame may start before it has ended. A frame
    // received on a preemptable context (SMD-S) is stored and forwarded.
    function automatic bit cut_through_candidate(bf_frame frame, int ingress);
      return ingress < HostPort && ports[ingress].ct_enable && frame.sfd == Sfd;
    endfunction

    // Forwards one received frame and returns its copies. The frame's
    // start and end times are its XGMII times at the ingress port.
    function automatic drop_e forward(bf_frame frame, int ingress, ref bf_ref_copy copies[$]);
      drop_e reason;
      bit vlan_tagged;
      int vid;
      bit [2:0] priority_code;
      bf_ref_vlan entry;
      bit [NumDest-1:0] destinations;
      bit [59:0] key;
      bit bad;
      int handle;
      int sequence_number = -1;
      bit yellow = 0;
      bit late_sdu = 0;
      bit strip_rtag = 0;
      bf_frame received;
      real eligible_ps = -1.0;
      int received_number;
      int ipv = -1;
      bit arrived_tagged;

      entry = null;
      gate_undecided = 0;
      rx_frames[ingress]++;
      reason = check_received(frame, ingress);

      // Classification
      vlan_tagged = frame.data.size() >= 18 && frame.has_tag();
      arrived_tagged = frame.has_tag();
      vid = int'(ports[ingress].pvid);
      priority_code = ports[ingress].default_pcp;
      if (vlan_tagged) begin
        priority_code = frame.data[14][7:5];
        if ({frame.data[14][3:0], frame.data[15]} != 0)
          vid = int'({frame.data[14][3:0], frame.data[15]});
      end

      // A bad frame on a cut-through port may already have started on its
      // cut-through egress ports, which then end it with a stomped FCS
      bad = reason == DROP_FCS || reason == DROP_XGMII_ERROR || reason == DROP_OVERSIZE;
      if (reason == DROP_NONE || (bad && cut_through_candidate(frame, ingress))) begin
        entry = vlans.exists(vid) ? vlans[vid] : null;
        if (entry == null || !entry.valid || !entry.members[ingress]) begin
          if (reason == DROP_NONE) reason = DROP_VLAN;
          entry = null;
        end
      end

      // Stream identification and filter
      handle = -1;
      if (reason == DROP_NONE || (bad && cut_through_candidate(frame, ingress))) begin
        handle = identify(frame, ingress, 12'(vid));
      end
      if (handle >= 0 && reason == DROP_NONE) begin
        stream_match[handle]++;
        if (entry != null && filters.exists(handle) && filters[handle].valid) begin
          bf_ref_filter filter = filters[handle];
          // A frame that ended good is learnt even when policing drops it
          if (filter.blocked) begin
            stream_filtered[handle]++;
            if (entry.learn) learn(int'(entry.fid), frame.smac(), ingress, frame.end_ps);
            return reason;
          end
          if (police(frame, ingress, handle, filter, priority_code, ipv, yellow, late_sdu) != 0) begin
            if (entry.learn) learn(int'(entry.fid), frame.smac(), ingress, frame.end_ps);
            return reason;
          end
        end
      end

      if (entry != null) begin
        key = {entry.fid, frame.dmac()};
        if (handle >= 0 && static_ports.exists(handle)) destinations = static_ports[handle];
        else if (mac_known(key, frame.end_ps)) destinations = mac_table[key].ports;
        else destinations = entry.members;
        destinations &= entry.members;
        destinations[ingress] = 0;
        if (reason == DROP_NONE) begin
          if (entry.learn) learn(int'(entry.fid), frame.smac(), ingress, frame.end_ps);
          if (destinations == 0) reason = DROP_NO_DEST;
        end
      end

      if (reason != DROP_NONE) drops[ingress][reason]++;
      if (reason != DROP_NONE && !bad) return reason;
      if (entry == null) return reason;

      // Sequence recovery, then ATS eligibility
      received_number = rtag_offset(frame) >= 0 ? int'(rtag_number(frame)) : -1;
      if (reason == DROP_NONE && handle >= 0 && recovery.exists(handle) && recovery[handle].enable)
      begin
        frer_result_e result;
        bit has_tag = rtag_offset(frame) >= 0;
        result = recovery[handle].decide(has_tag, rtag_number(frame), frame.end_ps,
                                         frer_history_length, frer_reset_timeout, frer_paths);
        if (result != FRER_PASS && result != FRER_TAGLESS_PASS) return reason;
        strip_rtag = has_tag && recovery[handle].strip;
      end
      if (reason == DROP_NONE && handle >= 0 && filters.exists(handle) && filters[handle].valid &&
          filters[handle].ats_enable && ats.exists(filters[handle].ats_id) &&
          ats[filters[handle].ats_id].valid) begin
        bf_ref_ats scheduler = ats[filters[handle].ats_id];
        longint eligible_tick;
        int length = policed_length(frame, ingress, filters[handle]);
        if (!scheduler.eligibility(length, arrival_tick(frame), ats_group_time[scheduler.group],
                                   eligible_tick)) begin
          ats_discard[handle] = ats_discard.exists(handle) ? ats_discard[handle] + 1 : 1;
          return reason;
        end
        eligible_ps = frame.start_ps + real'(eligible_tick - arrival_tick(frame)) * TickPs;
      end
      // A copy to the host carries the frame as received, R-TAG included
      received = frame;
      if (strip_rtag) begin
        bf_frame stripped = frame.copy();
        int at = rtag_offset(stripped);
        repeat (6) stripped.data.delete(at);
        frame = stripped;
      end

      if (reason == DROP_NONE && handle >= 0 && sequence_next.exists(
              handle
          ) && !has_rtag(
              frame
          )) begin
        sequence_number = int'(sequence_next[handle]);
        sequence_next[handle]++;
        sequence_taken[handle]++;
      end

      for (int egress = 0; egress < NumDest; egress++) begin
        bf_ref_copy copy;
        if (!destinations[egress]) continue;
        if ((bad || late_sdu) && !(egress < HostPort && ports[egress].ct_enable)) continue;
        copy = new;
        copy.frame = edit(egress == HostPort ? received : frame, egress, vid, priority_code,
                          sequence_number, yellow);
        copy.original = frame;
        copy.egress = egress;
        copy.ingress = ingress;
        // The host slice queues by the internal priority itself
        copy.traffic_class = egress == HostPort ? int'(ipv >= 0 ? 3'(ipv) : priority_code) :
            int'(ports[egress].class_of_prio[ipv >= 0 ? 3'(ipv) : priority_code]);
        copy.cut_through = ingress < HostPort && egress < HostPort && ports[ingress].ct_enable &&
            ports[egress].ct_enable;
        copy.header_queued = cut_through_candidate(received, ingress) && rtag_offset(received) < 0;
        copy.ingress_start_ps = frame.start_ps;
        copy.ingress_end_ps = frame.end_ps;
        copy.serial = serial++;
        copy.handle = handle;
        copy.sequence_number = sequence_number >= 0 ? sequence_number : received_number;
        copy.eligible_ps = eligible_ps;
        copy.edit_known = 1;
        copy.arrived_tagged = arrived_tagged;
        copy.leaves_tagged = egress < HostPort && !vlans[vid].untagged[egress];
        copy.rtag_inserted = egress < HostPort && sequence_number >= 0;
        copy.rtag_stripped = egress < HostPort && strip_rtag;
        if (bad || late_sdu) copy.expect_kind = EXPECT_STOMP_OR_NONE;
        else if (optional_egress[egress] || gate_undecided) copy.expect_kind = EXPECT_MAYBE;
        else forwarded_copies[egress]++;
        copies.push_back(copy);
      end
      return reason;
    endfunction

    // Counts of a frame whose gate check could go either way, from what
    // the bridge did with it
    function automatic void resolve_gate(gate_decision_t decision, bit passed);
      if (passed) begin
        count(stream_pass, decision.handle);
      end else begin
        count(stream_gate, decision.handle);
        gates[decision.gate].drops++;
      end
    endfunction

    // Host frame with the direct bit
    function automatic drop_e forward_direct(bf_frame frame, bit [7:0] port_set, int traffic_class,
                                             ref bf_ref_copy copies[$]);
      drop_e reason = check_received(frame, HostPort);
      rx_frames[HostPort]++;
      if (reason != DROP_NONE) begin
        drops[HostPort][reason]++;
        return reason;
      end
      for (int egress = 0; egress < HostPort; egress++) begin
        bf_ref_copy copy;
        if (!port_set[egress]) continue;
        copy = new;
        copy.frame = frame.copy();
        if (copy.frame.has_tag()) begin
          copy.frame.data[14][7:5] = ports[egress].pcp_remap[traffic_class];
        end
        copy.frame.set_fcs();
        copy.frame.port = egress;
        copy.original = frame;
        copy.egress = egress;
        copy.ingress = HostPort;
        copy.traffic_class = int'(ports[egress].class_of_prio[traffic_class]);
        copy.ingress_start_ps = frame.start_ps;
        copy.ingress_end_ps = frame.end_ps;
        copy.serial = serial++;
        copies.push_back(copy);
        forwarded_copies[egress]++;
      end
      return DROP_NONE;
    endfunction
  endclass

endpackage
