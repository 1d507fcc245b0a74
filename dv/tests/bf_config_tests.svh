// Transmit-side port configuration written while frames flow

// Writes of PORT_CTRL of the configured port as the wire may see them. A
// frame that starts on the wire before the response keeps the value before
// it, one that starts from settled_ps on has the new value, and one in
// between has either.
typedef struct {
  bit [31:0] value;
  real response_ps;
  real settled_ps;
} config_write_t;

localparam int ConfigPort = 1;
localparam bit [31:0] PortCtrlReset = 32'h0000_0003;
localparam bit [31:0] VerifyTimeReset = 32'h0000_5F5E;
localparam real ConfigSettlePs = 16 * XgmiiPeriodPs;
localparam int StatusDelayCycles = 8;
localparam real ConfigTxResetSettlePs = 32 * XgmiiPeriodPs;
localparam real ConfigCoreResetSettlePs = 24 * XgmiiPeriodPs;
localparam real StatusSettlePs = 8 * CorePeriodPs;
// Longest mPacket with its gap, which a verify may have to wait for
localparam real LongestMpacketPs = (PreambleBytes + 1522 + GapBytes) * ByteTimePs;

config_write_t config_writes[$];

function automatic bit [31:0] port_ctrl_word(bit preempt, bit verify, int add_frag_size);
  return PortCtrlReset | {25'd0, 2'(add_frag_size), verify, preempt, 3'd0};
endfunction

task automatic config_write(bit [31:0] value);
  config_write_t entry;
  reg_write(RegPortCtrl + 20'(PortStride * ConfigPort), value);
  entry.value = value;
  entry.response_ps = bvalid_first_ps;
  entry.settled_ps = $realtime + ConfigSettlePs;
  config_writes.push_back(entry);
endtask

// A transmit reset keeps the copies, and a value written during it or not
// yet loaded when it began is loaded within 32 cycles after it
function automatic void config_after_tx_reset(real start_ps, real end_ps);
  foreach (config_writes[k]) begin
    if (config_writes[k].settled_ps > start_ps && config_writes[k].settled_ps < end_ps + ConfigTxResetSettlePs) begin
      config_writes[k].settled_ps = end_ps + ConfigTxResetSettlePs;
    end
  end
endfunction

// Values of PORT_CTRL that a frame starting on the wire at t may have
function automatic void config_values_at(real t, ref bit [31:0] values[$]);
  int settled = -1;
  values.delete();
  foreach (config_writes[k]) if (config_writes[k].settled_ps <= t) settled = k;
  if (settled >= 0) values.push_back(config_writes[settled].value);
  foreach (config_writes[k]) begin
    if (k > settled && config_writes[k].response_ps <= t) values.push_back(config_writes[k].value);
  end
  if (settled < 0 && values.size() == 0) values.push_back(PortCtrlReset);
endfunction

// Every cut of a frame on the wire allowed by one additional fragment size.
// A frame cut short by a reset has no last fragment to check.
function automatic bit cuts_follow(bf_wire_frame frame, int add_frag_size);
  int total = frame.complete ? frame.frame_bytes : 1 << 20;
  for (int i = 0; i + 1 < frame.offset.size(); i++) begin
    if (!cut_allowed(frame.offset[i+1], frame.offset[i], total, add_frag_size)) return 0;
  end
  return 1;
endfunction

// Smallest non-final fragment, in frame bytes, of the frames cut that
// started on the wire in [from_ps, to_ps), or -1 without a cut
function automatic int smallest_fragment(const ref bf_wire_frame frames[$], input real from_ps, real to_ps);
  int smallest = -1;
  foreach (frames[f]) begin
    if (frames[f].start_ps[0] < from_ps || frames[f].start_ps[0] >= to_ps) continue;
    for (int i = 0; i + 1 < frames[f].bytes.size(); i++) begin
      if (smallest < 0 || frames[f].bytes[i] < smallest) smallest = frames[f].bytes[i];
    end
  end
  return smallest;
endfunction

function automatic int count_starts(const ref bf_wire_frame frames[$], input real from_ps, real to_ps);
  int count = 0;
  foreach (frames[f]) count += frames[f].start_ps[0] >= from_ps && frames[f].start_ps[0] < to_ps;
  return count;
endfunction

// Long preemptable frames from port 0 at about half the line rate and
// short express frames from port 2 close enough together that most
// fragments are cut near the smallest size allowed
task automatic config_traffic(bf_frame templates[$], bf_frame short_templates[$], int long_frames,
                              ref int serial);
  for (int i = 0; i < long_frames; i++) begin
    bf_frame frame = frame_with_pcp(template_of_length(templates, 1000 + $urandom_range(518)),
                                    station(ConfigPort), station(0, serial), 3'd0);
    frame.idle_before = 1200;
    send(0, frame);
    serial++;
  end
  for (int i = 0; i < 8 * long_frames; i++) begin
    bf_frame frame = frame_with_pcp(short_templates[serial % short_templates.size()], station(ConfigPort),
                                    station(2, serial), 3'd7);
    frame.idle_before = 100 + $urandom_range(250);
    send(2, frame);
    serial++;
  end
endtask

// Starts of the verifies on the wire of the configured port
function automatic void verify_starts(real after_ps, ref real starts[$]);
  starts.delete();
  foreach (mm_seen[ConfigPort][i]) begin
    if (mm_seen[ConfigPort][i].kind == MP_VERIFY && mm_seen[ConfigPort][i].start_ps >= after_ps) begin
      starts.push_back(mm_seen[ConfigPort][i].start_ps);
    end
  end
endfunction

function automatic void check_verify_gap(string what, real gap_ps, int units);
  if (gap_ps < real'(units) * VerifyUnitPs || gap_ps > real'(units + 1) * VerifyUnitPs + LongestMpacketPs) begin
    tb_error($sformatf("pre_port_config: %s %.1f ns apart, VERIFY_TIME %0d gives %.1f to %.1f ns", what,
                       gap_ps / 1000.0, units, real'(units) * VerifyUnitPs / 1000.0,
                       (real'(units + 1) * VerifyUnitPs + LongestMpacketPs) / 1000.0));
  end
endfunction

// Port 1 with a merge sublayer partner runs preemptable and express
// traffic while its PORT_CTRL bits 3 to 6 and VERIFY_TIME are written:
// additional fragment sizes up and down, two writes inside the bound,
// preemption off and on without verification, verification again with
// VERIFY_TIME changed between two verifies, a write during a transmit
// reset, and a core reset. From the wire, every preemptable frame is cut
// only as a value it may have allows, no SMD-S goes out while preemption
// cannot be active, each lowered fragment size shows in a fragment the
// old one forbids, and the verifies keep the time they were sent with.
task automatic test_pre_port_config();
  bf_frame templates[$];
  bf_frame short_templates[$];
  bf_wire_frame frames[$];
  int afs_plan[$] = '{0, 3, 1, 3, 0, 2};
  real windows_from[$];
  real windows_to[$];
  int windows_before[$];
  real inactive_from[$];
  real inactive_to[$];
  real starts[$];
  real verify_on_ps;
  real core_end_ps;
  int serial = 0;
  int verifies_before;
  int checked = 0;
  int mismatched = 0;
  int cut = 0;
  watchdog_cycles = 4_000_000;
  config_writes.delete();
  setup_partners(8'b0000_0010);
  preempt_port(model, ConfigPort, 1, 3);
  model.ports[2].default_pcp = 3'd7;
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  config_write(port_ctrl_word(1, 1, 3));
  load_frames("lengths.pcap", templates);
  load_frames("len64.pcap", short_templates);
  wait_verify_status(0, ConfigPort, 2, "pre_port_config: port 1");

  // Additional fragment sizes under traffic, then two writes 50 ns apart.
  // None of these writes changes bits 3 and 4, so no verify goes out.
  verifies_before = count_mpackets(ConfigPort, MP_VERIFY);
  config_traffic(templates, short_templates, 36, serial);
  repeat (1500) @(posedge clk_core);
  foreach (afs_plan[k]) begin
    int previous = int'(config_writes[config_writes.size()-1].value[6:5]);
    config_write(port_ctrl_word(1, 1, afs_plan[k]));
    if (afs_plan[k] < previous) begin
      windows_from.push_back(config_writes[config_writes.size()-1].settled_ps);
      windows_before.push_back(previous);
    end
    repeat (1500 + $urandom_range(600)) @(posedge clk_core);
    if (afs_plan[k] < previous) windows_to.push_back($realtime);
  end
  config_write(port_ctrl_word(1, 1, 3));
  repeat (1500) @(posedge clk_core);
  config_write(port_ctrl_word(1, 1, 2));
  config_write(port_ctrl_word(1, 1, 0));
  windows_from.push_back(config_writes[config_writes.size()-1].settled_ps);
  windows_before.push_back(2);
  repeat (1500) @(posedge clk_core);
  windows_to.push_back($realtime);
  wait_sent_and_received();
  check_count("pre_port_config: verifies while only the additional fragment size changed",
              count_mpackets(ConfigPort, MP_VERIFY) - verifies_before, 0);

  // Preemption off, then on without verification
  config_traffic(templates, short_templates, 12, serial);
  repeat (1000) @(posedge clk_core);
  config_write(port_ctrl_word(0, 1, 0));
  inactive_from.push_back(config_writes[config_writes.size()-1].settled_ps);
  wait_verify_status(0, ConfigPort, 0, "pre_port_config: port 1 with preemption disabled");
  repeat (2000) @(posedge clk_core);
  config_write(port_ctrl_word(1, 0, 0));
  inactive_to.push_back(config_writes[config_writes.size()-1].response_ps);

  // The verify status is 0 before and after this write, so the poll would
  // stop at once. Wait for the write to settle and for the status delay.
  wait ($realtime >= config_writes[config_writes.size()-1].settled_ps);
  repeat (StatusDelayCycles) @(posedge clk_core);
  wait_verify_status(0, ConfigPort, 0, "pre_port_config: port 1 without verification", 1);
  windows_from.push_back(config_writes[config_writes.size()-1].settled_ps);
  windows_before.push_back(-1);
  repeat (2000) @(posedge clk_core);
  windows_to.push_back($realtime);
  wait_sent_and_received();

  // Verification again, under traffic, with the partner ignoring two
  // verifies and VERIFY_TIME lowered after the first
  reg_write(RegVerifyTime, 32'd8);
  mm_ignore_verifies[ConfigPort] = 2;
  config_traffic(templates, short_templates, 12, serial);
  repeat (500) @(posedge clk_core);
  verify_on_ps = $realtime;
  config_write(port_ctrl_word(1, 1, 0));
  inactive_from.push_back(config_writes[config_writes.size()-1].settled_ps);
  verify_starts(verify_on_ps, starts);
  while (starts.size() == 0) begin
    @(posedge clk_core);
    verify_starts(verify_on_ps, starts);
  end
  reg_write(RegVerifyTime, 32'd3);
  wait_verify_status(0, ConfigPort, 2, "pre_port_config: port 1 verified again");
  verify_starts(verify_on_ps, starts);
  check_count("pre_port_config: verifies after verification was enabled again", starts.size(), 3);
  if (starts.size() >= 3) begin
    if (starts[0] < config_writes[config_writes.size()-1].response_ps ||
        starts[0] > config_writes[config_writes.size()-1].settled_ps + LongestMpacketPs) begin
      tb_error($sformatf("pre_port_config: first verify at %.1f ns, verification enabled at %.1f ns",
                         starts[0] / 1000.0, config_writes[config_writes.size()-1].response_ps / 1000.0));
    end
    check_verify_gap("first and second verify", starts[1] - starts[0], 8);
    check_verify_gap("second and third verify", starts[2] - starts[1], 3);
    inactive_to.push_back(starts[2]);
  end else begin
    inactive_to.push_back(inactive_from[inactive_from.size()-1]);
  end
  wait_sent_and_received();

  expect_counter("pre_port_config: CNT_TX_FRAGMENTS of port 1", CounterTxFragments, ConfigPort,
                 count_mpackets(ConfigPort, MP_CONTINUE));

  // A write during a transmit reset of port 1, loaded after it
  mm_ignore_verifies[ConfigPort] = 0;
  config_traffic(templates, short_templates, 12, serial);
  repeat (2000) @(posedge clk_core);
  verifies_before = count_mpackets(ConfigPort, MP_VERIFY);
  fork
    reset_tx(ConfigPort, 100);
    begin
      while (!tx_reset_active[ConfigPort]) @(posedge clk_core);
      config_write(port_ctrl_word(1, 1, 2));
      if (!tx_reset_active[ConfigPort]) tb_error("pre_port_config: the write did not end inside the transmit reset");
    end
  join
  config_after_tx_reset(tx_reset_start_ps[ConfigPort], tx_reset_end_ps[ConfigPort]);
  inactive_from.push_back(tx_reset_start_ps[ConfigPort]);
  wait_verify_status(0, ConfigPort, 2, "pre_port_config: port 1 after its transmit reset");
  verify_starts(tx_reset_end_ps[ConfigPort], starts);
  check_count("pre_port_config: verifies after the transmit reset", count_mpackets(ConfigPort, MP_VERIFY) -
              verifies_before, 1);
  inactive_to.push_back(starts.size() != 0 ? starts[0] : tx_reset_end_ps[ConfigPort]);
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);
  scoreboard.finish();
  check_tx_reset_drops(ConfigPort);

  // Core reset: the registers return to their reset values, and the
  // transmit copies take them within 24 transmit cycles, which ends
  // preemption on the port
  reset_core(5);
  core_end_ps = core_reset_end_ps;
  begin
    config_write_t entry;
    bit [31:0] status;
    bit [31:0] value;
    entry.value = PortCtrlReset;
    entry.response_ps = core_reset_start_ps;
    entry.settled_ps = core_end_ps + ConfigCoreResetSettlePs;
    config_writes.push_back(entry);
    inactive_from.push_back(core_reset_start_ps);
    while ($realtime < core_end_ps + ConfigCoreResetSettlePs + StatusSettlePs) @(posedge clk_core);
    port_status(0, ConfigPort, status);
    if (status[5:3] != 0) begin
      tb_error($sformatf("pre_port_config: PORT_STATUS of port 1 reads %08h %.1f ns after the core reset",
                         status, ($realtime - core_end_ps) / 1000.0));
    end
    reg_read(RegPortCtrl + 20'(PortStride * ConfigPort), value);
    check_count("pre_port_config: PORT_CTRL of port 1 after the core reset", int'(value), int'(PortCtrlReset));
    reg_read(RegVerifyTime, value);
    check_count("pre_port_config: VERIFY_TIME after the core reset", int'(value), int'(VerifyTimeReset));
  end
  wait_init_done();
  preempt_vlans(model, 0);
  preempt_port(model, ConfigPort, 1, 1);
  model.ports[2].default_pcp = 3'd7;
  reg_write(RegVerifyTime, 32'd8);
  verifies_before = count_mpackets(ConfigPort, MP_VERIFY);
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  config_write(port_ctrl_word(1, 1, 1));
  wait_verify_status(0, ConfigPort, 2, "pre_port_config: port 1 after the core reset");
  verify_starts(core_end_ps, starts);
  check_count("pre_port_config: verifies after the core reset", count_mpackets(ConfigPort, MP_VERIFY) -
              verifies_before, 1);
  inactive_to.push_back(starts.size() != 0 ? starts[0] : core_end_ps);
  config_traffic(templates, short_templates, 8, serial);
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Every preemptable frame on the wire against the values it may have
  wire_frames(ConfigPort, frames);
  foreach (frames[f]) begin
    bit [31:0] values[$];
    bit fits = 0;
    bit preempt = 0;
    config_values_at(frames[f].start_ps[0], values);
    foreach (values[v]) begin
      preempt |= values[v][3];
      if (values[v][3] && cuts_follow(frames[f], int'(values[v][6:5]))) fits = 1;
    end
    checked++;
    if (frames[f].start_ps.size() > 1) cut++;
    if (!preempt) begin
      mismatched++;
      tb_error($sformatf("pre_port_config: SMD-S frame at %.1f ns, where PORT_CTRL of port 1 keeps preemption disabled",
                         frames[f].start_ps[0] / 1000.0));
    end else if (!fits) begin
      string sizes = "";
      foreach (frames[f].bytes[i]) sizes = {sizes, $sformatf(" %0d", frames[f].bytes[i])};
      mismatched++;
      tb_error($sformatf("pre_port_config: frame at %.1f ns cut into fragments of%s frame bytes, which no additional fragment size it may have allows (%0d values)",
                         frames[f].start_ps[0] / 1000.0, sizes, values.size()));
    end
  end

  // No preemptable frame starts while preemption cannot be active
  foreach (inactive_from[w]) begin
    int starts_inside = count_starts(frames, inactive_from[w], inactive_to[w]);
    if (starts_inside != 0) begin
      tb_error($sformatf("pre_port_config: %0d SMD-S frames from %.1f to %.1f ns, where preemption is not active",
                         starts_inside, inactive_from[w] / 1000.0, inactive_to[w] / 1000.0));
    end
  end

  // A lowered fragment size and preemption enabled again take effect
  foreach (windows_from[w]) begin
    int smallest = smallest_fragment(frames, windows_from[w], windows_to[w]);
    if (windows_before[w] < 0) begin
      if (count_starts(frames, windows_from[w], windows_to[w]) == 0) begin
        tb_error($sformatf("pre_port_config: no SMD-S frame from %.1f to %.1f ns after preemption was enabled",
                           windows_from[w] / 1000.0, windows_to[w] / 1000.0));
      end
      continue;
    end
    tb_note($sformatf("pre_port_config: from %.1f to %.1f ns, smallest fragment %0d frame bytes, %0d before the write",
                      windows_from[w] / 1000.0, windows_to[w] / 1000.0, smallest,
                      first_cut_bytes(windows_before[w])));
    if (smallest < 0 || smallest >= first_cut_bytes(windows_before[w])) begin
      tb_error($sformatf("pre_port_config: from %.1f to %.1f ns no fragment under %0d frame bytes, so the lowered additional fragment size did not take effect (smallest %0d)",
                         windows_from[w] / 1000.0, windows_to[w] / 1000.0, first_cut_bytes(windows_before[w]),
                         smallest));
    end
  end
  tb_note($sformatf("pre_port_config: %0d preemptable frames on port 1, %0d cut, %0d against the configuration, %0d writes of PORT_CTRL",
                    checked, cut, mismatched, config_writes.size()));
  if (cut == 0) tb_error("pre_port_config: cover: no frame was cut");
  expect_counter("pre_port_config: CNT_TX_FRAGMENTS of port 1 after the core reset", CounterTxFragments,
                 ConfigPort, count_mpackets(ConfigPort, MP_CONTINUE, core_end_ps));
  finish_partners(8'b0000_0010);
  counter_not_predicted(CounterDropTxReset, ConfigPort, "the test compares it before the core reset with the copies its transmit reset cost");
  check_end_counters();
endtask

// Transmit enable under load. Port 1 has a merge sublayer partner and gets
// preemptable class 0 frames from port 0 and express class 7 frames from
// port 2, ports 4 and 5 get mixed frames from ports 3 and 7. PORT_CTRL bit
// 1 of each falls and rises three times, one port at a time. Port 1 falls
// about 200 bytes into the first fragment of a preemptable frame, with
// express frames sent to it at once. No frame may be lost, no start
// character may follow the bound after a write of 0 before the write of 1,
// and the fragment on the wire is cut no later than the first point allowed
// after the bound, and its rest waits for the write of 1.
localparam int TxEnablePorts[3] = '{1, 4, 5};
localparam int TxEnableRounds = 3;
localparam int TxEnableCutPort = 1;
localparam int TxEnableCutDelayCycles = 50;
// The bound is the 16th transmit edge after the write. One more edge is
// allowed for a start on lane 4 and for the phase of the first edge.
localparam int TxEnableBoundEdges = 17;
localparam real TxEnableStopPs = 1_500_000.0;

typedef struct {
  int port;
  real low_ps;
  real high_ps;
} tx_stop_t;

function automatic bit [31:0] port_ctrl_with(int port, bit tx_enable);
  bf_ref_port settings = model.ports[port];
  return {25'd0, 2'(settings.add_frag_size), settings.verify_enable, settings.preempt_enable,
          settings.ct_enable, tx_enable, settings.rx_enable};
endfunction

task automatic tx_enable_write(int port, bit value, output real placed_ps);
  reg_write(RegPortCtrl + 20'(PortStride * port), port_ctrl_with(port, value));
  placed_ps = bvalid_first_ps;
endtask

// Starts of frames and fragments on a port's wire, verify and respond
// left out because the stop does not hold them back
function automatic void tx_starts(int port, ref real starts[$]);
  starts.delete();
  if (mm_enable[port]) begin
    foreach (mm_seen[port][i]) begin
      if (mm_seen[port][i].kind == MP_VERIFY || mm_seen[port][i].kind == MP_RESPOND) continue;
      starts.push_back(mm_seen[port][i].start_ps);
    end
  end else begin
    foreach (scoreboard.results[i]) begin
      if (scoreboard.results[i].seen.port == port) starts.push_back(scoreboard.results[i].seen.start_ps);
    end
  end
endfunction

task automatic test_pre_tx_enable();
  tx_stop_t stops[$];
  bf_wire_frame frames[$];
  real starts[$];
  real period_ps = XgmiiPeriodPs * (1.0 + 100.0e-6);
  int marker = 0;
  int violations = 0;
  int cut_in_stop = 0;
  int express_after = 0;
  int checked_cuts = 0;
  watchdog_cycles = 2_000_000;
  sched_preempt_setup(TxEnableCutPort, 8'b0000_0000, 3'd7);

  // Background load on the three ports
  for (int i = 0; i < 28; i++) begin
    bf_frame frame = build_frame(station(1), station(0, 1), 1000 + $urandom_range(518), 100, 3'd0,
                                 16'h8100, marker++);
    frame.idle_before = 150;
    send(0, frame);
  end
  for (int i = 0; i < 10; i++) begin
    bf_frame frame = build_frame(station(1), station(2, 1), 64 + $urandom_range(236), 100, 3'd7,
                                 16'h8100, marker++);
    frame.idle_before = 3000;
    send(2, frame);
  end
  for (int i = 0; i < 45; i++) begin
    send(3, build_frame(station(4), station(3, 1), 64 + $urandom_range(1454), 100, 3'($urandom_range(7)),
                        16'h8100, marker++));
    send(7, build_frame(station(5), station(7, 1), 64 + $urandom_range(1454), 100, 3'($urandom_range(7)),
                        16'h8100, marker++));
  end
  repeat (1000) @(posedge clk_core);

  // One port stopped at a time
  for (int round = 0; round < TxEnableRounds; round++) begin
    foreach (TxEnablePorts[k]) begin
      tx_stop_t stop;
      int port = TxEnablePorts[k];
      stop.port = port;
      if (port == TxEnableCutPort) begin
        bit fresh = 0;
        for (int waited = 0; waited < 200_000 && !fresh; waited++) begin
          bit in_fragment = mm_rx_in_fragment[port];
          @(posedge clk_core);
          fresh = !in_fragment && mm_rx_in_fragment[port] && !mm_rx_open[port];
        end
        if (!fresh) tb_error("pre_tx_enable: no SMD-S fragment began on port 1 to stop");
        repeat (TxEnableCutDelayCycles) @(posedge clk_core);
      end
      tx_enable_write(port, 0, stop.low_ps);
      if (port == TxEnableCutPort) begin
        for (int e = 0; e < 2; e++) begin
          send(2, build_frame(station(1), station(2, 2), 64 + 100 * e + 50 * round, 100, 3'd7, 16'h8100,
                              marker++));
        end
      end
      repeat (int'((TxEnableStopPs + 1000.0 * $urandom_range(1000)) / CorePeriodPs)) @(posedge clk_core);
      tx_enable_write(port, 1, stop.high_ps);
      stops.push_back(stop);
      repeat (200 + $urandom_range(300)) @(posedge clk_core);
    end
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // No start between the bound and the write of 1
  foreach (stops[s]) begin
    real bound_ps = stops[s].low_ps + TxEnableBoundEdges * period_ps;
    tx_starts(stops[s].port, starts);
    foreach (starts[i]) begin
      if (starts[i] >= bound_ps && starts[i] < stops[s].high_ps) begin
        violations++;
        tb_error($sformatf("pre_tx_enable: port %0d started a frame at %.1f ns, stopped from %.1f ns (write %.1f ns) to the write of 1 at %.1f ns",
                           stops[s].port, starts[i] / 1000.0, bound_ps / 1000.0, stops[s].low_ps / 1000.0,
                           stops[s].high_ps / 1000.0));
      end
    end
  end

  // Preemptable fragments on the wire of port 1 from each write of 0 to its
  // bound. A cut at or after the first point the write allows, with nothing
  // but verify or respond on the wire until the write of 1, is the stop's.
  wire_frames(TxEnableCutPort, frames);
  foreach (stops[s]) begin
    real bound_ps = stops[s].low_ps + TxEnableBoundEdges * period_ps;
    real late_ps = bound_ps + sched_latency.hold_to_cut_ps[1] - HoldSeenPs[1];
    int on_wire = 0;
    if (stops[s].port != TxEnableCutPort) continue;
    foreach (frames[f]) begin
      foreach (frames[f].start_ps[i]) begin
        bit last = i == frames[f].start_ps.size() - 1;
        int frame_bytes = frames[f].complete ? frames[f].frame_bytes : 1 << 20;
        int offset = frames[f].offset[i];
        int cut;
        int low;
        int high;
        if (frames[f].start_ps[i] >= bound_ps || frames[f].end_ps[i] <= stops[s].low_ps) continue;
        cut = last ? -1 : offset + frames[f].bytes[i];
        low = first_cut_from(bytes_out(stops[s].low_ps, frames[f].start_ps[i], offset), offset, frame_bytes, 0);
        high = first_cut_from(bytes_out(late_ps, frames[f].start_ps[i], offset), offset, frame_bytes, 0);
        on_wire++;
        checked_cuts++;
        tb_note($sformatf("pre_tx_enable: stop at %.1f ns, fragment from %.1f to %.1f ns at byte %0d of a %0d-byte frame, %0d bytes out at the write, cut at %0d, allowed %0d to %0d (-1 is none), next fragment at %.1f ns, write of 1 at %.1f ns",
                          stops[s].low_ps / 1000.0, frames[f].start_ps[i] / 1000.0, frames[f].end_ps[i] / 1000.0,
                          offset, frames[f].frame_bytes, bytes_out(stops[s].low_ps, frames[f].start_ps[i], offset),
                          cut, low, high, last ? -1.0 : frames[f].start_ps[i+1] / 1000.0,
                          stops[s].high_ps / 1000.0));
        if (high >= 0 && (cut < 0 || cut > high)) begin
          tb_error($sformatf("pre_tx_enable: frame of %0d bytes on port 1 cut at %0d (-1 is none), the stop from %.1f ns allows no later than %0d",
                             frames[f].frame_bytes, cut, stops[s].low_ps / 1000.0, high));
        end
        if (cut >= 0 && !cut_allowed(cut, offset, frame_bytes, 0)) begin
          tb_error($sformatf("pre_tx_enable: frame of %0d bytes on port 1 cut at %0d, not a point the cut rule allows",
                             frames[f].frame_bytes, cut));
        end
        if (cut >= 0 && low >= 0 && cut >= low && frames[f].start_ps[i+1] >= stops[s].high_ps) begin
          bit quiet = 1;
          foreach (mm_seen[TxEnableCutPort][m]) begin
            mpacket_t packet = mm_seen[TxEnableCutPort][m];
            if (packet.kind == MP_VERIFY || packet.kind == MP_RESPOND) continue;
            if (packet.start_ps > frames[f].end_ps[i] && packet.start_ps < stops[s].high_ps) quiet = 0;
          end
          if (quiet) cut_in_stop++;
        end
      end
    end
    if (on_wire == 0) begin
      tb_error($sformatf("pre_tx_enable: stimulus missed, no preemptable fragment on port 1 at the stop written at %.1f ns",
                         stops[s].low_ps / 1000.0));
    end
    foreach (mm_seen[TxEnableCutPort][i]) begin
      mpacket_t packet = mm_seen[TxEnableCutPort][i];
      if (packet.kind == MP_EXPRESS && packet.start_ps >= stops[s].high_ps &&
          packet.start_ps < stops[s].high_ps + 2_000_000.0) begin
        express_after++;
      end
    end
  end
  tb_note($sformatf("pre_tx_enable: %0d stops, %0d starts inside one, %0d fragments on the wire at a stop of port 1, %0d cut and continued after the write of 1, %0d express frames within 2 us after it",
                    stops.size(), violations, checked_cuts, cut_in_stop, express_after));
  if (cut_in_stop == 0) tb_error("pre_tx_enable: cover: no preemptable frame was cut by a stop and continued after it");
  if (express_after == 0) tb_error("pre_tx_enable: cover: no express frame started after a stop of port 1");
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

`BF_TEST(pre_port_config)
`BF_TEST(pre_tx_enable)
