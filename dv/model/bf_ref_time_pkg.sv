// Reference model of the PHC and the PPS output
`timescale 1ps / 1fs
package bf_ref_time_pkg;

  localparam real CyclePs = 3200.0;
  localparam real FractionScale = 4294967296.0;
  localparam bit [63:0] NominalIncrement = {32'd3, 32'h3333_3333};

  // Cycles from the acknowledge of a command write to the cycle in which
  // the PHC first shows it (time unit document, section Commands)
  localparam int IncrementDelay = 9;
  localparam int StepDelay = 10;

  typedef enum {
    TIME_INCREMENT,
    TIME_STEP,
    TIME_SET
  } time_command_e;

  typedef struct {
    time_command_e kind;
    longint ack_cycle;
    // increment in 2^-32 ns, signed step in ns, or set time in ns
    bit [63:0] value;
    bit [31:0] fraction;
  } time_command_t;

  // From start_cycle on, the PHC is value + (cycle - start_cycle) x increment
  typedef struct {
    longint start_cycle;
    bit [95:0] value;
    bit [63:0] increment;
  } phc_segment_t;

  class bf_ref_phc;
    // Rising core clock edge that starts cycle 0, the first cycle after a
    // core reset, in which the PHC reads 0
    real origin_ps = 0.0;
    time_command_t commands[$];
    phc_segment_t segments[$];
    // Moves every command by this many cycles. Only the diagnosis of a
    // failing run uses it.
    int shift = 0;

    function automatic void restart(real reset_end_ps);
      origin_ps = reset_end_ps;
      commands.delete();
      build();
    endfunction

    function automatic void add(time_command_t command);
      commands.push_back(command);
      build();
    endfunction

    function automatic void set_shift(int cycles);
      shift = cycles;
      build();
    endfunction

    function automatic longint cycle_at(real when_ps);
      return longint'($floor((when_ps - origin_ps) / CyclePs + 1.0e-6));
    endfunction

    function automatic real edge_ps(longint cycle);
      return origin_ps + real'(cycle) * CyclePs;
    endfunction

    function automatic int segment_of(longint cycle);
      int found = 0;
      foreach (segments[i]) if (segments[i].start_cycle <= cycle) found = i;
      return found;
    endfunction

    // PHC of a cycle, nanoseconds in bits 95:32
    function automatic bit [95:0] at_cycle(longint cycle);
      phc_segment_t segment = segments[segment_of(cycle)];
      return segment.value + 96'(cycle - segment.start_cycle) * 96'(segment.increment);
    endfunction

    function automatic bit [63:0] increment_at(longint cycle);
      return segments[segment_of(cycle)].increment;
    endfunction

    function automatic void build();
      phc_segment_t segment;
      segments.delete();
      segment.start_cycle = 0;
      segment.value = 0;
      segment.increment = NominalIncrement;
      segments.push_back(segment);
      foreach (commands[i]) begin
        longint acked = commands[i].ack_cycle + shift;
        case (commands[i].kind)
          TIME_INCREMENT: begin
            segment.start_cycle = acked + IncrementDelay;
            segment.value = at_cycle(segment.start_cycle);
            segment.increment = commands[i].value;
          end
          TIME_STEP: begin
            segment.start_cycle = acked + StepDelay;
            segment.value = at_cycle(segment.start_cycle);
            segment.value[95:32] += commands[i].value;
            segment.increment = increment_at(segment.start_cycle);
          end
          default: begin
            segment.start_cycle = acked + StepDelay;
            segment.value = {commands[i].value, commands[i].fraction};
            segment.increment = increment_at(segment.start_cycle);
          end
        endcase
        segments.push_back(segment);
      end
    endfunction

    // PHC at an instant, interpolated between core clock edges, in 2^-32 ns
    function automatic bit [95:0] at_time(real when_ps);
      longint cycle = cycle_at(when_ps);
      real part = (when_ps - edge_ps(cycle)) / CyclePs;
      real increment = real'(increment_at(cycle)) / FractionScale;
      return at_cycle(cycle) + 96'(longint'(part * increment * FractionScale));
    endfunction

    // Ideal timestamp of a start character: the PHC at the XGMII edge, the
    // lane offset and the port's latency register
    function automatic bit [95:0] ideal(real edge_time_ps, bit lane4, int latency_ns);
      bit [95:0] value = at_time(edge_time_ps);
      if (lane4) value += 96'(longint'(3.2 * FractionScale));
      value += {32'(latency_ns < 0 ? -1 : 0), 32'(latency_ns), 32'd0};
      return value;
    endfunction

    // Timestamp minus ideal in nanoseconds. The difference is small, so
    // 64 bits of it hold the sign.
    function automatic real error_ns(longint unsigned timestamp, bit [95:0] ideal_value);
      bit [95:0] difference = {timestamp, 32'd0} - ideal_value;
      return real'(longint'(difference[63:0])) / FractionScale;
    endfunction

    // A step or set lands in this cycle, so a capture here may take either
    // time base
    function automatic bit near_jump(longint cycle, int margin);
      foreach (commands[i]) begin
        longint landing = commands[i].ack_cycle + shift + StepDelay;
        if (commands[i].kind == TIME_INCREMENT) continue;
        if (cycle >= landing - margin && cycle <= landing + margin) return 1;
      end
      return 0;
    endfunction
  endclass

  // PPS edges from the PHC model: a rise in the first cycle in which the
  // PHC nanoseconds are at or past the target, a fall once they reach the
  // target plus the width, and the target advances by the period at each
  // rise
  class bf_ref_pps;
    longint rises[$];
    longint falls[$];

    function automatic void run(bf_ref_phc phc, longint first_cycle, longint last_cycle,
                                bit [63:0] target, bit [63:0] width, bit [63:0] period);
      bit level = 0;
      bit [63:0] pulse_end = 0;
      rises.delete();
      falls.delete();
      for (longint cycle = first_cycle; cycle <= last_cycle; cycle++) begin
        bit [63:0] now_ns = phc.at_cycle(cycle) >> 32;
        if (!level && now_ns >= target) begin
          rises.push_back(cycle);
          level = 1;
          pulse_end = target + width;
          target += period;
        end else if (level && now_ns >= pulse_end) begin
          falls.push_back(cycle);
          level = 0;
        end
      end
    endfunction
  endclass

  // Two-step queues. Entry and exit are known only as windows, so a decision
  // the windows leave open counts as either outcome, and a record seen on
  // m_axis proves its capture was kept.
  localparam int TwoStepDepth = 4;
  localparam int TwoStepPorts = 8;

  typedef enum {
    TWOSTEP_KEPT,
    TWOSTEP_DROPPED,
    TWOSTEP_EITHER
  } twostep_verdict_e;

  typedef struct {
    int port;
    int tag;
    real end_ps;
    real entry_early_ps;
    real entry_late_ps;
    bit seen;
    twostep_verdict_e verdict;
  } twostep_capture_t;

  typedef struct {
    int port;
    real take_early_ps;
    real take_late_ps;
  } twostep_take_t;

  class bf_ref_twostep;
    // From the end of a frame on XGMII to its result in the queue: the
    // clock crossing, the eight-port merge and the mapping pipeline, with
    // ample margin, since a wider window only widens the expected range
    real entry_delay_ps = 200_000.0;
    twostep_capture_t captures[$];
    twostep_take_t takes[$];
    longint drops_low[TwoStepPorts];
    longint drops_high[TwoStepPorts];

    function automatic void clear();
      captures.delete();
      takes.delete();
    endfunction

    // Captures are kept in the order of their frame ends
    function automatic void add_capture(int port, int tag, real end_ps, bit seen);
      twostep_capture_t capture;
      int position = captures.size();
      capture.port = port;
      capture.tag = tag;
      capture.end_ps = end_ps;
      capture.entry_early_ps = end_ps;
      capture.entry_late_ps = end_ps + entry_delay_ps;
      capture.seen = seen;
      capture.verdict = TWOSTEP_EITHER;
      while (position > 0 && captures[position-1].end_ps > end_ps) position--;
      captures.insert(position, capture);
    endfunction

    function automatic void add_take(int port, real early_ps, real late_ps);
      takes.push_back('{port, early_ps, late_ps});
    endfunction

    function automatic int takes_before(int port, real when_ps, bit certain);
      int count = 0;
      foreach (takes[i]) begin
        if (takes[i].port != port) continue;
        if (certain ? takes[i].take_late_ps < when_ps : takes[i].take_early_ps < when_ps) count++;
      end
      return count;
    endfunction

    // Decides every capture, port by port in the order of frame ends
    function automatic void run();
      int kept_low[TwoStepPorts];
      int kept_high[TwoStepPorts];
      foreach (drops_low[p]) begin
        drops_low[p] = 0;
        drops_high[p] = 0;
        kept_low[p] = 0;
        kept_high[p] = 0;
      end
      foreach (captures[i]) begin
        int p = captures[i].port;
        int most = kept_high[p] - takes_before(p, captures[i].entry_early_ps, 1);
        int least = kept_low[p] - takes_before(p, captures[i].entry_late_ps, 0);
        if (most < TwoStepDepth) begin
          captures[i].verdict = TWOSTEP_KEPT;
          kept_low[p]++;
          kept_high[p]++;
        end else if (least >= TwoStepDepth) begin
          captures[i].verdict = TWOSTEP_DROPPED;
          drops_low[p]++;
          drops_high[p]++;
        end else begin
          captures[i].verdict = TWOSTEP_EITHER;
          kept_high[p]++;
          if (captures[i].seen) kept_low[p]++;
          else drops_high[p]++;
        end
      end
    endfunction

    // Records of a port waiting at a given time, after run()
    function automatic void level_at(int port, real when_ps, output int low, output int high);
      low = 0;
      high = 0;
      foreach (captures[i]) begin
        bit kept = captures[i].verdict == TWOSTEP_KEPT ||
            (captures[i].verdict == TWOSTEP_EITHER && captures[i].seen);
        bit maybe = captures[i].verdict == TWOSTEP_EITHER && !captures[i].seen;
        if (captures[i].port != port) continue;
        if (kept && captures[i].entry_late_ps <= when_ps) low++;
        if ((kept || maybe) && captures[i].entry_early_ps <= when_ps) high++;
      end
      low -= takes_before(port, when_ps, 0);
      high -= takes_before(port, when_ps, 1);
      if (low < 0) low = 0;
      if (high > TwoStepDepth) high = TwoStepDepth;
    endfunction
  endclass

endpackage
