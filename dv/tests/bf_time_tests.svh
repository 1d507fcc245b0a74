// Time at the top level: timestamps, PPS, counters and the host port

localparam bit [19:0] RegTime = 20'h2_0000;
localparam bit [19:0] TimeIncFrac = RegTime + 20'h020;
localparam bit [19:0] TimeIncNs = RegTime + 20'h024;
localparam bit [19:0] TimeStepLo = RegTime + 20'h028;
localparam bit [19:0] TimeStepHi = RegTime + 20'h02C;
localparam bit [19:0] TimeSetFrac = RegTime + 20'h030;
localparam bit [19:0] TimeSetNsLo = RegTime + 20'h034;
localparam bit [19:0] TimeSetNsHi = RegTime + 20'h038;
localparam bit [19:0] TimeRxClamped = RegTime + 20'h048;
localparam bit [19:0] TimeTxClamped = RegTime + 20'h04C;
localparam bit [19:0] TimePpsControl = RegTime + 20'h060;
localparam bit [19:0] TimePpsWidth = RegTime + 20'h064;
localparam bit [19:0] TimePpsPeriod = RegTime + 20'h068;
localparam bit [19:0] TimePpsTargetLo = RegTime + 20'h070;
localparam bit [19:0] TimePpsTargetHi = RegTime + 20'h074;
localparam bit [19:0] TimeIrqStatus = RegTime + 20'h080;
localparam bit [19:0] TimeRxLatency = RegTime + 20'h100;
localparam bit [19:0] TimeTxLatency = RegTime + 20'h104;
localparam bit [19:0] TimeTxtsLevel = RegTime + 20'h140;
localparam bit [19:0] TimeTxtsDrops = RegTime + 20'h144;

localparam int TimestampLimitNs = 32;  // tenths of a nanosecond
localparam int TwoStepDepth = bf_ref_time_pkg::TwoStepDepth;
localparam bit [47:0] HostStation = 48'h02B1_0900_0001;

// The Interface document does not give the cycle in which a time command
// takes effect. We take the window acknowledge two cycles before the first
// cycle of BVALID, as for a global register.
localparam int TimeAckToResponse = 2;

bf_ref_time_pkg::bf_ref_phc phc = new;

// First cycle of each write response, for the time commands
real bvalid_first_ps = 0.0;
bit bvalid_before = 0;

always @(posedge clk_core) begin
  if (s_axil_bvalid && !bvalid_before) bvalid_first_ps = $realtime - CorePeriodPs;
  bvalid_before = s_axil_bvalid;
end

// PPS edges as cycles of the PHC model
bit pps_watch = 0;
bit pps_before = 0;
longint pps_rises[$];
longint pps_falls[$];

always @(posedge clk_core) begin
  if (pps_watch) begin
    longint cycle;
    cycle = phc.cycle_at($realtime) - 1;
    if (pps_out && !pps_before) pps_rises.push_back(cycle);
    if (!pps_out && pps_before) pps_falls.push_back(cycle);
  end
  pps_before = pps_out;
end

function automatic int rx_latency_of(int port);
  return 17 * port - 60;
endfunction

function automatic int tx_latency_of(int port);
  return 45 - 13 * port;
endfunction

