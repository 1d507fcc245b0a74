// Counters at the end of a test, against the model

localparam int PortCounterCodes = 26;
localparam int StreamCounterFirst = 32;
localparam int StreamCounterLast = 47;
localparam bit [19:0] RegStreamCountersAt = 20'hD_0000;
localparam bit [19:0] RegSchedPortBase = 20'h9_0000;
localparam bit [19:0] RegSchedChangeErrors = 20'h9_003C;
localparam bit [19:0] RegSchedOverrun = 20'h9_0080;
localparam bit [19:0] RegSchedCredit = 20'h9_00A0;
localparam bit [19:0] RegFdbAged = 20'h4_000C;
localparam bit [19:0] RegTimeClampedRx = 20'h2_0048;
localparam bit [19:0] RegTimeClampedTx = 20'h2_004C;
localparam bit [19:0] RegMacPortStatus = 20'h1_0000;
localparam bit [19:0] RegTimeTxtsLevelBase = 20'h2_0140;
localparam bit [19:0] RegTimeTxtsDropsBase = 20'h2_0144;

// Records of frames that ended on different ports closer than this may
// leave in either order (Interface document, Host stream)
localparam real TwoStepOrderPs = 50_000.0;

// A frame this close to a reset may be counted, cut or lost, and the events
// of a MAC reach the counters up to 234 cycles after the frame
localparam real CounterResetMarginPs = 2_000_000.0;
localparam real CounterSettlePs = 3_000_000.0;

// Counters a test leaves out of its end check, each with the reason
typedef struct {
  int code;
  int index;
  string reason;
} counter_waiver_t;

counter_waiver_t counter_waivers[$];
int counter_extra_handles[$];

// Codes for counter_not_predicted of the counters outside the counter window
localparam int CodeSchedCounters = -2;
localparam int CodeLearnCounters = -3;
localparam int CodeTwoStepDrops = -4;

// Scheduler values a test expects at its end, zero unless it sets them.
// An unshaped class keeps its reset credit, and a shaped class that has
// gone idle with its gate open is back at zero.
longint sched_change_errors_expected[NumPorts];
longint sched_overrun_expected[NumPorts][NumClasses];
int sched_credit_expected[NumPorts][NumClasses];

// Expected value of a counter, exact when low equals high
typedef struct {
  longint low;
  longint high;
} counter_range_t;

function automatic string port_counter_name(int code);
  string names[PortCounterCodes] = '{
      "CNT_RX_FRAMES",
      "CNT_RX_BYTES",
      "CNT_RX_FCS_ERROR",
      "CNT_RX_XGMII_ERROR",
      "CNT_RX_OVERSIZE",
      "CNT_RX_RUNT",
      "CNT_RX_TRUNCATED",
      "CNT_TX_FRAMES",
      "CNT_TX_BYTES",
      "CNT_TX_UNDERRUN",
      "CNT_TX_STOMPED",
      "CNT_DROP_VLAN",
      "CNT_DROP_NO_DEST",
      "CNT_DROP_ADMISSION",
      "CNT_DROP_TX_RESET",
      "CNT_DROP_BAD_FRAME",
      "CNT_LEARN_DROP",
      "CNT_DROP_INIT",
      "CNT_DROP_NO_CELL",
      "CNT_TX_FRAGMENTS",
      "CNT_RX_FRAGMENTS",
      "CNT_RX_ASSEMBLY_ERR",
      "CNT_HOST_DROP",
      "CNT_RX_SMD_ERROR",
      "CNT_RX_ASSEMBLY_OK",
      "CNT_TX_HOLD"
  };
  if (code >= 0 && code < PortCounterCodes) return names[code];
  return $sformatf("per-port code %0d", code);
endfunction

function automatic string stream_counter_name(int code);
  string names[16] = '{
      "CNT_STREAM_MATCH",
      "CNT_STREAM_PASS",
      "CNT_STREAM_GATE",
      "CNT_STREAM_METER",
      "CNT_STREAM_SDU",
      "CNT_STREAM_FILTER",
      "CNT_FRER_PASSED",
      "CNT_FRER_DISCARDED",
      "CNT_FRER_OUT_OF_ORDER",
      "CNT_FRER_ROGUE",
      "CNT_FRER_LOST",
      "CNT_FRER_RESETS",
      "CNT_ATS_DISCARD",
      "CNT_STREAM_YELLOW",
      "CNT_FRER_TAGLESS",
      "CNT_FRER_LATENT_RESET"
  };
  return names[code-StreamCounterFirst];
