// Reference model of flow meters, stream gates and ATS schedulers
`timescale 1ps / 1fs
package bf_ref_psfp_pkg;

  localparam real TickPs = 3200.0;
  localparam longint TokenOne = 64'd16384;
  localparam longint ElapsedLimit = 64'd1 << 28;

  typedef enum {
    COLOR_GREEN,
    COLOR_YELLOW,
    COLOR_RED
  } color_e;

  // Two-rate three-color meter with the arithmetic of the Interface
  // document, section Flow meters. Token amounts are in 2^-14 bytes, times
  // in local ticks.
  class bf_ref_meter;
    longint cir = 0;
    longint eir = 0;
    longint cbs = 0;
    longint ebs = 0;
    bit coupling = 0;
    bit color_aware = 0;
    bit drop_yellow = 0;
    bit mark_red_enable = 0;
    bit mark_red = 0;

    longint committed = 0;
    longint excess = 0;
    longint last_tick = 0;

    int green = 0;
    int yellow = 0;
    int red = 0;

    // A table write fills both buckets
    function automatic void write(longint tick);
      committed = cbs * TokenOne;
      excess = ebs * TokenOne;
      last_tick = tick;
    endfunction

    function automatic bf_ref_meter clone();
      bf_ref_meter other = new;
      other.cir = cir;
      other.eir = eir;
      other.cbs = cbs;
      other.ebs = ebs;
      other.coupling = coupling;
      other.color_aware = color_aware;
      other.drop_yellow = drop_yellow;
      other.mark_red_enable = mark_red_enable;
      other.mark_red = mark_red;
      other.committed = committed;
      other.excess = excess;
      other.last_tick = last_tick;
      return other;
    endfunction

    function automatic color_e step(int length, bit dei, longint tick);
      longint elapsed = tick - last_tick;
      longint limit_c = cbs * TokenOne;
      longint limit_e = ebs * TokenOne;
      longint charge = longint'(length) * TokenOne;
      longint overflow = 0;
      longint filled;
      color_e color;

      // Refill
      if (elapsed < 0) elapsed = 0;
      if (elapsed > ElapsedLimit) elapsed = ElapsedLimit;
      filled = committed + cir * elapsed;
      if (coupling && filled > limit_c) overflow = filled - limit_c;
      committed = filled < limit_c ? filled : limit_c;
      filled = excess + eir * elapsed + overflow;
      excess = filled < limit_e ? filled : limit_e;
      if (tick > last_tick) last_tick = tick;

      // Color
      if (mark_red) begin
        color = COLOR_RED;
      end else if (!(color_aware && dei) && charge <= committed) begin
        color = COLOR_GREEN;
        committed -= charge;
      end else if (charge <= excess) begin
        color = COLOR_YELLOW;
        excess -= charge;
      end else begin
        color = COLOR_RED;
      end
      if (color == COLOR_RED && mark_red_enable) mark_red = 1;
      return color;
    endfunction

    // Meters a frame at its nominal tick and reports whether the color
    // would differ anywhere within the given tick uncertainty
    function automatic color_e meter(int length, bit dei, longint tick, int slack,
                                     output bit ambiguous);
      bf_ref_meter early = clone();
      bf_ref_meter late = clone();
      color_e color = step(length, dei, tick);
      ambiguous = early.step(length, dei, tick - slack) != color ||
          late.step(length, dei, tick + slack) != color;
      case (color)
        COLOR_GREEN: green++;
        COLOR_YELLOW: yellow++;
        default: red++;
      endcase
      return color;
    endfunction
  endclass

  typedef struct {
    bit open;
    bit ipv_valid;
    bit [2:0] ipv;
    longint interval_ns;
    longint octet_budget;
  } gate_entry_t;

  // Stream gate on the PHC, with its latches and octet budgets. The list
  // is taken as operational and aligned to a base time in the past.
  class bf_ref_stream_gate;
    bit enable = 0;
    bit invalid_latch_enable = 0;
    bit octets_latch_enable = 0;
    gate_entry_t entries[$];
    longint base_ns = 0;
    longint cycle_ns = 0;

    bit invalid_latch = 0;
    bit octets_latch = 0;
    longint octets_left = 0;
    longint pass_number = -1;
    int drops = 0;

    // After a phase step the entry in force at the step is kept until the
    // restart time, in PHC time of the new time base
    longint hold_until_ns = 0;
    int hold_entry = 0;

    // Phase step at a PHC time (old time base) by a signed amount
    function automatic void step(longint phc_ns, longint amount_ns);
      longint pass;
      longint restart = phc_ns + amount_ns + 1024;
      hold_entry = entry_at(phc_ns, pass);
      if (restart < base_ns) restart = base_ns;
      else restart = base_ns + ((restart - base_ns + cycle_ns - 1) / cycle_ns) * cycle_ns;
      hold_until_ns = restart;
    endfunction

    // Entry in force at a PHC time, and the number of its pass
    function automatic int entry_at(longint phc_ns, output longint pass);
      longint offset = phc_ns - base_ns;
      longint cycle = offset / cycle_ns;
      longint position = 0;
      offset -= cycle * cycle_ns;
      foreach (entries[i]) begin
        position += entries[i].interval_ns;
        if (offset < position) begin
          pass = cycle * entries.size() + i;
          return i;
        end
      end
      pass = cycle * entries.size() + entries.size() - 1;
      return entries.size() - 1;
    endfunction

    // Distance from a PHC time to the nearest entry boundary
    function automatic longint edge_distance(longint phc_ns);
      longint offset = (phc_ns - base_ns) % cycle_ns;
      longint position = 0;
      longint best = offset;
      if (hold_until_ns != 0) begin
        longint to_restart = phc_ns > hold_until_ns ? phc_ns - hold_until_ns :
            hold_until_ns - phc_ns;
        if (phc_ns < hold_until_ns) return to_restart;
        if (to_restart < best) best = to_restart;
      end
      foreach (entries[i]) begin
        longint distance;
        position += entries[i].interval_ns;
        distance = position > offset ? position - offset : offset - position;
        if (distance < best) best = distance;
      end
      return best;
    endfunction

    // Gate state in force at a PHC time, without the latches and budgets
    function automatic bit open_at(longint phc_ns);
      longint pass;
      return entries[phc_ns < hold_until_ns ? hold_entry : entry_at(phc_ns, pass)].open;
    endfunction

    // Gate check of one frame: 1 passes, 0 drops. The IPV of the entry is
    // returned for a frame that passes.
    function automatic bit check(int length, longint phc_ns, output bit ipv_valid,
                                 output bit [2:0] ipv);
      longint pass;
      int index = phc_ns < hold_until_ns ? hold_entry : entry_at(phc_ns, pass);
      gate_entry_t entry = entries[index];
      ipv_valid = 0;
      ipv = 0;
      if (invalid_latch || octets_latch) begin
        drops++;
        return 0;
      end
      if (!entry.open) begin
        if (invalid_latch_enable) invalid_latch = 1;
        drops++;
        return 0;
      end
      if (entry.octet_budget != 0) begin
        if (pass != pass_number) begin
          pass_number = pass;
          octets_left = entry.octet_budget;
        end
        if (longint'(length) > octets_left) begin
          if (octets_latch_enable) octets_latch = 1;
          drops++;
          return 0;
        end
        octets_left -= longint'(length);
      end
      ipv_valid = entry.ipv_valid;
      ipv = entry.ipv;
      return 1;
    endfunction
  endclass

  // ATS scheduler of 802.1Qcr with the arithmetic of the Interface document,
  // section ATS eligibility. Times are in 2^-8 ticks.
  class bf_ref_ats;
    bit valid = 0;
    int group = 0;
    longint inverse_rate = 0;
    longint cbs = 0;
    longint max_residence = 0;
    longint bucket_empty = 0;
    bit fresh = 1;
    int discards = 0;

    // The group eligibility time lives in the model, shared by schedulers
    function automatic bit eligibility(int length, longint arrival_tick, ref longint group_time,
                                       output longint eligible_tick);
      longint arrival = arrival_tick * 256;
      longint recovery = longint'(length) * inverse_rate;
      longint empty_to_full = cbs * inverse_rate;
      longint update;
      longint eligible;
      if (fresh) begin
        bucket_empty = arrival - (longint'(1) << 37);
        fresh = 0;
      end
      update = bucket_empty + recovery;
      eligible = arrival;
      if (group_time > eligible) eligible = group_time;
      if (update > eligible) eligible = update;
      if (eligible - arrival > max_residence * 256 || longint'(length) > cbs) begin
        discards++;
        eligible_tick = -1;
        return 0;
      end
      group_time = eligible;
      if (eligible - empty_to_full > bucket_empty) bucket_empty = eligible - empty_to_full;
      bucket_empty += recovery;
      eligible_tick = (eligible + 255) / 256;
      return 1;
    endfunction
  endclass

  // Stream gate lists as the Interface document runs them
  localparam longint SgateLeadNs = 8192;
  localparam longint SgateMinIntervalNs = 160;
  localparam longint SgateMinCycleNs = 160;
  localparam int SgateEntries = 16;
  localparam longint SgateViewTicks = 1024;
  localparam longint SgateAgeTicks = 16384;
  localparam longint SgateNever = 64'sh3FFF_FFFF_FFFF_FFFF;

  // What a frame sees of a gate
  typedef struct packed {
    bit running;
    bit open;
    bit ipv_valid;
    bit [2:0] ipv;
  } sgate_view_t;

  typedef struct {
    longint tick;
    sgate_view_t view;
  } sgate_change_t;

  // Start of one pass of an entry, by the tick that first showed it
  typedef struct {
    longint tick;
    longint at_ns;
    int entry;
    longint budget;
  } sgate_pass_t;

  // First cycle start of a list at or after a time: the base time itself if
  // that is later, else the base time plus whole cycle times
  function automatic longint sgate_first_start(longint base_ns, longint cycle_ns, longint from_ns);
    if (base_ns >= from_ns) return base_ns;
    return base_ns + (from_ns - base_ns + cycle_ns - 1) / cycle_ns * cycle_ns;
  endfunction

  // One stream gate with its registers, both lists, the configuration
  // change and the hold after a step. advance() is called once for every
  // core cycle with the PHC of that cycle, in order, and records every
  // change and every pass with its tick. check() then judges frames in the
  // order the gate sees them.
  class bf_ref_sgate_list;
    // Registers
    bit enable = 0;
    bit invalid_latch_enable = 0;
    bit octets_latch_enable = 0;
    bit admin_open = 0;
    longint admin_base = 0;
    longint admin_cycle = 0;
    longint admin_extension = 0;
    int admin_length = 0;
    bit invalid_latch = 0;
    bit octets_latch = 0;
    bit config_error = 0;
    longint drops = 0;

    // Both lists, and which of their entries hold known values
    gate_entry_t admin_list[SgateEntries];
    gate_entry_t oper_list[SgateEntries];
    bit admin_known[SgateEntries];
    bit oper_known[SgateEntries];

    // Operational parameters and the pending change
    bit running = 0;
    longint oper_base = 0;
    longint oper_cycle = 0;
    longint oper_extension = 0;
    int oper_length = 0;
    bit pending = 0;
    bit ever_armed = 0;
    longint change_ns = 0;
    longint change_t0 = 0;

    // Position in the running list
    longint cycle_end = 0;
    longint entry_end = 0;
    int entry = 0;
    bit extended = 0;
    bit holding = 0;
    longint restart_ns = 0;
    longint last_shown_ns = -SgateNever;

    // Ticks of the last configuration change, extended cycle end and
    // restart after a step, -1 before the first
    longint change_tick = -1;
    longint extended_tick = -1;
    longint restart_tick = -1;

    // Changes and passes as shown, oldest first. Old records are dropped in
    // blocks, and dropped_changes keeps the count of all changes exact.
    sgate_change_t changes[$];
    sgate_pass_t passes[$];
    longint dropped_changes = 0;
    longint octets_pass_tick = -1;
    longint octets_left = 0;

    // Cover counts
    int config_changes = 0;
    int extended_cycles = 0;
    int cut_cycles = 0;
    int step_holds = 0;
    int restarts = 0;
    int recomputed = 0;
    int short_gaps = 0;
    int budget_drops = 0;
    int closed_drops = 0;
    int latched_drops = 0;
    int ipv_passes = 0;

    // A table write. Refused with error for the operational list, while a
    // change is pending, or below the shortest interval.
    function automatic bit write_entry(int list, int index, gate_entry_t value,
                                       longint min_interval_ns = SgateMinIntervalNs);
      if (list != 0 || pending || value.interval_ns < min_interval_ns) return 0;
      admin_list[index] = value;
      admin_known[index] = 1;
      return 1;
    endfunction

    // A table read: the entry, and whether its value is known
    function automatic bit read_entry(int list, int index, output gate_entry_t value);
      value = list == 0 ? admin_list[index] : oper_list[index];
      return list == 0 ? admin_known[index] : oper_known[index];
    endfunction

    // Arm write acknowledged while the PHC read armed_ns. Returns 0 and sets
    // the configuration error when the change is refused.
    function automatic bit arm(longint armed_ns, longint min_cycle_ns = SgateMinCycleNs);
      if (admin_length < 1 || admin_length > SgateEntries || admin_cycle < min_cycle_ns || pending)
      begin
        config_error = 1;
        return 0;
      end
      pending = 1;
      ever_armed = 1;
      change_t0 = armed_ns + SgateLeadNs;
      change_ns = sgate_first_start(admin_base, admin_cycle, change_t0);
      return 1;
    endfunction

    function automatic sgate_view_t admin_view();
      sgate_view_t view = '0;
      view.open = admin_open;
      return view;
    endfunction

    // Shows the present entry from at_ns on, first seen at tick
    function automatic void show(longint tick, longint at_ns, bit exact_time);
      sgate_view_t view;
      sgate_pass_t pass;
      sgate_change_t change;
      gate_entry_t shown = oper_list[entry];
      if (!exact_time && at_ns - last_shown_ns < SgateMinIntervalNs) short_gaps++;
      last_shown_ns = at_ns;
      view.running = 1;
      view.open = shown.open;
      view.ipv_valid = shown.ipv_valid;
      view.ipv = shown.ipv_valid ? shown.ipv : 3'd0;
      pass.tick = tick;
      pass.at_ns = at_ns;
      pass.entry = entry;
      pass.budget = shown.octet_budget;

      // Two starts in one core cycle: only the later one is shown
      if (passes.size() != 0 && passes[passes.size()-1].tick == tick)
        passes[passes.size()-1] = pass;
      else passes.push_back(pass);
      if (changes.size() != 0 && changes[changes.size()-1].tick == tick) begin
        changes[changes.size()-1].view = view;
      end else if (changes.size() == 0 || changes[changes.size()-1].view != view) begin
        change.tick = tick;
        change.view = view;
        changes.push_back(change);
      end

      if (changes.size() > 4096) begin
        changes = changes[2048:$];
        dropped_changes += 2048;
      end
      if (passes.size() > 4096) passes = passes[2048:$];
    endfunction

    function automatic void start_cycle(longint tick, longint at_ns, bit exact_time);
      entry = 0;
      cycle_end = at_ns + oper_cycle;
      entry_end = at_ns + oper_list[0].interval_ns;
      show(tick, at_ns, exact_time);
    endfunction

    // The administrative list becomes operational at the change time, and
    // the old operational list becomes the administrative one
    function automatic void take_change(longint tick);
      gate_entry_t list_swap[SgateEntries];
      bit known_swap[SgateEntries];
      if (running && !holding && !extended && change_ns < cycle_end) cut_cycles++;
      list_swap = oper_list;
      known_swap = oper_known;
      oper_list = admin_list;
      oper_known = admin_known;
      admin_list = list_swap;
      admin_known = known_swap;
      oper_base = admin_base;
      oper_cycle = admin_cycle;
      oper_extension = admin_extension;
      oper_length = admin_length;
      running = 1;
      pending = 0;
      holding = 0;
      extended = 0;
      config_changes++;
      change_tick = tick;
      start_cycle(tick, change_ns, 1);
    endfunction

    // One core cycle. new_base is set in the first cycle whose PHC shows the
    // time base after a phase step or a time set.
    function automatic void advance(longint tick, longint phc_ns, bit new_base);
      if (new_base) begin
        if (running) begin
          holding = 1;
          extended = 0;
          restart_ns = sgate_first_start(oper_base, oper_cycle, phc_ns + SgateLeadNs);
          step_holds++;
        end
        if (pending) begin
          change_t0 = phc_ns + SgateLeadNs;
          change_ns = sgate_first_start(admin_base, admin_cycle, change_t0);
          recomputed++;
        end
      end

      // Every list event at or before this cycle's time, in time order. The
      // change wins a tie.
      forever begin
        longint next = SgateNever;
        int kind = 0;
        if (pending) begin
          next = change_ns;
          kind = 1;
        end
        if (running && holding) begin
          if (restart_ns < next) begin
            next = restart_ns;
            kind = 2;
          end
        end else if (running && !extended) begin
          if (entry + 1 < oper_length && entry_end < cycle_end) begin
            if (entry_end < next) begin
              next = entry_end;
              kind = 3;
            end
          end else if (cycle_end < next) begin
            next = cycle_end;
            kind = 4;
          end
        end
        if (next > phc_ns) break;
        case (kind)
          1: take_change(tick);
          2: begin
            holding = 0;
            restarts++;
            restart_tick = tick;
            start_cycle(tick, restart_ns, 1);
          end
          3: begin
            longint at_ns = entry_end;
            entry++;
            entry_end = at_ns + oper_list[entry].interval_ns;
            show(tick, at_ns, 0);
          end
          default: begin
            longint bound = change_ns - oper_extension;
            if (change_t0 > bound) bound = change_t0;
            if (pending && cycle_end >= bound) begin
              extended = 1;
              extended_cycles++;
              extended_tick = tick;
            end else begin
              start_cycle(tick, cycle_end, 0);
            end
          end
        endcase
      end
    endfunction

    // Index of the newest record at or before a tick, -1 if none
    function automatic int change_index(longint tick);
      int low = 0;
      int high = changes.size() - 1;
      if (changes.size() == 0 || changes[0].tick > tick) return -1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (changes[middle].tick <= tick) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    function automatic int pass_index(longint tick);
      int low = 0;
      int high = passes.size() - 1;
      if (passes.size() == 0 || passes[0].tick > tick) return -1;
      while (low < high) begin
        int middle = (low + high + 1) / 2;
        if (passes[middle].tick <= tick) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    // View shown in the core cycle of a tick
    function automatic sgate_view_t view_now(longint tick);
      int index = change_index(tick);
      if (index < 0) return admin_view();
      return changes[index].view;
    endfunction

    // View that a frame arriving at one tick and checked at another is
    // judged by. Within the view window it is the view at its arrival.
    // Beyond it, it is the newest change if that is at or before the
    // arrival, else the view before the newest change. exact is clear where
    // the two can differ or the arrival is too old for the rule, which the
    // test avoids. Four ticks of margin are kept below the window.
    function automatic sgate_view_t view_at(longint arrival, longint check_tick, output bit exact);
      int newest = change_index(check_tick);
      int found = change_index(arrival);
      exact = check_tick - arrival < SgateViewTicks - 4 ||
          (check_tick - arrival < SgateAgeTicks && newest - found <= 1);
      if (found >= 0) return changes[found].view;
      if (dropped_changes != 0) exact = 0;
      return admin_view();
    endfunction

    // Whether the Interface document decides the outcome of such a frame.
    // Which pass is in force at the check depends on the unit's own check
    // cycle, so a frame whose budgeted pass ended in the two cycles before
    // its check is left out.
    function automatic bit decided(longint arrival, longint check_tick);
      bit exact;
      int arrived_in;
      sgate_view_t view;
      if (!enable || invalid_latch || octets_latch) return 1;
      view = view_at(arrival, check_tick, exact);
      if (!exact) return 0;
      if (!view.open) return 1;
      arrived_in = pass_index(arrival);
      if (arrived_in < 0 || passes[arrived_in].budget == 0) return 1;
      return arrived_in == pass_index(check_tick) || arrived_in != pass_index(check_tick - 2);
    endfunction

    // Gate check of a frame: 1 passes, 0 drops, with the IPV of a frame
    // that passes
    function automatic bit check(longint arrival, longint check_tick, int length,
                                 output bit ipv_valid, output bit [2:0] ipv);
      bit exact;
      sgate_view_t view;
      int pass_at;
      ipv_valid = 0;
      ipv = 0;
      if (!enable) return 1;
      if (invalid_latch || octets_latch) begin
        drops++;
        latched_drops++;
        return 0;
      end
      view = view_at(arrival, check_tick, exact);
      if (!view.open) begin
        if (invalid_latch_enable) invalid_latch = 1;
        drops++;
        closed_drops++;
        return 0;
      end
      // A frame of an earlier pass is not compared with the octets left
      pass_at = pass_index(arrival);
      if (view.running && pass_at >= 0 && pass_at == pass_index(check_tick) &&
          passes[pass_at].budget != 0) begin
        if (passes[pass_at].tick != octets_pass_tick) begin
          octets_pass_tick = passes[pass_at].tick;
          octets_left = passes[pass_at].budget;
        end
        if (longint'(length) > octets_left) begin
          if (octets_latch_enable) octets_latch = 1;
          drops++;
          budget_drops++;
          return 0;
        end
        octets_left -= longint'(length);
      end
      ipv_valid = view.ipv_valid;
      ipv = view.ipv;
      if (ipv_valid) ipv_passes++;
      return 1;
    endfunction
  endclass

endpackage