// Setup: VLAN 1 on every port and the host, a static entry for the host
// station and one for station(p, 200) on each port
task automatic time_setup();
  reset_all();
  wait_init_done();
  phc.restart(core_reset_end_ps);
  foreach (model.ports[p]) model.ports[p].pvid = 12'd1;
  model.set_vlan(1, 9'h1FF, 8'hFF, 1);
  model.set_vlan(100, 9'h0FF, 8'h00, 1);
  model.set_static_mac(1, HostStation, 9'h100);
  for (int p = 0; p < NumPorts; p++) model.set_static_mac(1, station(p, 200), 9'(1) << p);
  program_bridge();
  record_free_cells();
endtask

task automatic write_latencies();
  for (int p = 0; p < NumPorts; p++) begin
    reg_write(TimeRxLatency + 20'(8 * p), 32'(rx_latency_of(p)));
    reg_write(TimeTxLatency + 20'(8 * p), 32'(tx_latency_of(p)));
  end
endtask

// Time commands, noted in the PHC model at their acknowledge cycle
task automatic time_command(bf_ref_time_pkg::time_command_e kind, bit [63:0] value,
                            bit [31:0] fraction = 0);
  bf_ref_time_pkg::time_command_t command;
  case (kind)
    bf_ref_time_pkg::TIME_INCREMENT: begin
      reg_write(TimeIncFrac, value[31:0]);
      reg_write(TimeIncNs, value[63:32]);
    end
    bf_ref_time_pkg::TIME_STEP: begin
      reg_write(TimeStepLo, value[31:0]);
      reg_write(TimeStepHi, value[63:32]);
    end
    default: begin
      reg_write(TimeSetFrac, fraction);
      reg_write(TimeSetNsLo, value[31:0]);
      reg_write(TimeSetNsHi, value[63:32]);
    end
  endcase
  command.kind = kind;
  command.value = value;
  command.fraction = fraction;
  command.ack_cycle = phc.cycle_at(bvalid_first_ps) - TimeAckToResponse;
  phc.add(command);
  tb_note($sformatf("time command %s %0h at cycle %0d", kind.name(), value, command.ack_cycle));
endtask

function automatic bit [63:0] trimmed_increment(int ppm);
  longint change = longint'(bf_ref_time_pkg::NominalIncrement) * ppm / 1_000_000;
  return bf_ref_time_pkg::NominalIncrement + 64'(change);
endfunction

// Host frame with the model told once it has been sent
function automatic void time_host_send(bf_frame frame, bit direct, bit [7:0] ports,
                                       bit request = 0, bit [15:0] tag = 0,
                                       bit [2:0] traffic_class = 0);
  host_job_t job;
  job.frame = frame;
  job.direct = direct;
  job.ports = ports;
  job.traffic_class = traffic_class;
  host_jobs.push_back(job);
  host_send(frame, direct, ports, traffic_class, request, tag);
endfunction

// Timestamp checks against the PHC model
typedef struct {
  real worst_ns;
  real worst_before_set_ns;
  int checked;
  int skipped;
  int failed;
  int lanes[2][NumPorts][2];
} timestamp_result_t;

function automatic void check_timestamp(ref timestamp_result_t result, input int direction,
                                        int port, real start_ps, int lane,
                                        longint unsigned timestamp, bit report);
  real edge_time_ps = start_ps - real'(lane) * ByteTimePs;
  longint cycle = phc.cycle_at(edge_time_ps);
  int latency = direction == 0 ? rx_latency_of(port) : tx_latency_of(port);
  bit [95:0] ideal;
  real error;
  bit before_set = 1;

  if (phc.near_jump(cycle, 2)) begin
    result.skipped++;
    return;
  end
  ideal = phc.ideal(edge_time_ps, lane == 4, latency);
  error = phc.error_ns(timestamp, ideal);
  foreach (phc.commands[i]) begin
    if (phc.commands[i].kind == bf_ref_time_pkg::TIME_SET &&
        cycle >= phc.commands[i].ack_cycle + bf_ref_time_pkg::StepDelay) before_set = 0;
  end
  if (error < 0.0) error = -error;
  result.checked++;
  result.lanes[direction][port][lane == 4]++;
  if (error > result.worst_ns) result.worst_ns = error;
  if (before_set && error > result.worst_before_set_ns) result.worst_before_set_ns = error;
  if (error * 10.0 > real'(TimestampLimitNs)) begin
    result.failed++;
    if (report) begin
      tb_error($sformatf(
               "%s timestamp of port %0d, lane %0d at %.1f ns: %0d, ideal %.3f, error %.3f ns",
               direction == 0 ? "receive" : "transmit",
               port,
               lane,
               start_ps / 1000.0,
               timestamp,
               real'(ideal[95:32]) + real'(ideal[31:0]) / bf_ref_time_pkg::FractionScale,
               error
               ));
    end
  end
endfunction

function automatic bf_match match_of_tag(int tag, int port);
  if (!tagged_frame.exists(tag)) return null;
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.original == tagged_frame[tag] &&
        scoreboard.results[i].seen.port == port) begin
      return scoreboard.results[i];
    end
  end
  return null;
endfunction

// Every receive and transmit timestamp seen so far
function automatic void check_all_timestamps(ref timestamp_result_t result, input bit report);
  timestamp_result_t empty;
  result = empty;
  foreach (rx_timestamps[i]) begin
    bf_ref_copy copy = rx_timestamps[i].found.copy;
    if (copy.ingress >= NumPorts) continue;
    check_timestamp(result, 0, copy.ingress, copy.original.start_ps, copy.original.start_lane,
                    rx_timestamps[i].timestamp, report);
  end
  foreach (tx_timestamps[i]) begin
    bf_match found = match_of_tag(tx_timestamps[i].tag, tx_timestamps[i].port);
    if (found == null) begin
      if (report) begin
        tb_error($sformatf(
                 "transmit timestamp record with tag %0d of port %0d matches no frame sent",
                 tx_timestamps[i].tag,
                 tx_timestamps[i].port
                 ));
      end
      continue;
    end
    check_timestamp(result, 1, tx_timestamps[i].port, found.seen.start_ps, found.seen.start_lane,
                    tx_timestamps[i].timestamp, report);
  end
endfunction

// Timestamps, lane cover points and record counts
task automatic report_timestamps(int rx_expected, int tx_expected, bit need_lanes);
  timestamp_result_t result;
  check_all_timestamps(result, 1);
  tb_note($sformatf(
          "timestamps: %0d checked, %0d skipped next to a step or set, %0d over 3.2 ns",
          result.checked,
          result.skipped,
          result.failed
          ));
  tb_note($sformatf("worst timestamp error %.3f ns (%.3f ns before the time set)",
                    result.worst_ns, result.worst_before_set_ns));
  check_count("receive timestamp records", rx_timestamps.size(), rx_expected);
  check_count("transmit timestamp records", tx_timestamps.size(), tx_expected);
  if (result.skipped * 10 > result.checked) begin
    tb_error($sformatf("%0d of %0d timestamps skipped", result.skipped, result.checked));
  end
  if (need_lanes) begin
    for (int direction = 0; direction < 2; direction++) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (result.lanes[direction][p][lane] == 0) begin
            tb_error($sformatf(
                     "no %s timestamp of port %0d starting on lane %0d",
                     direction == 0 ? "receive" : "transmit",
                     p,
                     4 * lane
                     ));
          end
        end
      end
    end
  end
  for (int shift = -2; shift <= 2; shift++) begin
    timestamp_result_t other;
    if (shift == 0) continue;
    phc.set_shift(shift);
    check_all_timestamps(other, 0);
    tb_note($sformatf(
            "diagnosis: with commands %0d cycles later, worst %.3f ns, %0d over 3.2 ns",
            shift,
            other.worst_ns,
            other.failed
            ));
  end
  phc.set_shift(0);
endtask

// Two-step level and drops against the model and the plan (-1 leaves the
// plan out)
task automatic expect_twostep(int port, int level_planned, int drops_planned, string when);
  bit [31:0] value;
  int low;
  int high;
  counter_range_t drops;
  twostep_update();
  twostep.level_at(port, $realtime, low, high);
  drops = expected_twostep_drops(port);
  if (low != high || drops.low != drops.high) begin
    tb_error($sformatf(
             "the two-step model leaves port %0d open %s: level %0d to %0d, drops %0d to %0d",
             port, when, low, high, drops.low, drops.high));
  end
  if (level_planned >= 0 && (low != level_planned || drops.low != drops_planned)) begin
    tb_error($sformatf(
             "the two-step model gives port %0d level %0d and %0d drops %s, the test planned %0d and %0d",
             port, low, drops.low, when, level_planned, drops_planned));
  end
  reg_read(TimeTxtsLevel + 20'(8 * port), value);
  if (value[31:3] != 0) tb_error($sformatf("TXTS_LEVEL of port %0d reads %08h", port, value));
  check_count($sformatf("TXTS_LEVEL of port %0d %s", port, when), int'(value), low);
  reg_read(TimeTxtsDrops + 20'(8 * port), value);
  check_count($sformatf("TXTS_DROPS of port %0d %s", port, when), int'(value), int'(drops.low));
endtask

// Counters of the time window after traffic, with every two-step queue
// drained
task automatic check_time_counters();
  bit [31:0] value;
  reg_read(TimeRxClamped, value);
  if (value != 0) tb_error($sformatf("RX_CLAMPED is %0d", value));
  reg_read(TimeTxClamped, value);
  if (value != 0) tb_error($sformatf("TX_CLAMPED is %0d", value));
  for (int p = 0; p < NumPorts; p++) begin
    int low;
    int high;
    expect_twostep(p, -1, 0, "after traffic");
    twostep.level_at(p, $realtime, low, high);
    if (high != 0) tb_error($sformatf("the two-step model still holds %0d records of port %0d", high, p));
  end
endtask

// Timestamp traffic round
// Host frames go out in a rotating port order, because a start on lane 4
// needs a busy port and the last ports would otherwise always be idle.
task automatic time_traffic_round(int round, int tag_base);
  for (int p = 0; p < NumPorts; p++) begin
    int marker = 16 * round + p;
    bf_frame frame = build_frame(HostStation, station(p, marker), $urandom_range(64, 300), -1, 0,
                                 16'h8100, marker);
    // One idle column more moves the start character to lane 4
    frame.idle_before = 4 * ((round + p) % 2);
    send(p, frame);
    send(p, build_frame(station((p + 1) % NumPorts, 200), station(p, marker),
                        $urandom_range(900, 1500), -1, 0, 16'h8100, marker));
  end
  repeat (220) @(posedge clk_core);
  for (int k = 0; k < NumPorts; k++) begin
    int p = (k + 3 * round) % NumPorts;
    int tag = tag_base + p;
    time_host_send(build_frame(station(p, 300), HostStation, $urandom_range(64, 160), -1, 0,
                               16'h8100, tag), 1, 8'(1) << p, 1, 16'(tag));
  end
  repeat (460) @(posedge clk_core);
endtask

// Transmit start lanes seen so far on a port, from the timestamp records
function automatic bit tx_lane_seen(int port, int lane);
  foreach (tx_timestamps[i]) begin
    bf_match found;
    if (tx_timestamps[i].port != port) continue;
    found = match_of_tag(tx_timestamps[i].tag, port);
    if (found != null && found.seen.start_lane == lane) return 1;
  end
  return 0;
endfunction

// A transmit start on lane 4 needs a frame that is ready when the gap after
// the frame ahead of it ends, and the lane then follows the length of that
// frame. For every port still without one, a frame from the port before it
// keeps the port busy, a timestamped host frame is queued behind it once
// it has been received, and the length of the first frame is swept byte by
// byte until the host frame starts on lane 4. Returns the host frames sent.
// The host frame is sent 480 ns after the end of the first frame, so it is
// queued behind that frame's copy and ready well before the copy of at
// least 1,100 bytes has left the port.
localparam int LaneSweepLengths = 16;
localparam int LaneSweepDelayCycles = 150;

task automatic time_lane_sweep(int tag_base, output int sent);
  sent = 0;
  for (int p = 0; p < NumPorts; p++) begin
    int attempt = 0;
    while (!tx_lane_seen(p, 4) && attempt < LaneSweepLengths) begin
      int source = (p + NumPorts - 1) % NumPorts;
      int length = 1100 + attempt;
      int tag = tag_base + LaneSweepLengths * p + attempt;
      int records = tx_timestamps.size();
      wait_sent_and_received();
      send(source, build_frame(station(p, 200), station(source, 40 + attempt), length, -1, 0, 16'h8100,
                               40 + attempt));
      while (!send_queues_empty()) @(posedge clk_core);
      repeat (LaneSweepDelayCycles) @(posedge clk_core);
      time_host_send(build_frame(station(p, 300), HostStation, 64, -1, 0, 16'h8100, tag), 1, 8'(1) << p, 1,
                     16'(tag));
      sent++;
      attempt++;
      while (tx_timestamps.size() == records) @(posedge clk_core);
      wait_sent_and_received();
    end
    if (attempt != 0) begin
      tb_note($sformatf("lane sweep of port %0d: %0d frames, lane 4 %s", p, attempt,
                        tx_lane_seen(p, 4) ? "reached" : "not reached"));
    end
  end
endtask

// Use case 6: timestamps on every port through trims, steps and a set
task automatic test_time_uc6();
  bit [63:0] plan_value[6];
  bf_ref_time_pkg::time_command_e plan_kind[6];
  int rounds = 0;
  int swept;
  watchdog_cycles = 900_000;
  time_setup();
  write_latencies();

  plan_kind = '{
      bf_ref_time_pkg::TIME_INCREMENT,
      bf_ref_time_pkg::TIME_STEP,
      bf_ref_time_pkg::TIME_INCREMENT,
      bf_ref_time_pkg::TIME_STEP,
      bf_ref_time_pkg::TIME_INCREMENT,
      bf_ref_time_pkg::TIME_SET
  };
  plan_value = '{
      trimmed_increment(400),
      64'd1_000_003,
      trimmed_increment(-300),
      -64'sd777_777,
      trimmed_increment(150),
      64'h0000_0123_4567_89AB
  };

  for (int phase = 0; phase <= 6; phase++) begin
    repeat (2) begin
      time_traffic_round(rounds, 1000 + 8 * rounds);
      rounds++;
    end
    if (phase < 6) time_command(plan_kind[phase], plan_value[phase], 32'h4000_0000);
  end
  wait_sent_and_received();
  repeat (1500) @(posedge clk_core);
  time_lane_sweep(2000, swept);
  repeat (1500) @(posedge clk_core);

  report_timestamps(NumPorts * rounds, NumPorts * rounds + swept, 1);
  check_time_counters();
  check_end_counters();
endtask

// PPS edges against the model across a rate trim and steps both ways
task automatic test_time_pps();
  bf_ref_time_pkg::bf_ref_pps expected = new;
  longint first_cycle;
  longint last_cycle;
  bit [63:0] target;
  bit [31:0] status;
  real worst_edge_ns = 0.0;
  int mismatches = 0;
  bit [63:0] width = 1000;
  bit [63:0] period = 5000;
  watchdog_cycles = 200_000;
  time_setup();
  reg_write(TimeIrqStatus, 32'h7);

  target = (phc.at_cycle(phc.cycle_at($realtime) + 1200) >> 32) / 100 * 100;
  reg_write(TimePpsWidth, 32'(width));
  reg_write(TimePpsPeriod, 32'(period));
  reg_write(TimePpsTargetLo, target[31:0]);
  reg_write(TimePpsTargetHi, target[63:32]);
  pps_watch = 1;
  reg_write(TimePpsControl, 32'h1);
  first_cycle = phc.cycle_at(bvalid_first_ps) + 6;

  // A trim, then steps forward and backward, each in a gap between pulses
  wait_pps_gap(2);
  time_command(bf_ref_time_pkg::TIME_INCREMENT, trimmed_increment(5000));
  wait_pps_gap(2);
  time_command(bf_ref_time_pkg::TIME_STEP, 64'd1_700);
  wait_pps_gap(2);
  time_command(bf_ref_time_pkg::TIME_STEP, -64'sd2_300);
  wait_pps_gap(2);
  time_command(bf_ref_time_pkg::TIME_INCREMENT, trimmed_increment(-2000));
  wait_pps_gap(2);
  reg_write(TimePpsControl, 32'h0);
  last_cycle = phc.cycle_at(bvalid_first_ps) - TimeAckToResponse;
  repeat (20) @(posedge clk_core);
  pps_watch = 0;

  expected.run(phc, first_cycle, last_cycle, target, width, period);
  check_count("PPS rising edges", pps_rises.size(), expected.rises.size());
  check_count("PPS falling edges", pps_falls.size(), expected.falls.size());
  foreach (expected.rises[i]) begin
    if (i >= pps_rises.size()) break;
    if (pps_rises[i] != expected.rises[i]) begin
      mismatches++;
      tb_error($sformatf(
               "PPS rise %0d in cycle %0d, the model has cycle %0d",
               i,
               pps_rises[i],
               expected.rises[i]
               ));
    end else begin
      // Edge against the instant at which the interpolated PHC reaches
      // the target
      longint cycle = pps_rises[i];
      bit [63:0] pulse_target = target + period * 64'(i);
      bit [95:0] previous = phc.at_cycle(cycle - 1);
      real increment = real'(phc.increment_at(cycle - 1)) / bf_ref_time_pkg::FractionScale;
      bit [95:0] gap = {pulse_target, 32'd0} - previous;
      real gap_ns = real'(gap[63:0]) / bf_ref_time_pkg::FractionScale;
      real crossing_ps = phc.edge_ps(cycle - 1) + gap_ns / increment * CorePeriodPs;
      real edge_error = (phc.edge_ps(cycle) - crossing_ps) / 1000.0;
      if (edge_error < 0.0) edge_error = -edge_error;
      if (edge_error > worst_edge_ns) worst_edge_ns = edge_error;
    end
  end
  foreach (expected.falls[i]) begin
    if (i < pps_falls.size() && pps_falls[i] != expected.falls[i]) begin
      tb_error($sformatf(
               "PPS fall %0d in cycle %0d, the model has cycle %0d",
               i,
               pps_falls[i],
               expected.falls[i]
               ));
    end
  end
  tb_note($sformatf("PPS: %0d rises, worst edge error %.3f ns against the PHC crossing",
                    pps_rises.size(), worst_edge_ns));
  if (expected.rises.size() < 8) tb_error("fewer than eight PPS pulses in the run");

  reg_read(TimeIrqStatus, status);
  if (!status[1]) tb_error("PPS rising edge did not set IRQ_STATUS bit 1");
  reg_write(TimeIrqStatus, 32'h2);
  reg_read(TimeIrqStatus, status);
  if (status[1]) tb_error("IRQ_STATUS bit 1 not cleared by writing 1");
  check_time_counters();
  check_end_counters();
endtask

// Waits for the given number of pulses, then into the middle of the gap
task automatic wait_pps_gap(int pulses);
  int seen = pps_falls.size();
  while (pps_falls.size() < seen + pulses) @(posedge clk_core);
  repeat (400) @(posedge clk_core);
endtask

// Counters outside the counter windows, zero once traffic has drained
localparam bit [19:0] RegQmClassUsedBase = 20'h8_0060;

task automatic check_register_counters();
  bit [31:0] value;
  for (int gate = 0; gate < 32; gate++) begin
    reg_read(RegSgateDrops + 20'('h40 * gate), value);
    if (value != 0) tb_error($sformatf("SGATE_DROPS of gate %0d is %0d", gate, value));
  end
  reg_read(RegFrerLatentErrors, value);
  if (value != 0) tb_error($sformatf("FRER_LATENT_ERRORS is %0d", value));
  for (int d = 0; d < NumDest; d++) begin
    for (int c = 0; c < NumClasses; c++) begin
      reg_read(RegQmClassUsedBase + 20'('h100 * d + 4 * c), value);
      if (value != 0) begin
        tb_error($sformatf("QM_CLASS_USED of destination %0d class %0d is %0d", d, c, value));
      end
    end
  end
endtask

// Every counter of the register map after known traffic
task automatic test_counters_readout();
  bf_frame templates[$];
  bf_sid_table mac_table = new(0);
  byte unsigned key[$];
  bit [47:0] stream_mac = 48'h0263_0000_0005;
  watchdog_cycles = 600_000;
  time_setup();

  model.ports[0].sid_null_enable = 1;
  write_port_controls();
  sid_mac_key(0, stream_mac, 12'd100, key);
  void'(mac_table.insert(key, 5, 32));
  model.set_sid_mac(0, stream_mac, 12'd100, 5);
  write_sid_table(mac_table);
  set_static_stream(5, 9'h004);
  set_filter(5, 200, 0);

  // Good unicast, a broadcast and one frame of each drop reason per port
  for (int p = 0; p < NumPorts; p++) begin
    int next = (p + 1) % NumPorts;
    bf_frame frame;
    for (int i = 0; i < 3; i++) begin
      send(p, build_frame(station(next, 200), station(p, i), 64 + 97 * i + p));
    end
    send(p, build_frame(48'hFFFF_FFFF_FFFF, station(p, 10), 90 + p));
    frame = build_frame(station(next, 200), station(p, 11), 120);
    frame.corrupt_fcs(8'h10);
    send(p, frame);
    frame = build_frame(station(next, 200), station(p, 12), 130);
    frame.error_at = 20;
    send(p, frame);
    frame = build_frame(station(next, 200), station(p, 13), 64);
    while (frame.data.size() > 60) void'(frame.data.pop_back());
    frame.set_fcs();
    send(p, frame);
    send(p, build_frame(station(next, 200), station(p, 14), 1530));
    send(p, build_frame(station(next, 200), station(p, 15), 100, 300));
    send(p, build_frame(station(p, 200), station(p, 16), 100));
  end

  // Stream 5 on port 0: two frames pass, one fails the maximum SDU
  send(0, build_frame(stream_mac, station(0, 20), 100, 100, 3'd1));
  send(0, build_frame(stream_mac, station(0, 21), 204, 100, 3'd1));
  send(0, build_frame(stream_mac, station(0, 22), 300, 100, 3'd1));

  // Host frames, direct and looked up
  for (int p = 0; p < NumPorts; p += 2) begin
    time_host_send(build_frame(station(p, 300), HostStation, 80 + p), 1, 8'(1) << p);
  end
  time_host_send(build_frame(48'hFFFF_FFFF_FFFF, HostStation, 70), 0, 8'h00);
  time_host_send(build_frame(station(3, 200), HostStation, 110), 0, 8'h00);
  wait_sent_and_received();
  repeat (1500) @(posedge clk_core);

  // A cut-through frame found bad after its copy started leaves stomped
  model.ports[2].ct_enable = 1;
  model.ports[3].ct_enable = 1;
  program_bridge();
  begin
    bf_frame frame = build_frame(station(3, 200), station(2, 30), 1000);
    frame.corrupt_fcs(8'h20);
    send(2, frame);
  end
  wait_sent_and_received();
  repeat (1500) @(posedge clk_core);
  if (scoreboard.stomped[3] == 0) tb_error("the bad cut-through frame did not leave port 3 stomped");

  check_count("stream 5 matches in the model", model_count(model.stream_match, 5), 3);
  check_time_counters();
  check_register_counters();
  for (int handle = 0; handle < 1024; handle++) counter_extra_handles.push_back(handle);
  check_end_counters();
endtask

// Host port backpressure
localparam int FrameRecordWaitCycles = 20_000;
localparam int TaggedWaitCycles = 40_000;

// Tags of the timestamped host frames of each port, in the order sent
int backpressure_tags[NumPorts][$];
int backpressure_next_tag = 2000;

function automatic void send_tagged(int port);
  int tag = backpressure_next_tag;
  backpressure_next_tag++;
  time_host_send(build_frame(station(port, 300), HostStation, $urandom_range(64, 200), -1, 0,
                             16'h8100, tag), 1, 8'(1) << port, 1, 16'(tag));
  backpressure_tags[port].push_back(tag);
endfunction

// Waits until every timestamped frame sent so far has left its port, and
// then long enough for its result to reach its queue
task automatic wait_tagged_sent();
  int cycles = 0;
  forever begin
    int missing = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < backpressure_tags[p].size(); i++) begin
        if (match_of_tag(backpressure_tags[p][i], p) == null) missing++;
      end
    end
    if (missing == 0) break;
    if (cycles > TaggedWaitCycles) begin
      tb_error($sformatf("%0d timestamped host frames did not leave their ports", missing));
      break;
    end
    repeat (64) @(posedge clk_core);
    cycles += 64;
  end
  repeat (300) @(posedge clk_core);
endtask

// No two frame records in a row while timestamp records wait. Timestamp
// records in a row are not judged, because the ports do not show when a
// frame record is ready.
function automatic void check_turns(int first, int frames_waiting, int stamps_waiting);
  int turns = 0;
  int stamps_in_row = 0;
  for (int k = first; k < record_kinds.size(); k++) begin
    if (frames_waiting == 0 || stamps_waiting == 0) break;
    if (k > first && record_kinds[k] == record_kinds[k-1]) begin
      if (record_kinds[k] == RecordFrame) begin
        tb_error($sformatf(
                 "two frame records in a row at %.1f ns while %0d timestamp records waited",
                 record_starts_ps[k] / 1000.0, stamps_waiting));
      end else begin
        stamps_in_row++;
      end
    end else if (k > first) begin
      turns++;
    end
    if (record_kinds[k] == RecordFrame) frames_waiting--;
    else stamps_waiting--;
  end
  if (frames_waiting != 0 && stamps_waiting != 0) begin
    tb_error($sformatf("records ended with %0d frame and %0d timestamp records still waiting",
                       frames_waiting, stamps_waiting));
  end
  if (turns == 0) tb_error("the record kinds never changed after the release");
  tb_note($sformatf(
          "after the release: %0d changes of record kind, %0d timestamp records straight after another",
          turns, stamps_in_row));
endfunction

task automatic test_host_backpressure();
  bit [31:0] value;
  int planned[NumPorts] = '{7, 5, 7, 5, 6, 7, 5, 6};
  int kept_total = 0;
  int frame_records_before;
  int records_before;
  int release_first;
  int cycles = 0;
  int close_pairs = 0;
  watchdog_cycles = 500_000;
  time_setup();
  write_latencies();
  reg_write(TimeIrqStatus, 32'h7);
  foreach (planned[p]) kept_total += planned[p] < TwoStepDepth ? planned[p] : TwoStepDepth;

  // Stretch one, starting with a frame record held before any timestamp
  axis_sink_stall_percent = 100;
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 2; i++) begin
      send(p, build_frame(HostStation, station(p, i), $urandom_range(64, 400)));
    end
  end
  while (!(m_axis_tvalid === 1'b1 && m_axis_tdata[3:0] == 4'(RecordFrame)) &&
         cycles < FrameRecordWaitCycles) begin
    @(posedge clk_core);
    cycles++;
  end
  if (cycles >= FrameRecordWaitCycles) tb_error("no frame record held on m_axis");
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (2000) @(posedge clk_core);
  reg_read(TimeIrqStatus, value);
  if (value[0]) tb_error("IRQ_STATUS bit 0 set before any timestamp");

  // Port 0 overflows alone
  repeat (6) send_tagged(0);
  wait_tagged_sent();
  for (int p = 0; p < NumPorts; p++) begin
    expect_twostep(p, p == 0 ? TwoStepDepth : 0, p == 0 ? 2 : 0, "after six timestamps of port 0");
  end
  reg_read(TimeIrqStatus, value);
  if (!value[0]) tb_error("two-step drop did not set IRQ_STATUS bit 0");

  // Port 1 takes four while port 0 stays full
  repeat (4) send_tagged(1);
  wait_tagged_sent();
  expect_twostep(0, TwoStepDepth, 2, "after four timestamps of port 1");
  expect_twostep(1, TwoStepDepth, 0, "after four timestamps of port 1");

  // The rest in turns across the ports, five to seven per port in all
  for (int round = 0; round < 8; round++) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (backpressure_tags[p].size() < planned[p]) send_tagged(p);
    end
  end
  wait_tagged_sent();
  if (record_kinds.size() != 0) tb_error("a host record left while m_axis_tready was low");
  for (int p = 0; p < NumPorts; p++) begin
    expect_twostep(p, TwoStepDepth, planned[p] - TwoStepDepth, "with every queue full");
  end

  // Release. The 16 frame records and every kept timestamp record wait, so
  // a timestamp record follows every frame record until one kind runs out.
  release_first = record_kinds.size();
  axis_sink_stall_percent = 30;
  wait_sent_and_received();
  repeat (1000) @(posedge clk_core);
  check_turns(release_first, 2 * NumPorts, kept_total);

  // Stretch two with frame records alone
  axis_sink_stall_percent = 100;
  repeat (4) @(posedge clk_core);
  records_before = record_kinds.size();
  for (int p = 0; p < NumPorts; p++) begin
    send(p, build_frame(HostStation, station(p, 40), $urandom_range(64, 1000)));
  end
  repeat (8000) @(posedge clk_core);
  if (record_kinds.size() != records_before) begin
    tb_error("a frame record left while m_axis_tready was low");
  end
  axis_sink_stall_percent = 30;
  wait_sent_and_received();
  repeat (1500) @(posedge clk_core);

  // Each port keeps its first four timestamps, and the records leave in
  // the order of their frame ends across the ports
  check_count("transmit timestamp records after the overflow", tx_timestamps.size(), kept_total);
  for (int p = 0; p < NumPorts; p++) begin
    int kept_of_port[$];
    for (int i = 0; i < backpressure_tags[p].size(); i++) begin
      if (match_of_tag(backpressure_tags[p][i], p) == null) begin
        tb_error($sformatf("host frame with tag %0d not seen on port %0d", backpressure_tags[p][i], p));
      end
    end
    foreach (tx_timestamps[i]) begin
      if (tx_timestamps[i].port == p) kept_of_port.push_back(tx_timestamps[i].tag);
    end
    check_count($sformatf("timestamp records of port %0d", p), kept_of_port.size(), TwoStepDepth);
    foreach (kept_of_port[i]) begin
      if (i < backpressure_tags[p].size() && kept_of_port[i] != backpressure_tags[p][i]) begin
        tb_error($sformatf("timestamp record %0d of port %0d has tag %0d, the port's timestamp %0d has tag %0d",
                           i, p, kept_of_port[i], i, backpressure_tags[p][i]));
      end
    end
  end
  for (int i = 1; i < tx_timestamps.size(); i++) begin
    bf_match earlier = match_of_tag(tx_timestamps[i-1].tag, tx_timestamps[i-1].port);
    bf_match later = match_of_tag(tx_timestamps[i].tag, tx_timestamps[i].port);
    if (earlier == null || later == null) continue;
    if (tx_timestamps[i-1].port != tx_timestamps[i].port &&
        later.seen.end_ps - earlier.seen.end_ps < TwoStepOrderPs &&
        earlier.seen.end_ps - later.seen.end_ps < TwoStepOrderPs) begin
      close_pairs++;
    end
  end
  tb_note($sformatf("%0d neighbouring records of two ports whose frames ended under %.0f ns apart",
                    close_pairs, TwoStepOrderPs / 1000.0));
  twostep_update();
  check_twostep_records();
  report_timestamps(3 * NumPorts, kept_total, 0);

  reg_write(TimeIrqStatus, 32'h1);
  reg_read(TimeIrqStatus, value);
  if (value[0]) tb_error("IRQ_STATUS bit 0 not cleared by writing 1");
  frame_records_before = rx_timestamps.size();

  // Stretch three, host frames to every port and class
  axis_sink_stall_percent = 100;
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 4; i++) begin
      send(p, build_frame(HostStation, station(p, 50 + i), $urandom_range(64, 600)));
    end
  end
  for (int c = 0; c < NumClasses; c++) begin
    for (int p = 0; p < NumPorts; p++) begin
      time_host_send(build_frame(station(p, 300), HostStation, $urandom_range(64, 200), -1, 0,
                                 16'h8100, 1000 + 16 * c + p), 1, 8'(1) << p, 0, 0, 3'(c));
      time_host_send(build_frame(station(p, 200), HostStation, $urandom_range(64, 200), 0, 3'(c),
                                 16'h8100, 1000 + 16 * c + p + 8), 0, 8'h00);
    end
  end
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (12000) @(posedge clk_core);
  if (rx_timestamps.size() != frame_records_before) begin
    tb_error("a frame record left while m_axis_tready was low");
  end
  axis_sink_stall_percent = 30;
  wait_sent_and_received();
  repeat (1500) @(posedge clk_core);
  check_count("frame records after stretch three", rx_timestamps.size(),
              frame_records_before + 4 * NumPorts);
  for (int p = 0; p < NumPorts; p++) begin
    int direct_seen = 0;
    int lookup_seen = 0;
    foreach (scoreboard.results[i]) begin
      bf_match found = scoreboard.results[i];
      int marker;
      if (found.copy.ingress != HostPort || found.seen.port != p) continue;
      marker = frame_marker(found.copy.original);
      if (marker < 1000 || marker >= 1000 + 16 * NumClasses) continue;
      if (marker % 16 >= 8) lookup_seen++;
      else direct_seen++;
    end
    check_count($sformatf("direct host frames of every class on port %0d", p), direct_seen,
                NumClasses);
    check_count($sformatf("looked-up host frames of every priority on port %0d", p), lookup_seen,
                NumClasses);
  end
  for (int p = 0; p < NumPorts; p++) begin
    expect_twostep(p, 0, planned[p] - TwoStepDepth, "at the end");
  end
  check_time_counters();
  check_end_counters();
endtask

`BF_TEST(time_uc6)
`BF_TEST(time_pps)
`BF_TEST(counters_readout)
`BF_TEST(host_backpressure)