endfunction

// Index -1 leaves the code out for every index
function automatic void counter_not_predicted(int code, int index, string reason);
  counter_waivers.push_back('{code, index, reason});
endfunction

function automatic string counter_waiver(int code, int index);
  foreach (counter_waivers[i]) begin
    if (counter_waivers[i].code == code &&
        (counter_waivers[i].index < 0 || counter_waivers[i].index == index))
      return counter_waivers[i].reason;
  end
  return "";
endfunction

// Reset windows: counts from before the last core reset are gone, and
// frames near a reset of their own port or of the core are uncertain
function automatic real last_core_reset_ps();
  return core_reset_start_ps;
endfunction

function automatic real core_window_end_ps();
  real end_ps = core_reset_end_ps;
  if (init_done_ps > end_ps) end_ps = init_done_ps;
  return end_ps + CounterResetMarginPs;
endfunction

function automatic bit before_core_reset(real end_ps);
  return end_ps < last_core_reset_ps() - CounterResetMarginPs;
endfunction

function automatic bit near_core_reset(real start_ps, real end_ps);
  return overlaps(start_ps, end_ps, last_core_reset_ps() - CounterResetMarginPs,
                  core_window_end_ps());
endfunction

// A test may reset a port more than once, so every window counts
function automatic bit near_rx_reset(int port, real start_ps, real end_ps);
  foreach (rx_reset_ends_ps[port][i]) begin
    if (overlaps(start_ps, end_ps, rx_reset_starts_ps[port][i] - RxResetBeforePs,
                 rx_reset_ends_ps[port][i] + RxResetAfterPs)) begin
      return 1;
    end
  end
  return 0;
endfunction

function automatic void add_count(ref counter_range_t range, input longint amount, bit certain);
  if (certain) range.low += amount;
  range.high += amount;
endfunction

// Receive error code of a frame, with the precedence of the per-port
// counter table, or -1 for a good frame
function automatic int receive_error_code(bf_frame frame, int port);
  int length = frame.data.size();
  if (frame.xgmii_error || (frame.error_at >= 0 && frame.error_at < length)) return 3;
  if (length > model.ports[port].max_frame_len) return 4;
  if (length < MinFrameLen) return 5;
  if (!frame.fcs_good()) return 2;
  return -1;
endfunction

// Receive side of port p, frame by frame with the model's reason
function automatic counter_range_t expected_rx_counter(int code, int port);
  counter_range_t range = '{0, 0};
  foreach (sent_log[port][i]) begin
    bf_frame frame = sent_log[port][i];
    drop_e reason = i < sent_reason[port].size() ? sent_reason[port][i] : DROP_NONE;
    bit cut_through = i < sent_cut_through[port].size() && sent_cut_through[port][i];
    int error_code = receive_error_code(frame, port);
    int continuations = frame.fragments - 1;
    bit reassembly_error = continuations > 0 && error_code inside {2, 3};
    bit certain;
    if (before_core_reset(frame.end_ps)) continue;
    certain = !near_core_reset(frame.start_ps, frame.end_ps) &&
        !near_rx_reset(port, frame.start_ps, frame.end_ps);
    case (code)
      0: add_count(range, error_code < 0, certain);
      1: add_count(range, error_code < 0 ? frame.data.size() : 0, certain);
      2, 3, 4, 5: add_count(range, error_code == code && !reassembly_error, certain);
      6, 17: add_count(range, !certain, 0);
      11: add_count(range, reason == DROP_VLAN, certain);
      12: add_count(range, reason == DROP_NO_DEST, certain);
      // A bad frame of a cut-through port is counted at the buffer stage
      // only when it has ended before its header record got there
      // A good frame cut by a reset ends truncated and may count here too
      15: add_count(range, error_code >= 0 || !certain, certain && !cut_through);
      // Merge sublayer: the fragments each frame arrived in. Next to a
      // receive reset a continuation may be taken, or counted as an SMD
      // error once the frame has been ended.
      20: add_count(range, continuations, certain);
      21: add_count(range, reassembly_error, certain);
      23: add_count(range, certain ? 0 : continuations, 0);
      24: add_count(range, continuations > 0 && !reassembly_error, certain);
      default: ;
    endcase
  end
  return range;
endfunction

// Continuations sent on port p, from the partner's record. One cut by a
// transmit reset is not in the record and may have been counted.
function automatic counter_range_t expected_tx_fragments(int port);
  counter_range_t range = '{0, 0};
  foreach (mm_seen[port][i]) begin
    if (mm_seen[port][i].kind != MP_CONTINUE || before_core_reset(mm_seen[port][i].end_ps)) continue;
    range.low++;
  end
  range.high = range.low + mm_abandoned[port];
  return range;
endfunction

// Rises of hold that the lists give, for CNT_TX_HOLD
function automatic int hold_rises(int port);
  if (port >= NumPorts || !u_gate_monitor.hold_planned[port]) return 0;
  return u_gate_monitor.hold_rise_ps[port].size();
endfunction

// A rise of hold is in every read of CNT_TX_HOLD whose address is accepted
// this many cycles or more after it (Interface document, Frame preemption)
localparam int HoldCountLagCycles = 64;

function automatic int hold_rises_before(int port, real before_ps);
  int count = 0;
  if (port >= NumPorts || !u_gate_monitor.hold_planned[port]) return 0;
  foreach (u_gate_monitor.hold_rise_ps[port][r]) count += u_gate_monitor.hold_rise_ps[port][r] <= before_ps;
  return count;
endfunction

// Verify status at the end: 0 without verification, else succeeded when
// the link partner answers verifies, and failed when it does not
function automatic int expected_verify_status(int port);
  bit answered = (pair_link && port == PairPort) || (mm_enable[port] && mm_respond_enable[port]);
  if (!model.ports[port].verify_enable) return 0;
  return answered ? 2 : 3;
endfunction

// Transmit side of port p, from the copies the scoreboard matched and the
// frames cut by a reset
function automatic counter_range_t expected_tx_counter(int code, int port);
  counter_range_t range = '{0, 0};
  int cut_terminated = 0;
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    bit certain;
    if (found.seen.port != port) continue;
    if (before_core_reset(found.seen.end_ps)) continue;
    certain = !near_core_reset(found.seen.start_ps, found.seen.end_ps);
    case (code)
      7: add_count(range, 1, certain);
      8: add_count(range, found.seen.data.size(), certain);
      10: add_count(range, found.stomped, certain);
      default: ;
    endcase
  end
  foreach (capture_expect[port][i]) cut_terminated += capture_expect[port][i] == "cut";
  cut_terminated -= reset_cut[port];
  if (cut_terminated > 0) begin
    case (code)
      7, 9, 10: range.high += cut_terminated;
      8: range.high += longint'(cut_terminated) * 2048;
      default: ;
    endcase
  end
  return range;
endfunction

// Host index: every host frame is received good, bytes without FCS, and
// the frame records sent
function automatic counter_range_t expected_host_counter(int code);
  counter_range_t range = '{0, 0};
  if (code inside {7, 8}) return expected_host_records(code);
  foreach (host_log[i]) begin
    bf_frame frame = host_log[i];
    bit certain;
    if (before_core_reset(frame.end_ps)) continue;
    certain = !near_core_reset(frame.start_ps, frame.end_ps);
    case (code)
      0: add_count(range, 1, certain);
      1: add_count(range, frame.data.size() - 4, certain);
      11: add_count(range, host_reason[i] == DROP_VLAN, certain);
      12: add_count(range, host_reason[i] == DROP_NO_DEST, certain);
      17: add_count(range, !certain, 0);
      default: ;
    endcase
  end
  return range;
endfunction

// Frame records carry no FCS. Whether CNT_TX_BYTES of the host adds four
// bytes for it is not settled by the Counters table, and we take the
// record's frame bytes alone, as for CNT_RX_BYTES of host frames.
localparam int HostTxFcsBytes = 0;

function automatic counter_range_t expected_host_records(int code);
  counter_range_t range = '{0, 0};
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    bit certain;
    if (found.seen.port != HostPort || before_core_reset(found.seen.end_ps)) continue;
    certain = !near_core_reset(found.seen.start_ps, found.seen.end_ps);
    if (code == 7) add_count(range, 1, certain);
    else add_count(range, found.seen.data.size() + HostTxFcsBytes, certain);
  end
  return range;
endfunction

function automatic counter_range_t expected_port_range(int code, int index);
  if (index == HostPort) return expected_host_counter(code);
  if (code == 19) return expected_tx_fragments(index);
  if (code == 16) return '{model.learn_drops[index], model.learn_drops[index]};
  if (code inside {7, 8, 9, 10}) return expected_tx_counter(code, index);
  return expected_rx_counter(code, index);
endfunction

function automatic int recovery_count(int handle, int code);
  bf_ref_recovery instance_model;
  if (!model.recovery.exists(handle)) return 0;
  instance_model = model.recovery[handle];
  case (code)
    38: return instance_model.passed;
    39: return instance_model.discarded;
    40: return instance_model.out_of_order;
    41: return instance_model.rogue;
    42: return instance_model.lost;
    43: return instance_model.resets;
    46: return instance_model.tagless;
    47: return instance_model.latent_resets;
    default: return 0;
  endcase
endfunction

function automatic int map_count(const ref int counts[int], input int handle);
  return counts.exists(handle) ? counts[handle] : 0;
endfunction

function automatic int expected_stream_counter(int code, int handle);
  case (code)
    32: return map_count(model.stream_match, handle);
    33: return map_count(model.stream_pass, handle);
    34: return map_count(model.stream_gate, handle);
    35: return map_count(model.stream_meter, handle);
    36: return map_count(model.stream_sdu, handle);
    37: return map_count(model.stream_filtered, handle);
    44: return map_count(model.ats_discard, handle);
    45: return map_count(model.stream_yellow, handle);
    default: return recovery_count(handle, code);
  endcase
endfunction

// Handles the test used, as the model saw them, and handle 0
function automatic void handles_in_use(ref int handles[$]);
  int seen[int];
  seen[0] = 1;
  foreach (model.stream_match[h]) seen[h] = 1;
  foreach (model.filters[h]) seen[h] = 1;
  foreach (model.recovery[h]) seen[h] = 1;
  foreach (model.sequence_next[h]) seen[h] = 1;
  foreach (counter_extra_handles[i]) seen[counter_extra_handles[i]] = 1;
  handles.delete();
  foreach (seen[h]) handles.push_back(h);
endfunction

// Two-step queues, fed with every tagged host copy seen on its port and
// every timestamp record on m_axis since the last core reset
bf_ref_time_pkg::bf_ref_twostep twostep = new;

function automatic bit twostep_recorded(int port, int tag);
  foreach (tx_timestamps[i]) begin
    if (tx_timestamps[i].port == port && tx_timestamps[i].tag == tag) return 1;
  end
  return 0;
endfunction

function automatic bf_match twostep_copy(int tag, int port);
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.original == tagged_frame[tag] &&
        scoreboard.results[i].seen.port == port) begin
      return scoreboard.results[i];
    end
  end
  return null;
