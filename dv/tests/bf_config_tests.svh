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

// Partial write strobes in every register window

typedef enum int {
  WstrbPlain,
  WstrbCqf,
  WstrbIdleSlope
} wstrb_rule_e;

typedef enum int {
  AnswerOkay,
  AnswerErr,
  AnswerEither
} wstrb_answer_e;

// One read-write register as its table gives it. Bits outside fields are
// refused unless ignore_outside is set, and a field value outside low to
// high is refused, where range_open says that the table leaves open whether
// the write or the later command refuses it. held_bits stay 0 in every
// value the test writes.
typedef struct {
  string name;
  bit [19:0] address;
  bit [31:0] fields;
  bit ignore_outside;
  bit whole_word;
  longint low;
  longint high;
  bit range_open;
  wstrb_rule_e rule;
  int index;
  bit [31:0] held_bits;
  bit has_low_word;
  bit [19:0] low_word;
} wstrb_reg_t;

localparam bit [1:0] RespOkay = 2'b00;
localparam bit [1:0] RespSlverr = 2'b10;
localparam int WstrbSlopeLimit = 49_152;
localparam int ParseContexts = 17;
// GCL_ENTRIES of the top-level build
localparam int WstrbListEntries = 256;

localparam bit [19:0] RegSnapshot = 20'h2_0008;
localparam bit [19:0] RegSnapNsLow = 20'h2_0010;
localparam bit [19:0] RegSnapNsHigh = 20'h2_0014;
localparam bit [19:0] RegSnapFrac = 20'h2_0018;
localparam bit [19:0] RegParseHwmClear = 20'h3_0000;
localparam bit [19:0] RegParseRecHwm = 20'h3_0100;
localparam bit [19:0] RegSgateWindow = 20'h5_1000;
localparam bit [19:0] RegSchedPort = 20'h9_0000;

wstrb_reg_t wstrb_registers[$];
bit [31:0] wstrb_slopes[8];
string wstrb_failed[$];
int wstrb_writes = 0;
int wstrb_refusals = 0;

function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
  return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
endfunction

function automatic void wstrb_add(string name, bit [19:0] address, bit [31:0] fields, bit ignore_outside = 0,
                                  longint low = 0, longint high = -1);
  wstrb_reg_t register;
  register.name = name;
  register.address = address;
  register.fields = fields;
  register.ignore_outside = ignore_outside;
  register.whole_word = 0;
  register.low = low;
  register.high = high < 0 ? longint'(fields) : high;
  register.range_open = 0;
  register.rule = WstrbPlain;
  register.index = 0;
  register.held_bits = 0;
  register.has_low_word = 0;
  register.low_word = 0;
  wstrb_registers.push_back(register);
endfunction

function automatic void wstrb_last_low_word(bit [19:0] address);
  wstrb_registers[wstrb_registers.size()-1].has_low_word = 1;
  wstrb_registers[wstrb_registers.size()-1].low_word = address;
endfunction

