// Gate states at transmission selection against the model's gate timeline
`timescale 1ps / 1fs
module bf_gate_monitor #(
    parameter bit PROBE_PRESENT = 1'b0
) (
    input logic             clk_core,
    input logic             rst_core,
    input logic [7:0][ 7:0] gate_states,
    input logic [      7:0] hold,
    input logic [     63:0] phc_ns
);
  import bf_tb_pkg::*;
  import bf_ref_sched_pkg::*;

  // A jump of the PHC that differs from the increment by more than this is
  // taken as a step or a set
  localparam longint StepDetectNs = 2;
  // A change that follows the one before by less than the minimum interval
  // may be shown up to that much late
  localparam int ShortChangeCycles = 21;
  // Cycles in which the change after the next may not be known yet
  localparam int UnknownAfterChange = 16;
  localparam int UnknownAfterStep = 128;

  bf_gate_timeline timeline[NumPorts];
  bf_gate_record record[NumPorts];
  bit enabled = 0;

  // Own PHC, counted from the first cycle after a core reset, for runs
  // without the probe
  real own_phc_ns = 0.0;
  real increment_ns = 3.2;
  longint own_step_ns = 0;
  bit own_step_pending = 0;

  // State of the last cycle
  bit have_last = 0;
  longint last_phc = 0;
  longint phc_now = 0;
  bit [7:0] expected_last[NumPorts];
  bit [7:0] before_short[NumPorts];
  longint last_entry[NumPorts];
  longint last_change_phc[NumPorts];
  int short_left[NumPorts];
  int extended_seen[NumPorts];
  bit [7:0] held[NumPorts];
  longint hold_until[NumPorts];
  int next_era[NumPorts];

  // Hold of each port against its edges from the lists, once a test has
  // planned them. The rise and fall times are those of the model, in
  // simulation time of the cycle that shows them.
  bit hold_planned[NumPorts];
  hold_edge_t hold_plan[NumPorts][$];
  int hold_cursor[NumPorts];
  bit hold_expected[NumPorts];
  bit hold_expected_last[NumPorts];
  real hold_rise_ps[NumPorts][$];
  real hold_fall_ps[NumPorts][$];
  longint hold_cycles_compared = 0;
  int hold_edges_exact = 0;
  int hold_edges_late = 0;
  int hold_mismatches = 0;

  // Pending configuration changes, for the guard band horizon
  real armed_ps[NumPorts][$];
  longint armed_change[NumPorts][$];

  // Tallies and cover points
  longint cycles_compared = 0;
  int changes_seen[NumPorts];
  int changes_exact = 0;
  int changes_late = 0;
  int changes_at_list_change = 0;
  int mismatches = 0;
  int steps_forward = 0;
  int steps_backward = 0;
  int holds_ended = 0;
  real step_ps[$];

  function automatic void restart();
    foreach (timeline[p]) begin
      timeline[p] = new;
      record[p] = new;
      expected_last[p] = 8'hFF;
      before_short[p] = 8'hFF;
      last_entry[p] = -TimeNever;
      last_change_phc[p] = -TimeNever;
      short_left[p] = 0;
      extended_seen[p] = 0;
      hold_until[p] = -TimeNever;
      next_era[p] = 0;
      changes_seen[p] = 0;
      armed_ps[p].delete();
      armed_change[p].delete();
      hold_planned[p] = 0;
      hold_plan[p].delete();
      hold_cursor[p] = 0;
      hold_expected[p] = 0;
      hold_expected_last[p] = 0;
      hold_rise_ps[p].delete();
      hold_fall_ps[p].delete();
    end
    have_last = 0;
    hold_cycles_compared = 0;
    hold_edges_exact = 0;
    hold_edges_late = 0;
    hold_mismatches = 0;
  endfunction

  // Hold edges of a port up to until_ns, from its lists as armed so far
  function automatic void plan_hold(int port, longint hold_advance, longint release_advance,
                                    longint until_ns);
    timeline[port].hold_edges(hold_advance, release_advance, until_ns, hold_plan[port]);
    hold_planned[port] = 1;
    hold_cursor[port] = 0;
    timeline[port].forget();
  endfunction

  initial restart();

  // A configuration change armed now, that takes effect at PHC change_at.
  // Until the change time is known the horizon is zero, for up to 128
  // cycles.
  function automatic void arm(int port, longint change_at);
    armed_ps[port].push_back($realtime);
    armed_change[port].push_back(change_at);
    record[port].note_unknown($realtime - UnknownAfterStep * CorePeriodPs,
                              2 * UnknownAfterStep * CorePeriodPs);
  endfunction

  // A step that the test commanded, for the own PHC
  function automatic void own_step(longint delta_ns);
    own_step_ns = delta_ns;
    own_step_pending = 1;
  endfunction

  function automatic void compare(int port, bit [7:0] seen, bit [7:0] expected, longint phc);
    if (seen === expected) return;
    if (seen === expected_last[port]) return;
    if (short_left[port] > 0 && seen === before_short[port]) return;
    mismatches++;
    if (mismatches <= 10) begin
      tb_error($sformatf(
               "gate monitor: port %0d shows gates %02h at PHC %0d ns, the timeline %02h (%02h a cycle before)",
               port,
               seen,
               phc,
               expected,
               expected_last[port]
               ));
    end
  endfunction

  always @(posedge clk_core) begin
    longint phc;
    bit stepped;
    real cycle_ps;

    // PHC of the cycle that ends at this edge
    if (rst_core) begin
      own_phc_ns = 0.0;
    end else begin
      own_phc_ns += increment_ns;
      if (own_step_pending) begin
        own_phc_ns += real'(own_step_ns);
        own_step_pending = 0;
      end
    end
    phc = PROBE_PRESENT ? longint'(phc_ns) : longint'(own_phc_ns);
    phc_now = phc;
    cycle_ps = $realtime - CorePeriodPs;
    if (rst_core) have_last = 0;

    if (enabled && !rst_core) begin
      stepped = have_last && (phc - last_phc > 3 + StepDetectNs || phc - last_phc < 3 - StepDetectNs);
      if (stepped) begin
        if (phc < last_phc) steps_backward++;
        else steps_forward++;
        step_ps.push_back(cycle_ps);
        foreach (timeline[p]) begin
          held[p] = expected_last[p];
          hold_until[p] = timeline[p].restart_after_step(phc);
          timeline[p].forget();
          if (timeline[p].eras.size() != 0) begin
            record[p].note_unknown(cycle_ps, UnknownAfterStep * CorePeriodPs);
          end
        end
        foreach (timeline[p]) begin
          if (timeline[p].eras.size() == 0) continue;
          tb_note($sformatf(
                  "gate monitor: PHC step from %0d to %0d ns, port %0d restarts at %0d ns",
                  last_phc,
                  phc,
                  p,
                  hold_until[p]
                  ));
        end
      end

      foreach (timeline[p]) begin
        bit [7:0] expected;
        bit [7:0] first_states;
        bit new_entry = 0;
        bit extended_end;

        extended_end = 0;

        // Configuration changes that take effect in this cycle
        while (armed_change[p].size() != 0 && phc >= armed_change[p][0]) begin
          record[p].armed_ps.push_back(armed_ps[p].pop_front());
          record[p].change_ps.push_back(cycle_ps);
          record[p].note_unknown(cycle_ps, UnknownAfterChange * CorePeriodPs);
          void'(armed_change[p].pop_front());
          changes_at_list_change++;
        end

        if (phc < hold_until[p]) begin
          expected = held[p];
        end else begin
          if (hold_until[p] != -TimeNever) begin
            holds_ended++;
            last_entry[p] = -TimeNever;
          end
          hold_until[p] = -TimeNever;
          expected = timeline[p].states_at(phc);
          new_entry = timeline[p].entry_start != last_entry[p];
          last_entry[p] = timeline[p].entry_start;
        end
        // An extended cycle end is a change to entry 0 for the guard band only
        while (extended_seen[p] < timeline[p].extended_ends.size() &&
               timeline[p].extended_ends[extended_seen[p]] <= phc) begin
          extended_end = 1;
          first_states = timeline[p].first_states_at(timeline[p].extended_ends[extended_seen[p]]);
          extended_seen[p]++;
        end
        if (extended_end) record[p].note_extended(cycle_ps, expected, first_states);
        else if (new_entry || !have_last) record[p].note(cycle_ps, expected);

        if (have_last && expected != expected_last[p]) begin
          changes_seen[p]++;
          if (phc - last_change_phc[p] < MinIntervalNs) begin
            short_left[p]   = ShortChangeCycles;
            before_short[p] = expected_last[p];
          end
          last_change_phc[p] = phc;
        end

        // The probe may follow the timeline by one cycle, never lead it
        if (PROBE_PRESENT) begin
          compare(p, gate_states[p], expected, phc);
          if (have_last && expected != expected_last[p]) begin
            if (gate_states[p] === expected) changes_exact++;
            else changes_late++;
          end
        end
        if (short_left[p] > 0) short_left[p]--;
        expected_last[p] = expected;

        // Hold, which may also follow its edge by one cycle
        if (hold_planned[p]) begin
          while (hold_cursor[p] < hold_plan[p].size() && hold_plan[p][hold_cursor[p]].at_ns <= phc) begin
            hold_expected[p] = hold_plan[p][hold_cursor[p]].value;
            hold_cursor[p]++;
          end
          if (have_last && hold_expected[p] != hold_expected_last[p]) begin
            if (hold_expected[p]) hold_rise_ps[p].push_back(cycle_ps);
            else hold_fall_ps[p].push_back(cycle_ps);
          end
          if (PROBE_PRESENT) begin
            hold_cycles_compared++;
            if (have_last && hold_expected[p] != hold_expected_last[p]) begin
              if (hold[p] === hold_expected[p]) hold_edges_exact++;
              else hold_edges_late++;
            end
            if (hold[p] !== hold_expected[p] && hold[p] !== hold_expected_last[p]) begin
              hold_mismatches++;
              if (hold_mismatches <= 10) begin
                tb_error($sformatf("gate monitor: port %0d shows hold %0b at PHC %0d ns, the lists give %0b",
                                   p, hold[p], phc, hold_expected[p]));
              end
            end
          end
          hold_expected_last[p] = hold_expected[p];
        end
      end
      cycles_compared++;
      last_phc  = phc;
      have_last = 1;
    end
  end

endmodule