endfunction

function automatic void twostep_update();
  twostep.clear();
  foreach (tagged_frame[tag]) begin
    foreach (scoreboard.results[i]) begin
      bf_match found = scoreboard.results[i];
      int port = found.seen.port;
      if (found.copy.original != tagged_frame[tag] || port >= NumPorts) continue;
      if (before_core_reset(found.seen.end_ps)) continue;
      twostep.add_capture(port, tag, found.seen.end_ps, twostep_recorded(port, tag));
    end
  end
  foreach (tx_timestamps[i]) begin
    if (before_core_reset(tx_timestamps[i].seen_ps)) continue;
    twostep.add_take(tx_timestamps[i].port, tx_timestamps[i].after_ps - 2.0 * CorePeriodPs,
                     tx_timestamps[i].start_ps);
  end
  twostep.run();
endfunction

function automatic counter_range_t expected_twostep_drops(int port);
  return '{twostep.drops_low[port], twostep.drops_high[port]};
endfunction

// Two-step records in the order of their frame ends, exact within a port
function automatic void check_twostep_records();
  real end_of_record[$];
  foreach (twostep.captures[i]) begin
    bf_ref_time_pkg::twostep_capture_t capture = twostep.captures[i];
    if (capture.verdict == bf_ref_time_pkg::TWOSTEP_KEPT && !capture.seen) begin
      tb_error($sformatf("no timestamp record for tag %0d of port %0d, which the model keeps",
                         capture.tag, capture.port));
    end
    if (capture.verdict == bf_ref_time_pkg::TWOSTEP_DROPPED && capture.seen) begin
      tb_error($sformatf("timestamp record for tag %0d of port %0d, which the model drops",
                         capture.tag, capture.port));
    end
  end
  foreach (tx_timestamps[i]) begin
    bf_match found;
    if (before_core_reset(tx_timestamps[i].seen_ps)) continue;
    found = tagged_frame.exists(tx_timestamps[i].tag) ?
        twostep_copy(tx_timestamps[i].tag, tx_timestamps[i].port) : null;
    if (found == null) begin
      tb_error($sformatf("timestamp record of port %0d with tag %0d matches no tagged copy",
                         tx_timestamps[i].port, tx_timestamps[i].tag));
      end_of_record.push_back(-1.0);
    end else begin
      end_of_record.push_back(found.seen.end_ps);
    end
  end
  foreach (end_of_record[i]) begin
    for (int j = i + 1; j < end_of_record.size(); j++) begin
      real margin_ps = tx_timestamps[i].port == tx_timestamps[j].port ? 0.0 : TwoStepOrderPs;
      if (end_of_record[i] < 0.0 || end_of_record[j] < 0.0) continue;
      if (end_of_record[i] > end_of_record[j] + margin_ps) begin
        tb_error($sformatf(
                 "timestamp record of tag %0d (port %0d) left before tag %0d (port %0d), whose frame ended %.1f ns earlier",
                 tx_timestamps[i].tag, tx_timestamps[i].port, tx_timestamps[j].tag,
                 tx_timestamps[j].port, (end_of_record[i] - end_of_record[j]) / 1000.0));
      end
    end
  end
