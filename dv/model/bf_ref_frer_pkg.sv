// Reference model of FRER sequence recovery
`timescale 1ps / 1fs
package bf_ref_frer_pkg;

  // Timer units of 4,096 core cycles
  localparam real TimerUnitPs = 4096.0 * 3200.0;

  typedef enum {
    FRER_PASS,
    FRER_DISCARD,
    FRER_ROGUE,
    FRER_TAGLESS_PASS,
    FRER_TAGLESS_DISCARD
  } frer_result_e;

  // One recovery instance. A reset timeout decided inside the documented
  // bounds is ambiguous, which the tests treat as a fault of their stimulus.
  class bf_ref_recovery;
    bit enable = 0;
    bit match = 0;
    bit take_no_sequence = 0;
    bit strip = 0;
    bit latent_enable = 0;

    bit take_any = 1;
    bit [15:0] recovery_number = 0;
    bit [31:0] history = 0;
    int depth = 0;
    int latent_difference = 0;
    real last_pass_ps = 0.0;

    int passed = 0;
    int discarded = 0;
    int out_of_order = 0;
    int rogue = 0;
    int lost = 0;
    int resets = 0;
    int tagless = 0;
    int ambiguous = 0;
    int latent_resets = 0;
    // Older copies decided after the recovery number has wrapped
    int wrap_discards = 0;
    int wrap_passes = 0;

    function automatic void write(bit take_any_value, real now_ps);
      take_any = take_any_value;
      recovery_number = 0;
      history = 0;
      depth = 0;
      latent_difference = 0;
      last_pass_ps = now_ps;
    endfunction

    // Timed out at a decision time, with the bounds of the Interface
    // document: under timeout - 1 units never, over timeout + 1 always
    function automatic bit timed_out(real now_ps, int timeout);
      real units = (now_ps - last_pass_ps) / TimerUnitPs;
      if (timeout == 0 || take_any) return 0;
      if (units > real'(timeout + 1)) return 1;
      if (units >= real'(timeout - 1)) ambiguous++;
      return 0;
    endfunction

    // A silent instance found by the scan: its reset is counted at most one
    // round plus one unit after the timeout
    function automatic void scan(real now_ps, int timeout, real round_ps);
      real units = (now_ps - last_pass_ps) / TimerUnitPs;
      if (timeout == 0 || take_any) return;
      if (now_ps - last_pass_ps > real'(timeout + 1) * TimerUnitPs + round_ps) begin
        resets++;
        take_any = 1;
      end else if (units >= real'(timeout - 1)) begin
        ambiguous++;
      end
    endfunction

    function automatic void saturate_add(int amount);
      latent_difference += amount;
      if (latent_difference > 32767) latent_difference = 32767;
      if (latent_difference < -32768) latent_difference = -32768;
    endfunction

    function automatic frer_result_e decide(bit has_rtag, bit [15:0] number, real now_ps,
                                            int history_length, int timeout, int paths);
      int delta;
      if (!has_rtag) begin
        tagless++;
        return take_no_sequence ? FRER_TAGLESS_PASS : FRER_TAGLESS_DISCARD;
      end

      if (timed_out(now_ps, timeout)) begin
        resets++;
        take_any = 1;
      end
      if (take_any) begin
        take_any = 0;
        recovery_number = number;
        history = 1;
        depth = 1;
        return pass(now_ps, paths);
      end

      delta = int'($signed(16'(number - recovery_number)));
      if (delta <= 0 && number > 16'hFF00 && recovery_number < 16'h0100) begin
        if (!match && delta > -history_length && (delta == 0 || history[-delta]))
          wrap_discards++;
        else if (!match && delta > -history_length) wrap_passes++;
      end
      if (match) begin
        if (delta == 0) return duplicate();
        if (delta < 0) out_of_order++;
        recovery_number = number;
        return pass(now_ps, paths);
      end

      if (delta >= history_length || delta <= -history_length) begin
        rogue++;
        return FRER_ROGUE;
      end
      if (delta == 0 || (delta < 0 && history[-delta])) return duplicate();
      if (delta < 0) begin
        history[-delta] = 1;
        out_of_order++;
        return pass(now_ps, paths);
      end

      // Positions L - d to L - 1 leave the window; clear ones below the
      // depth were never seen
      for (int k = history_length - delta; k < history_length; k++) begin
        if (k < depth && !history[k]) lost++;
      end
      history = history << delta;
      if (history_length < 32) history &= (32'd1 << history_length) - 1;
      history[0] = 1;
      recovery_number = number;
      depth = depth + delta < history_length ? depth + delta : history_length;
      return pass(now_ps, paths);
    endfunction

    function automatic frer_result_e pass(real now_ps, int paths);
      passed++;
      last_pass_ps = now_ps;
      if (latent_enable) saturate_add(paths - 1);
      return FRER_PASS;
    endfunction

    function automatic frer_result_e duplicate();
      discarded++;
      if (latent_enable) saturate_add(-1);
      return FRER_DISCARD;
    endfunction
  endclass

endpackage
