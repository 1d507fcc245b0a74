// Time-annotated egress scheduler of the reference model
`timescale 1ps / 1fs
package bf_ref_sched_pkg;
  import bf_tb_pkg::*;
  import bf_ref_pkg::*;

  localparam longint TimeNever = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int PreambleBytes = 8;
  localparam int GapBytes = 12;
  localparam int CellBytes = 64;
  localparam real WheelPs = 10 * CorePeriodPs;
  localparam real LineRateBps = 10.0e9;

  // Cut rule of the merge sublayer, in frame bytes without FCS: cuts fall
  // on multiples of 8, a fragment holds at least 60 + 64 x addFragSize
  // frame bytes and the last one at least 60
  localparam int CutGrainBytes = 8;
  localparam int FragmentMinBytes = 60;
  localparam int FinalMinFrameBytes = 60;
  localparam int MCrcBytes = 4;

  // One gate control list. The intervals are in nanoseconds of PHC time.
  // Gate list entry operations
  localparam bit [1:0] OpSetGates = 2'd0;
  localparam bit [1:0] OpSetHold = 2'd1;
  localparam bit [1:0] OpSetRelease = 2'd2;

  class bf_gate_list;
    bit [7:0] states[$];
    longint intervals[$];
    bit [1:0] operations[$];
    longint base_time = 0;
    longint cycle_time = 1000;
    longint extension = 0;

    function automatic bf_gate_list copy();
      bf_gate_list other = new;
      other.states = states;
      other.intervals = intervals;
      other.operations = operations;
      other.base_time = base_time;
      other.cycle_time = cycle_time;
      other.extension = extension;
      return other;
    endfunction

    function automatic void add(bit [7:0] gate_states, longint interval,
                                bit [1:0] operation = OpSetGates);
      states.push_back(gate_states);
      intervals.push_back(interval);
      operations.push_back(operation);
    endfunction

    function automatic longint total();
      longint sum = 0;
      foreach (intervals[k]) sum += intervals[k];
      return sum;
    endfunction
  endclass

  // A list in operation from its change time on. It ends where the next
  // configuration takes over.
  class bf_gate_era;
    bf_gate_list list;
    longint start_time;
    longint end_time = TimeNever;
    // Earliest cycle end of this list that may be extended to the next
    // change (T0 of that change), and this list's own extension
    longint extend_from = TimeNever;
    longint end_extension = 0;
  endclass

  // A change armed when the PHC reads t(A) is not taken before this lead
  localparam longint ChangeLeadNs = 8192;
  // Shortest entry interval and cycle time that the registers take
  localparam longint MinIntervalNs = 64;
  localparam longint MinCycleNs = 128;

  // Change time of an administrative list: its base time, or the base time
  // plus the fewest whole cycles that reach T0
  function automatic longint change_time(longint base_time, longint cycle_time, longint t0);
    longint cycles;
    if (base_time >= t0) return base_time;
    cycles = (t0 - base_time + cycle_time - 1) / cycle_time;
    return base_time + cycles * cycle_time;
  endfunction

  // First frame byte at which the merge sublayer may cut a fragment
  function automatic int first_cut_bytes(int add_frag_size);
    int least = FragmentMinBytes + 64 * add_frag_size;
    return (least + CutGrainBytes - 1) / CutGrainBytes * CutGrainBytes;
  endfunction

  function automatic bit splittable(int frame_bytes, int add_frag_size);
    return frame_bytes - first_cut_bytes(add_frag_size) >= FinalMinFrameBytes;
  endfunction

  // Longest preemptable mPacket that cannot be cut, with preamble, mCRC or
  // FCS and gap (P of the guard band test)
  function automatic int uncut_mpacket_bytes(int add_frag_size);
    return PreambleBytes + first_cut_bytes(add_frag_size) + FinalMinFrameBytes - 1 + MCrcBytes + GapBytes;
  endfunction

  // Bytes W of the guard band test for a frame of the given length with
  // FCS. A preemptable frame that can be cut needs room for its first
  // fragment with mCRC and preamble. One that cannot, or one of unknown
  // length, needs room for the longest frame that cannot be cut. An
  // express frame on a port that has a preemptable class also waits for
  // the longest preemptable mPacket that cannot be cut.
  function automatic int guard_band_bytes(int length, bit known, bit preemptable, int add_frag_size,
                                          int max_frame, bit behind_preemptable = 0);
    int longest_whole = first_cut_bytes(add_frag_size) + FinalMinFrameBytes - 1;
    if (preemptable) begin
      if (!known) return longest_whole + 4 + PreambleBytes;
      if (splittable(length - 4, add_frag_size)) begin
        return first_cut_bytes(add_frag_size) + MCrcBytes + PreambleBytes;
      end
      return length + PreambleBytes;
    end
    return (known ? length : max_frame) + PreambleBytes +
        (behind_preemptable ? uncut_mpacket_bytes(add_frag_size) : 0);
  endfunction

  // Cut points in frame bytes from the start of the frame
  function automatic bit cut_allowed(int at, int fragment_start, int frame_bytes, int add_frag_size);
    return at % CutGrainBytes == 0 && at - fragment_start >= FragmentMinBytes + 64 * add_frag_size &&
        frame_bytes - at >= FinalMinFrameBytes;
  endfunction

  // First cut point at or after a byte position of a fragment that began
  // at fragment_start, or -1 when the frame must run to its end
  function automatic int first_cut_from(int position, int fragment_start, int frame_bytes,
                                        int add_frag_size);
    int at = fragment_start + FragmentMinBytes + 64 * add_frag_size;
    if (position > at) at = position;
    at = (at + CutGrainBytes - 1) / CutGrainBytes * CutGrainBytes;
    if (frame_bytes - at < FinalMinFrameBytes) return -1;
    return at;
  endfunction

  // Guard band test of a head selected with t_ns to the horizon, both in
  // PHC nanoseconds
  function automatic bit guard_fits(longint bytes, real t_ns, real horizon_ns);
    return 0.8 * real'(bytes) <= horizon_ns - t_ns;
  endfunction

  // Overrun rule: a frame selected in a cycle at t_ns is being sent until
  // its B + W bytes have gone at 4 bytes a cycle, the first 4 in its own
  // cycle. The close is shown in the first cycle at or after close_ns, so
  // it is overrun when that cycle comes sooner.
  function automatic bit overrun_at(longint bytes, real t_ns, real close_ns, real increment_ns);
    longint cycles_to_close = longint'($ceil((close_ns - t_ns) / increment_ns));
    longint cycles_sending = (bytes + 3) / 4;
    return cycles_to_close < cycles_sending;
  endfunction

  // Hold from its edges in simulation time
  function automatic bit hold_at(real at_ps, const ref real rises[$], const ref real falls[$]);
    real rise_ps = -1.0;
    real fall_ps = -1.0;
    foreach (rises[r]) if (rises[r] <= at_ps) rise_ps = rises[r];
    foreach (falls[f]) if (falls[f] <= at_ps) fall_ps = falls[f];
    return rise_ps >= 0.0 && rise_ps > fall_ps;
  endfunction

  // The two parts of B of a port in the cycle before at_ps, for one
  // preemptable and one express selection (a time below zero is none).
  // A selection adds its wire bytes to the part of the next cycle. Each
  // cycle takes 4 bytes, off the express part first. The preemptable part
  // loses nothing in a cycle with hold or with hold in one of the 8 before.
  // A rise of hold, or an express selection while the express part is
  // zero, adds 24 bytes to a preemptable part that is not zero, once when
  // both come in one cycle.
  function automatic void backlog_parts(real preemptable_select_ps, int preemptable_bytes,
                                        real express_select_ps, int express_bytes, real at_ps,
                                        real rises[$], real falls[$], output int preemptable_part,
                                        output int express_part);
    real first_ps = preemptable_select_ps;
    int preemptable_cycle = -1;
    int express_cycle = -1;
    bit hold_before;
    bit hold_then;
    int since_hold = 9;
    preemptable_part = 0;
    express_part = 0;
    if (express_select_ps >= 0.0 && (first_ps < 0.0 || express_select_ps < first_ps)) first_ps = express_select_ps;
    if (first_ps < 0.0) return;
    if (preemptable_select_ps >= 0.0) begin
      preemptable_cycle = int'($floor((preemptable_select_ps - first_ps) / CorePeriodPs + 0.5));
    end
    if (express_select_ps >= 0.0) begin
      express_cycle = int'($floor((express_select_ps - first_ps) / CorePeriodPs + 0.5));
    end
    for (int k = 8; k >= 0; k--) if (hold_at(first_ps - real'(k) * CorePeriodPs, rises, falls)) since_hold = k;
    hold_before = hold_at(first_ps - CorePeriodPs, rises, falls);
    hold_then = hold_at(first_ps, rises, falls);

    // Cycle n-1 gives the parts of cycle n
    for (int n = 1; first_ps + real'(n) * CorePeriodPs < at_ps - CorePeriodPs / 2.0; n++) begin
      int take = 4;
      bit cut = preemptable_part != 0 &&
          (hold_then && !hold_before || n - 1 == express_cycle && express_part == 0);
      if (express_part >= take) begin
        express_part -= take;
        take = 0;
      end else begin
        take -= express_part;
        express_part = 0;
      end
      if (since_hold >= 9) preemptable_part = preemptable_part > take ? preemptable_part - take : 0;
      if (n - 1 == preemptable_cycle) preemptable_part += preemptable_bytes;
      if (n - 1 == express_cycle) express_part += express_bytes;
      if (cut) preemptable_part += 24;
      hold_before = hold_then;
      hold_then = hold_at(first_ps + real'(n) * CorePeriodPs, rises, falls);
      since_hold = hold_then ? 0 : (since_hold < 9 ? since_hold + 1 : 9);
    end
  endfunction

  // Hold at the MAC. A word launched 12.8 ns or less after a change of hold
  // at the scheduler does not see it, one launched more than 25.6 ns after
  // does. Returns 0 or 1, or 2 where the edges leave it open.
  localparam real HoldSeenPs[2] = '{12_800.0, 25_600.0};

  function automatic int hold_at_mac(real launch_ps, const ref real rises[$], const ref real falls[$]);
    bit early = hold_at(launch_ps - HoldSeenPs[1], rises, falls);
    foreach (rises[r]) begin
      if (rises[r] > launch_ps - HoldSeenPs[1] && rises[r] < launch_ps - HoldSeenPs[0]) return 2;
    end
    foreach (falls[f]) begin
      if (falls[f] > launch_ps - HoldSeenPs[1] && falls[f] < launch_ps - HoldSeenPs[0]) return 2;
    end
    return int'(early);
  endfunction

  // Stop of the preemptable context behind the held rest of a frame, from
  // the terminate times of its mPackets on XGMII. The stop begins 6.4 ns
  // after the terminate of a cut made while hold was asserted at the MAC
  // and ends in a core cycle that begins from 3.2 ns before to 6.4 ns after
  // the terminate of the last fragment (TimeNever while the frame has not
  // ended). We take a cut as made under hold when the MAC sees hold at the
  // word that carries its terminate, launched one transmit cycle before it
  // is sampled, because the MAC cuts at the first allowed point once it
  // sees hold. Returns 1 with the stop from the first such cut, 0 when no
  // cut was made under hold, and 2 when the hold edges leave a cut open and
  // no other cut is certain.
  localparam real RestStopFromPs = 6_400.0;
  localparam real RestStopEndPs[2] = '{-3_200.0, 6_400.0};

  function automatic int held_rest_stop(const ref real ends[$], input bit complete,
                                        const ref real rises[$], const ref real falls[$],
                                        output real from_ps, output real to_ps[2]);
    bit open = 0;
    from_ps = -1.0;
    to_ps[0] = real'(TimeNever);
    to_ps[1] = real'(TimeNever);
    if (complete && ends.size() != 0) begin
      to_ps[0] = ends[ends.size()-1] + RestStopEndPs[0];
      to_ps[1] = ends[ends.size()-1] + RestStopEndPs[1];
    end
    for (int i = 0; i + 1 < ends.size() || (!complete && i < ends.size()); i++) begin
      int seen = hold_at_mac(ends[i] - XgmiiPeriodPs, rises, falls);
      if (seen == 2) open = 1;
      if (seen != 1) continue;
      from_ps = ends[i] + RestStopFromPs;
      return 1;
    end
    return open ? 2 : 0;
  endfunction

  typedef struct {
    longint at_ns;
    bit value;
  } hold_edge_t;

  // Gate timeline of one port as a function of PHC time. Lookups move a
  // cursor, so a run of increasing times costs one step per entry.
  class bf_gate_timeline;
    bf_gate_era eras[$];
    bit [7:0] idle_states = 8'hFF;
    // Extended cycles entered, a cover point
    int extended = 0;
    // Cycle ends that were extended instead of started. The guard band
    // counts them as changes although nothing is shown there.
    longint extended_ends[$];

    // Cursor: the entry that holds the last time looked up
    int cursor_era = -2;
    longint entry_start = 0;
    longint entry_end = -1;
    longint cursor_cycle_start = 0;
    longint cursor_cycle_end = 0;
    int cursor_entry = 0;
    bit [7:0] cursor_states = 8'hFF;

    function automatic void forget();
      cursor_era = -2;
      entry_end  = -1;
    endfunction

    // The list becomes operational at its change time and replaces every
    // era that would start later. t0 is the arm time plus the lead.
    function automatic void configure(bf_gate_list list, longint at_time, longint t0);
      bf_gate_era era = new;
      era.list = list.copy();
      era.start_time = at_time;
      while (eras.size() != 0 && eras[eras.size()-1].start_time >= at_time) void'(eras.pop_back());
      if (eras.size() != 0) begin
        eras[eras.size()-1].end_time = at_time;
        eras[eras.size()-1].extend_from = t0;
        eras[eras.size()-1].end_extension = eras[eras.size()-1].list.extension;
      end
      eras.push_back(era);
      forget();
    endfunction

    function automatic int era_at(longint t);
      for (int e = eras.size() - 1; e >= 0; e--) if (t >= eras[e].start_time) return e;
      return -1;
    endfunction

    // Bounds of the cycle that holds t. A cycle end at or after
    // max(C - extension, T0) does not start a new cycle, and the cycle runs
    // on to C.
    function automatic void cycle_of(int e, longint t, output longint cycle_start,
                                     output longint cycle_end);
      bf_gate_era era = eras[e];
      longint length = era.list.cycle_time;
      longint extension = era.end_extension;
      longint n = (t - era.start_time) / length;
      cycle_start = era.start_time + n * length;
      cycle_end = cycle_start + length;
      if (era.end_time == TimeNever) return;
      if (cycle_start > era.start_time && era.end_time - cycle_start <= extension &&
          cycle_start >= era.extend_from) begin
        // Back to the first cycle whose end was extended
        while (cycle_start - length > era.start_time &&
               era.end_time - (cycle_start - length) <= extension &&
               cycle_start - length >= era.extend_from) begin
          cycle_start -= length;
        end
        cycle_start -= length;
        cycle_end = era.end_time;
        note_extended_end(cycle_start + length);
      end else if (cycle_end < era.end_time && era.end_time - cycle_end <= extension &&
                   cycle_end >= era.extend_from) begin
        note_extended_end(cycle_end);
        cycle_end = era.end_time;
      end
      if (cycle_end > era.end_time) cycle_end = era.end_time;
    endfunction

    // States of entry 0 of the list that runs at t
    function automatic bit [7:0] first_states_at(longint t);
      int e = era_at(t);
      if (e < 0) return idle_states;
      return eras[e].list.states[0];
    endfunction

    function automatic void note_extended_end(longint at_time);
      foreach (extended_ends[k]) if (extended_ends[k] == at_time) return;
      extended_ends.push_back(at_time);
      extended_ends.sort();
      extended++;
    endfunction

    function automatic void locate(longint t);
      int e = era_at(t);
      longint at_offset;
      bf_gate_list list;
      cursor_era = e;
      if (e < 0) begin
        cursor_states = idle_states;
        entry_start = -TimeNever;
        entry_end = eras.size() != 0 ? eras[0].start_time : TimeNever;
        return;
      end
      list = eras[e].list;
      cycle_of(e, t, cursor_cycle_start, cursor_cycle_end);
      at_offset = cursor_cycle_start;
      cursor_entry = list.states.size() - 1;
      for (int k = 0; k < list.states.size(); k++) begin
        if (t < at_offset + list.intervals[k] || k == list.states.size() - 1) begin
          cursor_entry = k;
          break;
        end
        at_offset += list.intervals[k];
      end
      entry_start = at_offset;
      entry_end = cursor_entry == list.states.size() - 1 ? cursor_cycle_end :
          at_offset + list.intervals[cursor_entry];
      if (entry_end > cursor_cycle_end) entry_end = cursor_cycle_end;
      cursor_states = list.states[cursor_entry];
    endfunction

    function automatic bit [7:0] states_at(longint t);
      if (t < entry_start || t >= entry_end) locate(t);
      return cursor_states;
    endfunction

    // Time of the first change at or after t that alters any gate
    function automatic longint next_change(longint t);
      bit [7:0] now = states_at(t);
      longint probe = t;
      for (int guard = 0; guard < 4096; guard++) begin
        longint change_at;
        void'(states_at(probe));
        change_at = entry_end;
        if (change_at >= TimeNever) return TimeNever;
        if (states_at(change_at) != now) return change_at;
        probe = change_at;
      end
      return TimeNever;
    endfunction

    // Edges of hold up to until_ns from the set and hold and set and
    // release entries, in PHC time. Entry 0 of a list acts at its change
    // time without advance.
    function automatic void hold_edges(longint hold_advance, longint release_advance, longint until_ns,
                                       ref hold_edge_t edges[$]);
      edges.delete();
      foreach (eras[e]) begin
        bf_gate_list list = eras[e].list;
        longint t = eras[e].start_time;
        for (int guard = 0; guard < 100000 && t < eras[e].end_time && t < until_ns; guard++) begin
          longint cycle_start;
          longint cycle_end;
          longint offset;
          cycle_of(e, t, cycle_start, cycle_end);
          offset = cycle_start;
          for (int k = 0; k < list.states.size(); k++) begin
            hold_edge_t change;
            bit [1:0] operation = k < list.operations.size() ? list.operations[k] : OpSetGates;
            bit first = k == 0 && offset == eras[e].start_time;
            if (offset >= cycle_end || offset >= eras[e].end_time) break;
            if (operation == OpSetHold) begin
              change.at_ns = first ? offset : offset - hold_advance;
              change.value = 1;
              edges.push_back(change);
            end else if (operation == OpSetRelease) begin
              change.at_ns = first ? offset : offset - release_advance;
              change.value = 0;
              edges.push_back(change);
            end
            offset += list.intervals[k];
          end
          if (cycle_end <= t) break;
          t = cycle_end;
        end
      end
      edges.sort() with (item.at_ns);
    endfunction

    // Restart R after a step: the first cycle start of the operational
    // list at or after T1 = t(s) + lead
    function automatic longint restart_after_step(longint t);
      int e = era_at(t);
      longint t1 = t + ChangeLeadNs;
      bf_gate_era era;
      if (e < 0) return t;
      era = eras[e];
      if (era.start_time >= t1) return era.start_time;
      return era.start_time + (t1 - era.start_time + era.list.cycle_time - 1) /
          era.list.cycle_time * era.list.cycle_time;
    endfunction

    // Changes the cursor has moved through, so that every shown entry
    // start can be recorded, also one that keeps the states
    function automatic longint entry_key();
      return entry_start;
    endfunction

    // Cycle start of the era at t, for CQF intervals
    function automatic longint cycle_start_at(longint t);
      int e = era_at(t);
      longint cycle_start;
      longint cycle_end;
      if (e < 0) return 0;
      cycle_of(e, t, cycle_start, cycle_end);
      return cycle_start;
    endfunction
  endclass

  // Gate states of one port over simulation time, as the monitor saw the
  // model's timeline at transmission selection: one record per change
  typedef struct {
    real at_ps;
    bit [7:0] states;
    // States the guard band sees, entry 0 at an extended cycle end
    bit [7:0] guard_states;
  } gate_change_t;

  class bf_gate_record;
    // Every entry shown, also one that keeps the states
    gate_change_t changes[$];
    // Configuration changes: armed at, and taking effect at
    real armed_ps[$];
    real change_ps[$];
    // Times after which the scheduler may not know the change after the
    // next one yet, and how long
    real unknown_from_ps[$];
    real unknown_to_ps[$];

    function automatic void note(real at_ps, bit [7:0] states);
      gate_change_t change;
      change.at_ps = at_ps;
      change.states = states;
      change.guard_states = states;
      changes.push_back(change);
    endfunction

    // A cycle end that was extended keeps the shown states, but the guard
    // band takes it as a change to the states of entry 0.
    function automatic void note_extended(real at_ps, bit [7:0] states, bit [7:0] first_states);
      gate_change_t change;
      change.at_ps = at_ps;
      change.states = states;
      change.guard_states = first_states;
      changes.push_back(change);
    endfunction

    function automatic void note_unknown(real from_ps, real length_ps);
      unknown_from_ps.push_back(from_ps);
      unknown_to_ps.push_back(from_ps + length_ps);
    endfunction

    function automatic bit in_unknown(real t);
      foreach (unknown_from_ps[k]) if (t >= unknown_from_ps[k] && t < unknown_to_ps[k]) return 1;
      return 0;
    endfunction

    // Guard band horizon of a class at t: the next change if it closes the
    // gate, else the change after it, and never past a pending change
    function automatic real horizon(int traffic_class, real t);
      int k = index_at(t);
      real limit = 1.0e18;
      if (k + 1 < changes.size()) begin
        if (!changes[k+1].guard_states[traffic_class]) limit = changes[k+1].at_ps;
        else if (k + 2 < changes.size()) limit = changes[k+2].at_ps;
      end
      foreach (change_ps[j]) begin
        if (armed_ps[j] <= t && change_ps[j] > t && change_ps[j] < limit) limit = change_ps[j];
      end
      return limit;
    endfunction

    // Index of the last change at or before t, or -1
    function automatic int index_at(real t);
      int low = 0;
      int high = changes.size() - 1;
      if (changes.size() == 0 || t < changes[0].at_ps) return -1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (changes[middle].at_ps <= t) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    function automatic bit open_at(int traffic_class, real t);
      int k = index_at(t);
      if (k < 0) return 1;
      return changes[k].states[traffic_class];
    endfunction

    // Open window of a class around t: [from, to), or to < from when closed
    function automatic void window_at(int traffic_class, real t, output real from_ps,
                                      output real to_ps);
      int k = index_at(t);
      from_ps = 0.0;
      to_ps = -1.0;
      if (!(k < 0 || changes[k].states[traffic_class])) return;
      to_ps = 1.0e18;
      for (int j = k + 1; j < changes.size(); j++) begin
        if (!changes[j].states[traffic_class]) begin
          to_ps = changes[j].at_ps;
          break;
        end
      end
      for (int j = k; j >= 0; j--) begin
        if (j == 0 && changes[j].states[traffic_class]) begin
          from_ps = 0.0;
          break;
        end
        if (!changes[j].states[traffic_class]) begin
          from_ps = changes[j+1].at_ps;
          break;
        end
      end
    endfunction

    // First change after t
    function automatic real next_after(real t);
      int k = index_at(t);
      if (k + 1 < changes.size()) return changes[k+1].at_ps;
      return 1.0e18;
    endfunction
  endclass

  // Credit-based shaper of one class. Credit is in bits, slopes in bit/s.
  class bf_cbs_class;
    bit enabled = 0;
    real idle_slope = 0.0;
    real credit = 0.0;
    real updated_ps = 0.0;
    real high_seen = 0.0;
    real low_seen = 0.0;
    // End of the wire bytes of the last frame selected, backlog included
    real sending_until = 0.0;

    function automatic void reset(real at_ps);
      credit = 0.0;
      updated_ps = at_ps;
      sending_until = 0.0;
      high_seen = 0.0;
      low_seen = 0.0;
    endfunction

    // Credit stays while the gate is closed, rises while the class has a
    // head, a frame of its own is being sent or the credit is negative, and
    // a positive credit is dropped otherwise
    function automatic void advance(real to_ps, bit waiting, bit open);
      real gained;
      if (to_ps <= updated_ps) return;
      if (open && !waiting && sending_until > updated_ps) begin
        real sent_to = sending_until < to_ps ? sending_until : to_ps;
        credit += idle_slope * (sent_to - updated_ps) * 1.0e-12;
        updated_ps = sent_to;
        if (credit > high_seen) high_seen = credit;
        if (to_ps <= updated_ps) return;
      end
      gained = idle_slope * (to_ps - updated_ps) * 1.0e-12;
      if (!open) begin
        // unchanged
      end else if (waiting) credit += gained;
      else if (credit < 0.0) credit = credit + gained > 0.0 ? 0.0 : credit + gained;
      else credit = 0.0;
      updated_ps = to_ps;
      if (credit > high_seen) high_seen = credit;
    endfunction

    function automatic void charge(real bits);
      credit -= bits;
      if (credit < low_seen) low_seen = credit;
    endfunction

    // Time at which the credit reaches zero while frames wait
    function automatic real zero_at();
      if (credit >= 0.0) return updated_ps;
      return updated_ps + (-credit) / idle_slope * 1.0e12;
    endfunction
  endclass

  // One copy at one egress port, with what was seen and what is predicted
  class bf_sched_item;
    bf_ref_copy copy;
    int traffic_class;
    int length;
    bit length_known = 1;
    // Length known at the selection of each run
    bit known_at[2] = '{1, 1};
    // Selected, then lost to a transmit reset before it reached the wire:
    // it counts in B but takes no wire time
    bit aborted = 0;
    bit preemptable = 0;
    real queued_ps;
    real ready_ps;
    real eligible_ps = 0.0;
    real seen_start_ps = -1.0;
    real seen_end_ps = -1.0;
    // Prediction of the early and the late run
    real predicted_ps[2];
    int position[2];
    bit tainted[2];
    // Selection time, head and backlog times, and whether the port was
    // idle, in each run
    real select_ps[2];
    real queued_at[2];
    real ready_at[2];
    real backlog_ps[2];
    bit idle_start[2];
    bit wire_idle[2];
    bit decided = 0;
    // Class not known for sure (a CQF frame that arrived at a gate change),
    // with the other class it may have
    bit uncertain = 0;
    int other_class = -1;
  endclass

  // Latency bounds of the egress path. The values are the allowances of
  // the Architecture document, section Budgets, and of the unit documents.
  class bf_sched_latency;
    // Selection to the XGMII start. The late bound is the budget (6 and 12
    // cycles and 60 ns), the early bound the shortest stages.
    real select_to_wire_ps[2] = '{48_000.0, 117_600.0};
    // Ingress end to the complete frame at the head of its queue
    real end_to_ready_ps[2] = '{0.0, 200_000.0};
    // Ingress start to the enqueued copy (receive MAC and pipeline)
    real start_to_queue_ps[2] = '{0.0, 200_000.0};
    // Reader time per cell, one wheel revolution
    real read_cell_ps[2] = '{WheelPs - CorePeriodPs, WheelPs + CorePeriodPs};
    // How long before the wire is free the reader can take the next frame.
    // The documents give no transmit FIFO depth, so the bound covers 32
    // words and the edit pipeline, and decisions inside it stay open.
    real reader_lead_ps[2] = '{320_000.0, 0.0};
    // Added on both sides of every compared start: the gap of the deficit
    // idle count, the lane of the start and the cycle of a gate change
    real slack_ps = 3 * ByteTimePs + 4 * ByteTimePs + CorePeriodPs;
    // Cycles from a gate opening to the selection of a head that waits
    // for it
    int select_delay_cycles = 8;
    // From a rise of hold at the scheduler to the byte on XGMII before which
    // the MAC cuts: the synchronizer, the word in hand and the transmit
    // pipeline, less a lane of slack. The documents give no figure.
    real hold_to_cut_ps[2] = '{-4_000.0, 64_000.0};
    // Correction of a copy selected without length: from the third cycle
    // after its selection, and by 120 cycles after the later of the
    // selection and the end of its frame at ingress
    real trim_ps[2] = '{3 * CorePeriodPs, 120 * CorePeriodPs};
  endclass

  // Egress scheduler of one port
  class bf_port_sched;
    int port;
    real byte_ps = ByteTimePs;
    int max_frame = 1522;
    bit preempt_active = 0;
    bit [7:0] express = 8'hFF;
    bit guard_band = 1;
    // Classes whose starts are compared with the capture
    bit [7:0] compare_classes = 8'hFF;
    bf_cbs_class cbs[NumClasses];
    bf_gate_record gates;
    bf_sched_item items[$];

    // Cover: a head held by the guard band where a pending change set the
    // horizon
    int guard_refusals = 0;
    int guard_at_change = 0;

    // Results
    int checked = 0;
    int undecided = 0;
    int late = 0;
    int early = 0;
    real worst_ps = 0.0;

    function new(int port_index);
      port = port_index;
      foreach (cbs[c]) cbs[c] = new;
      gates = new;
    endfunction

    // Wire time of a frame with preamble and a 12-byte gap, at the port's
    // own transmit clock
    function automatic real wire_ps(int length);
      return real'(PreambleBytes + length + GapBytes) * byte_ps;
    endfunction

    int add_frag_size = 0;

    // Bytes W of the guard band test, from the frame length with FCS
    function automatic int guard_bytes(bf_sched_item item);
      bit preemptable = preempt_active && (item.preemptable || !express[item.traffic_class]);
      bit behind = preempt_active && express != 8'hFF && !preemptable;
      return guard_band_bytes(item.length, item.length_known, preemptable, add_frag_size, max_frame,
                              behind);
    endfunction

    // The guard band counts the bytes ahead on the wire at 4 bytes a core
    // cycle, so it runs at 0.8 ns a byte whatever the transmit clock does
    // A positive margin asks for that much room to spare, a negative one
    // accepts a frame that misses by that much.
    function automatic bit fits(bf_sched_item item, real select_ps, real backlog_free_ps,
                                real margin_ps = 0.0);
      real ahead_ps = backlog_free_ps > select_ps ? backlog_free_ps - select_ps : 0.0;
      if (!gates.open_at(item.traffic_class, select_ps)) return 0;
      if (!guard_band) return 1;
      return ahead_ps + real'(guard_bytes(item)) * ByteTimePs + margin_ps <=
          gates.horizon(item.traffic_class, select_ps) - select_ps;
    endfunction

    // A cut-through copy has no length until its frame has ended at
    // ingress and the end has reached the port, within the ready bounds
    function automatic bit known_when(bf_sched_item item, real t, int bound, bf_sched_latency latency);
      return !item.copy.cut_through || item.copy.ingress_end_ps + latency.end_to_ready_ps[bound] <= t;
    endfunction

    // Index of the complete context head that became ready first, or -1
    function automatic int context_head(const ref bf_sched_item queue[$], input real t);
      int best = -1;
      foreach (queue[k]) begin
        bit head = 1;
        for (int j = 0; j < k; j++) if (queue[j].copy.ingress == queue[k].copy.ingress) head = 0;
        if (!head || queue[k].ready_ps > t) continue;
        if (best < 0 || queue[k].ready_ps < queue[best].ready_ps) best = k;
      end
      return best;
    endfunction

    // One run with all latencies at one bound. Queue order is the order in
    // which the copies joined their queues, and a class waits behind its
    // head.
    function automatic void run(int bound, bf_sched_latency latency);
      bf_sched_item class_queue[NumClasses][$];
      bf_sched_item order[$];
      bit waiting[NumClasses];
      bit shaped = 0;
      bit taint = 0;
      real t;
      real select_free = -1.0e18;
      real wire_free = -1.0e18;
      real backlog_free = -1.0e18;
      // Corrections of copies selected without length: when, and bytes
      real trim_ps[$];
      int trim_bytes[$];
      int sent = 0;
      int next_arrival = 0;
      int position = 0;

      // A copy joins its queue at the header pass, which for a frame that
      // is not a cut-through candidate comes after its end. Arrivals are
      // taken in that order, not in the order of the ingress starts.
      order = items;
      foreach (order[k]) begin
        bf_sched_item item = order[k];
        item.queued_ps = item.copy.header_queued ?
            item.copy.ingress_start_ps + latency.start_to_queue_ps[bound] :
            item.copy.ingress_end_ps + latency.end_to_ready_ps[bound];
      end
      order.sort() with (item.queued_ps);
      foreach (order[k]) begin
        bf_sched_item item = order[k];
        item.ready_ps = (item.copy.cut_through ? item.copy.ingress_start_ps :
                         item.copy.ingress_end_ps) + latency.end_to_ready_ps[bound];
        item.position[bound] = -1;
        item.tainted[bound] = 0;
        item.queued_at[bound] = item.queued_ps;
        item.ready_at[bound] = item.ready_ps;
      end
      foreach (cbs[c]) begin
        cbs[c].reset(0.0);
        if (cbs[c].enabled) shaped = 1;
      end
      foreach (waiting[c]) waiting[c] = 0;
      t = order.size() != 0 ? order[0].queued_ps : 0.0;

      for (int guard = 0; guard < 64 * items.size() + 4096 && sent < order.size(); guard++) begin
        int pick = -1;
        real next_ps = 1.0e18;

        // Credits up to now, with the state since the last event
        for (int c = 0; c < NumClasses; c++) begin
          if (cbs[c].enabled) cbs[c].advance(t, waiting[c], gates.open_at(c, cbs[c].updated_ps));
        end

        // A found length takes the excess over the maximum frame off B,
        // down to zero
        for (int k = 0; k < trim_ps.size(); k++) begin
          if (trim_ps[k] > t) continue;
          backlog_free -= real'(trim_bytes[k]) * ByteTimePs;
          if (backlog_free < trim_ps[k]) backlog_free = trim_ps[k];
          trim_ps.delete(k);
          trim_bytes.delete(k);
          k--;
        end

        while (next_arrival < order.size() && order[next_arrival].queued_ps <= t) begin
          class_queue[order[next_arrival].traffic_class].push_back(order[next_arrival]);
          next_arrival++;
        end

        // Highest class whose head may start now. Frames of one receive
        // context keep their order, and between contexts the first complete
        // head is taken, because the order between them is free.
        if (t >= select_free) begin
          for (int c = NumClasses - 1; c >= 0 && pick < 0; c--) begin
            bf_sched_item head;
            int at = context_head(class_queue[c], t);
            if (at < 0) continue;
            head = class_queue[c][at];
            if (head.eligible_ps > t) continue;
            if (cbs[c].enabled && cbs[c].credit < 0.0) continue;
            if (gates.in_unknown(t) && gates.open_at(c, t)) taint = 1;
            head.length_known = known_when(head, t, bound, latency);
            if (!fits(head, t, backlog_free)) begin
              if (bound == 0 && gates.open_at(c, t)) begin
                guard_refusals++;
                foreach (gates.change_ps[j]) begin
                  if (gates.horizon(c, t) == gates.change_ps[j]) guard_at_change++;
                end
              end
              continue;
            end
            pick = c;
          end
        end

        if (pick >= 0) begin
          int waiting_items = 0;
          bf_sched_item item;
          real wire_start_ps = t > wire_free ? t : wire_free;
          int cells;
          foreach (class_queue[c]) waiting_items += class_queue[c].size();
          begin
            int at = context_head(class_queue[pick], t);
            item = class_queue[pick][at];
            class_queue[pick].delete(at);
          end
          cells = (item.length + CellBytes - 1) / CellBytes;
          item.select_ps[bound] = t;
          item.backlog_ps[bound] = backlog_free;
          item.idle_start[bound] = waiting_items == 1 && wire_free <= t;
          item.wire_idle[bound] = wire_free <= t;
          item.predicted_ps[bound] = wire_start_ps + latency.select_to_wire_ps[bound];
          item.position[bound] = position++;
          item.tainted[bound] = taint;
          if (!item.aborted) wire_free = wire_start_ps + wire_ps(item.length);
          item.known_at[bound] = known_when(item, t, bound, latency);
          backlog_free = (backlog_free > t ? backlog_free : t) +
              real'((item.known_at[bound] ? item.length : max_frame) + PreambleBytes + GapBytes) * ByteTimePs;
          if (!item.known_at[bound] && max_frame > item.length) begin
            real found_ps = item.copy.ingress_end_ps > t ? item.copy.ingress_end_ps : t;
            if (bound == 0 && found_ps < t + latency.trim_ps[0]) found_ps = t + latency.trim_ps[0];
            if (bound == 1) found_ps += latency.trim_ps[1];
            trim_ps.push_back(found_ps);
            trim_bytes.push_back(max_frame - item.length);
          end
          select_free = t + cells * latency.read_cell_ps[bound];
          if (wire_free - latency.reader_lead_ps[bound] > select_free) begin
            select_free = wire_free - latency.reader_lead_ps[bound];
          end
          if (cbs[pick].enabled) begin
            cbs[pick].charge(wire_ps(item.length) / byte_ps * 8.0);
            cbs[pick].sending_until = backlog_free;
          end
          sent++;
          // The first selection after the unknown cycles still carries the
          // taint, because the bridge may have started a frame inside them
          // that this run takes only now
          if (taint && !gates.in_unknown(t)) taint = 0;
        end

        // Next event: a selection, an arrival, a head that becomes ready or
        // eligible, a credit back at zero, or a gate change
        foreach (waiting[c]) waiting[c] = class_queue[c].size() != 0;
        if (taint) begin
          bit empty = 1;
          foreach (class_queue[c]) if (class_queue[c].size() != 0) empty = 0;
          if (empty && wire_free <= t) taint = 0;
        end
        if (select_free > t) next_ps = select_free;
        if (next_arrival < order.size() && order[next_arrival].queued_ps < next_ps) begin
          next_ps = order[next_arrival].queued_ps;
        end
        for (int c = 0; c < NumClasses; c++) begin
          foreach (class_queue[c][k]) begin
            bf_sched_item head = class_queue[c][k];
            if (head.ready_ps > t && head.ready_ps < next_ps) next_ps = head.ready_ps;
            if (head.eligible_ps > t && head.eligible_ps < next_ps) next_ps = head.eligible_ps;
          end
          if (cbs[c].enabled && cbs[c].credit < 0.0 && cbs[c].zero_at() < next_ps) begin
            next_ps = cbs[c].zero_at();
          end
        end
        foreach (trim_ps[k]) if (trim_ps[k] > t && trim_ps[k] < next_ps) next_ps = trim_ps[k];
        if (pick < 0 || shaped) begin
          real gate_ps = gates.next_after(t);
          if (gate_ps < next_ps) next_ps = gate_ps;
        end
        if (next_ps >= 1.0e17) break;
        if (next_ps < t) next_ps = t;
        if (next_ps == t && pick < 0) next_ps = t + CorePeriodPs;
        t = next_ps;
      end
    endfunction

    // Whether a head passes gate and guard band somewhere in [from, to], or
    // everywhere in it, tried at both ends and at every gate entry between
    function automatic bit fits_somewhere(bf_sched_item item, real from_ps, real to_ps,
                                          real margin_ps);
      int k;
      if (fits(item, from_ps, 0.0, -margin_ps) || fits(item, to_ps, 0.0, -margin_ps)) return 1;
      k = gates.index_at(from_ps) + 1;
      while (k < gates.changes.size() && gates.changes[k].at_ps <= to_ps) begin
        if (fits(item, gates.changes[k].at_ps, 0.0, -margin_ps)) return 1;
        k++;
      end
      return 0;
    endfunction

    function automatic bit fits_throughout(bf_sched_item item, real from_ps, real to_ps,
                                           real backlog_free_ps, real margin_ps);
      int k;
      if (!fits(item, from_ps, backlog_free_ps, margin_ps) ||
          !fits(item, to_ps, backlog_free_ps, margin_ps)) begin
        return 0;
      end
      k = gates.index_at(from_ps) + 1;
      while (k < gates.changes.size() && gates.changes[k].at_ps <= to_ps) begin
        if (!fits(item, gates.changes[k].at_ps, backlog_free_ps, margin_ps)) return 0;
        k++;
      end
      return 1;
    endfunction

    // A selection is firm when no bridge with latencies between the two runs
    // could have taken another head.
    function automatic bit firm(bf_sched_item chosen, int position, real slack_ps);
      real from_ps = chosen.select_ps[0] < chosen.select_ps[1] ? chosen.select_ps[0] : chosen.select_ps[1];
      real to_ps = chosen.select_ps[0] < chosen.select_ps[1] ? chosen.select_ps[1] : chosen.select_ps[0];
      real backlog_free_ps = chosen.backlog_ps[0] > chosen.backlog_ps[1] ? chosen.backlog_ps[0] :
          chosen.backlog_ps[1];
      bit chosen_late = chosen.ready_at[1] > from_ps - slack_ps;
      // A head whose length may or may not be known at its selection is
      // not firm
      if (chosen.known_at[0] != chosen.known_at[1]) return 0;
      chosen.length_known = chosen.known_at[0];
      // The bridge counts the backlog in whole cycles and rounds the
      // horizon, so a fit by less than the slack is not firm
      if (!fits_throughout(chosen, from_ps, to_ps, backlog_free_ps, slack_ps)) return 0;
      from_ps -= slack_ps;
      to_ps += slack_ps;
      foreach (items[j]) begin
        bf_sched_item other = items[j];
        bit head = 1;
        if (other == chosen || other.position[0] < position) continue;
        if (other.traffic_class == chosen.traffic_class && other.copy.ingress == chosen.copy.ingress) continue;
        if (other.traffic_class < chosen.traffic_class && !chosen_late) continue;
        if (other.queued_at[0] > to_ps || other.ready_at[0] > to_ps) continue;
        if (other.eligible_ps > to_ps) continue;
        // Only the head of its receive context in its class can be taken
        foreach (items[i]) begin
          if (items[i].traffic_class == other.traffic_class && items[i].position[0] >= position &&
              items[i].copy.ingress == other.copy.ingress &&
              items[i].copy.ingress_start_ps < other.copy.ingress_start_ps) begin
            head = 0;
          end
        end
        if (!head) continue;
        if (cbs[other.traffic_class].enabled) return 0;
        // The shorter test of a known length, so that a head that might
        // have gone first is never missed
        other.length_known = 1;
        if (fits_somewhere(other, other.ready_at[0] > from_ps ? other.ready_at[0] : from_ps, to_ps,
                           slack_ps)) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Both runs, then every start whose place the two runs agree on is
    // compared with the interval between them
    function automatic void predict_and_check(bf_sched_latency latency, string name);
      bf_sched_item runs[2][$];
      int difference[int];
      int balance = 0;
      bit firm_since_idle = 1;
      bf_sched_item seen_order[$];
      int observed[int];
      foreach (items[k]) begin
        items[k].position = '{-1, -1};
        items[k].decided = 0;
      end
      run(0, latency);
      run(1, latency);
      foreach (items[k]) begin
        if (items[k].position[0] >= 0) runs[0].push_back(items[k]);
        if (items[k].position[1] >= 0) runs[1].push_back(items[k]);
      end
      runs[0].sort() with (item.position[0]);
      runs[1].sort() with (item.position[1]);
      seen_order = items.find(item) with (item.seen_start_ps >= 0.0);
      seen_order.sort() with (item.seen_start_ps);
      foreach (items[k]) observed[items[k].copy.serial] = 1 << 30;
      foreach (seen_order[k]) observed[seen_order[k].copy.serial] = k;
      for (int k = 0; k < runs[0].size() && k < runs[1].size(); k++) begin
        foreach (runs[b]) begin
          int key = runs[b][k].copy.serial;
          if (!difference.exists(key)) difference[key] = 0;
          if (difference[key] == 0) balance++;
          difference[key] += b == 0 ? 1 : -1;
          if (difference[key] == 0) balance--;
        end
        if (runs[0][k] != runs[1][k] || balance != 0) begin
          firm_since_idle = 0;
          continue;
        end
        // After a selection that was not firm, comparison resumes where both runs
        // are in one state again and the port sent exactly their frames.
        if (!firm_since_idle && observed[runs[0][k].copy.serial] == k &&
            (runs[0][k].idle_start[0] && runs[0][k].idle_start[1] ||
             runs[0][k].wire_idle[0] && runs[0][k].wire_idle[1] &&
             runs[0][k].select_ps[0] == runs[0][k].select_ps[1])) begin
          bit same_prefix = 1;
          for (int j = 0; j < k; j++) if (observed[runs[0][j].copy.serial] >= k) same_prefix = 0;
          // and the wire was free there as well
          if (k > 0 && seen_order[k-1].seen_start_ps + wire_ps(seen_order[k-1].length) >
              runs[0][k].predicted_ps[0]) begin
            same_prefix = 0;
          end
          if (same_prefix) firm_since_idle = 1;
        end
        // A selection made while the horizon may not have been known is
        // not firm, so comparison resumes only where the runs and the
        // port meet again as above
        if (runs[0][k].uncertain || runs[0][k].tainted[0] || runs[0][k].tainted[1] ||
            !firm(runs[0][k], k, latency.slack_ps)) begin
          firm_since_idle = 0;
        end
        if (firm_since_idle) runs[0][k].decided = 1;
      end

      foreach (items[k]) begin
        bf_sched_item item = items[k];
        real low_ps;
        real high_ps;
        if (item.seen_start_ps < 0.0 || !compare_classes[item.traffic_class]) continue;
        if (!item.decided) begin
          undecided++;
          continue;
        end
        checked++;
        low_ps  = item.predicted_ps[0] - latency.slack_ps;
        high_ps = item.predicted_ps[1] + latency.slack_ps;
        if (item.seen_start_ps < low_ps || item.seen_start_ps > high_ps) begin
          real off_ps = item.seen_start_ps < low_ps ? low_ps - item.seen_start_ps :
              item.seen_start_ps - high_ps;
          if (item.seen_start_ps < low_ps) early++;
          else late++;
          if (off_ps > worst_ps) worst_ps = off_ps;
          tb_error($sformatf(
                   "%s: port %0d class %0d copy %0d (%0d bytes, ingress %0d ended %.1f ns) started at %.1f ns, model %.1f to %.1f ns",
                   name,
                   port,
                   item.traffic_class,
                   item.copy.serial,
                   item.length,
                   item.copy.ingress,
                   item.copy.ingress_end_ps / 1000.0,
                   item.seen_start_ps / 1000.0,
                   low_ps / 1000.0,
                   high_ps / 1000.0
                   ));
        end
      end
    endfunction

    // Items and gate record as text, for a look at a failing run
    function automatic void dump(string path);
      int fd = $fopen(path, "w");
      if (fd == 0) return;
      foreach (gates.changes[k]) $fwrite(fd, "gate %.1f %0d\n", gates.changes[k].at_ps, gates.changes[k].states);
      foreach (gates.change_ps[k]) $fwrite(fd, "change %.1f %.1f\n", gates.armed_ps[k], gates.change_ps[k]);
      foreach (gates.unknown_from_ps[k]) $fwrite(fd, "unknown %.1f %.1f\n", gates.unknown_from_ps[k], gates.unknown_to_ps[k]);
      foreach (items[k]) begin
        $fwrite(fd, "item %0d %0d %0d %0d %0d %.1f %.1f %.1f %.1f %.1f %0d %0d\n", items[k].copy.serial,
                items[k].copy.ingress, items[k].traffic_class, items[k].length,
                items[k].copy.cut_through, items[k].copy.ingress_start_ps, items[k].copy.ingress_end_ps,
                items[k].seen_start_ps, items[k].predicted_ps[0], items[k].predicted_ps[1],
                items[k].decided, items[k].position[0]);
      end
      $fclose(fd);
    endfunction

    // Checks from the capture alone: the frame's wire time, moved back by
    // a selection delay within the bounds, lies in one open window of its
    // class. Returns 0 and reports when it does not.
    function automatic bit wire_in_window(bf_sched_item item, bf_sched_latency latency,
                                          string name);
      real delays[$];
      real wire_end_ps = item.seen_start_ps + real'(PreambleBytes + item.length) * byte_ps;
      real low = latency.select_to_wire_ps[0] + latency.slack_ps;
      real high = latency.select_to_wire_ps[1] + latency.slack_ps;
      delays.push_back(low - 2.0 * latency.slack_ps);
      delays.push_back(high);
      foreach (gates.changes[k]) begin
        real delay_start = item.seen_start_ps - gates.changes[k].at_ps;
        real delay_end = wire_end_ps - gates.changes[k].at_ps;
        if (delay_start > delays[0] && delay_start < high) delays.push_back(delay_start);
        if (delay_end > delays[0] && delay_end < high) delays.push_back(delay_end);
      end
      foreach (delays[k]) begin
        real from_ps;
        real to_ps;
        gates.window_at(item.traffic_class, item.seen_start_ps - delays[k], from_ps, to_ps);
        if (to_ps >= from_ps && wire_end_ps - delays[k] <= to_ps) return 1;
        if (item.uncertain && item.other_class >= 0) begin
          gates.window_at(item.other_class, item.seen_start_ps - delays[k], from_ps, to_ps);
          if (to_ps >= from_ps && wire_end_ps - delays[k] <= to_ps) return 1;
        end
      end
      tb_error($sformatf(
               "%s: port %0d class %0d copy %0d (%0d bytes) on the wire %.1f to %.1f ns outside an open window",
               name,
               port,
               item.traffic_class,
               item.copy.serial,
               item.length,
               item.seen_start_ps / 1000.0,
               wire_end_ps / 1000.0
               ));
      return 0;
    endfunction
  endclass

endpackage
