// Stream policing and FRER recovery at the top level

// Registers and tables
localparam bit [19:0] RegIrqStatus = 20'h0_0020;
localparam bit [19:0] RegIrqMask = 20'h0_0024;
localparam bit [19:0] RegTimeSnapshot = 20'h2_0008;
localparam bit [19:0] RegTimeSnapLow = 20'h2_0010;
localparam bit [19:0] RegTimeSnapHigh = 20'h2_0014;
localparam bit [19:0] RegTimeStepLow = 20'h2_0028;
localparam bit [19:0] RegTimeStepHigh = 20'h2_002C;
localparam bit [19:0] RegSgateCtrl = 20'h5_1000;
localparam bit [19:0] RegSgateStatus = 20'h5_1004;
localparam bit [19:0] RegSgateBaseLow = 20'h5_1008;
localparam bit [19:0] RegSgateBaseHigh = 20'h5_100C;
localparam bit [19:0] RegSgateCycle = 20'h5_1010;
localparam bit [19:0] RegSgateExtension = 20'h5_1014;
localparam bit [19:0] RegSgateLength = 20'h5_1018;
localparam bit [19:0] RegSgateDrops = 20'h5_101C;
localparam int SgateStride = 'h40;
localparam bit [19:0] RegFrerHistoryLength = 20'h6_0004;
localparam bit [19:0] RegFrerResetTimeout = 20'h6_0008;
localparam bit [19:0] RegFrerScanInterval = 20'h6_000C;
localparam bit [19:0] RegFrerLatentTest = 20'h6_0010;
localparam bit [19:0] RegFrerLatentReset = 20'h6_0014;
localparam bit [19:0] RegFrerLatentPaths = 20'h6_0018;
localparam bit [19:0] RegFrerLatentDifference = 20'h6_001C;
localparam bit [19:0] RegFrerIrqStatus = 20'h6_0020;
localparam bit [19:0] RegFrerIrqMask = 20'h6_0024;
localparam bit [19:0] RegFrerLatentHandle = 20'h6_0028;
localparam bit [19:0] RegFrerLatentErrors = 20'h6_002C;

localparam int TableMeter = 9;
localparam int TableFrerRec = 11;
localparam int TableAts = 12;
localparam int TableStreamGateList = 17;

localparam int CounterStreamGate = 34;
localparam int CounterStreamMeter = 35;
localparam int CounterFrerPassed = 38;
localparam int CounterFrerDiscarded = 39;
localparam int CounterFrerOutOfOrder = 40;
localparam int CounterFrerRogue = 41;
localparam int CounterFrerLost = 42;
localparam int CounterFrerResets = 43;
localparam int CounterAtsDiscard = 44;
localparam int CounterStreamYellow = 45;
localparam int CounterFrerTagless = 46;
localparam int CounterFrerLatentReset = 47;

// One timer scan round at the longest, for FRER_SCAN_INTERVAL 16: 1,024
// beats, each granted within 100 cycles
localparam int ScanInterval = 16;
localparam real ScanRoundMaxPs = 1024.0 * real'(ScanInterval + 100) * CorePeriodPs;
localparam real ScanRoundMinPs = 1024.0 * real'(ScanInterval) * CorePeriodPs;

// Frames with an R-TAG after the VLAN tag, same total length
function automatic bf_frame build_rtag_frame(bit [47:0] destination, bit [47:0] source,
                                             int length, int vid, bit [15:0] number,
                                             int marker = 0, bit [2:0] pcp = 0);
  bf_frame frame = build_frame(destination, source, length, vid, pcp, 16'h8100, marker);
  byte unsigned rtag[6] = '{
      model.rtag_ethertype[15:8],
      model.rtag_ethertype[7:0],
      8'h00,
      8'h00,
      number[15:8],
      number[7:0]
  };
  int at = vid >= 0 ? 16 : 12;
  for (int k = 5; k >= 0; k--) frame.data.insert(at, rtag[k]);
  repeat (6) frame.data.delete(frame.data.size() - 5);
  frame.set_fcs();
  return frame;
endfunction

function automatic int payload_marker(bf_frame frame);
  int offset = 12;
  while (offset + 2 <= frame.data.size() && is_vlan_tpid(frame.ethertype_at(offset))) offset += 4;
  if (frame.ethertype_at(offset) == model.rtag_ethertype) offset += 6;
  return int'({frame.data[offset+2], frame.data[offset+3]});
endfunction

// Sends a frame at a given time on a port, behind what is queued there
function automatic void send_at(int port, bf_frame frame, real when_ps);
  frame.release_ps = when_ps;
  xgmii_send[port].push_back(frame);
endfunction