endfunction

task automatic compare_counter(string name, longint unsigned value, counter_range_t range,
                               ref int compared);
  compared++;
  if (range.low == range.high && value != longint'(range.low)) begin
    tb_error($sformatf("%s is %0d, the model counts %0d", name, value, range.low));
  end else if (value < longint'(range.low) || value > longint'(range.high)) begin
    tb_error($sformatf(
             "%s is %0d, the model allows %0d to %0d", name, value, range.low, range.high));
  end
endtask

// End-of-test counter check
task automatic check_end_counters();
  int handles[$];
  int compared = 0;
  int waived = 0;
  int saved_delay = u_axil.max_delay;
  int saved_stall = u_axil.ready_stall_percent;
  bit stream_counts_valid = 1;
  longint unsigned value;
  bit [31:0] word;

  drain();
  resolve_deferred(1);
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  handles_in_use(handles);
  watchdog_cycles += 80_000 + 1_000 * handles.size();
  u_axil.max_delay = 0;
  u_axil.ready_stall_percent = 0;

  // Per-port codes
  for (int index = 0; index < NumDest; index++) begin
    for (int code = 0; code < PortCounterCodes; code++) begin
      string name = $sformatf("%s of index %0d (%05h)", port_counter_name(code), index,
                              RegCounters + 20'('h100 * index + 8 * code));
      string reason = counter_waiver(code, index);
      if (reason != "") begin
        waived++;
        continue;
      end
      // Hold keeps rising while the lists run. A rise shortly before the
      // read may not have reached the counter yet, and one during the read
      // may have.
      if (code == 25) begin
        counter_range_t holds;
        real read_ps = $realtime;
        holds.low = hold_rises_before(index, read_ps - HoldCountLagCycles * CorePeriodPs);
        read_counter(code, index, value);
        holds.high = hold_rises(index);
        if (holds.low != holds.high) begin
          tb_note($sformatf("CNT_TX_HOLD of index %0d read at %.1f ns, %0d rises certain, %0d possible",
                            index, read_ps / 1000.0, holds.low, holds.high));
        end
        compare_counter(name, value, holds, compared);
        continue;
      end
      read_counter(code, index, value);
      compare_counter(name, value, expected_port_range(code, index), compared);
    end
  end

  // Verify status and preemption active of the ports with preemption
  for (int p = 0; p < NumPorts; p++) begin
    int wanted;
    bit active;
    if (!model.ports[p].preempt_enable) continue;
    wanted = expected_verify_status(p);
    active = wanted != 3;
    reg_read(RegMacPortStatus + 20'('h100 * p), word);
    compared++;
    if (int'(word[5:4]) != wanted || word[3] != active) begin
      tb_error($sformatf("PORT_STATUS of port %0d shows verify status %0d and preemption active %0b, the model gives %0d and %0b",
                         p, word[5:4], word[3], wanted, active));
    end
  end

  // Per-stream codes. The model's stream counts are not cleared by a core
  // reset, so they hold only without one after the power-on reset.
  foreach (sent_log[p]) begin
    if (sent_log[p].size() != 0 && sent_log[p][0].start_ps < last_core_reset_ps()) begin
      stream_counts_valid = 0;
    end
  end
  if (!stream_counts_valid) begin
    tb_note("per-stream counters not checked: a core reset came after the first frame");
  end else begin
    foreach (handles[i]) begin
      for (int code = StreamCounterFirst; code <= StreamCounterLast; code++) begin
        bit [19:0] address = RegStreamCountersAt + 20'('h80 * handles[i] + 8 * (code - 32));
        string name = $sformatf("%s of handle %0d (%05h)", stream_counter_name(code), handles[i],
                                address);
        counter_range_t range;
        bit [31:0] high;
        if (counter_waiver(code, handles[i]) != "") begin
          waived++;
          continue;
        end
        reg_read(address, word);
        reg_read(address + 20'd4, high);
        range.low  = expected_stream_counter(code, handles[i]);
        range.high = range.low;
        compare_counter(name, {high, word}, range, compared);
      end
    end
  end

  // Scheduler, learning and time counters
  for (int p = 0; p < NumPorts; p++) begin
    counter_range_t errors = '{sched_change_errors_expected[p], sched_change_errors_expected[p]};
    if (counter_waiver(CodeSchedCounters, p) != "") begin
      waived += 1 + 2 * NumClasses;
      continue;
    end
    reg_read(RegSchedChangeErrors + 20'('h100 * p), word);
    compare_counter($sformatf("SCHED_CHANGE_ERRORS of port %0d", p), word, errors, compared);
    for (int c = 0; c < NumClasses; c++) begin
      counter_range_t overruns = '{sched_overrun_expected[p][c], sched_overrun_expected[p][c]};
      reg_read(RegSchedOverrun + 20'('h100 * p + 4 * c), word);
      compare_counter($sformatf("SCHED_OVERRUN of port %0d class %0d", p, c), word, overruns,
                      compared);
    end

    // Credits are signed, so they are compared here and not as counts
    for (int c = 0; c < NumClasses; c++) begin
      reg_read(RegSchedCredit + 20'('h100 * p + 4 * c), word);
      compared++;
      if ($signed(word) != sched_credit_expected[p][c]) begin
        tb_error($sformatf("SCHED_CREDIT of port %0d class %0d is %0d, the model gives %0d", p, c,
                           $signed(word), sched_credit_expected[p][c]));
      end
    end
  end
  if (counter_waiver(CodeLearnCounters, 0) == "") begin
    counter_range_t learned = '{model.learn_inserts, model.learn_inserts};
    counter_range_t moved = '{model.learn_moves, model.learn_moves};
    counter_range_t zero = '{0, 0};
    reg_read(RegFdbLearned, word);
    compare_counter("FDB_LEARNED", word, learned, compared);
    reg_read(RegFdbMoved, word);
    compare_counter("FDB_MOVED", word, moved, compared);
    reg_read(RegFdbAged, word);
    compare_counter("FDB_AGED", word, zero, compared);
  end else begin
    waived += 3;
  end
  begin
    counter_range_t zero = '{0, 0};
    reg_read(RegTimeClampedRx, word);
    compare_counter("RX_CLAMPED", word, zero, compared);
    reg_read(RegTimeClampedTx, word);
    compare_counter("TX_CLAMPED", word, zero, compared);
    twostep_update();
    check_twostep_records();
    for (int p = 0; p < NumPorts; p++) begin
      if (counter_waiver(CodeTwoStepDrops, p) != "") begin
        waived++;
        continue;
      end
      reg_read(RegTimeTxtsDropsBase + 20'(8 * p), word);
      compare_counter($sformatf("TXTS_DROPS of port %0d", p), word, expected_twostep_drops(p),
                      compared);
    end
  end

  u_axil.max_delay = saved_delay;
  u_axil.ready_stall_percent = saved_stall;
  tb_note($sformatf("end counters: %0d compared with the model, %0d left out, %0d handles",
                    compared, waived, handles.size()));
  foreach (counter_waivers[i]) begin
    tb_note($sformatf("counter %0d of index %0d not checked: %s", counter_waivers[i].code,
                      counter_waivers[i].index, counter_waivers[i].reason));
  end
endtask