// Outcome of one write from the register's table. after is the value the
// register holds if the write is accepted.
function automatic wstrb_answer_e wstrb_outcome(wstrb_reg_t register, bit [31:0] stored, bit [31:0] data,
                                                bit [3:0] strobe, output bit [31:0] after);
  bit [31:0] merged = (stored & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
  bit [31:0] value = merged & register.fields;
  longint field_value = longint'(value);
  after = value;
  if (register.whole_word && strobe != 4'hF) return AnswerErr;
  if (!register.ignore_outside && (merged & ~register.fields) != 0) return AnswerErr;
  if (register.rule == WstrbCqf && value[0] && value[6:4] == value[10:8]) return AnswerErr;
  if (register.rule == WstrbIdleSlope) begin
    longint sum = field_value;
    foreach (wstrb_slopes[c]) if (c != register.index) sum += longint'(wstrb_slopes[c]);
    if (sum > WstrbSlopeLimit) return AnswerErr;
  end
  if (field_value < register.low || field_value > register.high) begin
    return register.range_open ? AnswerEither : AnswerErr;
  end
  return AnswerOkay;
endfunction

function automatic bit [31:0] wstrb_legal(wstrb_reg_t register);
  longint high = register.high;
  longint span;
  bit [31:0] value;
  if (register.rule == WstrbIdleSlope) begin
    high = WstrbSlopeLimit;
    foreach (wstrb_slopes[c]) if (c != register.index) high -= longint'(wstrb_slopes[c]);
  end
  span = high - register.low + 1;
  value = 32'(register.low + longint'({$urandom, $urandom} % 64'(span)));
  if (register.rule == WstrbCqf && value[0] && value[6:4] == value[10:8]) value[10:8] = value[6:4] + 3'd1;
  if (register.ignore_outside) value |= $urandom & ~register.fields;
  return value & ~register.held_bits;
endfunction

function automatic string wstrb_answer_name(bit [1:0] response);
  return response == RespOkay ? "OKAY" : response == RespSlverr ? "SLVERR" : $sformatf("response %0d", response);
endfunction

// The time window returns a captured high word after a read of its low
// word, so a high word is read right after its own low word
task automatic wstrb_read(wstrb_reg_t register, output bit [31:0] value);
  bit [31:0] unused;
  bit [1:0] response;
  if (register.has_low_word) begin
    u_axil.read(register.low_word, unused, response);
    if (response != RespOkay) tb_error($sformatf("csr_wstrb: read of %05h answered %0d", register.low_word, response));
  end
  u_axil.read(register.address, value, response);
  if (response != RespOkay) tb_error($sformatf("csr_wstrb: read of %s answered %0d", register.name, response));
endtask

function automatic void wstrb_fail(string name, string message);
  bit listed = 0;
  foreach (wstrb_failed[i]) if (wstrb_failed[i] == name) listed = 1;
  if (!listed) wstrb_failed.push_back(name);
  tb_note({"csr_wstrb: MISMATCH ", message});
  tb_error({"csr_wstrb: ", message});
endfunction

// One write and the read after it. stored follows the table, and good is
// cleared when the register answered otherwise.
task automatic wstrb_check(wstrb_reg_t register, ref bit [31:0] stored, input bit [31:0] data,
                           bit [3:0] strobe, output bit good);
  bit [31:0] after;
  bit [31:0] seen;
  bit [1:0] response;
  bit [31:0] unused;
  wstrb_answer_e answer = wstrb_outcome(register, stored, data, strobe, after);
  u_axil.access(1, register.address, data, 0, unused, response, strobe);
  wstrb_writes++;
  wstrb_refusals += answer == AnswerErr;
  wstrb_read(register, seen);
  case (answer)
    AnswerOkay: good = response == RespOkay && seen == after;
    AnswerErr: good = response == RespSlverr && seen == stored;
    default: good = (response == RespOkay && seen == after) || (response == RespSlverr && seen == stored);
  endcase
  if (!good) begin
    string expected;
    case (answer)
      AnswerOkay: expected = $sformatf("OKAY and %08h", after);
      AnswerErr: expected = $sformatf("SLVERR and %08h", stored);
      default: expected = $sformatf("OKAY and %08h or SLVERR and %08h", after, stored);
    endcase
    wstrb_fail(register.name, $sformatf("%s (%05h) holding %08h, write of %08h with wstrb %h answered %s and reads %08h, expected %s",
                                        register.name, register.address, stored, data, strobe,
                                        wstrb_answer_name(response), seen, expected));
    return;
  end
  if (answer == AnswerOkay || (answer == AnswerEither && response == RespOkay)) stored = after;
  if (answer == AnswerEither) begin
    tb_note($sformatf("csr_wstrb: %s took %08h with wstrb %h as %s, which its table leaves open", register.name,
                      data, strobe, wstrb_answer_name(response)));
  end
endtask

// A legal value with full strobes, then each strobe pattern with a random
// word and with a random field value, and the value found first written back
localparam bit [3:0] WstrbPatterns[12] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'hC, 4'h3, 4'h0, 4'h6, 4'h9, 4'hE, 4'h7,
                                           4'hF};

// A reset value outside the range of the table (SGATE_ADMIN_LENGTH) may be
// refused when written back
task automatic restore_register(wstrb_reg_t register, bit [31:0] value);
  bit [31:0] unused;
  bit [1:0] response;
  u_axil.access(1, register.address, value & ~register.held_bits, 0, unused, response);
  if (response != RespOkay && !register.range_open) begin
    tb_error($sformatf("csr_wstrb: writing back %08h to %s answered %0d", value, register.name, response));
  end
endtask

task automatic wstrb_register(wstrb_reg_t register);
  bit [31:0] found;
  bit [31:0] stored;
  bit good;
  wstrb_read(register, found);
  stored = found;
  wstrb_check(register, stored, wstrb_legal(register), 4'hF, good);
  foreach (WstrbPatterns[k]) begin
    for (int variant = 0; variant < 2; variant++) begin
      bit [31:0] data;
      data = (variant == 0 ? $urandom : $urandom & register.fields) & ~register.held_bits;
      wstrb_check(register, stored, data, WstrbPatterns[k], good);

      // Start again from a known value after a mismatch
      if (!good) begin
        wstrb_read(register, stored);
        wstrb_check(register, stored, wstrb_legal(register), 4'hF, good);
      end
    end
  end
  restore_register(register, found);
  if (register.rule == WstrbIdleSlope) wstrb_slopes[register.index] = found;
endtask

// The three cases of the rule as first found
task automatic wstrb_case(wstrb_reg_t register, bit [31:0] first, bit [31:0] data, bit [3:0] strobe,
                          bit [31:0] expected);
  bit [31:0] stored;
  bit [31:0] after;
  bit [31:0] found;
  bit good;
  void'(wstrb_outcome(register, first, data, strobe, after));
  if (after != expected) begin
    tb_error($sformatf("csr_wstrb: the testbench merge of %08h into %08h with wstrb %h gives %08h, not %08h",
                       data, first, strobe, after, expected));
  end
  wstrb_read(register, found);
  stored = found;
  wstrb_check(register, stored, first, 4'hF, good);
  wstrb_check(register, stored, data, strobe, good);
  tb_note($sformatf("csr_wstrb: case %s = %08h, then %08h with wstrb %h, expected %08h, %s", register.name, first,
                    data, strobe, expected, good ? "passed" : "failed"));
  restore_register(register, found);
endtask

// Register list, with the gates, ports and indices drawn from the seed
function automatic void wstrb_build_list(int port, int gate, int time_port, int table_word, int destination,
                                int class_index, int sched_port, int slope_class, int edit_port);
  bit [19:0] global_port = 20'(PortStride * port);
  bit [19:0] sgate = RegSgateWindow + 20'('h40 * gate);
  bit [19:0] sched = RegSchedPort + 20'('h100 * sched_port);
  bit [19:0] queue = 20'h8_0000 + 20'('h100 * destination);
  wstrb_registers.delete();

  // Global window
  wstrb_add("SCRATCH", 20'h0_0008, 32'hFFFF_FFFF, 1);
  wstrb_add("RTAG_ETHERTYPE", 20'h0_000C, 32'h0000_FFFF, 1);
  wstrb_add("HOST_PVID", 20'h0_0014, 32'h0000_0FFF, 1);
  wstrb_add("IRQ_MASK", 20'h0_0024, 32'h0000_01FF, 1);
  wstrb_add($sformatf("TABLE_DATA[%0d]", table_word), RegTableData + 20'(4 * table_word), 32'hFFFF_FFFF, 1);
  wstrb_add("TABLE_CMD", RegTableCmd, 32'h011F_FFFF, 1);
  wstrb_registers[wstrb_registers.size()-1].whole_word = 1;
  wstrb_registers[wstrb_registers.size()-1].held_bits = 32'h8000_0000;
  wstrb_add($sformatf("PORT_CTRL[%0d]", port), RegPortCtrl + global_port, 32'h0000_077F, 1);
  wstrb_registers[wstrb_registers.size()-1].held_bits = 32'h0000_0018;
  wstrb_add($sformatf("PORT_MAX_FRAME[%0d]", port), RegPortMaxFrame + global_port, 32'h0000_0FFF, 0, 64, 2000);
  wstrb_add($sformatf("PORT_EXPRESS[%0d]", port), RegPortExpress + global_port, 32'h0000_00FF, 1);
  wstrb_add($sformatf("PORT_VLAN[%0d]", port), RegPortVlan + global_port, 32'h0007_0FFF, 1);

  // MAC
  wstrb_add("VERIFY_TIME", 20'h1_0804, 32'h000F_FFFF, 0, 1);
  wstrb_registers[wstrb_registers.size()-1].whole_word = 1;

  // Time
  wstrb_add("INC_FRAC", 20'h2_0020, 32'hFFFF_FFFF);
  wstrb_add("INC_NS", 20'h2_0024, 32'h0000_000F);
  wstrb_add("STEP_LO", 20'h2_0028, 32'hFFFF_FFFF);
  wstrb_add("STEP_HI", 20'h2_002C, 32'hFFFF_FFFF);
  wstrb_last_low_word(20'h2_0028);
  wstrb_add("SET_FRAC", 20'h2_0030, 32'hFFFF_FFFF);
  wstrb_add("SET_NS_LO", 20'h2_0034, 32'hFFFF_FFFF);
  wstrb_add("SET_NS_HI", 20'h2_0038, 32'hFFFF_FFFF);
  wstrb_last_low_word(20'h2_0034);
  wstrb_add("RX_CAPTURE_DELAY", 20'h2_0040, 32'h0000_00FF);
  wstrb_add("TX_CAPTURE_DELAY", 20'h2_0044, 32'h0000_00FF);
  wstrb_add("PPS_WIDTH", 20'h2_0064, 32'hFFFF_FFFF);
  wstrb_add("PPS_PERIOD", 20'h2_0068, 32'hFFFF_FFFF);
  wstrb_add("PPS_CONTROL", 20'h2_0060, 32'h0000_0001);
  wstrb_add("time IRQ_MASK", 20'h2_0084, 32'h0000_0007);
  wstrb_add($sformatf("RX_LATENCY[%0d]", time_port), 20'h2_0100 + 20'(8 * time_port), 32'hFFFF_FFFF);
  wstrb_add($sformatf("TX_LATENCY[%0d]", time_port), 20'h2_0104 + 20'(8 * time_port), 32'hFFFF_FFFF);

  // VLAN and MAC tables
  wstrb_add("FDB_AGE_INTERVAL", 20'h4_0000, 32'hFFFF_FFFF);

  // Stream gates. The change bit of SGATE_CTRL has its own check.
  wstrb_add($sformatf("SGATE_CTRL[%0d]", gate), sgate, 32'h0000_0107, 1);
  wstrb_registers[wstrb_registers.size()-1].held_bits = 32'h8000_0000;
  wstrb_add($sformatf("SGATE_ADMIN_BASE_LO[%0d]", gate), sgate + 20'h08, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SGATE_ADMIN_BASE_HI[%0d]", gate), sgate + 20'h0C, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SGATE_ADMIN_CYCLE[%0d]", gate), sgate + 20'h10, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SGATE_ADMIN_EXTENSION[%0d]", gate), sgate + 20'h14, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SGATE_ADMIN_LENGTH[%0d]", gate), sgate + 20'h18, 32'h0000_001F, 1, 1, 16);
  wstrb_registers[wstrb_registers.size()-1].range_open = 1;

  // FRER
  wstrb_add("FRER_HISTORY_LENGTH", 20'h6_0004, 32'h0000_003F, 0, 1, 32);
  wstrb_add("FRER_RESET_TIMEOUT", 20'h6_0008, 32'h0007_FFFF);
  wstrb_add("FRER_SCAN_INTERVAL", 20'h6_000C, 32'h0000_FFFF, 0, 16);
  wstrb_add("FRER_LATENT_TEST_PERIOD", 20'h6_0010, 32'h00FF_FFFF);
  wstrb_add("FRER_LATENT_RESET_PERIOD", 20'h6_0014, 32'h00FF_FFFF);
  wstrb_add("FRER_LATENT_PATHS", 20'h6_0018, 32'h0000_000F, 0, 1, 8);
  wstrb_add("FRER_LATENT_DIFFERENCE", 20'h6_001C, 32'h0000_7FFF);
  wstrb_add("FRER_IRQ_MASK", 20'h6_0024, 32'h0000_0001);

  // Buffer
  wstrb_add("CT_START_CELLS", RegCtStartCells, 32'h0000_0007, 0, 1, 4);

  // Queues and admission
  wstrb_add($sformatf("QM_CLASS_MIN[%0d][%0d]", destination, class_index), queue + 20'(4 * class_index),
            32'h0000_FFFF);
  wstrb_add($sformatf("QM_CLASS_MAX[%0d][%0d]", destination, class_index), queue + 20'h20 + 20'(4 * class_index),
            32'h0000_FFFF);
  wstrb_add($sformatf("QM_PORT_MAX[%0d]", destination), queue + 20'h40, 32'h0000_FFFF);
  wstrb_add("QM_SHARED_SIZE", 20'h8_0900, 32'h0000_FFFF);

  // Scheduler
  wstrb_add($sformatf("SCHED_CLASS_MAP[%0d]", sched_port), sched, 32'h00FF_FFFF);
  wstrb_add($sformatf("SCHED_ADMIN_BASE_LO[%0d]", sched_port), sched + 20'h08, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SCHED_ADMIN_BASE_HI[%0d]", sched_port), sched + 20'h0C, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SCHED_ADMIN_CYCLE[%0d]", sched_port), sched + 20'h10, 32'hFFFF_FFFF, 0, 128);
  wstrb_add($sformatf("SCHED_ADMIN_EXTENSION[%0d]", sched_port), sched + 20'h14, 32'hFFFF_FFFF);
  wstrb_add($sformatf("SCHED_ADMIN_LENGTH[%0d]", sched_port), sched + 20'h18, 32'h0000_01FF, 0, 1,
            WstrbListEntries);
  wstrb_add($sformatf("SCHED_HOLD_ADVANCE[%0d]", sched_port), sched + 20'h40, 32'h0000_FFFF);
  wstrb_add($sformatf("SCHED_RELEASE_ADVANCE[%0d]", sched_port), sched + 20'h44, 32'h0000_FFFF);
  wstrb_add($sformatf("SCHED_CQF[%0d]", sched_port), sched + 20'h48, 32'h0000_0771);
  wstrb_registers[wstrb_registers.size()-1].rule = WstrbCqf;
  wstrb_add($sformatf("SCHED_IDLE_SLOPE[%0d][%0d]", sched_port, slope_class), sched + 20'h60 + 20'(4 * slope_class),
            32'h0001_FFFF);
  wstrb_registers[wstrb_registers.size()-1].rule = WstrbIdleSlope;
  wstrb_registers[wstrb_registers.size()-1].index = slope_class;
  wstrb_add("SCHED_SR_CLASS_A_INTERVAL", 20'h9_0800, 32'hFFFF_FFFF);
  wstrb_add("SCHED_SR_CLASS_B_INTERVAL", 20'h9_0804, 32'hFFFF_FFFF);

  // Egress edit
  wstrb_add($sformatf("PCP_REMAP[%0d]", edit_port), RegPcpRemap + 20'(4 * edit_port), 32'h00FF_FFFF);
endfunction

function automatic wstrb_reg_t wstrb_find(string name);
  foreach (wstrb_registers[i]) if (wstrb_registers[i].name == name) return wstrb_registers[i];
  tb_error($sformatf("csr_wstrb: no register %s in the list", name));
  return wstrb_registers[0];
endfunction

task automatic wstrb_read_hwm(ref bit [31:0] marks[ParseContexts]);
  for (int c = 0; c < ParseContexts; c++) reg_read(RegParseRecHwm + 20'(4 * c), marks[c]);
endtask

// PARSE_HWM_CLEAR and HIGH_WATER after a frame has raised both marks. The
// clear acts only when byte 0 with bit 0 is strobed. HIGH_WATER restarts on
// a write of any value that strobes at least one byte.
task automatic wstrb_marks();
  bf_frame templates[$];
  bit [3:0] patterns[$] = '{4'h0, 4'h2, 4'h4, 4'h8, 4'hE, 4'hF, 4'h1, 4'h3, 4'hC, 4'h9};
  load_frames("len64.pcap", templates);
  foreach (patterns[k]) begin
    bit [31:0] previous[ParseContexts];
    bit [31:0] marks[ParseContexts];
    bit [31:0] high_water;
    bit [31:0] raised_water;
    bit [31:0] in_use;
    bit [31:0] unused;
    bit [1:0] response;
    bit raised = 0;
    bit [3:0] strobe = patterns[k];
    bit [31:0] clear_data = strobe == 4'hF ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;

    send(0, frame_from(templates[0], 48'hFFFF_FFFF_FFFF, station(0)));
    wait_sent_and_received();
    repeat (50) @(posedge clk_core);
    wstrb_read_hwm(previous);
    foreach (previous[c]) raised |= previous[c] != 0;
    reg_read(RegHighWater, high_water);
    raised_water = high_water;
    if (!raised) tb_error("csr_wstrb: no PARSE_REC_HWM above 0 after a frame, so the clear cannot be seen");
    if (high_water == 0) tb_error("csr_wstrb: HIGH_WATER is 0 after a frame, so its restart cannot be seen");

    // Parser high-water clear
    u_axil.access(1, RegParseHwmClear, clear_data, 0, unused, response, strobe);
    if (response != RespOkay) begin
      wstrb_fail("PARSE_HWM_CLEAR", $sformatf("PARSE_HWM_CLEAR write of %08h with wstrb %h answered %s", clear_data,
                                                 strobe, wstrb_answer_name(response)));
    end
    repeat (10) @(posedge clk_core);
    wstrb_read_hwm(marks);
    foreach (marks[c]) begin
      bit [31:0] expected = strobe[0] && clear_data[0] ? 32'd0 : previous[c];
      if (marks[c] != expected) begin
        wstrb_fail("PARSE_HWM_CLEAR", $sformatf("PARSE_REC_HWM[%0d] reads %0d after a write of %08h with wstrb %h to PARSE_HWM_CLEAR, expected %0d",
                                                c, marks[c], clear_data, strobe, expected));
      end
    end
    reg_read(RegParseHwmClear, unused);
    if (unused != 0) wstrb_fail("PARSE_HWM_CLEAR", $sformatf("PARSE_HWM_CLEAR reads %08h", unused));

    // Cell high water, with the buffer idle
    u_axil.access(1, RegHighWater, $urandom, 0, unused, response, strobe);
    repeat (4) @(posedge clk_core);
    reg_read(RegCellsInUse, in_use);
    reg_read(RegHighWater, high_water);
    if (in_use != 0) tb_error($sformatf("csr_wstrb: CELLS_IN_USE is %0d with no frame in flight", in_use));
    if (strobe == 4'h0) begin
      if (response != RespOkay || high_water != raised_water) begin
        wstrb_fail("HIGH_WATER", $sformatf("HIGH_WATER write with wstrb 0 answered %s and reads %0d, expected OKAY and %0d kept",
                                           wstrb_answer_name(response), high_water, raised_water));
      end
    end else if (response != RespOkay || high_water != in_use) begin
      wstrb_fail("HIGH_WATER", $sformatf("HIGH_WATER write with wstrb %h answered %s and reads %0d, expected OKAY and CELLS_IN_USE (%0d)",
                                         strobe, wstrb_answer_name(response), high_water, in_use));
    end
  end
  tb_note($sformatf("csr_wstrb: PARSE_HWM_CLEAR and HIGH_WATER checked after %0d frames", patterns.size()));
endtask

// Bit 31 of SGATE_CTRL asks for a configuration change, which the cycle
// time below 160 ns refuses, so an executed command shows as bit 4 of
// SGATE_STATUS without leaving a change pending. Writing 1 to bit 4 clears
// it again.
localparam int SgateSettleCycles = 2000;

task automatic wstrb_sgate_status(int gate, string what, bit expected);
  bit [31:0] status;
  repeat (SgateSettleCycles) @(posedge clk_core);
  reg_read(RegSgateWindow + 20'('h40 * gate) + 20'h04, status);
  if (status[4] != expected || status[3]) begin
    wstrb_fail($sformatf("SGATE_STATUS[%0d]", gate), $sformatf("SGATE_STATUS[%0d] reads %08h after %s, expected bit 4 %0d and no change pending",
                                                            gate, status, what, expected));
  end
endtask

// Each write starts from bit 4 of SGATE_STATUS as the check needs, set by
// a full-word change command or cleared by a full-word clear
task automatic wstrb_sgate_prepare(int gate, bit error_set);
  bit [19:0] sgate = RegSgateWindow + 20'('h40 * gate);
  if (error_set) reg_write(sgate, 32'h8000_0000);
  else reg_write(sgate + 20'h04, 32'h0000_0016);
  wstrb_sgate_status(gate, error_set ? "a change with wstrb F" : "a clear with wstrb F", error_set);
endtask

task automatic wstrb_sgate_commands(int gate);
  bit [19:0] sgate = RegSgateWindow + 20'('h40 * gate);
  bit [3:0] unstrobed_change[$] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h3, 4'h7};
  bit [3:0] unstrobed_clear[$] = '{4'h0, 4'h2, 4'h4, 4'h8, 4'hE};
  bit [31:0] unused;
  bit [1:0] response;
  reg_write(sgate + 20'h10, 32'd100);
  reg_write(sgate + 20'h18, 32'd1);

  // Change bit not strobed, then strobed
  foreach (unstrobed_change[k]) begin
    wstrb_sgate_prepare(gate, 0);
    u_axil.access(1, sgate, 32'h8000_0000, 0, unused, response, unstrobed_change[k]);
    if (response != RespOkay) begin
      wstrb_fail($sformatf("SGATE_CTRL[%0d]", gate), $sformatf("SGATE_CTRL[%0d] write of 80000000 with wstrb %h answered %s",
                                                            gate, unstrobed_change[k], wstrb_answer_name(response)));
    end
    wstrb_sgate_status(gate, $sformatf("a write of 80000000 to SGATE_CTRL with wstrb %h", unstrobed_change[k]), 0);
  end
  wstrb_sgate_prepare(gate, 0);
  u_axil.access(1, sgate, 32'h8000_0000, 0, unused, response, 4'h8);
  wstrb_sgate_status(gate, "a write of 80000000 to SGATE_CTRL with wstrb 8", 1);

  // Clear bit not strobed, or written as 0, then strobed
  foreach (unstrobed_clear[k]) begin
    wstrb_sgate_prepare(gate, 1);
    u_axil.access(1, sgate + 20'h04, 32'hFFFF_FFFF, 0, unused, response, unstrobed_clear[k]);
    wstrb_sgate_status(gate, $sformatf("a write of FFFFFFFF with wstrb %h", unstrobed_clear[k]), 1);
  end
  wstrb_sgate_prepare(gate, 1);
  u_axil.access(1, sgate + 20'h04, 32'hFFFF_FFEF, 0, unused, response, 4'hF);
  wstrb_sgate_status(gate, "a write of FFFFFFEF with wstrb F", 1);
  wstrb_sgate_prepare(gate, 1);
  u_axil.access(1, sgate + 20'h04, 32'h0000_0010, 0, unused, response, 4'h1);
  wstrb_sgate_status(gate, "a write of 00000010 with wstrb 1", 0);
  reg_write(sgate + 20'h10, 32'd0);
  tb_note($sformatf("csr_wstrb: SGATE_CTRL[%0d] change bit and SGATE_STATUS[%0d] clear checked with %0d and %0d strobe patterns",
                    gate, gate, unstrobed_change.size() + 1, unstrobed_clear.size() + 2));

  // The gate's source has dropped, so bit 4 of IRQ_STATUS now waits for its clear
  wstrb_clear_bit("IRQ_STATUS", RegIrqStatus, 4);
endtask

// A write-one-to-clear bit in byte 0 that is set and whose source has
// dropped stays set until a write strobes byte 0
task automatic wstrb_clear_bit(string name, bit [19:0] address, int position);
  bit [3:0] unstrobed[$] = '{4'h0, 4'h2, 4'h4, 4'h8, 4'hE};
  bit [31:0] value;
  bit [31:0] unused;
  bit [1:0] response;
  reg_read(address, value);
  if (!value[position]) begin
    wstrb_fail(name, $sformatf("%s reads %08h, bit %0d is not set, so its clear cannot be seen", name, value,
                               position));
    return;
  end
  foreach (unstrobed[k]) begin
    u_axil.access(1, address, 32'hFFFF_FFFF, 0, unused, response, unstrobed[k]);
    repeat (4) @(posedge clk_core);
    reg_read(address, value);
    if (response != RespOkay || !value[position]) begin
      wstrb_fail(name, $sformatf("%s write of FFFFFFFF with wstrb %h answered %s and reads %08h, expected OKAY and bit %0d kept",
                                 name, unstrobed[k], wstrb_answer_name(response), value, position));
    end
  end
  u_axil.access(1, address, 32'(1) << position, 0, unused, response, 4'h1);
  repeat (4) @(posedge clk_core);
  reg_read(address, value);
  if (response != RespOkay || value[position]) begin
    wstrb_fail(name, $sformatf("%s write of %08h with wstrb 1 answered %s and reads %08h, expected OKAY and bit %0d clear",
                               name, 32'(1) << position, wstrb_answer_name(response), value, position));
  end
  tb_note($sformatf("csr_wstrb: %s bit %0d checked with %0d writes that leave byte 0 out and one that strobes it",
                    name, position, unstrobed.size()));
endtask

// One PPS edge sets bit 1 of the time IRQ_STATUS. The period of 1 s keeps
// a second edge out of the test.
localparam bit [19:0] RegPhcLow = 20'h2_0000;
localparam bit [19:0] RegPhcHigh = 20'h2_0004;
localparam bit [19:0] RegTimeIrqStatus = 20'h2_0080;
localparam longint PpsLeadNs = 5000;

task automatic wstrb_pps_clear();
  bit [63:0] now;
  bit [63:0] target;
  reg_read(RegPhcLow, now[31:0]);
  reg_read(RegPhcHigh, now[63:32]);
  target = now + 64'(PpsLeadNs);
  reg_write(20'h2_0064, 32'd100);
  reg_write(20'h2_0068, 32'd1_000_000_000);
  reg_write(20'h2_0070, target[31:0]);
  reg_write(20'h2_0074, target[63:32]);
  reg_write(20'h2_0060, 32'd1);
  repeat (int'(2 * PpsLeadNs * 1000 / CorePeriodPs)) @(posedge clk_core);
  wstrb_clear_bit("time IRQ_STATUS", RegTimeIrqStatus, 1);
  reg_write(20'h2_0060, 32'd0);
endtask

task automatic wstrb_read_snapshot(output bit [95:0] snapshot);
  reg_read(RegSnapNsLow, snapshot[31:0]);
  reg_read(RegSnapNsHigh, snapshot[63:32]);
  reg_read(RegSnapFrac, snapshot[95:64]);
endtask

// SNAPSHOT copies the PHC only when bit 0 is written as 1 with byte 0
// strobed. The PHC runs between the writes, so a copy always shows.
task automatic wstrb_snapshot();
  bit [3:0] patterns[$] = '{4'h0, 4'h2, 4'h4, 4'h8, 4'hE, 4'hF, 4'h1};
  bit [31:0] data[$] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                         32'hFFFF_FFFE, 32'h0000_0001};
  bit [95:0] previous;
  bit [95:0] after;
  bit [31:0] value;
  bit [1:0] response;
  reg_write(RegSnapshot, 32'd1);
  foreach (patterns[k]) begin
    bit acts = patterns[k][0] && data[k][0];
    wstrb_read_snapshot(previous);
    repeat (20) @(posedge clk_core);
    u_axil.access(1, RegSnapshot, data[k], 0, value, response, patterns[k]);
    repeat (20) @(posedge clk_core);
    wstrb_read_snapshot(after);
    if (response != RespOkay || (after != previous) != acts) begin
      wstrb_fail("SNAPSHOT", $sformatf("SNAPSHOT write of %08h with wstrb %h answered %s and %s the snapshot (%h to %h)",
                                       data[k], patterns[k], wstrb_answer_name(response),
                                       after != previous ? "changed" : "kept", previous, after));
    end
  end
  reg_read(RegSnapshot, value);
  if (value != 0) wstrb_fail("SNAPSHOT", $sformatf("SNAPSHOT reads %08h", value));
  tb_note($sformatf("csr_wstrb: SNAPSHOT checked with %0d strobe patterns", patterns.size()));
endtask

// Arming bit of SCHED_GCL_CONTROL with byte 0 not strobed. This runs last,
// because an armed change would refuse the port's administrative writes.
task automatic wstrb_gcl_control(int port);
  bit [19:0] control = RegSchedPort + 20'('h100 * port) + 20'h04;
  bit [3:0] patterns[$] = '{4'h0, 4'h2, 4'h4, 4'h8, 4'hE};
  bit [31:0] value;
  bit [1:0] response;
  foreach (patterns[k]) begin
    u_axil.access(1, control, 32'h0000_0001, 0, value, response, patterns[k]);
    repeat (10) @(posedge clk_core);
    reg_read(control, value);
    if (response != RespOkay || value[0]) begin
      wstrb_fail($sformatf("SCHED_GCL_CONTROL[%0d]", port), $sformatf("SCHED_GCL_CONTROL[%0d] write of 00000001 with wstrb %h answered %s and reads %08h, expected OKAY and no change pending",
                                                                  port, patterns[k], wstrb_answer_name(response), value));
    end
  end
  tb_note($sformatf("csr_wstrb: SCHED_GCL_CONTROL[%0d] arming bit checked with %0d strobe patterns", port,
                    patterns.size()));
endtask

task automatic test_csr_wstrb();
  int port = $urandom_range(NumPorts - 1);
  int gate = $urandom_range(31);
  int time_port = $urandom_range(NumPorts - 1);
  int table_word = $urandom_range(11);
  int destination = $urandom_range(8);
  int class_index = $urandom_range(7);
  int sched_port = $urandom_range(NumPorts - 1);
  int slope_class = $urandom_range(7);
  int edit_port = $urandom_range(NumPorts - 1);
  int case_gate = $urandom_range(31);
  watchdog_cycles = 3_000_000;
  setup_basic();
  tb_note($sformatf("csr_wstrb: port %0d, gate %0d and %0d, time port %0d, TABLE_DATA[%0d], destination %0d class %0d, scheduler port %0d class %0d, edit port %0d",
                    port, gate, case_gate, time_port, table_word, destination, class_index, sched_port,
                    slope_class, edit_port));

  // Marks raised by a frame
  wstrb_marks();

  // Idle slopes of the scheduler port, from reset
  for (int c = 0; c < 8; c++) begin
    reg_read(RegSchedPort + 20'('h100 * sched_port) + 20'h60 + 20'(4 * c), wstrb_slopes[c]);
    check_count($sformatf("csr_wstrb: SCHED_IDLE_SLOPE[%0d][%0d] after reset", sched_port, c),
                int'(wstrb_slopes[c]), 0);
  end

  // Cases of the rule
  wstrb_build_list(port, case_gate, time_port, table_word, destination, class_index, sched_port, slope_class,
                   edit_port);
  wstrb_case(wstrb_find($sformatf("SGATE_ADMIN_CYCLE[%0d]", case_gate)), 32'h0001_2345, 32'hAABB_CC99, 4'h1,
             32'h0001_2399);
  wstrb_case(wstrb_find($sformatf("SGATE_ADMIN_BASE_LO[%0d]", case_gate)), 32'h1122_3344, 32'hFFEE_0000, 4'hC,
             32'hFFEE_3344);
  wstrb_case(wstrb_find("CT_START_CELLS"), 32'd3, 32'h0000_0002, 4'h2, 32'd3);

  // Every register of the list
  wstrb_build_list(port, gate, time_port, table_word, destination, class_index, sched_port, slope_class,
                   edit_port);
  foreach (wstrb_registers[i]) wstrb_register(wstrb_registers[i]);

  // Command and clear bits
  wstrb_snapshot();
  wstrb_pps_clear();
  wstrb_sgate_commands(gate);
  wstrb_gcl_control(sched_port);

  tb_note($sformatf("csr_wstrb: %0d registers, %0d checked writes (%0d to be refused), %0d registers failing",
                    wstrb_registers.size(), wstrb_writes, wstrb_refusals, wstrb_failed.size()));
  foreach (wstrb_failed[i]) tb_note($sformatf("csr_wstrb: failing register %s", wstrb_failed[i]));
  check_end_counters();
endtask

`BF_TEST(csr_wstrb)