// Stream identification of one key kind, the static entry and the filter
task automatic add_stream(bf_sid_table table_model, bit kind, bit [47:0] mac, int vid, int handle,
                          bit [NumDest-1:0] ports);
  byte unsigned key[$];
  sid_mac_key(kind, mac, 12'(vid), key);
  if (table_model.insert(key, handle, 32) < 0) tb_error($sformatf("handle %0d found no place", handle));
  model.set_sid_mac(kind, mac, 12'(vid), handle);
  if (ports != 0) set_static_stream(handle, ports);
endtask

// Filter with meter, stream gate and ATS scheduler (a negative id leaves
// the check off)
task automatic set_policed_filter(int handle, int max_sdu, int meter = -1, int gate = -1,
                                  int ats_id = -1, bit block_on_oversize = 0,
                                  bit priority_override = 0, bit [2:0] priority_code = 0);
  bit [383:0] entry = 0;
  bf_ref_filter filter = new;
  filter.max_sdu = max_sdu;
  filter.block_on_oversize = block_on_oversize;
  filter.priority_override = priority_override;
  filter.priority_code = priority_code;
  filter.meter_enable = meter >= 0;
  filter.meter_id = meter < 0 ? 0 : meter;
  filter.gate_enable = gate >= 0;
  filter.gate_id = gate < 0 ? 0 : gate;
  filter.ats_enable = ats_id >= 0;
  filter.ats_id = ats_id < 0 ? 0 : ats_id;
  entry[0] = 1;
  entry[1] = block_on_oversize;
  entry[3] = priority_override;
  entry[6:4] = priority_code;
  entry[26:16] = 11'(max_sdu);
  entry[41:32] = 10'(filter.meter_id);
  entry[47] = filter.meter_enable;
  entry[57:48] = 10'(filter.ats_id);
  entry[63] = filter.ats_enable;
  entry[68:64] = 5'(filter.gate_id);
  entry[79] = filter.gate_enable;
  table_write_words(TableStreamFilter, handle, entry, 3);
  model.filters[handle] = filter;
endtask

function automatic longint now_tick();
  return longint'($floor($realtime / TickPs));
endfunction

task automatic set_meter(int id, longint cir, longint cbs, longint eir, longint ebs,
                         bit coupling = 0, bit color_aware = 0, bit drop_yellow = 0,
                         bit mark_red_enable = 0);
  bit [383:0] entry = 0;
  bf_ref_meter meter = new;
  entry[17:0] = 18'(cir);
  entry[46:32] = 15'(cbs);
  entry[81:64] = 18'(eir);
  entry[110:96] = 15'(ebs);
  entry[128] = coupling;
  entry[129] = color_aware;
  entry[130] = drop_yellow;
  entry[131] = mark_red_enable;
  table_write_words(TableMeter, id, entry, 8);
  meter.cir = cir;
  meter.cbs = cbs;
  meter.eir = eir;
  meter.ebs = ebs;
  meter.coupling = coupling;
  meter.color_aware = color_aware;
  meter.drop_yellow = drop_yellow;
  meter.mark_red_enable = mark_red_enable;
  meter.write(now_tick());
  model.meters[id] = meter;
endtask

// PHC against simulation time, from a snapshot
task automatic sync_phc();
  real before_ps;
  bit [31:0] low;
  bit [31:0] high;
  before_ps = $realtime;
  reg_write(RegTimeSnapshot, 32'd1);
  model.phc_origin_ps = (before_ps + $realtime) / 2.0;
  reg_read(RegTimeSnapLow, low);
  reg_read(RegTimeSnapHigh, high);
  model.phc_origin_ns = longint'({high, low});
endtask

function automatic real time_of_phc(longint phc_ns);
  return model.phc_origin_ps + real'(phc_ns - model.phc_origin_ns) * 1000.0;
endfunction

// Stream gate with an admin list from base time 0, made operational by a
// configuration change
task automatic set_stream_gate(int gate, gate_entry_t entries[$], bit invalid_latch = 0,
                               bit octets_latch = 0);
  bf_ref_stream_gate gate_model = new;
  bit [19:0] window = 20'(SgateStride * gate);
  longint cycle_ns = 0;
  real poll_until_ps;
  bit [31:0] status;
  foreach (entries[e]) begin
    bit [383:0] entry = 0;
    entry[0] = entries[e].open;
    entry[4] = entries[e].ipv_valid;
    entry[3:1] = entries[e].ipv;
    entry[63:32] = 32'(entries[e].interval_ns);
    entry[95:64] = 32'(entries[e].octet_budget);
    table_write_words(TableStreamGateList, 32 * gate + e, entry, 3);
    cycle_ns += entries[e].interval_ns;
  end
  reg_write(RegSgateBaseLow + window, 32'd0);
  reg_write(RegSgateBaseHigh + window, 32'd0);
  reg_write(RegSgateCycle + window, 32'(cycle_ns));
  reg_write(RegSgateExtension + window, 32'd0);
  reg_write(RegSgateLength + window, 32'(entries.size()));
  reg_write(RegSgateCtrl + window, {1'b1, 22'd0, 1'b1, 5'd0, octets_latch, invalid_latch, 1'b1});

  // With the base time in the past the change lands up to one admin cycle
  // after the arm time plus the change margin
  poll_until_ps = $realtime + real'(cycle_ns + ChangeLeadNs + 2_000) * 1000.0;
  do begin
    repeat (50) @(posedge clk_core);
    reg_read(RegSgateStatus + window, status);
  end while (status[3] && $realtime < poll_until_ps);
  if (status[3] || status[4]) tb_error($sformatf("stream gate %0d change: status %08h", gate, status));
  gate_model.enable = 1;
  gate_model.invalid_latch_enable = invalid_latch;
  gate_model.octets_latch_enable = octets_latch;
  gate_model.entries = entries;
  gate_model.cycle_ns = cycle_ns;
  model.gates[gate] = gate_model;
endtask

function automatic gate_entry_t gate_entry(bit open, longint interval_ns, longint budget = 0,
                                           bit ipv_valid = 0, bit [2:0] ipv = 0);
  gate_entry_t entry;
  entry.open = open;
  entry.interval_ns = interval_ns;
  entry.octet_budget = budget;
  entry.ipv_valid = ipv_valid;
  entry.ipv = ipv;
  return entry;
endfunction

task automatic set_ats(int id, int group, longint inverse_rate, longint cbs, longint max_residence);
  bit [383:0] entry = 0;
  bf_ref_ats scheduler = new;
  entry[0] = 1;
  entry[3:1] = 3'(group);
  entry[55:32] = 24'(inverse_rate);
  entry[79:64] = 16'(cbs);
  entry[123:96] = 28'(max_residence);
  table_write_words(TableAts, id, entry, 6);
  scheduler.valid = 1;
  scheduler.group = group;
  scheduler.inverse_rate = inverse_rate;
  scheduler.cbs = cbs;
  scheduler.max_residence = max_residence;
  model.ats[id] = scheduler;
endtask

// Recovery instance of a handle, taken as new
task automatic set_recovery(int handle, bit match = 0, bit take_no_sequence = 0, bit strip = 0,
                            bit latent = 0);
  bit [383:0] entry = 0;
  bf_ref_recovery instance_model = new;
  entry[0] = 1;
  entry[1] = match;
  entry[2] = take_no_sequence;
  entry[3] = strip;
  entry[4] = latent;
  entry[5] = 1;
  table_write_words(TableFrerRec, handle, entry, 4);
  instance_model.enable = 1;
  instance_model.match = match;
  instance_model.take_no_sequence = take_no_sequence;
  instance_model.strip = strip;
  instance_model.latent_enable = latent;
  instance_model.write(1, $realtime);
  model.recovery[handle] = instance_model;
endtask

task automatic set_frer_globals(int history_length, int reset_timeout);
  reg_write(RegFrerHistoryLength, 32'(history_length));
  reg_write(RegFrerResetTimeout, 32'(reset_timeout));
  reg_write(RegFrerScanInterval, 32'(ScanInterval));
  model.frer_history_length = history_length;
  model.frer_reset_timeout = reset_timeout;
endtask

// Common set-up: VLAN 200 tagged on ports 0 to 6 without learning, null
// identification on ports 0 to 2, source MAC identification on 3 to 6
task automatic setup_streams(bit [7:0] ct_ports = 0);
  reset_all();
  wait_init_done();
  foreach (model.ports[p]) begin
    model.ports[p].ct_enable = ct_ports[p];
    model.ports[p].sid_null_enable = p <= 2 || p == 7;
    model.ports[p].sid_smac_enable = p >= 3 && p <= 6;
  end
  model.set_vlan(1, 9'h0FF, 8'hFF, 1);
  model.set_vlan(200, 9'h0FF, 8'h00, 2, 0);
  program_bridge();
  write_port_controls();
  sync_phc();
endtask

// Counters of a handle against the model
task automatic check_policing_counters(int handle);
  check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, handle, model_count(
                       model.stream_match, handle));
  check_stream_counter("CNT_STREAM_PASS", CounterStreamPass, handle, model_count(
                       model.stream_pass, handle));
  check_stream_counter("CNT_STREAM_GATE", CounterStreamGate, handle, model_count(
                       model.stream_gate, handle));
  check_stream_counter("CNT_STREAM_METER", CounterStreamMeter, handle, model_count(
                       model.stream_meter, handle));
  check_stream_counter("CNT_STREAM_SDU", CounterSdu, handle, model_count(model.stream_sdu, handle));
  check_stream_counter("CNT_STREAM_FILTER", CounterStreamFilter, handle, model_count(
                       model.stream_filtered, handle));
  check_stream_counter("CNT_STREAM_YELLOW", CounterStreamYellow, handle, model_count(
                       model.stream_yellow, handle));
  check_stream_counter("CNT_ATS_DISCARD", CounterAtsDiscard, handle, model_count(
                       model.ats_discard, handle));
endtask

task automatic check_recovery_counters(int handle);
  bf_ref_recovery instance_model = model.recovery[handle];
  check_stream_counter("CNT_FRER_PASSED", CounterFrerPassed, handle, instance_model.passed);
  check_stream_counter("CNT_FRER_DISCARDED", CounterFrerDiscarded, handle,
                       instance_model.discarded);
  check_stream_counter("CNT_FRER_OUT_OF_ORDER", CounterFrerOutOfOrder, handle,
                       instance_model.out_of_order);
  check_stream_counter("CNT_FRER_ROGUE", CounterFrerRogue, handle, instance_model.rogue);
  check_stream_counter("CNT_FRER_LOST", CounterFrerLost, handle, instance_model.lost);
  check_stream_counter("CNT_FRER_RESETS", CounterFrerResets, handle, instance_model.resets);
  check_stream_counter("CNT_FRER_TAGLESS", CounterFrerTagless, handle, instance_model.tagless);
endtask

// SGATE_DROPS of a stream gate against the model
task automatic check_gate_drops(int gate);
  bit [31:0] value;
  reg_read(RegSgateDrops + 20'(SgateStride * gate), value);
  if (value != 32'(model.gates[gate].drops))
    tb_error($sformatf("SGATE_DROPS of gate %0d is %0d, the model dropped %0d", gate, value,
                       model.gates[gate].drops));
endtask

// End of a stream test. A negative latent_errors leaves
// FRER_LATENT_ERRORS to the test.
task automatic check_stream_end(int latent_errors = 0);
  bit [383:0] entry;
  bit [31:0] value;
  check_end_counters();

  foreach (model.sequence_next[h]) begin
    table_read(TableFrerGen, h, entry);
    if (!entry[0] || entry[31:16] != model.sequence_next[h])
      tb_error($sformatf("generation entry of handle %0d reads enable %0d, next number %0d; the model has %0d",
                         h, entry[0], entry[31:16], model.sequence_next[h]));
  end

  foreach (model.recovery[h]) begin
    if (model.recovery[h].latent_enable) continue;
    table_read(TableFrerRec, h, entry);
    if (entry[95:80] != 0)
      tb_error($sformatf("instance %0d counts %0d latent errors without latent error detection", h,
                         entry[95:80]));
  end
  if (latent_errors >= 0) begin
    reg_read(RegFrerLatentErrors, value);
    if (value != 32'(latent_errors))
      tb_error($sformatf("FRER_LATENT_ERRORS is %0d, %0d expected", value, latent_errors));
  end
endtask

// The model must have decided every frame with certainty
function automatic void check_model_certain();
  int timer_ambiguous = 0;
  foreach (model.recovery[h]) timer_ambiguous += model.recovery[h].ambiguous;
  if (model.policing_ambiguous != 0) begin
    tb_error($sformatf(
             "%0d policing decisions lie too close to a bucket limit or gate change to predict",
             model.policing_ambiguous));
  end
  if (timer_ambiguous != 0) begin
    tb_error($sformatf("%0d recovery decisions lie too close to the reset timeout to predict",
                       timer_ambiguous));
  end
endfunction

// Worked example of the Interface document, section Frame replication and
// elimination, through the model
function automatic void check_recovery_example();
  bf_ref_recovery example = new;
  frer_result_e results[$];
  bit [15:0] numbers[6] = '{0, 65535, 0, 65533, 3, 65000};
  frer_result_e expected[6] = '{FRER_PASS, FRER_PASS, FRER_DISCARD, FRER_DISCARD, FRER_PASS,
                                FRER_ROGUE};
  example.enable = 1;
  example.take_any = 0;
  example.recovery_number = 65534;
  example.history = 32'b11;
  example.depth = 3;
  foreach (numbers[i]) results.push_back(example.decide(1, numbers[i], 0.0, 4, 0, 2));
  foreach (numbers[i]) begin
    if (results[i] != expected[i]) begin
      tb_error($sformatf("recovery model: frame %0d of the documented example gives %s",
                         numbers[i], results[i].name()));
    end
  end
  if (example.lost != 1 || example.out_of_order != 1 || example.rogue != 1 ||
      example.discarded != 2) begin
    tb_error("recovery model counts differ from the documented example");
  end
endfunction

typedef int count_map_t[int];
typedef int number_queue_t[$];
typedef real real_queue_t[$];

// Delivered copies of a port, by marker
function automatic count_map_t delivered_markers(int egress);
  count_map_t seen;
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    int marker;
    if (found.copy.egress != egress || found.stomped) continue;
    marker = payload_marker(found.seen);
    seen[marker] = seen.exists(marker) ? seen[marker] + 1 : 1;
  end
  return seen;
endfunction

// Sequence numbers entering a port, in the order of their start
function automatic number_queue_t arrivals(int port_a, int port_b);
  bf_frame merged[$];
  number_queue_t numbers;
  foreach (sent_log[port_a][i]) merged.push_back(sent_log[port_a][i]);
  foreach (sent_log[port_b][i]) merged.push_back(sent_log[port_b][i]);
  merged.sort(f) with (f.start_ps);
  foreach (merged[i]) begin
    if (model.rtag_offset(merged[i]) >= 0) numbers.push_back(int'(model.rtag_number(merged[i])));
  end
  return numbers;
endfunction

// Use case 4
task automatic test_uc4_frer();
  bf_sid_table mac_table = new(0);
  bit [47:0] listener = 48'h0270_0000_0080;
  bit [47:0] talker = 48'h0270_0000_0081;
  int count = 240;
  int cut_after = 120;
  int history_length = 16;
  bit [15:0] first_number = 16'd65436;
  real start_ps;
  int seen[int];
  int numbers[$];
  int highest;
  int displacement = 0;
  int wrap_late = 0;
  watchdog_cycles = 1_500_000;
  check_recovery_example();
  setup_streams();
  add_stream(mac_table, 0, listener, 200, 80, 9'h006);
  add_stream(mac_table, 1, talker, 200, 81, 9'h020);
  write_sid_table(mac_table);
  table_write_words(TableFrerGen, 80, 384'({first_number, 15'd0, 1'b1}), 1);
  model.sequence_next[80] = first_number;
  set_frer_globals(history_length, 76294);
  set_recovery(81, 0, 0, 1, 0);
  links.slot_ps = 400_000.0;
  links.reorder_depth = 15;
  links.duplicate_percent = 20;
  links.attach(1, 3);
  links.attach(2, 4);

  // Old numbers after the wrap on both paths: 65,534 and 65,535 through
  // port 3 behind 1 and 2, 65,535 through port 4 behind 1. The first copy
  // of 65,535 to arrive passes out of order and the other is a duplicate.
  links.rtag_ethertype = model.rtag_ethertype;
  links.hold_numbers(1, 16'd65534, 2, 3);
  links.hold_numbers(2, 16'd65535, 1, 2);
  record_free_cells();

  // The talker sends one frame every three slots
  start_ps = $realtime + 2_000_000.0;
  for (int i = 0; i < count; i++) begin
    send_at(0, build_frame(listener, talker, 128, 200, 3'd5, 16'h8100, i),
            start_ps + real'(i) * 3.0 * links.slot_ps);
  end
  while (sent_log[0].size() < cut_after) @(posedge clk_core);
  links.set_cut(2, 1);
  tb_note($sformatf("uc4_frer: path through port 4 cut after %0d frames", cut_after));
  wait_sent_and_received();
  repeat (2000) @(posedge clk_core);

  // Every number exactly once, none lost
  seen = delivered_markers(5);
  for (int i = 0; i < count; i++) begin
    if (!seen.exists(i)) tb_error($sformatf("number %0d never left port 5", 16'(first_number + i)));
    else if (seen[i] != 1)
      tb_error($sformatf("number %0d left port 5 %0d times", 16'(first_number + i), seen[i]));
  end

  // Reordering and wrap amid duplicates at the recovering ports
  numbers = arrivals(3, 4);
  highest = numbers.size() != 0 ? numbers[0] : 0;
  foreach (numbers[i]) begin
    int behind = int'($signed(16'(highest - numbers[i])));
    if (behind > displacement) displacement = behind;
    if (behind < 0) highest = numbers[i];
    if (numbers[i] >= 65526 && int'($signed(16'(highest - numbers[i]))) > 0 && highest < 16)
      wrap_late++;
  end
  if (displacement >= history_length)
    tb_error($sformatf("links reordered by %0d, beyond the history", displacement));
  if (displacement < 2) tb_error("links never reordered by two numbers or more");
  if (wrap_late == 0) tb_error("no copy from before the wrap arrived after one from after it");
  if (links.links[1].held.size() != 0 || links.links[2].held.size() != 0 ||
      links.links[1].released < 2 || links.links[2].released < 1)
    tb_error($sformatf("held copies: %0d and %0d released, %0d and %0d never sent",
                       links.links[1].released, links.links[2].released,
                       links.links[1].held.size(), links.links[2].held.size()));
  if (model.recovery[81].wrap_discards == 0 || model.recovery[81].wrap_passes == 0)
    tb_error("no duplicate or out-of-order copy across the wrap in the model");
  if (links.links[1].duplicated == 0 || links.links[2].duplicated == 0)
    tb_error("a link never duplicated a frame");
  if (links.links[2].dropped == 0) tb_error("the cut path dropped nothing");

  check_recovery_counters(81);
  check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, 80, count);
  check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, 81, model_count(
                       model.stream_match, 81));
  check_model_certain();
  tb_note($sformatf(
          "uc4_frer: %s reordered by up to %0d, %0d late copies across the wrap (model: %0d passed, %0d discarded), recovery passed %0d, discarded %0d, out of order %0d, lost %0d",
          links.report(),
          displacement,
          wrap_late,
          model.recovery[81].wrap_passes,
          model.recovery[81].wrap_discards,
          model.recovery[81].passed,
          model.recovery[81].discarded,
          model.recovery[81].out_of_order,
          model.recovery[81].lost
          ));
  check_stream_end();
endtask

// Injects frames with R-TAGs into ports 3 and 4, one every two
// microseconds, so that the bridge and the model take them in one order
typedef struct {
  int port;
  bit [15:0] number;
  real gap_ps;
} rtag_send_t;

task automatic send_rtag_list(bit [47:0] source, rtag_send_t list[$], inout int marker);
  real when_ps = $realtime + 1_000_000.0;
  foreach (list[i]) begin
    when_ps += list[i].gap_ps > 0.0 ? list[i].gap_ps : 2_000_000.0;
    send_at(list[i].port, build_rtag_frame(48'h0271_0000_0001, source, 100, 200, list[i].number,
                                           marker++), when_ps);
  end
  wait_sent_and_received();
endtask

function automatic rtag_send_t rtag_send(int port, int number, real gap_ps = 0.0);
  rtag_send_t item;
  item.port = port;
  item.number = 16'(number);
  item.gap_ps = gap_ps;
  return item;
endfunction

// Wrap of the sequence number amid duplicates and reordering, with one
// number missing on both paths
task automatic test_frer_wrap_dup();
  bf_sid_table mac_table = new(0);
  bit [47:0] talker = 48'h0271_0000_0010;
  rtag_send_t list[$];
  int marker = 0;
  int ports[$] = '{3, 4, 3, 3, 4, 3, 4, 4, 3, 4, 3, 4, 4, 3, 3, 4, 4, 4, 3, 4};
  int numbers[$] = '{65530, 65530, 65531, 65533, 65532, 0, 65535, 65533, 1, 0, 3, 2, 1, 4, 8, 5,
                     6, 7, 5, 8};
  watchdog_cycles = 1_500_000;
  check_recovery_example();
  setup_streams();
  add_stream(mac_table, 1, talker, 200, 84, 9'h020);
  write_sid_table(mac_table);
  set_frer_globals(8, 76294);
  set_recovery(84);
  record_free_cells();

  // 65,534 is missing on both paths, and older copies come after the wrap
  foreach (numbers[i]) list.push_back(rtag_send(ports[i], numbers[i]));
  send_rtag_list(talker, list, marker);

  check_recovery_counters(84);
  check_model_certain();
  if (model.recovery[84].lost != 1) tb_error("the model did not find 65,534 lost");
  if (model.recovery[84].wrap_discards == 0 || model.recovery[84].wrap_passes == 0)
    tb_error("no duplicate or out-of-order copy across the wrap");
  tb_note($sformatf(
          "frer_wrap_dup: passed %0d, discarded %0d, out of order %0d, lost %0d",
          model.recovery[84].passed,
          model.recovery[84].discarded,
          model.recovery[84].out_of_order,
          model.recovery[84].lost
          ));
  check_stream_end();
endtask

// A reset timeout between the two copies of one number, then a silent
// instance reset by the timer scan and a number far away taken as new
task automatic test_frer_timeout();
  bf_sid_table mac_table = new(0);
  bit [47:0] talker = 48'h0271_0000_0020;
  rtag_send_t list[$];
  int marker = 0;
  int timeout = 4;
  real quiet_ps = real'(timeout + 2) * TimerUnitPs;
  real silent_until_ps;
  watchdog_cycles = 2_000_000;
  setup_streams();
  add_stream(mac_table, 1, talker, 200, 85, 9'h020);
  write_sid_table(mac_table);
  set_frer_globals(16, timeout);
  set_recovery(85);
  record_free_cells();

  // 10 and 11 on both paths, then the second copy of 12 after the timeout
  list.push_back(rtag_send(3, 10));
  list.push_back(rtag_send(4, 10));
  list.push_back(rtag_send(3, 11));
  list.push_back(rtag_send(3, 12));
  list.push_back(rtag_send(4, 11));
  list.push_back(rtag_send(4, 12, quiet_ps));
  list.push_back(rtag_send(3, 13));
  list.push_back(rtag_send(4, 13));
  send_rtag_list(talker, list, marker);
  if (model.recovery[85].resets != 1) tb_error("the model saw no timeout between the copies of 12");

  // Silent instance: the scan must reset it between timeout - 1 units and
  // one round plus timeout + 1 units after its last pass
  wait_scan_reset(85, timeout);
  check_recovery_counters(85);

  // Taken as new far from the last number, then in the window again
  list.delete();
  list.push_back(rtag_send(4, 40000));
  list.push_back(rtag_send(3, 40000));
  list.push_back(rtag_send(3, 40001));
  send_rtag_list(talker, list, marker);
  check_recovery_counters(85);
  check_model_certain();
  tb_note($sformatf(
          "frer_timeout: passed %0d, discarded %0d, resets %0d",
          model.recovery[85].passed,
          model.recovery[85].discarded,
          model.recovery[85].resets
          ));

  // The instance falls silent again. Its scan reset is awaited here, and
  // none may follow while take any is set, which a later scan visit would
  // show within a unit and a round.
  wait_scan_reset(85, timeout);
  silent_until_ps = $realtime + TimerUnitPs + ScanRoundMaxPs;
  while ($realtime < silent_until_ps) @(posedge clk_core);
  check_stream_end();
endtask

// Waits for the scan reset of a silent instance inside its window
task automatic wait_scan_reset(int handle, int timeout);
  bf_ref_recovery instance_model = model.recovery[handle];
  real earliest_ps = instance_model.last_pass_ps + real'(timeout - 1) * TimerUnitPs;
  real latest_ps = instance_model.last_pass_ps + real'(timeout + 1) * TimerUnitPs + ScanRoundMaxPs;
  longint unsigned value;
  forever begin
    repeat (1000) @(posedge clk_core);
    read_handle_counter(CounterFrerResets, handle, value);
    if (value > longint'(instance_model.resets)) break;
    if ($realtime > latest_ps) begin
      tb_error($sformatf("handle %0d: no scan reset %.1f us after its last pass", handle,
                         ($realtime - instance_model.last_pass_ps) / 1.0e6));
      return;
    end
  end
  if ($realtime < earliest_ps) begin
    tb_error($sformatf("handle %0d: scan reset %.1f us after its last pass, before the timeout",
                       handle, ($realtime - instance_model.last_pass_ps) / 1.0e6));
  end
  instance_model.resets++;
  instance_model.take_any = 1;
  tb_note($sformatf("handle %0d reset by the scan %.1f us after its last pass", handle,
                    ($realtime - instance_model.last_pass_ps) / 1.0e6));
endtask

// The same pattern of numbers into a vector instance and a match instance
task automatic test_frer_vector_match();
  bf_sid_table mac_table = new(0);
  bit [47:0] talker_vector = 48'h0271_0000_0030;
  bit [47:0] talker_match = 48'h0271_0000_0031;
  rtag_send_t list[$];
  int pattern[$] = '{1, 2, 4, 3, 3, 2, 5, 9, 7, 8, 8, 6, 10, 10, 11};
  int marker = 0;
  watchdog_cycles = 1_500_000;
  setup_streams();
  add_stream(mac_table, 1, talker_vector, 200, 86, 9'h020);
  add_stream(mac_table, 1, talker_match, 200, 87, 9'h020);
  write_sid_table(mac_table);
  set_frer_globals(8, 76294);
  set_recovery(86, 0);
  set_recovery(87, 1);
  record_free_cells();

  foreach (pattern[i]) list.push_back(rtag_send(3 + i % 2, pattern[i]));
  send_rtag_list(talker_vector, list, marker);
  send_rtag_list(talker_match, list, marker);

  check_recovery_counters(86);
  check_recovery_counters(87);
  check_model_certain();
  if (model.recovery[87].passed <= model.recovery[86].passed)
    tb_error("match passed no frame that vector discarded");
  tb_note($sformatf(
          "frer_vector_match: vector passed %0d of %0d, match passed %0d",
          model.recovery[86].passed,
          pattern.size(),
          model.recovery[87].passed
          ));
  check_stream_end();
endtask

// Rogue numbers on both sides of the window, with the stream going on
task automatic test_frer_rogue();
  bf_sid_table mac_table = new(0);
  bit [47:0] talker = 48'h0271_0000_0040;
  rtag_send_t list[$];
  int marker = 0;
  watchdog_cycles = 1_500_000;
  setup_streams();
  add_stream(mac_table, 1, talker, 200, 88, 9'h020);
  write_sid_table(mac_table);
  set_frer_globals(16, 76294);
  set_recovery(88);
  record_free_cells();

  for (int n = 100; n < 110; n++) list.push_back(rtag_send(3 + n % 2, n));
  list.push_back(rtag_send(3, 30000));
  list.push_back(rtag_send(4, 110));
  list.push_back(rtag_send(3, 110 - 17));
  list.push_back(rtag_send(4, 110 + 16));
  list.push_back(rtag_send(3, 111));
  list.push_back(rtag_send(4, 110 - 15));
  send_rtag_list(talker, list, marker);

  check_recovery_counters(88);
  check_model_certain();
  if (model.recovery[88].rogue < 3) tb_error("fewer than three rogue numbers in the model");
  tb_note($sformatf("frer_rogue: rogue %0d, passed %0d", model.recovery[88].rogue,
                    model.recovery[88].passed));
  check_stream_end();
endtask

// Waits until CNT_FRER_LATENT_RESET of a handle has counted more rounds
task automatic wait_latent_rounds(int handle, int rounds);
  longint unsigned first;
  longint unsigned value;
  read_handle_counter(CounterFrerLatentReset, handle, first);
  for (int polls = 0; polls < 2000; polls++) begin
    repeat (500) @(posedge clk_core);
    read_handle_counter(CounterFrerLatentReset, handle, value);
    if (value >= first + longint'(rounds)) return;
  end
  tb_error($sformatf("CNT_FRER_LATENT_RESET of handle %0d did not count %0d rounds", handle, rounds));
endtask

// Latent error: both paths, then one path silent
task automatic test_frer_latent();
  bf_sid_table mac_table = new(0);
  bit [47:0] talker = 48'h0271_0000_0050;
  rtag_send_t list[$];
  int marker = 0;
  bit [31:0] value;
  bit [383:0] entry;
  real silent_start_ps;
  int round_limit;

  watchdog_cycles = 2_000_000;
  setup_streams();
  add_stream(mac_table, 1, talker, 200, 89, 9'h020);
  write_sid_table(mac_table);
  set_frer_globals(16, 0);
  reg_write(RegFrerLatentPaths, 32'd2);
  reg_write(RegFrerLatentDifference, 32'd6);
  reg_write(RegFrerIrqMask, 32'd1);
  reg_write(RegIrqMask, 32'h4);
  set_recovery(89, 0, 0, 0, 1);
  model.frer_paths = 2;
  record_free_cells();

  // Both paths working: every round tests, then clears the difference, so
  // CNT_FRER_LATENT_RESET shows the rounds that have gone by
  reg_write(RegFrerLatentTest, 32'd1);
  reg_write(RegFrerLatentReset, 32'd1);
  for (int n = 0; n < 20; n++) begin
    list.push_back(rtag_send(3, n, 1_000_000.0));
    list.push_back(rtag_send(4, n, 1_000_000.0));
  end
  send_rtag_list(talker, list, marker);
  wait_latent_rounds(89, 1);
  reg_write(RegFrerLatentReset, 32'd0);
  reg_read(RegFrerLatentErrors, value);
  if (value != 0) tb_error($sformatf("FRER_LATENT_ERRORS is %0d with both paths working", value));
  if (irq) tb_error("irq is high with both paths working");
  model.recovery[89].latent_difference = 0;

  // Path B silent: the difference grows by one per frame
  list.delete();
  for (int n = 20; n < 40; n++) list.push_back(rtag_send(3, n, 1_000_000.0));
  silent_start_ps = $realtime;
  send_rtag_list(talker, list, marker);
  for (int polls = 0; polls < 400; polls++) begin
    repeat (1000) @(posedge clk_core);
    reg_read(RegFrerLatentErrors, value);
    if (value != 0) break;
  end
  reg_write(RegFrerLatentTest, 32'd0);
  reg_read(RegFrerLatentErrors, value);
  round_limit = int'(($realtime - silent_start_ps) / ScanRoundMinPs) + 1;
  if (value == 0 || value > 32'(round_limit)) begin
    tb_error($sformatf("FRER_LATENT_ERRORS is %0d after the path went silent, 1 to %0d expected",
                       value, round_limit));
  end
  table_read(TableFrerRec, 89, entry);
  if ($signed(entry[79:64]) != 16'(model.recovery[89].latent_difference)) begin
    tb_error($sformatf("latent difference reads %0d, the model has %0d", $signed(entry[79:64]),
                       model.recovery[89].latent_difference));
  end
  if (entry[95:80] == 0 || int'(entry[95:80]) > round_limit + 1)
    tb_error($sformatf("instance latent errors %0d, 1 to %0d expected", entry[95:80],
                       round_limit + 1));
  reg_read(RegFrerLatentHandle, value);
  if (value[9:0] != 10'd89) tb_error($sformatf("FRER_LATENT_HANDLE is %0d", value[9:0]));
  reg_read(RegFrerIrqStatus, value);
  if (!value[0]) tb_error("FRER_IRQ_STATUS bit 0 not set by the latent error");
  if (!irq) tb_error("irq is low after a latent error");

  // Latent reset alone clears the difference. A round that counts the
  // reset was started after the test was turned off, so no test follows.
  reg_write(RegFrerLatentReset, 32'd1);
  wait_latent_rounds(89, 1);
  reg_read(RegIrqStatus, value);
  if (!value[2]) tb_error("IRQ_STATUS bit 2 not set by the latent error");
  reg_write(RegFrerIrqStatus, 32'd1);
  reg_write(RegIrqStatus, 32'h4);
  repeat (5000) @(posedge clk_core);
  table_read(TableFrerRec, 89, entry);
  if (entry[79:64] != 0) tb_error("latent difference not cleared by the latent reset");
  reg_read(RegFrerIrqStatus, value);
  if (value[0]) tb_error("FRER_IRQ_STATUS bit 0 set again without a latent error");
  if (irq) tb_error("irq stays high after the status was cleared");
  model.recovery[89].latent_difference = 0;
  check_recovery_counters(89);
  check_model_certain();
  tb_note($sformatf("frer_latent: passed %0d, discarded %0d", model.recovery[89].passed,
                    model.recovery[89].discarded));
  counter_not_predicted(CounterFrerLatentReset, 89,
                        "latent reset rounds follow the timer scan, which the model does not time; the test waits for them on the counter");
  check_stream_end(-1);
endtask

`BF_TEST(uc4_frer)
`BF_TEST(frer_wrap_dup)
`BF_TEST(frer_timeout)
`BF_TEST(frer_vector_match)
`BF_TEST(frer_rogue)
`BF_TEST(frer_latent)

// Latencies of the copies of a handle whose markers lie in a range
function automatic real_queue_t latencies(int handle, int first_marker, int last_marker);
  real_queue_t values;
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    int marker = payload_marker(found.copy.original);
    if (found.copy.handle != handle || marker < first_marker || marker > last_marker) continue;
    values.push_back(found.latency_ps);
  end
  values.sort();
  return values;
endfunction

function automatic real quantile(real_queue_t values, real fraction);
  int index = int'($floor(fraction * real'(values.size() - 1) + 0.5));
  return values.size() == 0 ? 0.0 : values[index];
endfunction

// Babbler tolerance: one babbler frame of the maximum SDU on the wire
// (SDU, FCS, preamble and gap) plus 20 core cycles of pipeline and wheel jitter
localparam real BabblerSdu = 400;
localparam real LatencyToleranceHighPs = (BabblerSdu + 4 + 8 + 12) * ByteTimePs + 20 * CorePeriodPs;
localparam real LatencyToleranceLowPs = 20 * CorePeriodPs;

// Plans one babbler frame: it is sent only where the meter's color is the
// same over the whole window in which the bridge can capture it
function automatic bit babbler_slot_clear(bf_ref_meter planner, bf_ref_stream_gate gate,
                                          int length, bit length_known, real when_ps);
  longint phc = model.phc_at(when_ps);
  longint tick = longint'($floor(when_ps / TickPs));
  bf_ref_meter early;
  bf_ref_meter late;
  longint pass;
  if (gate != null) begin
    int entry = gate.entry_at(phc, pass);
    if (!gate.entries[entry].open) return 1;
  end
  if (length_known && length > int'(BabblerSdu)) return 1;
  if (!length_known) length = int'(BabblerSdu);
  early = planner.clone();
  late = planner.clone();
  if (early.step(length, 0, tick - 8) != late.step(length, 0, tick + 12)) return 0;
  void'(planner.step(length, 0, tick + 2));
  return 1;
endfunction

// Use case 5: a babbler next to two well-behaved streams, without and then
// with the babbler, in the same pattern of gate cycles
task automatic run_babbler(bit cut_through, bit with_gate = 1);
  bf_sid_table mac_table = new(0);
  bit [47:0] listener = 48'h0272_0000_0002;
  // Streams are identified by their destination (null keys)
  bit [47:0] babbler_mac = 48'h0272_0000_0090;
  bit [47:0] well_mac[2] = '{48'h0272_0000_0091, 48'h0272_0000_0092};
  longint cycle_ns = 40_000;
  int cycles = 2;
  longint phase_ns[2];
  bf_ref_meter planner;
  int marker = 0;
  int babbler_sent = 0;
  real values[2][2][$];
  string name = !with_gate ? "dr_babbler_ct" : cut_through ? "uc5_babbler_ct" : "uc5_babbler";
  bit [31:0] gate_drops;
  gate_entry_t entries[$];
  watchdog_cycles = 1_500_000;
  setup_streams(cut_through ? 8'h07 : 8'h00);
  add_stream(mac_table, 0, babbler_mac, 200, 90, 9'h004);
  add_stream(mac_table, 0, well_mac[0], 200, 91, 9'h004);
  add_stream(mac_table, 0, well_mac[1], 200, 92, 9'h004);
  write_sid_table(mac_table);
  entries.push_back(gate_entry(1, cycle_ns / 2));
  entries.push_back(gate_entry(0, cycle_ns / 2));
  if (with_gate) set_stream_gate(3, entries);
  set_meter(7, 655, 3000, 327, 1500);
  set_policed_filter(90, int'(BabblerSdu), 7, with_gate ? 3 : -1, -1, 0, 1, 3'd1);
  set_policed_filter(91, 1500);
  set_policed_filter(92, 1500);
  record_free_cells();

  // Phases start on gate cycle boundaries, one idle cycle apart
  phase_ns[0] = (model.phc_at($realtime) / cycle_ns + 2) * cycle_ns;
  phase_ns[1] = phase_ns[0] + (cycles + 1) * cycle_ns;
  planner = model.meters[7].clone();
  for (int phase = 0; phase < 2; phase++) begin
    for (longint slot = 0; slot < cycles * cycle_ns / 320; slot++) begin
      longint offset_ns = slot * 320;
      longint in_half = (offset_ns % cycle_ns) % (cycle_ns / 2);
      int beat = int'(slot % 20);
      real when_ps = time_of_phc(phase_ns[phase] + offset_ns);
      int well_marker = phase * 1000 + int'(slot / 20);

      // Well-behaved streams every 6.4 us, port 0 in slot 3 and port 1 in
      // slot 11 of every 20
      if (beat == 3) begin
        send_at(0, build_frame(well_mac[0], listener, 256, 200, 3'd6, 16'h8100, well_marker),
                when_ps);
        continue;
      end
      if (beat == 11) begin
        send_at(1, build_frame(well_mac[1], listener, 256, 200, 3'd6, 16'h8100, well_marker),
                when_ps);
      end

      // Babbler in the second phase, at least 1 us from a gate change. An
      // oversize frame takes two slots, so it never starts just before a
      // well-behaved frame's slot.
      if (phase == 1 && in_half >= 1000 && in_half < cycle_ns / 2 - 1000) begin
        bit oversize = babbler_sent % 7 == 3;
        int length = oversize ? 600 : 300;
        if (oversize && (beat == 2 || beat == 10)) continue;
        if (!babbler_slot_clear(planner, with_gate ? model.gates[3] : null, length - 4,
                                !cut_through, when_ps))
          continue;
        send_at(0, build_frame(babbler_mac, listener, length, 200, 3'd7, 16'h8100, 5000 + marker++),
                when_ps);
        babbler_sent++;
        if (oversize) slot++;
      end
    end
  end
  wait_sent_and_received();
  repeat (2000) @(posedge clk_core);

  // Drops and passes against the model
  for (int h = 90; h <= 92; h++) check_policing_counters(h);
  if (with_gate) begin
    reg_read(RegSgateDrops + 20'(SgateStride * 3), gate_drops);
    if (gate_drops != 32'(model.gates[3].drops))
      tb_error($sformatf("SGATE_DROPS of gate 3 is %0d, the model dropped %0d", gate_drops,
                         model.gates[3].drops));
  end
  check_model_certain();
  if ((with_gate && model_count(model.stream_gate, 90) == 0) ||
      model_count(model.stream_meter, 90) == 0 ||
      model_count(model.stream_sdu, 90) == 0 || model_count(model.stream_yellow, 90) == 0 ||
      model_count(model.stream_pass, 90) == 0)
    tb_error("the babbler missed a gate drop, meter drop, SDU drop, yellow or pass");

  // Latency of the well-behaved streams, without and with the babbler
  for (int stream = 0; stream < 2; stream++) begin
    values[stream][0] = latencies(91 + stream, 0, 999);
    values[stream][1] = latencies(91 + stream, 1000, 1999);
    if (values[stream][0].size() == 0 || values[stream][0].size() != values[stream][1].size())
      tb_error($sformatf("stream %0d: %0d and %0d latencies", 91 + stream,
                         values[stream][0].size(), values[stream][1].size()));
    foreach (values[stream][0][i]) begin
      real difference = values[stream][1][i] - values[stream][0][i];
      if (i >= values[stream][1].size()) break;
      if (difference > LatencyToleranceHighPs || difference < -LatencyToleranceLowPs) begin
        tb_error($sformatf("stream %0d: rank %0d latency %.1f ns with the babbler, %.1f ns without",
                           91 + stream, i, values[stream][1][i] / 1000.0,
                           values[stream][0][i] / 1000.0));
        break;
      end
    end
    tb_note($sformatf(
            "%s: stream %0d latency min/median/max %.1f/%.1f/%.1f ns without, %.1f/%.1f/%.1f ns with the babbler",
            name,
            91 + stream,
            quantile(values[stream][0], 0.0) / 1000.0,
            quantile(values[stream][0], 0.5) / 1000.0,
            quantile(values[stream][0], 1.0) / 1000.0,
            quantile(values[stream][1], 0.0) / 1000.0,
            quantile(values[stream][1], 0.5) / 1000.0,
            quantile(values[stream][1], 1.0) / 1000.0
            ));
  end
  tb_note($sformatf(
          "%s: babbler sent %0d, gate %0d, SDU %0d, meter %0d, passed %0d (yellow %0d)",
          name,
          babbler_sent,
          model_count(
              model.stream_gate, 90
          ),
          model_count(
              model.stream_sdu, 90
          ),
          model_count(
              model.stream_meter, 90
          ),
          model_count(
              model.stream_pass, 90
          ),
          model_count(
              model.stream_yellow, 90
          )
          ));
  check_stream_end();
endtask

task automatic test_uc5_babbler();
  run_babbler(0);
endtask

task automatic test_uc5_babbler_ct();
  run_babbler(1);
endtask

// Design review case 6 without the stream gate, which needs the gate list
// engine: cut-through babbler against the meter and the maximum SDU
task automatic test_dr_babbler_ct();
  run_babbler(1, 0);
endtask

// One stream of a null key from the given ports to one port, with a filter
task automatic single_stream(bf_sid_table mac_table, bit [47:0] destination, int handle,
                             bit [NumDest-1:0] ports);
  add_stream(mac_table, 0, destination, 200, handle, ports);
  write_sid_table(mac_table);
endtask

// Sends frames of the given lengths from a port, two microseconds apart
task automatic send_lengths(int port, bit [47:0] destination, int lengths[$], inout int marker,
                            input bit dei = 0, input real gap_ps = 2_000_000.0);
  real when_ps = $realtime + 1_000_000.0;
  foreach (lengths[i]) begin
    bf_frame frame = build_frame(destination, station(port, marker), lengths[i], 200, 3'd2,
                                 16'h8100, marker);
    marker++;
    if (dei) begin
      frame.data[14][4] = 1'b1;
      frame.set_fcs();
    end
    send_at(port, frame, when_ps);
    when_ps += gap_ps;
  end
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);
endtask

// Bucket limits: exactly the committed burst green, exactly the excess
// burst yellow, one byte more red, and the coupling flag
task automatic test_psfp_meter_limits();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination[3] = '{48'h0273_0000_0001, 48'h0273_0000_0002, 48'h0273_0000_0003};
  int marker = 0;
  watchdog_cycles = 1_000_000;
  setup_streams();
  for (int s = 0; s < 3; s++) add_stream(mac_table, 0, destination[s], 200, 100 + s, 9'h004);
  write_sid_table(mac_table);
  set_meter(10, 0, 1000, 0, 500);
  set_policed_filter(100, 1500, 10);
  record_free_cells();

  // L = 1,000 and 440 (with their tags) hit the buckets exactly
  send_lengths(0, destination[0], '{1004, 64, 444, 64}, marker);
  set_meter(10, 0, 1000, 0, 500);
  send_lengths(0, destination[0], '{1005, 505, 504, 1004, 64}, marker);
  if (model.meters[10].green != 2 || model.meters[10].yellow != 1 || model.meters[10].red != 2)
    tb_error("the model's colors at the bucket limits differ from the plan");

  // Overflow of the committed bucket fills the excess bucket only with the
  // coupling flag: 10 us at 0.4 bytes per tick brings 1,250 bytes
  set_meter(11, 6554, 200, 0, 1000, 1);
  set_meter(12, 6554, 200, 0, 1000, 0);
  set_policed_filter(101, 1500, 11);
  set_policed_filter(102, 1500, 12);
  send_lengths(0, destination[1], '{1004, 1004}, marker, 0, 10_000_000.0);
  send_lengths(0, destination[2], '{1004, 1004}, marker, 0, 10_000_000.0);
  if (model.meters[11].yellow != 2 || model.meters[12].red != 1)
    tb_error("the model's coupling results differ from the plan");

  for (int h = 100; h <= 102; h++) check_policing_counters(h);
  check_model_certain();
  tb_note($sformatf("psfp_meter_limits: second fill green %0d yellow %0d red %0d",
                    model.meters[10].green, model.meters[10].yellow, model.meters[10].red));
  check_stream_end();
endtask

// Color-aware meter with yellow input, drop on yellow and mark all red
task automatic test_psfp_meter_color();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination[3] = '{48'h0274_0000_0001, 48'h0274_0000_0002, 48'h0274_0000_0003};
  int marker = 0;
  bit [383:0] entry;
  int dei_seen = 0;
  watchdog_cycles = 1_000_000;
  setup_streams();
  for (int s = 0; s < 3; s++) add_stream(mac_table, 0, destination[s], 200, 104 + s, 9'h004);
  write_sid_table(mac_table);
  set_meter(13, 0, 2000, 0, 700, 0, 1);
  set_meter(14, 0, 2000, 0, 700, 0, 1, 1);
  set_meter(15, 0, 300, 0, 0, 0, 0, 0, 1);
  set_policed_filter(104, 1500, 13);
  set_policed_filter(105, 1500, 14);
  set_policed_filter(106, 1500, 15);
  record_free_cells();

  // Yellow input takes the excess bucket even with committed tokens left
  send_lengths(0, destination[0], '{304, 304, 304}, marker, 1);
  send_lengths(0, destination[0], '{304}, marker, 0);
  send_lengths(0, destination[1], '{304, 304}, marker, 1);
  send_lengths(0, destination[1], '{304}, marker, 0);

  // One red frame latches mark all red until the entry is written
  send_lengths(0, destination[2], '{204, 204, 64, 64}, marker);
  table_read(TableMeter, 15, entry);
  if (!entry[132]) tb_error("mark all frames red not set after a red frame");
  set_meter(15, 0, 300, 0, 0, 0, 0, 0, 1);
  send_lengths(0, destination[2], '{64}, marker);

  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.handle == 104 && scoreboard.results[i].seen.data[14][4])
      dei_seen++;
  end
  if (dei_seen != model_count(model.stream_yellow, 104))
    tb_error($sformatf("%0d copies left with DEI set, the model passed %0d yellow", dei_seen,
                       model_count(model.stream_yellow, 104)));
  if (model_count(model.stream_yellow, 104) == 0) tb_error("no yellow frame passed");
  for (int h = 104; h <= 106; h++) check_policing_counters(h);
  check_model_certain();
  tb_note($sformatf("psfp_meter_color: yellow %0d, dropped yellow %0d, red after the latch %0d",
                    model_count(model.stream_yellow, 104), model_count(model.stream_meter, 105),
                    model_count(model.stream_meter, 106)));
  check_stream_end();
endtask

// A cut-through frame is charged the maximum SDU, a store-and-forward one
// its length, on the same meter
task automatic test_psfp_meter_ct();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h0275_0000_0001;
  int marker = 0;
  int lengths[$];
  watchdog_cycles = 1_000_000;
  setup_streams(8'h05);
  single_stream(mac_table, destination, 108, 9'h004);
  set_meter(16, 0, 1500, 0, 0);
  set_policed_filter(108, 500, 16);
  record_free_cells();
  repeat (5) lengths.push_back(100);
  send_lengths(0, destination, lengths, marker);
  if (model.meters[16].green != 3) tb_error("the model did not charge the maximum SDU");
  set_meter(16, 0, 1500, 0, 0);
  lengths.delete();
  repeat (16) lengths.push_back(100);
  send_lengths(1, destination, lengths, marker);
  check_policing_counters(108);
  check_model_certain();
  tb_note($sformatf("psfp_meter_ct: 3 green of 5 cut-through, then %0d of 16 store-and-forward",
                    model.meters[16].green));
  check_stream_end();
endtask

// Frames of one meter from seven ports at once, so that their beats follow
// each other two cycles apart
task automatic test_psfp_meter_b2b();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h0276_0000_0001;
  bit [47:0] source = 48'h0276_0000_00AA;
  watchdog_cycles = 1_000_000;
  setup_streams();
  foreach (model.ports[p]) model.ports[p].sid_null_enable = 1;
  foreach (model.ports[p]) model.ports[p].sid_smac_enable = 0;
  write_port_controls();
  single_stream(mac_table, destination, 110, 9'h001);
  set_policed_filter(110, 1500, 17);
  record_free_cells();
  for (int round = 1; round <= 6; round++) begin
    real when_ps;
    set_meter(17, 0, 124 * round, 0, 0);
    when_ps = $realtime + 1_000_000.0;
    for (int p = 1; p < NumPorts; p++) send_at(p, build_frame(destination, source, 128, 200, 0,
                                                              16'h8100, round), when_ps);
    wait_sent_and_received();
    repeat (500) @(posedge clk_core);
  end
  check_policing_counters(110);
  check_model_certain();
  if (model_count(model.stream_pass, 110) != 21) tb_error("the model passed other than 21 frames");
  tb_note($sformatf("psfp_meter_b2b: %0d passed, %0d red", model_count(model.stream_pass, 110),
                    model_count(model.stream_meter, 110)));
  check_stream_end();
endtask

// Octet budget of a gate entry with and without the latch
task automatic test_psfp_gate_octets();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination[2] = '{48'h0277_0000_0001, 48'h0277_0000_0002};
  gate_entry_t entries[$];
  longint cycle_ns = 40_000;
  longint start_ns;
  int marker = 0;
  bit [31:0] value;
  watchdog_cycles = 1_500_000;
  setup_streams();
  for (int s = 0; s < 2; s++) add_stream(mac_table, 0, destination[s], 200, 112 + s, 9'h004);
  write_sid_table(mac_table);
  entries.push_back(gate_entry(1, cycle_ns, 1000));
  set_stream_gate(8, entries, 0, 1);
  set_stream_gate(9, entries, 0, 0);
  set_policed_filter(112, 1500, -1, 8);
  set_policed_filter(113, 1500, -1, 9);
  reg_write(RegIrqMask, 32'h10);
  record_free_cells();

  // Each pass: three 300-byte frames, then one that overruns, then a small one
  start_ns = (model.phc_at($realtime) / cycle_ns + 1) * cycle_ns;
  for (int pass = 0; pass < 2; pass++) begin
    int lengths[5] = '{304, 304, 304, 304, 64};
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 5; i++) begin
        send_at(0, build_frame(destination[s], station(0, marker), lengths[i], 200, 0, 16'h8100,
                               marker), time_of_phc(start_ns + pass * cycle_ns + 5_000 + s * 15_000
                                                    + i * 2000));
        marker++;
      end
    end
  end
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);
  reg_read(RegSgateStatus + 20'(SgateStride * 8), value);
  if (!value[2]) tb_error("octets exceeded latch of gate 8 not set");
  reg_read(RegIrqStatus, value);
  if (!value[4] || !irq) tb_error("interrupt source 4 not raised by the latch");
  reg_read(RegSgateStatus + 20'(SgateStride * 9), value);
  if (value[2]) tb_error("octets exceeded latch of gate 9 set without its enable");

  // Cleared by software, the gate passes again
  reg_write(RegSgateStatus + 20'(SgateStride * 8), 32'h4);
  model.gates[8].octets_latch = 0;
  start_ns = (model.phc_at($realtime) / cycle_ns + 1) * cycle_ns;
  send_at(0, build_frame(destination[0], station(0, marker), 304, 200, 0, 16'h8100, marker),
          time_of_phc(start_ns + 5_000));
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);
  for (int h = 112; h <= 113; h++) check_policing_counters(h);
  check_model_certain();
  tb_note($sformatf("psfp_gate_octets: gate drops %0d with the latch, %0d without",
                    model_count(model.stream_gate, 112), model_count(model.stream_gate, 113)));
  check_gate_drops(8);
  check_gate_drops(9);
  check_stream_end();
endtask

// An IPV moves a stream's frames to class 7 past a class 0 backlog, while
// frames outside the IPV entry wait behind it
task automatic test_psfp_gate_ipv();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h0278_0000_0001;
  bit [47:0] sink = 48'h0278_0000_0002;
  gate_entry_t entries[$];
  longint cycle_ns = 40_000;
  longint start_ns;
  real when_ps;
  int overtaken = 0;
  watchdog_cycles = 1_500_000;
  setup_streams();
  single_stream(mac_table, destination, 115, 9'h004);
  entries.push_back(gate_entry(1, cycle_ns / 2, 0, 1, 3'd7));
  entries.push_back(gate_entry(1, cycle_ns / 2));
  set_stream_gate(10, entries);
  set_policed_filter(115, 1500, -1, 10);
  write_mac_entry(2, sink, 2, 0);
  model.set_static_mac(2, sink, 9'h004);
  record_free_cells();

  // Two ports fill class 0 of port 2, then the stream sends in both entries
  start_ns = (model.phc_at($realtime) / cycle_ns + 1) * cycle_ns;
  when_ps = time_of_phc(start_ns);
  for (int i = 0; i < 24; i++) begin
    send_at(1, build_frame(sink, station(1, i), 1518, 200, 0, 16'h8100, i), when_ps);
    send_at(4, build_frame(sink, station(4, i), 1518, 200, 0, 16'h8100, i), when_ps);
  end
  for (int i = 0; i < 8; i++) begin
    longint offset_ns = i < 4 ? 2_000 + i * 4_000 : 22_000 + (i - 4) * 4_000;
    send_at(0, build_frame(destination, station(0, i), 200, 200, 0, 16'h8100, 100 + i),
            time_of_phc(start_ns + offset_ns));
  end
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);

  // An IPV frame must leave before class 0 frames that arrived earlier
  foreach (scoreboard.results[i]) begin
    bf_match ipv_copy = scoreboard.results[i];
    if (ipv_copy.copy.handle != 115 || ipv_copy.copy.traffic_class != 7) continue;
    foreach (scoreboard.results[j]) begin
      bf_match other = scoreboard.results[j];
      if (other.copy.egress == 2 && other.copy.traffic_class == 0 &&
          other.copy.ingress_end_ps < ipv_copy.copy.ingress_start_ps &&
          other.seen.start_ps > ipv_copy.seen.start_ps) begin
        overtaken++;
      end
    end
  end
  if (overtaken == 0) tb_error("no IPV frame overtook the class 0 backlog");
  check_policing_counters(115);
  check_model_certain();
  tb_note($sformatf("psfp_gate_ipv: IPV frames overtook %0d earlier class 0 frames", overtaken));
  check_gate_drops(10);
  check_stream_end();
endtask

// Waits until the latest eligibility time of the copies still expected has
// passed, because the drain gives up after a quiet time shorter than an
// ATS hold
task automatic wait_eligible();
  real latest_ps = 0.0;
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (200) @(posedge clk_core);
  foreach (scoreboard.expected[e, i, c]) begin
    foreach (scoreboard.expected[e][i][c][k]) begin
      if (scoreboard.expected[e][i][c][k].eligible_ps > latest_ps)
        latest_ps = scoreboard.expected[e][i][c][k].eligible_ps;
    end
  end
  while ($realtime < latest_ps + 2_000_000.0) @(posedge clk_core);
  wait_sent_and_received();
endtask

// Eligibility order of two streams in one group
task automatic check_eligibility(string name, int handles[$], output int held);
  bf_match sent[$];
  held = 0;
  foreach (scoreboard.results[i]) begin
    foreach (handles[h]) begin
      if (scoreboard.results[i].copy.handle == handles[h]) sent.push_back(scoreboard.results[i]);
    end
  end
  sent.sort(m) with (m.seen.start_ps);
  foreach (sent[i]) begin
    bf_ref_copy copy = sent[i].copy;
    if (copy.eligible_ps < 0.0) continue;
    if (sent[i].seen.start_ps < copy.eligible_ps - 2 * TickPs) begin
      tb_error($sformatf("%s: frame %0d left %.1f ns before its eligibility time", name,
                         payload_marker(copy.original),
                         (copy.eligible_ps - sent[i].seen.start_ps) / 1000.0));
    end
    if (copy.eligible_ps > copy.ingress_end_ps + 1_000_000.0) begin
      held++;
      if (sent[i].seen.start_ps > copy.eligible_ps + 2_000_000.0)
        tb_error($sformatf("%s: frame %0d left %.1f ns after its eligibility time", name,
                           payload_marker(copy.original),
                           (sent[i].seen.start_ps - copy.eligible_ps) / 1000.0));
    end
    if (i > 0 && sent[i-1].copy.eligible_ps > copy.eligible_ps + 2 * TickPs)
      tb_error($sformatf("%s: frame %0d left before frame %0d of an earlier eligibility time", name,
                         payload_marker(sent[i-1].copy.original), payload_marker(copy.original)));
  end
endtask

task automatic test_ats_order();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination[2] = '{48'h0279_0000_0001, 48'h0279_0000_0002};
  real when_ps;
  int held;
  int switches = 0;
  int last_handle = -1;
  watchdog_cycles = 1_500_000;
  setup_streams();
  for (int s = 0; s < 2; s++) add_stream(mac_table, 0, destination[s], 200, 116 + s, 9'h004);
  write_sid_table(mac_table);
  set_ats(20, 2, 6400, 1000, 1 << 26);
  set_ats(21, 2, 12800, 600, 1 << 26);
  set_policed_filter(116, 1500, -1, -1, 20);
  set_policed_filter(117, 1500, -1, -1, 21);
  record_free_cells();

  when_ps = $realtime + 1_000_000.0;
  for (int i = 0; i < 4; i++) begin
    send_at(0, build_frame(destination[0], station(0, i), 404, 200, 3'd3, 16'h8100, i), when_ps);
    send_at(1, build_frame(destination[1], station(1, i), 304, 200, 3'd3, 16'h8100, 10 + i),
            when_ps + 100_000.0);
  end
  wait_eligible();
  repeat (500) @(posedge clk_core);
  check_eligibility("ats_order", '{116, 117}, held);
  foreach (scoreboard.results[i]) begin
    int handle = scoreboard.results[i].copy.handle;
    if (handle != 116 && handle != 117) continue;
    if (last_handle >= 0 && handle != last_handle) switches++;
    last_handle = handle;
  end
  if (held < 3) tb_error($sformatf("only %0d frames were held by their eligibility time", held));
  if (switches < 2) tb_error("the two streams did not interleave at the egress");
  for (int h = 116; h <= 117; h++) check_policing_counters(h);
  check_model_certain();
  tb_note($sformatf("ats_order: %0d frames held, %0d switches between the streams", held, switches));
  check_stream_end();
endtask

// The worked example of the Interface document: three 1,000-byte frames at
// once, and a maximum residence time below 25,000 ticks discards the third
task automatic test_ats_residence();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h027A_0000_0001;
  bit [47:0] source = 48'h027A_0000_00AA;
  real when_ps;
  int held;
  watchdog_cycles = 1_500_000;
  setup_streams();
  single_stream(mac_table, destination, 118, 9'h008);
  set_ats(22, 3, 6400, 2000, 20000);
  set_policed_filter(118, 1500, -1, -1, 22);
  record_free_cells();

  when_ps = $realtime + 1_000_000.0;
  for (int p = 0; p < 3; p++) send_at(p, build_frame(destination, source, 1004, 200, 0, 16'h8100, 1),
                                      when_ps);
  send_at(0, build_frame(destination, source, 1004, 200, 0, 16'h8100, 2), when_ps + 20_000_000.0);
  send_at(1, build_frame(destination, source, 1004, 200, 0, 16'h8100, 3), when_ps + 20_100_000.0);
  wait_eligible();
  repeat (500) @(posedge clk_core);
  if (model_count(model.ats_discard, 118) != 2) tb_error("the model did not discard two frames");
  check_eligibility("ats_residence", '{118}, held);
  check_policing_counters(118);
  check_model_certain();
  tb_note($sformatf("ats_residence: %0d discarded, %0d held", model_count(model.ats_discard, 118),
                    held));
  check_stream_end();
endtask

`BF_TEST(uc5_babbler)
`BF_TEST(uc5_babbler_ct)
`BF_TEST(dr_babbler_ct)
`BF_TEST(psfp_meter_limits)
`BF_TEST(psfp_meter_color)
`BF_TEST(psfp_meter_ct)
`BF_TEST(psfp_meter_b2b)
`BF_TEST(psfp_gate_octets)
`BF_TEST(psfp_gate_ipv)
`BF_TEST(ats_order)
`BF_TEST(ats_residence)

// Backward PHC step during a stream gate cycle: the state at the step is
// kept until the first cycle start after the step, then the list restarts
task automatic test_psfp_gate_step();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h027B_0000_0001;
  gate_entry_t entries[$];
  longint cycle_ns = 40_000;
  longint step_ns = -10_000;
  longint start_ns;
  longint step_at_ns;
  longint after_ns[$] = '{25_000, 32_000, 45_000, 65_000};
  longint before_ns[$] = '{5_000, 25_000, 45_000};
  int marker = 0;
  watchdog_cycles = 1_500_000;
  setup_streams();
  single_stream(mac_table, destination, 120, 9'h004);
  entries.push_back(gate_entry(1, cycle_ns / 2));
  entries.push_back(gate_entry(0, cycle_ns / 2));
  set_stream_gate(11, entries);
  set_policed_filter(120, 1500, -1, 11);
  record_free_cells();

  // Open, closed, open before the step, which comes 15 us into a cycle
  start_ns = (model.phc_at($realtime) / cycle_ns + 1) * cycle_ns;
  foreach (before_ns[i]) begin
    send_at(0, build_frame(destination, station(0, marker), 200, 200, 0, 16'h8100, marker),
            time_of_phc(start_ns + before_ns[i]));
    marker++;
  end
  step_at_ns = start_ns + 2 * cycle_ns + 15_000;
  while (model.phc_at($realtime) < step_at_ns) @(posedge clk_core);
  reg_write(RegTimeStepLow, 32'(step_ns));
  reg_write(RegTimeStepHigh, 32'(step_ns >> 32));
  model.gates[11].step(model.phc_at($realtime), step_ns);
  model.phc_origin_ns += step_ns;

  // 25 and 32 us into the cycle of the new time base the list would be
  // closed, but the open state is kept until the next cycle start
  foreach (after_ns[i]) begin
    send_at(0, build_frame(destination, station(0, marker), 200, 200, 0, 16'h8100, marker),
            time_of_phc(start_ns + 2 * cycle_ns + after_ns[i]));
    marker++;
  end
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);
  if (model_count(model.stream_pass, 120) != 5 || model_count(model.stream_gate, 120) != 2)
    tb_error("the model's gate results across the step differ from the plan");
  check_policing_counters(120);
  check_model_certain();
  tb_note($sformatf("psfp_gate_step: %0d passed, %0d gate drops, restart at PHC %0d ns",
                    model_count(model.stream_pass, 120), model_count(model.stream_gate, 120),
                    model.gates[11].hold_until_ns));
  check_gate_drops(11);
  check_stream_end();
endtask

`BF_TEST(psfp_gate_step)

// Stream gate entries of 200 ns
localparam longint ShortEntryNs = 200;
localparam longint ShortPhaseStepNs = 8;
localparam longint ShortEdgeMarginNs = 16;
localparam longint ShortFrameSpacingNs = 1600;
localparam int ShortRounds = 2;

task automatic test_psfp_gate_short();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h027C_0000_0001;
  gate_entry_t entries[$];
  longint cycle_ns = 2 * ShortEntryNs;
  longint start_ns;
  longint phases[$];
  int marker = 0;
  int sent = 0;
  int open_phases = 0;
  watchdog_cycles = 1_500_000;
  setup_streams();
  single_stream(mac_table, destination, 122, 9'h004);
  entries.push_back(gate_entry(1, ShortEntryNs));
  entries.push_back(gate_entry(0, ShortEntryNs));
  set_stream_gate(12, entries);
  set_policed_filter(122, 1514, -1, 12);
  record_free_cells();

  // PHC against simulation time from the cycle the gate monitor has seen,
  // which is closer than the snapshot's write
  @(posedge clk_core);
  tb_note($sformatf("psfp_gate_short: snapshot PHC origin off by %0d ns from the PHC of the last cycle",
                    model.phc_at($realtime - CorePeriodPs) - u_gate_monitor.phc_now));
  model.phc_origin_ps = $realtime - CorePeriodPs;
  model.phc_origin_ns = u_gate_monitor.phc_now;
  model.gate_margin_ns = ShortEdgeMarginNs;

  // Phases of the cycle, open and closed, that keep a margin of twice the
  // edge margin before the receive clock moves the start
  for (longint phase = 0; phase < cycle_ns; phase += ShortPhaseStepNs) begin
    longint into_entry = phase % ShortEntryNs;
    if (into_entry < 2 * ShortEdgeMarginNs || into_entry > ShortEntryNs - 2 * ShortEdgeMarginNs) continue;
    phases.push_back(phase);
    if (phase < ShortEntryNs) open_phases++;
  end

  // One frame every 1.6 us (four cycles), each at the next phase
  start_ns = (model.phc_at($realtime) / cycle_ns + 4) * cycle_ns;
  for (int round = 0; round < ShortRounds; round++) begin
    foreach (phases[i]) begin
      longint at_ns = start_ns + longint'(sent) * ShortFrameSpacingNs + phases[i];
      send_at(0, build_frame(destination, station(0, marker), 1518, 200, 0, 16'h8100, marker),
              time_of_phc(at_ns));
      marker++;
      sent++;
    end
  end
  wait_sent_and_received();
  repeat (500) @(posedge clk_core);

  // Every frame decided by its arrival, half of them open
  check_model_certain();
  if (model_count(model.stream_pass, 122) != ShortRounds * open_phases ||
      model_count(model.stream_gate, 122) != sent - ShortRounds * open_phases) begin
    tb_error($sformatf("psfp_gate_short: the model passed %0d and dropped %0d of %0d, the phases give %0d open",
                       model_count(model.stream_pass, 122), model_count(model.stream_gate, 122), sent,
                       ShortRounds * open_phases));
  end
  tb_note($sformatf("psfp_gate_short: %0d frames at %0d phases, model passes %0d and drops %0d at the gate",
                    sent, phases.size(), model_count(model.stream_pass, 122),
                    model_count(model.stream_gate, 122)));
  check_policing_counters(122);
  check_gate_drops(12);
  check_stream_end();
endtask

`BF_TEST(psfp_gate_short)

// Stream gate edges. The gate is open for 2 us and closed for 2 us, and a
// 100-byte frame of its stream starts near every opening and every
// closing, from 48 ns before to 48 ns after it, for each value of
// RX_CAPTURE_DELAY in turn. A delay of 60 moves the arrival by 33.6 ns,
// so the sweep reaches 48 ns to keep decided frames on both sides of the
// moved edge. A frame may be judged by the state of the
// cycle before or after the one of its start character, so the model
// leaves a frame undecided when the gate changes within that span.
localparam bit [19:0] RegRxCaptureDelay = 20'h2_0040;
localparam int RxCaptureDelayReset = 18;
localparam real QuarterTickPs = 800.0;
localparam longint EdgeHalfNs = 2000;
localparam real EdgeSweepPs = 48_000.0;
localparam real EdgeStepPs = 2_000.0;
// The release lead puts the start character from 3.2 ns before to 3.2 ns
// after the planned time, on lane 0 of an idle link
localparam real EdgeReleaseLeadPs = 1.5 * XgmiiPeriodPs;
localparam real EdgeBeforePs = 2 * CorePeriodPs + 1_000.0;
localparam real EdgeAfterPs = CorePeriodPs + 1_000.0;
// Away from the reset value the capture's own quarter tick decides the
// rounding, so the span grows by half a tick on each side
localparam real EdgeRoundingPs = CorePeriodPs / 2.0;
localparam int EdgeHandle = 124;
localparam int EdgeGate = 13;

typedef struct {
  int delay;
  bit opening;
  real edge_ps;
} edge_plan_t;

task automatic test_psfp_gate_edge();
  bf_sid_table mac_table = new(0);
  bit [47:0] destination = 48'h027D_0000_0001;
  gate_entry_t entries[$];
  int delays[3] = '{RxCaptureDelayReset, 0, 60};
  edge_plan_t plans[int];
  count_map_t delivered;
  int marker = 0;
  int mismatched = 0;
  int undecided = 0;
  int decided_pass[3][2];
  int decided_drop[3][2];
  int against[3][2];
  real against_from_ps[3][2];
  real against_to_ps[3][2];
  watchdog_cycles = 1_500_000;
  setup_streams();
  single_stream(mac_table, destination, EdgeHandle, 9'h004);
  entries.push_back(gate_entry(1, EdgeHalfNs));
  entries.push_back(gate_entry(0, EdgeHalfNs));
  set_stream_gate(EdgeGate, entries);
  set_policed_filter(EdgeHandle, 1514, -1, EdgeGate);
  record_free_cells();

  // PHC against simulation time from the cycle the gate monitor has seen
  @(posedge clk_core);
  model.phc_origin_ps = $realtime - CorePeriodPs;
  model.phc_origin_ns = u_gate_monitor.phc_now;
  model.gate_margin_ns = 0;

  // The capture delay calibrates the receive capture to the start
  // character at its reset value, so another value moves the arrival by
  // its difference in quarter ticks
  foreach (delays[d]) begin
    longint first_ns;
    int steps = int'(2.0 * EdgeSweepPs / EdgeStepPs) + 1;
    reg_write(RegRxCaptureDelay, 32'(delays[d]));
    model.arrival_shift_ps = real'(delays[d] - RxCaptureDelayReset) * QuarterTickPs;
    model.gate_before_ps = EdgeBeforePs + (delays[d] == RxCaptureDelayReset ? 0.0 : EdgeRoundingPs);
    model.gate_after_ps = EdgeAfterPs + (delays[d] == RxCaptureDelayReset ? 0.0 : EdgeRoundingPs);
    first_ns = (model.phc_at($realtime) / (2 * EdgeHalfNs) + 2) * (2 * EdgeHalfNs);
    for (int k = 0; k < steps; k++) begin
      real offset_ps = -EdgeSweepPs + real'(k) * EdgeStepPs;
      for (int half = 0; half < 2; half++) begin
        edge_plan_t plan;
        plan.delay = delays[d];
        plan.opening = half == 0;
        plan.edge_ps = time_of_phc(first_ns + longint'(2 * k + half) * EdgeHalfNs);
        plans[marker] = plan;
        send_at(0, build_frame(destination, station(0, marker), 100, 200, 0, 16'h8100, marker),
                plan.edge_ps + offset_ps - EdgeReleaseLeadPs);
        marker++;
      end
    end
    wait_sent_and_received();
    repeat (500) @(posedge clk_core);
  end
  model.gate_before_ps = 0.0;
  model.gate_after_ps = 0.0;

  // Every decided frame as the model has it, every undecided one settled
  delivered = delivered_markers(2);
  foreach (model.gate_decisions[i]) begin
    gate_decision_t decision = model.gate_decisions[i];
    int number = frame_marker(decision.frame);
    bit passed = delivered.exists(number);
    int d;
    edge_plan_t plan;
    real after_ps;
    string side;
    string change;
    if (!plans.exists(number)) continue;
    plan = plans[number];
    d = plan.delay == RxCaptureDelayReset ? 0 : plan.delay == 0 ? 1 : 2;
    after_ps = decision.frame.start_ps - plan.edge_ps;
    if (decision.frame.start_lane != 0) tb_note($sformatf("psfp_gate_edge: frame %0d started on lane %0d", number,
                                                          decision.frame.start_lane));
    if (!decision.decided) begin
      undecided++;
      model.resolve_gate(decision, passed);
      continue;
    end
    if (decision.pass) decided_pass[d][plan.opening]++;
    else decided_drop[d][plan.opening]++;
    if (passed != decision.pass) begin
      if (against[d][plan.opening] == 0 || after_ps < against_from_ps[d][plan.opening]) begin
        against_from_ps[d][plan.opening] = after_ps;
      end
      if (against[d][plan.opening] == 0 || after_ps > against_to_ps[d][plan.opening]) begin
        against_to_ps[d][plan.opening] = after_ps;
      end
      against[d][plan.opening]++;
      mismatched++;
      side = after_ps < 0.0 ? "before" : "after";
      change = plan.opening ? "opened" : "closed";
      tb_error($sformatf("psfp_gate_edge: RX_CAPTURE_DELAY %0d, start character %.1f ns %s the gate %s: the gate state gives %s, the bridge %s it",
                         plan.delay, (after_ps < 0.0 ? -after_ps : after_ps) / 1000.0, side, change,
                         decision.pass ? "pass" : "drop", passed ? "passed" : "dropped"));
    end
  end
  if (model.gate_decisions.size() != marker) begin
    tb_error($sformatf("psfp_gate_edge: the model judged %0d of %0d frames at the gate",
                       model.gate_decisions.size(), marker));
  end
  foreach (delays[d]) begin
    tb_note($sformatf("psfp_gate_edge: RX_CAPTURE_DELAY %0d, openings %0d pass %0d drop, closings %0d pass %0d drop decided",
                      delays[d], decided_pass[d][1], decided_drop[d][1], decided_pass[d][0],
                      decided_drop[d][0]));
    for (int half = 0; half < 2; half++) begin
      if (against[d][half] == 0) continue;
      tb_note($sformatf("psfp_gate_edge: RX_CAPTURE_DELAY %0d, %0d frames against the gate state at %s, from %.1f to %.1f ns after the edge",
                        delays[d], against[d][half], half ? "openings" : "closings",
                        against_from_ps[d][half] / 1000.0, against_to_ps[d][half] / 1000.0));
    end
    for (int half = 0; half < 2; half++) begin
      if (decided_pass[d][half] == 0 || decided_drop[d][half] == 0) begin
        tb_error($sformatf("psfp_gate_edge: cover: RX_CAPTURE_DELAY %0d has no decided frame on one side of a%s",
                           delays[d], half ? "n opening" : " closing"));
      end
    end
  end
  tb_note($sformatf("psfp_gate_edge: %0d frames, %0d undecided, %0d against the gate state", marker, undecided,
                    mismatched));
  reg_write(RegRxCaptureDelay, 32'(RxCaptureDelayReset));
  check_policing_counters(EdgeHandle);
  check_gate_drops(EdgeGate);
  check_stream_end();
endtask

`BF_TEST(psfp_gate_edge)
