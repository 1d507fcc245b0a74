// Compares every egress frame with the reference model's copies
`timescale 1ps / 1fs
package bf_scoreboard_pkg;
  import bf_tb_pkg::*;
  import bf_ref_pkg::*;

  // A copy of a higher class that has waited this long after its ingress
  // end, while a lower class started, breaks strict priority. The margin
  // covers the pipeline and the transmit FIFO lead of the port.
  localparam real PriorityMarginPs = 2_000_000.0;

  class bf_match;
    bf_ref_copy copy;
    bf_frame seen;
    bit stomped;
    // Egress start after ingress start, and after ingress end
    real latency_ps;
    real residence_ps;
  endclass

  class bf_scoreboard;
    // Expected copies per egress, ingress and class, in arrival order
    bf_ref_copy expected[NumDest][NumDest][NumClasses][$];
    bf_match results[$];
    int matched[NumDest];
    int stomped[NumDest];
    int missing_allowed[NumDest];
    int missing_by_class[NumDest][NumClasses];
    int extra[NumDest];
    // Frames that matched no copy, for tests that list what a port sent
    bf_frame unmatched[$];
    int lost[NumDest];
    int out_of_order[NumDest];
    int priority_errors[NumDest];
    bit check_priority = 1;

    function automatic void add(bf_ref_copy copy);
      expected[copy.egress][copy.ingress][copy.traffic_class].push_back(copy);
    endfunction

    function automatic int pending(int egress = -1);
      int count = 0;
      for (int e = 0; e < NumDest; e++) begin
        if (egress >= 0 && e != egress) continue;
        foreach (expected[e][i, c]) begin
          foreach (expected[e][i][c][k]) begin
            if (expected[e][i][c][k].expect_kind == EXPECT_EXACT) count++;
          end
        end
      end
      return count;
    endfunction

    // A stomped frame results when its bytes before the FCS are a prefix of
    // the copy, up to any error character at ingress. A frame ended by an
    // error character holds at least one data word.
    function automatic bit stomp_matches(bf_ref_copy copy, bf_frame seen);
      int limit = seen.data.size() - 4;
      if (!(seen.fcs_stomped() || seen.xgmii_error)) return 0;
      if (limit < (seen.xgmii_error ? 9 : 14) || limit > copy.frame.data.size()) return 0;
      if (copy.original.error_at >= 0 && copy.original.error_at < limit) begin
        limit = copy.original.error_at;
      end
      for (int i = 0; i < limit; i++) begin
        // A copy cut short by a receive reset ends with one filler byte
        if (i == limit - 1 && copy.expect_kind == EXPECT_ANY && seen.fcs_stomped() &&
            limit < copy.frame.data.size())
          break;
        if (seen.data[i] != copy.frame.data[i] && !(seen.xgmii_error && seen.data[i] == XgmiiError))
          return 0;
      end
      return 1;
    endfunction

    function automatic int match_kind(bf_ref_copy copy, bf_frame seen);
      case (copy.expect_kind)
        EXPECT_EXACT, EXPECT_MAYBE: return seen.same_bytes(copy.frame) && !seen.xgmii_error ? 1 : 0;
        EXPECT_STOMP_OR_NONE: return stomp_matches(copy, seen) ? 2 : 0;
        default: begin
          if (seen.same_bytes(copy.frame) && !seen.xgmii_error) return 1;
          return stomp_matches(copy, seen) ? 2 : 0;
        end
      endcase
    endfunction

    // Whether some expected copy of this egress would take the frame
    function automatic bit can_match(bf_frame seen);
      foreach (expected[seen.port][i, c]) begin
        foreach (expected[seen.port][i][c][k]) begin
          if (match_kind(expected[seen.port][i][c][k], seen) != 0) return 1;
        end
      end
      return 0;
    endfunction

    function automatic bf_match observe(bf_frame seen);
      int egress = seen.port;
      int found_ingress = -1;
      int found_class = -1;
      int found_depth = -1;
      int kind = 0;
      int matched_serial;
      bf_match result;

      // Search every (ingress, class) queue of this egress. Only optional
      // copies may be skipped on the way to the match.
      foreach (expected[egress][i, c]) begin
        foreach (expected[egress][i][c][k]) begin
          int this_kind = match_kind(expected[egress][i][c][k], seen);
          if (this_kind != 0) begin
            if (found_depth < 0 || k < found_depth) begin
              found_ingress = i;
              found_class = c;
              found_depth = k;
              kind = this_kind;
            end
            break;
          end
        end
      end

      if (found_depth < 0) begin
        extra[egress]++;
        unmatched.push_back(seen);
        tb_error($sformatf(
                 "port %0d sent a frame the model does not expect: %s%s",
                 egress,
                 seen.summary(),
                 nearest(
                     seen
                 )
                 ));
        return null;
      end

      matched_serial = expected[egress][found_ingress][found_class][found_depth].serial;
      for (int k = 0; k < found_depth; k++) begin
        bf_ref_copy skipped = expected[egress][found_ingress][found_class][0];
        if (skipped.expect_kind == EXPECT_EXACT) begin
          out_of_order[egress]++;
          tb_error($sformatf(
                   "port %0d: copy %0d (ingress %0d class %0d) overtaken by copy %0d",
                   egress,
                   skipped.serial,
                   found_ingress,
                   found_class,
                   matched_serial
                   ));
        end else begin
          missing_allowed[egress]++;
          missing_by_class[egress][found_class]++;
          note_missing(skipped);
        end
        void'(expected[egress][found_ingress][found_class].pop_front());
      end

      result = new;
      result.copy = expected[egress][found_ingress][found_class].pop_front();
      result.seen = seen;
      result.stomped = kind == 2;
      result.latency_ps = seen.start_ps - result.copy.ingress_start_ps;
      result.residence_ps = seen.start_ps - result.copy.ingress_end_ps;
      results.push_back(result);
      if (kind == 2) stomped[egress]++;
      else matched[egress]++;

      if (check_priority) check_strict_priority(egress, found_class, seen.start_ps);
      return result;
    endfunction

    function automatic void check_strict_priority(int egress, int traffic_class, real start_ps);
      foreach (expected[egress][i, c]) begin
        if (c <= traffic_class || expected[egress][i][c].size() == 0) continue;
        if (expected[egress][i][c][0].expect_kind != EXPECT_EXACT) continue;
        if (expected[egress][i][c][0].ingress_end_ps + PriorityMarginPs < start_ps) begin
          priority_errors[egress]++;
          tb_error($sformatf(
                   "port %0d started class %0d while class %0d copy %0d waited",
                   egress,
                   traffic_class,
                   c,
                   expected[egress][i][c][0].serial
                   ));
        end
      end
    endfunction

    // The closest expected head, for the failure message
    function automatic string nearest(bf_frame seen);
      string text = "";
      int best = -2;
      foreach (expected[seen.port][i, c]) begin
        if (expected[seen.port][i][c].size() == 0) continue;
        begin
          bf_ref_copy head = expected[seen.port][i][c][0];
          int difference = seen.first_difference(head.frame);
          if (difference > best) begin
            best = difference;
            text = $sformatf(
                "; nearest head copy %0d (ingress %0d, len %0d) differs at byte %0d",
                head.serial,
                i,
                head.frame.data.size(),
                difference
            );
          end
        end
      end
      return text;
    endfunction

    // Copies still waiting after the drain are lost, unless optional
    function automatic void finish();
      foreach (expected[e, i, c]) begin
        while (expected[e][i][c].size() != 0) begin
          bf_ref_copy copy = expected[e][i][c].pop_front();
          if (copy.expect_kind == EXPECT_EXACT) begin
            lost[e]++;
            tb_error($sformatf(
                     "port %0d never sent copy %0d: %s", e, copy.serial, copy.frame.summary()));
          end else begin
            missing_allowed[e]++;
            missing_by_class[e][c]++;
            note_missing(copy);
          end
        end
      end
    endfunction

    // Optional copies that did not come, for the log
    function automatic void note_missing(bf_ref_copy copy);
      if (total(missing_allowed) > 20) return;
      tb_note($sformatf(
              "optional copy %0d to port %0d not sent (ingress %0d, %0d bytes, start %.1f ns)",
              copy.serial,
              copy.egress,
              copy.ingress,
              copy.original.data.size(),
              copy.ingress_start_ps / 1000.0
              ));
    endfunction

    function automatic int total(const ref int counts[NumDest]);
      int sum = 0;
      foreach (counts[e]) sum += counts[e];
      return sum;
    endfunction

    function automatic string report();
      return $sformatf(
          "matched %0d, stomped %0d, optional missing %0d, lost %0d, extra %0d, out of order %0d, priority %0d",
          total(
              matched
          ),
          total(
              stomped
          ),
          total(
              missing_allowed
          ),
          total(
              lost
          ),
          total(
              extra
          ),
          total(
              out_of_order
          ),
          total(
              priority_errors
          )
      );
    endfunction
  endclass

endpackage
