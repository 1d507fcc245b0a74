// Frame preemption at the top level: merge sublayer partners and the bridge pair

localparam bit [19:0] RegPortStatus = 20'h1_0000;
localparam bit [19:0] RegVerifyTime = 20'h1_0804;
localparam bit [19:0] RegPreemptEvent = 20'h1_0808;
localparam int CounterRxFrames = 0;
localparam int CounterTxFragments = 19;
localparam int CounterRxFragments = 20;
localparam int CounterRxAssemblyError = 21;
localparam int CounterRxSmdError = 23;
localparam int CounterRxAssemblyOk = 24;
localparam real VerifyUnitPs = 409_600.0;
localparam int ExpressAllowanceCycles = 20;
localparam int StatusTimeoutCycles = 400_000;

// Pair harness

bit [31:0] pair_initial_free_cells = 0;
int mac_ways_used[int];

function automatic bit [47:0] pair_station(int port, int index = 0);
  return {8'h02, 8'hB2, 8'(port), 8'h00, 16'(index)};
endfunction

function automatic void pair_ingress(bf_frame frame, int port);
  bf_ref_copy copies[$];
  void'(pair_model.forward(frame, port, copies));
  foreach (copies[i]) pair_scoreboard.add(copies[i]);
endfunction

function automatic void pair_egress(bf_frame frame);
  pair_capture[frame.port].write(frame);
  if (frame.xgmii_error || frame.unterminated) pair_capture_expect[frame.port].push_back("error");
  else pair_capture_expect[frame.port].push_back(frame.fcs_good() ? "good" : "stomped");
  if (frame.unterminated) begin
    tb_error($sformatf("second bridge port %0d frame ended without terminate", frame.port));
    return;
  end
  void'(pair_scoreboard.observe(frame));
endfunction

// Every core cycle of a pair test. What the first bridge sends on the link
// is received by the second, and the other way round.
function automatic void pair_traffic();
  for (int p = 0; p < NumPorts; p++) begin
    while (xgmii_sent[NumPorts+p].size() != 0) pair_ingress(xgmii_sent[NumPorts+p].pop_front(), p);
    while (xgmii_received[NumPorts+p].size() != 0) pair_egress(xgmii_received[NumPorts+p].pop_front());
  end
  while (mm_link_received[PairPort].size() != 0) begin
    pair_ingress(mm_link_received[PairPort].pop_front(), PairPort);
  end
  while (mm_link_received[NumPorts+PairPort].size() != 0) begin
    ingress_frame(mm_link_received[NumPorts+PairPort].pop_front(), PairPort);
  end
endfunction

task automatic start_pair();
  pair_clocks = 1;
  pair_link = 1;
  for (int p = 0; p < NumPorts; p++) begin
    rx_reset_request[NumPorts+p] = 8;
    tx_reset_request[NumPorts+p] = 8;
  end
  pair_core_reset_request = 16;
  repeat (60) @(posedge clk_core);
  while (pair_rst_core) @(posedge clk_core);
  for (int p = NumPorts; p < NumLinks; p++) begin
    while (rx_reset_active[p] || tx_reset_active[p]) @(posedge clk_core);
  end
  repeat (4) @(posedge clk_core);
  register_bridge = 1;
  wait_init_done();
  register_bridge = 0;
  foreach (pair_capture[e]) begin
    pair_capture[e] = new;
    void'(pair_capture[e].open($sformatf("%s/%s_pair_port%0d.pcap", build_dir, test_name, e)));
  end
endtask

// Static unicast entry in the next free way of its bucket, from way 3 down
task automatic add_static_mac(int bridge, bit [47:0] mac, int destination);
  int bucket = mac_bucket(1, mac);
  int key = bridge * MacBucketCount + bucket;
  bit [383:0] entry = 0;
  if (!mac_ways_used.exists(key)) mac_ways_used[key] = 0;
  if (mac_ways_used[key] == 4) begin
    tb_error($sformatf("bucket %0d of bridge %0d is full", bucket, bridge));
    return;
  end
  entry[47:0] = mac;
  entry[59:48] = 12'd1;
  entry[73:64] = 10'(destination);
  entry[94] = 1;
  entry[95] = 1;
  register_bridge = bridge;
  table_write(TableMac, 4 * bucket + 3 - mac_ways_used[key], entry);
  register_bridge = 0;
  mac_ways_used[key]++;
  if (bridge == 1) pair_model.set_static_mac(1, mac, 9'd1 << destination);
  else model.set_static_mac(1, mac, 9'd1 << destination);
endtask

// VLAN 1 untagged and VLAN 100 tagged on every port, learning off, so that
// static entries alone steer the frames
function automatic void preempt_vlans(bf_ref_model settings, bit cut_through);
  foreach (settings.ports[p]) begin
    settings.ports[p].pvid = 12'd1;
    settings.ports[p].ct_enable = cut_through && p < HostPort;
  end
  settings.set_vlan(1, 9'h0FF, 8'hFF, 1, 0);
  settings.set_vlan(100, 9'h0FF, 8'h00, 1, 0);
endfunction

function automatic void preempt_port(bf_ref_model settings, int port, bit verify, int add_frag_size = 0);
  settings.ports[port].preempt_enable = 1;
  settings.ports[port].verify_enable = verify;
  settings.ports[port].add_frag_size = add_frag_size;
  settings.ports[port].express_classes = 8'h80;
endfunction

// Every end-of-traffic check of the second bridge, and its captures
task automatic finish_pair();
  bit [31:0] saved = initial_free_cells;
  pair_scoreboard.finish();
  register_bridge = 1;
  initial_free_cells = pair_initial_free_cells;
  end_of_traffic_checks();
  initial_free_cells = saved;
  register_bridge = 0;
  foreach (pair_capture[e]) begin
    int fd;
    pair_capture[e].close();
    fd = $fopen($sformatf("%s/%s_pair_port%0d.pcap.expect", build_dir, test_name, e), "w");
    foreach (pair_capture_expect[e][i]) $fwrite(fd, "%s\n", pair_capture_expect[e][i]);
    $fclose(fd);
  end
  tb_note($sformatf("%s second bridge: %s", test_name, pair_scoreboard.report()));
endtask

// Merge sublayer checks

task automatic port_status(int bridge, int port, output bit [31:0] status);
  register_bridge = bridge;
  reg_read(RegPortStatus + 20'('h100 * port), status);
  register_bridge = 0;
endtask

// Waits for a verify status and checks preemption active with it
task automatic wait_verify_status(int bridge, int port, int wanted, string what,
                                  bit active_unverified = 0);
  bit [31:0] status;
  for (int polls = 0; polls < StatusTimeoutCycles / 32; polls++) begin
    port_status(bridge, port, status);
    if (int'(status[5:4]) == wanted) break;
    repeat (32) @(posedge clk_core);
  end
  if (int'(status[5:4]) != wanted) begin
    tb_error($sformatf("%s: verify status of port %0d is %0d, expected %0d", what, port, status[5:4],
                       wanted));
  end else if (status[3] != (wanted == 2 || (wanted == 0 && active_unverified))) begin
    tb_error($sformatf("%s: port %0d shows preemption active %0d with verify status %0d", what, port,
                       status[3], wanted));
  end
endtask

task automatic expect_bridge_counter(int bridge, string what, int code, int index,
                                     longint unsigned expected);
  register_bridge = bridge;
  expect_counter(what, code, index, expected);
  register_bridge = 0;
endtask

// Link records: mPackets of a kind, continuations, frames cut
function automatic int count_mpackets(int link, mpacket_e kind, real after_ps = 0.0);
  int count = 0;
  foreach (mm_seen[link][i]) if (mm_seen[link][i].kind == kind && mm_seen[link][i].start_ps >= after_ps) count++;
  return count;
endfunction

function automatic int frames_cut(int link);
  int count = 0;
  foreach (mm_seen[link][i]) begin
    if (mm_seen[link][i].kind == MP_START && !mm_seen[link][i].final_fragment) count++;
  end
  return count;
endfunction

function automatic real first_mpacket_ps(int link, mpacket_e kind);
  foreach (mm_seen[link][i]) if (mm_seen[link][i].kind == kind) return mm_seen[link][i].start_ps;
  return -1.0;
endfunction

// Frames of a given PCP: the tag's PCP is rewritten, an untagged frame
// gets the ingress port's default PCP
function automatic bf_frame frame_with_pcp(bf_frame template, bit [47:0] destination,
                                           bit [47:0] source, bit [2:0] pcp);
  bf_frame frame = template.copy();
  frame.set_dmac(destination);
  frame.set_smac(source);
  if (frame.has_tag()) frame.data[14][7:5] = pcp;
  frame.set_fcs();
  frame.release_ps = 0.0;
  frame.idle_before = 0;
  frame.preemptable = 0;
  frame.cut_after.delete();
  return frame;
endfunction

function automatic int find_result(bf_scoreboard board, int egress, bit [47:0] source, int from = 0);
  for (int i = from; i < board.results.size(); i++) begin
    if (board.results[i].copy.egress == egress && board.results[i].seen.smac() == source) return i;
  end
  return -1;
endfunction

task automatic wait_result(bf_scoreboard board, int egress, bit [47:0] source, int from,
                           output int index);
  index = -1;
  for (int polls = 0; polls < 2000 && index < 0; polls++) begin
    index = find_result(board, egress, source, from);
    if (index < 0) repeat (16) @(posedge clk_core);
  end
  if (index < 0) tb_error($sformatf("frame from %012h never left port %0d", source, egress));
endtask

// Use case 2 on the bridge pair
localparam int Uc2ExpressFrames = 20;
localparam int Uc2LongPorts = 3;
localparam int Uc2QueueCells = 48;

real uc2_worst_wait_ps = 0.0;

task automatic test_uc2_preempt();
  bf_frame templates[$];
  bf_frame short_templates[$];
  bf_frame express[$];
  bf_frame loaded[$];
  real idle_latency[Uc2ExpressFrames];
  real bound_ps;
  real allowed_ps;
  real release_ps;
  real worst_ps = 0.0;
  int worst_length = 0;
  int express_inside_before;
  int link_fragments;
  int reverse_fragments;
  int link_frames = 0;
  int reverse_frames = 0;
  int wrong_kind = 0;
  longint unsigned admission_drops;
  watchdog_cycles = 3_000_000;

  foreach (mm_enable[l]) mm_clear(l);
  foreach (mm_enable[l]) begin
    if (l % NumPorts != PairPort) continue;
    mm_enable[l] = 1;
    mm_link[l] = 1;
    mm_respond_enable[l] = 0;
  end
  reset_all();
  wait_init_done();
  start_pair();

  // Both bridges: cut-through everywhere, port 7 preemptable below class 7
  preempt_vlans(model, 1);
  preempt_vlans(pair_model, 1);
  preempt_port(model, PairPort, 1);
  preempt_port(pair_model, PairPort, 1);
  model.ports[0].default_pcp = 3'd7;
  model.ports[1].default_pcp = 3'd0;
  model.ports[2].default_pcp = 3'd2;
  model.ports[3].default_pcp = 3'd5;
  for (int p = 4; p < 7; p++) model.ports[p].default_pcp = 3'd1;
  pair_model.ports[0].default_pcp = 3'd7;
  pair_model.ports[1].default_pcp = 3'd3;
  reg_write(RegVerifyTime, 32'd25);
  register_bridge = 1;
  reg_write(RegVerifyTime, 32'd25);
  register_bridge = 0;
  program_bridge_with(model);
  register_bridge = 1;
  program_bridge_with(pair_model);
  register_bridge = 0;

  // Frames to the second bridge's ports cross the link, and back
  for (int p = 0; p < NumPorts; p++) begin
    if (p == PairPort) continue;
    add_static_mac(0, pair_station(p), PairPort);
    add_static_mac(1, pair_station(p), p);
    add_static_mac(0, station(p), p);
    add_static_mac(1, station(p), PairPort);
  end

  // Short class queues on port 7, so that the backlog drains quickly
  for (int c = 0; c < 7; c++) begin
    reg_write(qm_address(RegQmClassMin, PairPort, c), 16);
    reg_write(qm_address(RegQmClassMax, PairPort, c), Uc2QueueCells);
  end
  record_free_cells();
  register_bridge = 1;
  reg_read(RegFreeCells, pair_initial_free_cells);
  register_bridge = 0;
  model.optional_egress[PairPort] = 1;

  wait_verify_status(0, PairPort, 2, "first bridge");
  wait_verify_status(1, PairPort, 2, "second bridge");
  if (first_mpacket_ps(NumPorts + PairPort, MP_RESPOND) < 0.0) tb_error("no respond from the second bridge");

  load_frames("lengths.pcap", templates);
  load_frames("len64.pcap", short_templates);
  for (int k = 0; k < Uc2ExpressFrames; k++) begin
    int length_index = $urandom_range(templates.size() - 1);
    express.push_back(frame_with_pcp(templates[length_index], pair_station(4), station(0, k + 1), 3'd7));
  end

  // Idle pair
  foreach (express[k]) begin
    bf_frame frame = express[k].copy();
    int found;
    int first = pair_scoreboard.results.size();
    send(0, frame);
    wait_result(pair_scoreboard, 4, frame.smac(), first, found);
    if (found >= 0) idle_latency[k] = pair_scoreboard.results[found].seen.start_ps - frame.start_ps;
    repeat (100) @(posedge clk_core);
  end
  express_inside_before = mm_express_inside[PairPort];

  // Saturation from ports 1 to 6 and from the second bridge
  for (int p = 1; p < 7; p++) begin
    int count = p <= Uc2LongPorts ? 90 : 800;
    for (int i = 0; i < count; i++) begin
      bf_frame template = p <= Uc2LongPorts ? templates[$urandom_range(templates.size() - 1)] :
          short_templates[i % short_templates.size()];
      bit [2:0] pcp = template.has_tag() ? template.data[14][7:5] : 3'd0;
      send(p, frame_with_pcp(template, pair_station(p == 4 ? 1 : p), station(p, i),
                             pcp == 3'd7 ? 3'd6 : pcp));
    end
  end
  for (int i = 0; i < 50; i++) begin
    bf_frame frame = frame_with_pcp(templates[$urandom_range(templates.size() - 1)], station(5),
                                    pair_station(1, i), 3'd3);
    frame.idle_before = 400;
    send(NumPorts + 1, frame);
  end

  // Express frames at random phases, after the queues have filled
  release_ps = $realtime + 4_000_000.0;
  foreach (express[k]) begin
    bf_frame frame = express[k].copy();
    frame.release_ps = release_ps;
    send(0, frame);
    loaded.push_back(frame);
    if (k % 3 == 0) begin
      bf_frame back = frame_with_pcp(templates[$urandom_range(templates.size() - 1)], station(6),
                                     pair_station(0, k), 3'd7);
      back.release_ps = release_ps + 700_000.0;
      send(NumPorts + 0, back);
    end
    release_ps += 1_600_000.0 + real'($urandom_range(1600)) * 1000.0;
  end

  wait_sent_and_received();
  for (int polls = 0; polls < 20000 && pair_scoreboard.pending() != 0; polls++) begin
    repeat (16) @(posedge clk_core);
  end
  wait_egress_quiet(5_000_000.0);

  // Reverse cut on an idle link. The loaded phase leaves it to chance,
  // because its reverse traffic has gaps.
  begin
    real reverse_ps = $realtime + 1_000_000.0;
    send_at(NumPorts + 1, frame_with_pcp(template_of_length(templates, 1500), station(5),
                                         pair_station(1, 1000), 3'd3), reverse_ps);
    send_at(NumPorts + 0, frame_with_pcp(template_of_length(templates, 200), station(6),
                                         pair_station(0, 1000), 3'd7), reverse_ps + 600_000.0);
    wait_sent_and_received();
    wait_egress_quiet(2_000_000.0);
  end

  // Express waits against the model's bound plus the implementation's share
  bound_ps = express_wait_bound_ps(0);
  allowed_ps = bound_ps + ExpressAllowanceCycles * CorePeriodPs;
  foreach (express[k]) begin
    int found = find_result(pair_scoreboard, 4, station(0, k + 1), 0);
    int later = found >= 0 ? find_result(pair_scoreboard, 4, station(0, k + 1), found + 1) : -1;
    real wait_ps;
    if (later < 0) begin
      tb_error($sformatf("express frame %0d was not delivered through the loaded pair", k));
      continue;
    end
    wait_ps = pair_scoreboard.results[later].seen.start_ps - loaded[k].start_ps - idle_latency[k];
    if (wait_ps > worst_ps) begin
      worst_ps = wait_ps;
      worst_length = express[k].data.size();
    end
    if (wait_ps > allowed_ps) begin
      tb_error($sformatf("express frame %0d (%0d bytes) waited %.1f ns, bound %.1f ns plus %0d cycles",
                         k, express[k].data.size(), wait_ps / 1000.0, bound_ps / 1000.0,
                         ExpressAllowanceCycles));
    end
  end
  uc2_worst_wait_ps = worst_ps;
  tb_note($sformatf("uc2_preempt: worst express wait %.1f ns (%0d bytes), bound %.1f ns + %0d cycles = %.1f ns",
                    worst_ps / 1000.0, worst_length, bound_ps / 1000.0, ExpressAllowanceCycles,
                    allowed_ps / 1000.0));

  // Express classes on SMD-E, the others on SMD-S
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    if (found.copy.egress != PairPort) continue;
    if (found.copy.ingress == PairPort) continue;
    link_frames++;
    if (found.seen.preemptable != (found.copy.traffic_class != 7)) wrong_kind++;
  end
  foreach (pair_scoreboard.results[i]) begin
    if (pair_scoreboard.results[i].copy.egress == PairPort) reverse_frames++;
  end
  check_count("frames on the link in the wrong MAC", wrong_kind, 0);

  // Cover points
  link_fragments = count_mpackets(PairPort, MP_CONTINUE);
  reverse_fragments = count_mpackets(NumPorts + PairPort, MP_CONTINUE);
  tb_note($sformatf(
          "uc2_preempt: %0d frames on the link, %0d cut into %0d continuations, %0d express frames inside a frame, smallest fragments %0d (non-final) and %0d (final) bytes; back: %0d frames, %0d continuations",
          link_frames, frames_cut(PairPort), link_fragments,
          mm_express_inside[PairPort] - express_inside_before, mm_smallest_fragment[PairPort],
          mm_smallest_final[PairPort],
          reverse_frames, reverse_fragments));
  if (frames_cut(PairPort) == 0) tb_error("cover: no preemptable frame was cut on the link");
  if (mm_express_inside[PairPort] == express_inside_before) tb_error("cover: no express frame inside a preemptable frame");
  if (frames_cut(NumPorts + PairPort) == 0) tb_error("cover: the second bridge cut no frame");
  for (int n = 0; n < 4; n++) begin
    if (mm_frame_count_seen[PairPort][n] == 0) tb_error($sformatf("cover: frame count %0d never seen", n));
  end
  if (mm_seen[PairPort].size() != 0 && first_mpacket_ps(PairPort, MP_START) >= 0.0 &&
      first_mpacket_ps(PairPort, MP_START) < first_mpacket_ps(NumPorts + PairPort, MP_RESPOND)) begin
    tb_error("SMD-S on the link before the second bridge's respond");
  end

  // Counters of both ends of the link against the partners' records
  scoreboard.finish();
  read_counter(CounterDropAdmission, PairPort, admission_drops);
  check_count("CNT_DROP_ADMISSION of port 7 against the missing copies", int'(admission_drops),
              scoreboard.missing_allowed[PairPort]);
  expect_bridge_counter(0, "first bridge CNT_TX_FRAGMENTS", CounterTxFragments, PairPort, link_fragments);
  expect_bridge_counter(1, "second bridge CNT_RX_FRAGMENTS", CounterRxFragments, PairPort, link_fragments);
  expect_bridge_counter(1, "second bridge CNT_RX_ASSEMBLY_OK", CounterRxAssemblyOk, PairPort,
                        frames_cut(PairPort));
  expect_bridge_counter(1, "second bridge CNT_RX_ASSEMBLY_ERR", CounterRxAssemblyError, PairPort, 0);
  expect_bridge_counter(0, "first bridge CNT_TX_FRAMES", CounterTxFrames, PairPort, link_frames);
  expect_bridge_counter(1, "second bridge CNT_RX_FRAMES", CounterRxFrames, PairPort, link_frames);
  expect_bridge_counter(1, "second bridge CNT_TX_FRAGMENTS", CounterTxFragments, PairPort, reverse_fragments);
  expect_bridge_counter(0, "first bridge CNT_RX_FRAGMENTS", CounterRxFragments, PairPort, reverse_fragments);
  expect_bridge_counter(0, "first bridge CNT_RX_ASSEMBLY_ERR", CounterRxAssemblyError, PairPort, 0);
  expect_bridge_counter(0, "first bridge CNT_RX_FRAMES", CounterRxFrames, PairPort, reverse_frames);
  check_count("receive errors seen by the link monitors", mm_receive_errors[PairPort] +
              mm_receive_errors[NumPorts + PairPort], 0);
  finish_pair();

  // Of the second bridge only the port 7 counters above are compared,
  // because its model keeps no receive log.
  counter_not_predicted(13, PairPort, "the test compares it with the copies the scoreboard found missing");
  check_end_counters();
endtask

// Single-bridge set-up with merge sublayer partners on the given ports
task automatic setup_partners(bit [7:0] partner_ports, int verify_units = 8);
  foreach (mm_enable[l]) mm_clear(l);
  for (int p = 0; p < NumPorts; p++) begin
    if (!partner_ports[p]) continue;
    mm_enable[p] = 1;
    mm_expect_verified[p] = 1;
  end
  reset_all();
  wait_init_done();
  preempt_vlans(model, 0);
  reg_write(RegVerifyTime, 32'(verify_units));
endtask

task automatic finish_partners(bit [7:0] partner_ports);
  for (int p = 0; p < NumPorts; p++) begin
    if (!partner_ports[p]) continue;
    check_count($sformatf("receive errors of the partner of port %0d", p), mm_receive_errors[p], 0);
  end
endtask

// Verify handshake
task automatic test_pre_verify();
  bf_frame templates[$];
  bit [31:0] event_bits;
  real verify_starts[$];
  int sent_to_port1 = 0;
  watchdog_cycles = 2_000_000;
  setup_partners(8'b0000_1011);
  preempt_port(model, 1, 1);
  preempt_port(model, 3, 1);
  model.ports[2].default_pcp = 3'd7;
  mm_ignore_verifies[1] = 2;
  mm_respond_enable[3] = 0;
  mm_expect_verified[3] = 0;
  load_frames("lengths.pcap", templates);

  // Traffic to port 1 waits in the queues while the port verifies
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  for (int i = 0; i < 20; i++) begin
    send(0, frame_with_pcp(templates[(i * 71) % templates.size()], station(1), station(0, i), 3'd0));
    send(2, frame_with_pcp(templates[(i * 13) % 200], station(1), station(2, i), 3'd7));
    sent_to_port1 += 2;
  end

  // The partner of port 0 verifies the bridge, whose port 0 has preemption off
  mm_verify_time_ps[0] = 5_000_000.0;
  mm_verify_request[0] = 1;

  wait_verify_status(0, 1, 2, "port 1 after two lost verifies");
  wait_verify_status(0, 3, 3, "port 3 with a silent partner");
  foreach (mm_seen[1][i]) if (mm_seen[1][i].kind == MP_VERIFY) verify_starts.push_back(mm_seen[1][i].start_ps);
  check_count("verifies sent on port 1", verify_starts.size(), 3);
  check_count("verifies sent on port 3", count_mpackets(3, MP_VERIFY), 3);
  for (int i = 1; i < verify_starts.size(); i++) begin
    real apart_ps = verify_starts[i] - verify_starts[i-1];
    if (apart_ps < 8 * VerifyUnitPs || apart_ps > 9 * VerifyUnitPs + 2_000_000.0) begin
      tb_error($sformatf("verifies on port 1 %.1f ns apart with VERIFY_TIME 8", apart_ps / 1000.0));
    end
  end
  for (int i = 0; i < 200 && mm_verify_status[0] == 1; i++) repeat (64) @(posedge clk_core);
  check_count("partner's verification of port 0 (2 is succeeded)", mm_verify_status[0], 2);
  reg_read(RegPreemptEvent, event_bits);
  if (event_bits[1] != 1 || event_bits[3] != 1) begin
    tb_error($sformatf("PREEMPT_EVENT is %02h after status changes on ports 1 and 3", event_bits[7:0]));
  end
  reg_write(RegPreemptEvent, 32'h0000_00FF);

  // Port 3 sends preemptable classes whole with SMD-E while failed
  for (int i = 0; i < 6; i++) begin
    send(0, frame_with_pcp(templates[400 + i], station(3), station(0, 100 + i), 3'd0));
    send(2, frame_with_pcp(templates[i], station(3), station(2, 100 + i), 3'd7));
  end
  wait_sent_and_received();
  check_count("SMD-S on port 3 while its verification failed", count_mpackets(3, MP_START), 0);

  // Clearing and setting verify enable starts again, now answered
  mm_respond_enable[3] = 1;
  reg_write(RegPortCtrl + 20'(PortStride * 3), 32'h0000_000B);
  wait_verify_status(0, 3, 0, "port 3 with verification disabled", 1);
  reg_write(RegPortCtrl + 20'(PortStride * 3), 32'h0000_001B);
  wait_verify_status(0, 3, 2, "port 3 verified again");

  // The partner of port 0 fragments now, the bridge reassembles
  for (int i = 0; i < 8; i++) begin
    bf_frame frame = frame_with_pcp(templates[300 + 97 * i], station(3), station(0, 200 + i), 3'd0);
    frame.preemptable = 1;
    frame.cut_after.push_back(64 + 8 * i);
    send(0, frame);
    send(2, frame_with_pcp(templates[i], station(3), station(2, 200 + i), 3'd7));
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);
  check_count("fragmented frames the partner of port 0 sent", mm_frames_cut_sent[0], 8);
  expect_counter("CNT_RX_ASSEMBLY_OK of port 0", CounterRxAssemblyOk, 0, 8);
  expect_counter("CNT_RX_FRAGMENTS of port 0", CounterRxFragments, 0, 8);
  expect_counter("CNT_RX_ASSEMBLY_ERR of port 0", CounterRxAssemblyError, 0, 0);
  expect_counter("CNT_TX_FRAMES of port 1", CounterTxFrames, 1, sent_to_port1);
  finish_partners(8'b0000_1011);
  check_end_counters();
endtask

// Fragment and frame counts
task automatic test_pre_fragments();
  bf_frame templates[$];
  bf_frame short_templates[$];
  int partner_frames = 0;
  int partner_continuations = 0;
  int partner_cut = 0;
  int case6_first;
  int case6_ok = 0;
  int to_port1 = 0;
  int to_port6 = 0;
  watchdog_cycles = 3_000_000;
  setup_partners(8'b0100_0011);
  preempt_port(model, 0, 1);
  preempt_port(model, 1, 1);
  preempt_port(model, 6, 1, 2);
  mm_peer_add_frag_size[6] = 2;
  model.ports[4].default_pcp = 3'd7;
  model.ports[5].default_pcp = 3'd7;
  model.ports[7].default_pcp = 3'd7;
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  load_frames("lengths.pcap", templates);
  load_frames("len64.pcap", short_templates);
  mm_verify_time_ps[0] = 5_000_000.0;
  mm_verify_request[0] = 1;
  wait_verify_status(0, 0, 2, "port 0");
  wait_verify_status(0, 1, 2, "port 1");
  wait_verify_status(0, 6, 2, "port 6");
  for (int i = 0; i < 200 && mm_verify_status[0] == 1; i++) repeat (64) @(posedge clk_core);
  check_count("partner's verification of port 0 (2 is succeeded)", mm_verify_status[0], 2);

  // Partner to bridge: eight cuts in one frame, then random cuts at any byte
  for (int i = 0; i < 24; i++) begin
    bf_frame frame = frame_with_pcp(templates[templates.size() - 1 - 37 * i], station(2),
                                    station(0, i), 3'd0);
    int payload = frame.data.size() - 4;
    frame.preemptable = 1;
    if (i == 0) begin
      for (int k = 1; k <= 8; k++) frame.cut_after.push_back(k * (payload / 9));
    end else begin
      int at = 0;
      int cuts = $urandom_range(5);
      repeat (cuts) begin
        at += 1 + $urandom_range((payload - at - 2) / 2);
        if (at >= payload - 1) break;
        frame.cut_after.push_back(at);
      end
    end
    if (frame.cut_after.size() != 0) partner_cut++;
    partner_continuations += frame.cut_after.size();
    send(0, frame);
    partner_frames++;
    if (i % 2 == 0) send(0, frame_with_pcp(short_templates[i], station(2), station(0, 100 + i), 3'd7));
  end

  // Bridge to partner: long preemptable frames from port 3 under bursts of
  // express frames from ports 4 and 5
  for (int i = 0; i < 16; i++) begin
    send(3, frame_with_pcp(templates[templates.size() - 1 - i], station(1), station(3, i), 3'd0));
    to_port1++;
  end
  for (int i = 0; i < 40; i++) begin
    bf_frame frame = frame_with_pcp(short_templates[i], station(1), station(4 + i % 2, i), 3'd7);
    frame.idle_before = 60 + $urandom_range(160);
    send(4 + i % 2, frame);
    to_port1++;
  end
  wait_sent_and_received();

  // Model case 6: one long frame cut by exactly two express frames
  case6_first = mm_seen[1].size();
  begin
    bf_frame frame = frame_with_pcp(templates[templates.size() - 1], station(1), station(3, 900), 3'd0);
    bf_frame first_express = frame_with_pcp(short_templates[1], station(1), station(4, 900), 3'd7);
    bf_frame second_express = frame_with_pcp(short_templates[2], station(1), station(4, 901), 3'd7);
    real now_ps = $realtime;
    frame.release_ps = now_ps;
    first_express.release_ps = now_ps + 1_450_000.0;
    second_express.release_ps = now_ps + 1_850_000.0;
    send(3, frame);
    send(4, first_express);
    send(4, second_express);
    to_port1 += 3;
  end
  wait_sent_and_received();
  for (int i = case6_first; i + 2 < mm_seen[1].size(); i++) begin
    if (mm_seen[1][i].kind == MP_START && !mm_seen[1][i].final_fragment) begin
      int next = 0;
      for (int j = i + 1; j < mm_seen[1].size(); j++) begin
        if (mm_seen[1][j].kind != MP_CONTINUE) continue;
        if (mm_seen[1][j].fragment_count != next) break;
        next++;
        if (mm_seen[1][j].final_fragment) begin
          if (next == 2) case6_ok = 1;
          break;
        end
      end
    end
  end
  if (!case6_ok) tb_error("model case 6: no frame in three fragments with fragment counts 0 and 1");

  // Additional fragment size 2 on port 6: every non-final fragment at least 192 bytes
  for (int i = 0; i < 8; i++) begin
    send(3, frame_with_pcp(templates[templates.size() - 20 - i], station(6), station(3, 300 + i), 3'd0));
    to_port6++;
  end
  for (int i = 0; i < 24; i++) begin
    bf_frame frame = frame_with_pcp(short_templates[i], station(6), station(7, 300 + i), 3'd7);
    frame.idle_before = 100 + $urandom_range(100);
    send(7, frame);
    to_port6++;
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Cover points and counters
  tb_note($sformatf(
          "pre_fragments: partner sent %0d frames, %0d cut, %0d continuations; port 1 cut %0d frames, %0d continuations, %0d fragment count wraps; port 6 smallest non-final fragment %0d",
          partner_frames, partner_cut, partner_continuations, frames_cut(1),
          count_mpackets(1, MP_CONTINUE), mm_fragment_wraps[1], mm_smallest_fragment[6]));
  if (mm_fragment_wraps[1] == 0) tb_error("cover: no fragment count past 3 from the bridge");
  if (frames_cut(6) == 0) tb_error("cover: no frame cut on port 6 with an additional fragment size of 2");
  if (mm_express_inside[1] == 0) tb_error("cover: no express frame between fragments on port 1");
  for (int n = 0; n < 4; n++) begin
    if (mm_frame_count_seen[1][n] == 0) tb_error($sformatf("cover: frame count %0d never seen on port 1", n));
  end
  expect_counter("CNT_RX_FRAGMENTS of port 0", CounterRxFragments, 0, partner_continuations);
  expect_counter("CNT_RX_ASSEMBLY_OK of port 0", CounterRxAssemblyOk, 0, partner_cut);
  expect_counter("CNT_RX_ASSEMBLY_ERR of port 0", CounterRxAssemblyError, 0, 0);
  expect_counter("CNT_RX_SMD_ERROR of port 0", CounterRxSmdError, 0, 0);
  expect_counter("CNT_TX_FRAGMENTS of port 1", CounterTxFragments, 1, count_mpackets(1, MP_CONTINUE));
  expect_counter("CNT_TX_FRAMES of port 1", CounterTxFrames, 1, to_port1);
  expect_counter("CNT_TX_FRAGMENTS of port 6", CounterTxFragments, 6, count_mpackets(6, MP_CONTINUE));
  expect_counter("CNT_TX_FRAMES of port 6", CounterTxFrames, 6, to_port6);
  finish_partners(8'b0100_0011);
  check_end_counters();
endtask

// Express frame at a remainder just under a minimum fragment
localparam int SweepShortest = 120;
localparam int SweepLongest = 136;
localparam real SweepSpacingPs = 1_000_000.0;
localparam int SweepIdleSamples = 12;

real sweep_worst_wait_ps = 0.0;

task automatic test_pre_sweep();
  bf_frame templates[$];
  real idle_sum[2] = '{0.0, 0.0};
  real idle_mean[2];
  real bound_ps = express_wait_bound_ps(0);
  real allowed_ps = bound_ps + ExpressAllowanceCycles * CorePeriodPs;
  real start_ps;
  real worst_ps = 0.0;
  int worst_length = 0;
  int cases = 0;
  int cut_seen[int];
  int group_sent[2] = '{0, 0};
  bf_frame express_log[2][$];
  watchdog_cycles = 4_000_000;
  setup_partners(8'b0001_0010);
  preempt_port(model, 1, 1);
  preempt_port(model, 4, 1);
  model.ports[2].default_pcp = 3'd7;
  model.ports[5].default_pcp = 3'd7;
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  load_frames("lengths.pcap", templates);
  wait_verify_status(0, 1, 2, "port 1");
  wait_verify_status(0, 4, 2, "port 4");

  // Idle latency of the 64-byte express frame, at several phases
  for (int i = 0; i < SweepIdleSamples; i++) begin
    for (int g = 0; g < 2; g++) begin
      bf_frame frame = frame_with_pcp(templates[0], station(1 + 3 * g), station(2 + 3 * g, 5000 + i), 3'd7);
      int found;
      int first = scoreboard.results.size();
      frame.idle_before = 4 * $urandom_range(7);
      send(2 + 3 * g, frame);
      wait_result(scoreboard, 1 + 3 * g, frame.smac(), first, found);
      if (found >= 0) idle_sum[g] += scoreboard.results[found].seen.start_ps - frame.start_ps;
    end
    repeat (50 + $urandom_range(20)) @(posedge clk_core);
  end
  foreach (idle_mean[g]) idle_mean[g] = idle_sum[g] / SweepIdleSamples;

  // The sweep
  start_ps = $realtime + 2_000_000.0;
  for (int length = SweepShortest; length <= SweepLongest; length++) begin
    int words = (length + 8 + 7) / 8 + 2;
    for (int w = -1; w < words; w++) begin
      int g = cases % 2;
      real case_ps = start_ps + real'(cases / 2) * SweepSpacingPs;
      bf_frame preemptable = frame_with_pcp(templates[length - 64], station(1 + 3 * g),
                                            station(3 * g, cases), 3'd0);
      bf_frame express = frame_with_pcp(templates[0], station(1 + 3 * g), station(2 + 3 * g, cases), 3'd7);
      preemptable.release_ps = case_ps;
      express.release_ps = case_ps + real'(length - 64) * ByteTimePs + real'(w) * XgmiiPeriodPs;
      send(3 * g, preemptable);
      send(2 + 3 * g, express);
      express_log[g].push_back(express);
      cases++;
    end
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Waits, and which lengths were cut
  for (int g = 0; g < 2; g++) begin
    foreach (express_log[g][i]) begin
      bf_frame express = express_log[g][i];
      int found = find_result(scoreboard, 1 + 3 * g, express.smac(), 0);
      real wait_ps;
      if (found < 0) begin
        tb_error($sformatf("sweep express frame %012h not delivered", express.smac()));
        continue;
      end
      wait_ps = scoreboard.results[found].seen.start_ps - express.start_ps - idle_mean[g];
      if (wait_ps > worst_ps) worst_ps = wait_ps;
      if (wait_ps > allowed_ps) begin
        tb_error($sformatf("sweep: express frame %0d of group %0d waited %.1f ns, allowed %.1f ns", i, g,
                           wait_ps / 1000.0, allowed_ps / 1000.0));
      end
    end
  end
  for (int g = 0; g < 2; g++) begin
    int link = 1 + 3 * g;
    foreach (mm_seen[link][i]) begin
      if (mm_seen[link][i].kind == MP_START && !mm_seen[link][i].final_fragment) begin
        int length = 0;
        for (int j = i; j < mm_seen[link].size(); j++) begin
          if (mm_seen[link][j].kind == MP_START && j != i) break;
          if (mm_seen[link][j].kind != MP_START && mm_seen[link][j].kind != MP_CONTINUE) continue;
          length += mm_seen[link][j].length - 4;
          if (mm_seen[link][j].final_fragment) begin
            length += 4;
            break;
          end
        end
        if (!cut_seen.exists(length)) cut_seen[length] = 0;
        cut_seen[length]++;
      end
    end
  end
  sweep_worst_wait_ps = worst_ps;
  tb_note($sformatf("pre_sweep: %0d cases, worst express wait %.1f ns, bound %.1f ns + %0d cycles, smallest fragments %0d and %0d bytes (non-final), %0d and %0d bytes (final)",
                    cases, worst_ps / 1000.0, bound_ps / 1000.0, ExpressAllowanceCycles,
                    mm_smallest_fragment[1], mm_smallest_fragment[4], mm_smallest_final[1],
                    mm_smallest_final[4]));
  for (int length = SweepShortest; length <= SweepLongest; length++) begin
    int count = cut_seen.exists(length) ? cut_seen[length] : 0;
    tb_note($sformatf("pre_sweep: %0d-byte frames cut %0d times", length, count));
    if (length < 128 && count != 0) tb_error($sformatf("a %0d-byte frame was cut", length));
    if (length >= 128 && count == 0) tb_error($sformatf("cover: no %0d-byte frame was cut", length));
  end
  check_count("fragments under 64 bytes", mm_short_fragments[1] + mm_short_fragments[4], 0);
  expect_counter("CNT_TX_FRAGMENTS of port 1", CounterTxFragments, 1, count_mpackets(1, MP_CONTINUE));
  expect_counter("CNT_TX_FRAGMENTS of port 4", CounterTxFragments, 4, count_mpackets(4, MP_CONTINUE));
  finish_partners(8'b0001_0010);
  check_end_counters();
endtask

// Resets in mid-fragment
task automatic test_pre_resets();
  bf_frame templates[$];
  bf_frame short_templates[$];
  longint unsigned truncated_before;
  longint unsigned smd_errors_before;
  int verifies_before;
  watchdog_cycles = 3_000_000;
  setup_partners(8'b0000_0011);
  preempt_port(model, 0, 1);
  preempt_port(model, 1, 1);
  model.ports[4].default_pcp = 3'd7;
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  load_frames("lengths.pcap", templates);
  load_frames("len64.pcap", short_templates);
  mm_verify_time_ps[0] = 5_000_000.0;
  mm_verify_request[0] = 1;
  wait_verify_status(0, 1, 2, "port 1");
  wait_verify_status(0, 0, 2, "port 0");
  for (int i = 0; i < 200 && mm_verify_status[0] == 1; i++) repeat (64) @(posedge clk_core);

  // Transmit reset of port 1 in a continuation
  for (int i = 0; i < 30; i++) begin
    send(3, frame_with_pcp(templates[templates.size() - 1 - i], station(1), station(3, i), 3'd0));
  end
  for (int i = 0; i < 60; i++) begin
    bf_frame frame = frame_with_pcp(short_templates[i % 64], station(1), station(4, i), 3'd7);
    frame.idle_before = 200 + $urandom_range(200);
    send(4, frame);
  end
  for (int polls = 0; polls < 40000 && !(mm_rx_open[1] && mm_rx_in_fragment[1]); polls++) begin
    @(posedge clk_core);
  end
  if (!(mm_rx_open[1] && mm_rx_in_fragment[1])) tb_error("no continuation seen on port 1");
  verifies_before = count_mpackets(1, MP_VERIFY);
  mm_ignore_verifies[1] = 1;
  reset_tx(1, 3);
  wait_verify_status(0, 1, 2, "port 1 after its transmit reset");
  check_count("verifies after the transmit reset, the first one unanswered",
              count_mpackets(1, MP_VERIFY) - verifies_before, 2);
  wait_sent_and_received();
  if (mm_abandoned[1] == 0) tb_error("cover: the transmit reset cut no open frame");

  // Receive resets of port 0: between fragments (the partner holds the
  // frame after its first fragment) and inside a first fragment
  read_counter(CounterRxTruncated, 0, truncated_before);
  read_counter(CounterRxSmdError, 0, smd_errors_before);
  begin
    bf_frame frame = frame_with_pcp(templates[600], station(2), station(0, 700), 3'd0);
    int cut_before = mm_fragments_sent[0];
    frame.preemptable = 1;
    frame.cut_after = '{200, 400};
    send(0, frame);
    while (mm_fragments_sent[0] == cut_before) @(posedge clk_core);
    mm_hold[0] = 1;
    repeat (100) @(posedge clk_core);
    reset_rx(0, 4);
    repeat (400) @(posedge clk_core);
    mm_hold[0] = 0;
    wait_sent_and_received();
  end
  begin
    bf_frame frame = frame_with_pcp(templates[1200], station(2), station(0, 701), 3'd0);
    frame.preemptable = 1;
    frame.cut_after = '{1000};
    send(0, frame);
    while (!mm_tx_in_fragment[0]) @(posedge clk_core);
    repeat (100) @(posedge clk_core);
    reset_rx(0, 4);
    wait_sent_and_received();
  end
  repeat (2000) @(posedge clk_core);
  if (find_result(scoreboard, 2, station(0, 700)) >= 0) tb_error("the frame cut between fragments was delivered");
  if (find_result(scoreboard, 2, station(0, 701)) >= 0) tb_error("the frame cut in its first fragment was delivered");

  // Frames after the resets arrive whole
  for (int i = 0; i < 6; i++) begin
    bf_frame frame = frame_with_pcp(templates[500 + 50 * i], station(2), station(0, 800 + i), 3'd0);
    frame.preemptable = 1;
    frame.cut_after.push_back(100 + 8 * i);
    send(0, frame);
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);
  expect_counter("CNT_RX_TRUNCATED of port 0, one per receive reset", CounterRxTruncated, 0,
                 truncated_before + 2);
  expect_counter("CNT_RX_SMD_ERROR of port 0, the continuations after the resets", CounterRxSmdError,
                 0, smd_errors_before + 3);
  expect_counter("CNT_RX_ASSEMBLY_ERR of port 0", CounterRxAssemblyError, 0, 0);
  expect_counter("CNT_RX_ASSEMBLY_OK of port 0", CounterRxAssemblyOk, 0, 6);
  scoreboard.finish();
  check_tx_reset_drops(1);
  finish_partners(8'b0000_0011);
  counter_not_predicted(14, 1, "the test compares it with the copies its transmit reset cost");
  check_end_counters();
endtask

// Guard band and hold with preemption, against the scheduler model

localparam int SchedHoldAdvance = 'h40;
localparam int SchedReleaseAdvance = 'h44;
localparam int CounterTxHold = 25;
localparam longint HoldPlanNs = 3_000_000;
// A preemptable frame starts only with its end or 32 words in hand. With
// no express copy read, the 32nd word enters the FIFO at most three wheel
// revolutions and seven core cycles after the first, and the end count and
// the sampling on the transmit side add a transmit cycle each.
localparam real PreemptableLookAheadPs = 3 * WheelPs + 7 * CorePeriodPs + 2 * XgmiiPeriodPs;

// Frame bytes of the fragment that are on the wire at a time, behind its
// start character, preamble and SMD
function automatic int bytes_out(real at_ps, real fragment_ps, int offset);
  int sent = int'($floor((at_ps - fragment_ps) / ByteTimePs)) - PreambleBytes;
  return offset + (sent > 0 ? sent : 0);
endfunction

// Preemptable fragments against hold
task automatic check_hold_cuts(string name, int port, int add_frag_size, real express_from[$],
                               real express_to[$], output int hold_cuts, output int pinned,
                               output int first_fragment_bytes);
  bf_wire_frame frames[$];
  real rises[$] = u_gate_monitor.hold_rise_ps[port];
  real falls[$] = u_gate_monitor.hold_fall_ps[port];
  real early_ps = sched_latency.hold_to_cut_ps[0];
  real late_ps = sched_latency.hold_to_cut_ps[1];
  hold_cuts = 0;
  pinned = 0;
  first_fragment_bytes = 1 << 30;
  wire_frames(port, frames);
  foreach (frames[f]) begin
    bf_wire_frame frame = frames[f];
    if (!frame.complete) begin
      tb_error($sformatf("%s: port %0d frame from %.1f ns never got its last fragment", name, port,
                         frame.start_ps[0] / 1000.0));
      continue;
    end
    foreach (frame.start_ps[i]) begin
      real from_ps = frame.start_ps[i];
      real to_ps = frame.end_ps[i];
      int offset = frame.offset[i];
      bit last = i == frame.start_ps.size() - 1;
      int cut = last ? -1 : offset + frame.bytes[i];
      bit explained = 0;
      foreach (rises[r]) begin
        real fall_ps = 1.0e18;
        foreach (falls[g]) begin
          if (falls[g] > rises[r]) begin
            fall_ps = falls[g];
            break;
          end
        end
        if (from_ps > rises[r] + late_ps + sched_latency.slack_ps && from_ps < fall_ps) begin
          tb_error($sformatf("%s: port %0d fragment at %.1f ns started while hold was set (from %.1f ns to %.1f ns)",
                             name, port, from_ps / 1000.0, rises[r] / 1000.0, fall_ps / 1000.0));
        end
        if (from_ps < rises[r] + late_ps && to_ps > rises[r] + early_ps) begin
          int low = first_cut_from(bytes_out(rises[r] + early_ps, from_ps, offset), offset,
                                   frame.frame_bytes, add_frag_size);
          int high = first_cut_from(bytes_out(rises[r] + late_ps, from_ps, offset), offset,
                                    frame.frame_bytes, add_frag_size);
          bit fits;
          if (low < 0) fits = cut < 0;
          else if (cut < 0) fits = high < 0;
          else fits = cut >= low && (high < 0 || cut <= high);
          if (!fits) begin
            tb_error($sformatf("%s: port %0d frame of %0d bytes cut at %0d, hold at %.1f ns allows %0d to %0d (-1 is no cut)",
                               name, port, frame.frame_bytes, cut, rises[r] / 1000.0, low, high));
          end else if (cut >= 0) begin
            hold_cuts++;
            if (low == high) pinned++;
            if (i == 0 && frame.bytes[0] + MCrcBytes < first_fragment_bytes) begin
              first_fragment_bytes = frame.bytes[0] + MCrcBytes;
            end
          end
          explained = 1;
        end
      end
      if (cut >= 0 && !explained) begin
        bit express = 0;
        foreach (express_from[e]) if (to_ps >= express_from[e] && to_ps <= express_to[e]) express = 1;
        if (!express) begin
          tb_error($sformatf("%s: port %0d frame cut at %0d (%.1f ns) with neither hold nor an express frame",
                             name, port, cut, to_ps / 1000.0));
        end else if (!cut_allowed(cut, offset, frame.frame_bytes, add_frag_size)) begin
          tb_error($sformatf("%s: port %0d frame of %0d bytes cut at %0d, not a point the cut rule allows",
                             name, port, frame.frame_bytes, cut));
        end
      end
    end
  end
endtask

// PHC offset into a running list, for reads in a quiet part of its cycle
task automatic wait_list_offset(longint change_at, longint cycle_ns, longint from_ns, longint to_ns);
  for (int polls = 0; polls < 1_000_000; polls++) begin
    longint offset = (u_gate_monitor.phc_now - change_at) % cycle_ns;
    if (offset >= from_ns && offset < to_ns) break;
    @(posedge clk_core);
  end
endtask

task automatic check_hold_count(string name, int port);
  longint unsigned holds;
  read_counter(CounterTxHold, port, holds);
  check_count($sformatf("%s: CNT_TX_HOLD of port %0d against the rises of the lists", name, port),
              int'(holds), u_gate_monitor.hold_rise_ps[port].size());
  tb_note($sformatf("%s: hold compared in %0d port cycles, %0d edges exact, %0d one cycle late, %0d mismatches",
                    name, u_gate_monitor.hold_cycles_compared, u_gate_monitor.hold_edges_exact,
                    u_gate_monitor.hold_edges_late, u_gate_monitor.hold_mismatches));
endtask

// Bridge with a merge sublayer partner on one port, preemption verified
// there, and the scheduler models
task automatic sched_preempt_setup(int port, bit [7:0] ct_ports, bit [2:0] port2_pcp,
                                   int add_frag_size = 0);
  setup_partners(8'(1) << port);
  foreach (model.ports[p]) if (p < HostPort) model.ports[p].ct_enable = ct_ports[p];
  preempt_port(model, port, 1, add_frag_size);
  mm_peer_add_frag_size[port] = add_frag_size;
  model.ports[2].default_pcp = port2_pcp;
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  scoreboard.check_priority = 0;
  sched_latency = new;
  foreach (sched_ports[p]) begin
    sched_ports[p] = new(p);
    sched_ports[p].byte_ps = ByteTimePs / (1.0 + tx_offset_ppm(p) * 1.0e-6);
    sched_list_changes[p] = 0;
  end
  sched_ports[port].preempt_active = 1;
  sched_ports[port].express = 8'h80;
  sched_ports[port].add_frag_size = add_frag_size;
  u_gate_monitor.restart();
  u_gate_monitor.enabled = 1;
  wait_verify_status(0, port, 2, $sformatf("port %0d", port));
endtask

function automatic bf_frame preempt_frame(bf_frame template, int egress, int ingress, int index,
                                          bit [2:0] pcp);
  return frame_with_pcp(template, station(egress), station(ingress, index), pcp);
endfunction

// Guard band at the shortest lengths the MAC can cut
//
// Hold rises 128 ns after each close, not at it. A frame selected at an
// opening can reach XGMII about 200 ns later, and with hold at the close
// the MAC would keep it whole until the release.
localparam longint GuardCycleNs = 8000;
localparam longint GuardNarrowNs = 96;
localparam longint GuardWideNs = 160;
localparam longint GuardReleaseNs = 1500;
localparam longint GuardHoldDelayNs = 128;

task automatic test_pre_guard_band();
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  longint lengths_ns[$] = '{GuardNarrowNs, GuardWideNs};
  int known_lengths[$] = '{123, 124, 127, 128, 1000, 125, 129, 126};
  real opens[$];
  real closes[$];
  int window_of[$];
  bit overrun_of[$];
  int overruns;
  int compared;
  int hold_cuts;
  int pinned;
  int first_fragment;
  int unknown_sent = 0;
  bf_sched_item items[$];
  real express_none[$];
  bit [31:0] overrun_count;
  watchdog_cycles = 3_000_000;
  sched_preempt_setup(1, 8'b0000_0110, 3'd0);
  load_frames("lengths.pcap", templates);

  // List of port 1 and its hold edges
  list.add(8'h80, GuardReleaseNs, OpSetRelease);
  list.add(8'h81, GuardNarrowNs);
  list.add(8'h80, GuardHoldDelayNs);
  list.add(8'h80, GuardCycleNs / 2 - GuardReleaseNs - GuardNarrowNs - GuardHoldDelayNs, OpSetHold);
  list.add(8'h80, GuardReleaseNs, OpSetRelease);
  list.add(8'h81, GuardWideNs);
  list.add(8'h80, GuardHoldDelayNs);
  list.add(8'h80, GuardCycleNs / 2 - GuardReleaseNs - GuardWideNs - GuardHoldDelayNs, OpSetHold);
  list.cycle_time = GuardCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  reg_write(sched_reg(1, SchedHoldAdvance), 0);
  reg_write(sched_reg(1, SchedReleaseAdvance), 0);
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, 0, 0, change_at + HoldPlanNs);
  sched_wait_change(1, change_at);

  // Known lengths, queued behind the closed gate
  foreach (known_lengths[i]) begin
    send(0, preempt_frame(template_of_length(templates, known_lengths[i]), 1, 0, i, 3'd0));
  end

  // Unknown lengths: 1,500-byte cut-through frames that start 700 ns before
  // a narrow window of cycle 7 and wide windows of cycles 8 and 9
  for (int c = 7; c <= 9; c++) begin
    longint open_ns = change_at + c * GuardCycleNs + GuardReleaseNs + (c == 7 ? 0 : GuardCycleNs / 2);
    send_at(2, preempt_frame(template_of_length(templates, 1500), 1, 2, 100 + c, 3'd0),
            phc_to_ps(open_ns, 3.2) - 700_000.0);
    unknown_sent++;
  end
  wait_sent_and_received();
  while (u_gate_monitor.phc_now < change_at + 11 * GuardCycleNs) @(posedge clk_core);
  wait_egress_quiet(2_000_000.0);

  // Start decisions from the model at every window of class 0
  sched_collect(1);
  items = sched_ports[1].items;
  items.sort() with (item.copy.ingress_start_ps);
  foreach (items[k]) items[k].preemptable = 1;
  class_windows(1, 0, u_gate_monitor.record[1].change_ps[0], opens, closes);
  predict_windows("pre_guard_band", items, opens, closes, lengths_ns, 3.2, 1, 0, 1522, window_of, overrun_of,
                  overruns);
  compared = check_window_starts("pre_guard_band", 1, items, opens, window_of, 1, PreemptableLookAheadPs);
  foreach (items[k]) begin
    if (window_of[k] < 0) continue;
    tb_note($sformatf("pre_guard_band: copy %0d, %0d bytes%s, window %0d (%0d ns), started %.1f ns after its opening",
                      items[k].copy.serial, items[k].length,
                      items[k].copy.cut_through ? " cut-through" : "", window_of[k],
                      lengths_ns[window_of[k] % 2], (items[k].seen_start_ps - opens[window_of[k]]) / 1000.0));
  end

  // A frame that cannot be cut must end inside its window
  foreach (items[k]) begin
    if (window_of[k] < 0 || splittable(items[k].length - 4, 0)) continue;
    if (items[k].seen_end_ps - items[k].seen_start_ps >
        closes[window_of[k]] - opens[window_of[k]] + sched_latency.slack_ps) begin
      tb_error($sformatf("pre_guard_band: copy %0d of %0d bytes, which cannot be cut, is on the wire %.1f ns in a window of %.1f ns",
                         items[k].copy.serial, items[k].length,
                         (items[k].seen_end_ps - items[k].seen_start_ps) / 1000.0,
                         (closes[window_of[k]] - opens[window_of[k]]) / 1000.0));
    end
  end

  // Fragments against hold, and the overrun counter
  check_hold_cuts("pre_guard_band", 1, 0, express_none, express_none, hold_cuts, pinned, first_fragment);
  tb_note($sformatf("pre_guard_band: %0d starts compared, %0d cuts by hold, %0d of them at a single allowed point, smallest first fragment %0d bytes",
                    compared, hold_cuts, pinned, first_fragment));
  if (compared != known_lengths.size() + unknown_sent) begin
    tb_error($sformatf("pre_guard_band: %0d of %0d starts compared", compared, known_lengths.size() + unknown_sent));
  end
  if (hold_cuts == 0) tb_error("pre_guard_band: cover: no frame was cut by hold");
  reg_read(sched_reg(1, SchedOverrun), overrun_count);
  check_count("pre_guard_band: SCHED_OVERRUN of port 1 class 0", int'(overrun_count), overruns);
  wait_list_offset(change_at, GuardCycleNs, 2500, 3000);
  check_hold_count("pre_guard_band", 1);
  sched_check_monitor("pre_guard_band");
  finish_partners(8'b0000_0010);
  if (overruns != 0) begin
    counter_not_predicted(CodeSchedCounters, 1, "the test compares SCHED_OVERRUN of class 0 with the model's start decisions");
  end
  check_end_counters();
endtask

// Hold and release from a gate list
localparam longint HoldCycleNs = 10000;
localparam longint HoldExpressNs = 2000;
localparam longint HoldAdvanceNs = 300;
localparam longint ReleaseAdvanceNs = 200;
localparam int HoldPreemptableFrames = 32;
localparam int HoldExpressFrames = 36;

task automatic test_pre_hold_release();
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  real opens[$];
  real closes[$];
  real express_from[$];
  real express_to[$];
  int hold_cuts;
  int pinned;
  int first_fragment;
  int outside = 0;
  int express_seen = 0;
  real release_ps;
  bf_sched_latency express_latency;
  watchdog_cycles = 4_000_000;
  sched_preempt_setup(1, 8'b0000_0000, 3'd7);
  load_frames("lengths.pcap", templates);

  list.add(8'h80, HoldExpressNs, OpSetHold);
  list.add(8'h7F, HoldCycleNs - HoldExpressNs, OpSetRelease);
  list.cycle_time = HoldCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  reg_write(sched_reg(1, SchedHoldAdvance), 32'(HoldAdvanceNs));
  reg_write(sched_reg(1, SchedReleaseAdvance), 32'(ReleaseAdvanceNs));
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, HoldAdvanceNs, ReleaseAdvanceNs, change_at + HoldPlanNs);
  sched_wait_change(1, change_at);

  // Long preemptable frames and express frames at random times
  release_ps = $realtime;
  for (int i = 0; i < HoldPreemptableFrames; i++) begin
    int length = 400 + $urandom_range(600);
    send(0, preempt_frame(template_of_length(templates, length), 1, 0, i, 3'($urandom_range(3))));
  end
  for (int i = 0; i < HoldExpressFrames; i++) begin
    int length = 64 + $urandom_range(236);
    release_ps += 300_000.0 + real'($urandom_range(2400)) * 1000.0;
    send_at(2, preempt_frame(template_of_length(templates, length), 1, 2, i, 3'd7), release_ps);
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Express frames inside their window, allowing the use case 2 bound once
  // hold has fallen
  express_latency = new;
  express_latency.select_to_wire_ps[1] += express_wait_bound_ps(0) + ExpressAllowanceCycles * CorePeriodPs;
  sched_collect(1);
  sched_ports[1].gates = u_gate_monitor.record[1];
  foreach (sched_ports[1].items[k]) begin
    bf_sched_item item = sched_ports[1].items[k];
    if (item.traffic_class != 7) continue;
    express_seen++;
    if (!sched_ports[1].wire_in_window(item, express_latency, "pre_hold_release")) outside++;
  end
  check_count("pre_hold_release: express frames delivered", express_seen, HoldExpressFrames);

  // Preemptable fragments against hold. Express frames may cut from their
  // window's opening until they have all left.
  class_windows(1, 7, u_gate_monitor.record[1].change_ps[0], opens, closes);
  foreach (opens[w]) begin
    express_from.push_back(opens[w] + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps);
    express_to.push_back(closes[w] + sched_latency.select_to_wire_ps[1] + 150_000.0);
  end
  check_hold_cuts("pre_hold_release", 1, 0, express_from, express_to, hold_cuts, pinned, first_fragment);
  tb_note($sformatf("pre_hold_release: %0d express frames, %0d outside their window, %0d cuts by hold (%0d at a single allowed point), smallest first fragment %0d bytes, %0d continuations",
                    express_seen, outside, hold_cuts, pinned, first_fragment, count_mpackets(1, MP_CONTINUE)));
  if (hold_cuts == 0) tb_error("pre_hold_release: cover: no frame was cut by hold");
  for (int c = 0; c < NumClasses; c++) begin
    bit [31:0] overruns;
    reg_read(sched_reg(1, SchedOverrun + 4 * c), overruns);
    if (overruns != 0) tb_error($sformatf("pre_hold_release: SCHED_OVERRUN of port 1 class %0d is %0d", c, overruns));
  end
  wait_list_offset(change_at, HoldCycleNs, 3000, 5000);
  check_hold_count("pre_hold_release", 1);
  expect_counter("pre_hold_release: CNT_TX_FRAGMENTS of port 1", CounterTxFragments, 1, count_mpackets(1, MP_CONTINUE));
  sched_check_monitor("pre_hold_release");
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

// Guard band backlog of a frame cut by hold
localparam longint GuardHoldCycleNs = 2000;
localparam longint GuardHoldExpressNs = 1400;
localparam int GuardHoldFirstCycle = 2;

task automatic test_pre_guard_hold();
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  longint cycle_at;
  real express_opens[$];
  real express_closes[$];
  real opens[$];
  real closes[$];
  real rises[$];
  real falls[$];
  real delay_ps;
  real cut_open_ps;
  real express_open_ps;
  real first_release_ps;
  real second_release_ps;
  real express_from[$];
  real express_to[$];
  int cut_window;
  int cut_index;
  int express_index;
  int waiting_index;
  int cut_bytes;
  int express_bytes;
  int waiting_bytes;
  int express_guard_bytes;
  int hold_cuts;
  int pinned;
  int first_fragment;
  int stop;
  real stop_from_ps;
  real stop_to_ps[2];
  real select_low_ps;
  real select_high_ps;
  bf_wire_frame frames[$];
  bf_wire_frame cut_frame;
  bf_sched_item items[$];
  watchdog_cycles = 2_000_000;
  model.ports[3].default_pcp = 3'd1;
  sched_preempt_setup(1, 8'b0000_0000, 3'd7);
  delay_ps = real'(sched_latency.select_delay_cycles) * CorePeriodPs;
  load_frames("lengths.pcap", templates);

  list.add(8'h80, GuardHoldExpressNs, OpSetHold);
  list.add(8'h03, GuardHoldCycleNs - GuardHoldExpressNs, OpSetRelease);
  list.cycle_time = GuardHoldCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  reg_write(sched_reg(1, SchedHoldAdvance), 0);
  reg_write(sched_reg(1, SchedReleaseAdvance), 0);
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, 0, 0, change_at + HoldPlanNs);

  // The class 0 frame is complete before its window and the express frame
  // before its own. The class 1 frame comes after the class 0 selection.
  cycle_at = change_at + GuardHoldFirstCycle * GuardHoldCycleNs + GuardHoldExpressNs;
  send_at(0, preempt_frame(template_of_length(templates, 1504), 1, 0, 0, 3'd0),
          phc_to_ps(cycle_at - 1800, 3.2));
  send_at(2, preempt_frame(template_of_length(templates, 1504), 1, 2, 0, 3'd7),
          phc_to_ps(cycle_at - 1100, 3.2));
  send_at(3, preempt_frame(template_of_length(templates, 1004), 1, 3, 0, 3'd1),
          phc_to_ps(cycle_at, 3.2));
  sched_wait_change(1, change_at);
  wait_sent_and_received();
  while (u_gate_monitor.phc_now < cycle_at + 3 * GuardHoldCycleNs) @(posedge clk_core);
  wait_egress_quiet(2_000_000.0);

  // The three copies, by their ingress port
  sched_collect(1);
  items = sched_ports[1].items;
  cut_index = -1;
  express_index = -1;
  waiting_index = -1;
  foreach (items[k]) begin
    case (items[k].copy.ingress)
      0: cut_index = k;
      2: express_index = k;
      3: waiting_index = k;
      default: ;
    endcase
  end
  check_count("pre_guard_hold: copies at port 1", items.size(), 3);
  if (cut_index < 0 || express_index < 0 || waiting_index < 0) begin
    tb_error("pre_guard_hold: a copy never left port 1");
    return;
  end
  cut_bytes = items[cut_index].length + 20;
  express_bytes = items[express_index].length + 20;
  express_guard_bytes = guard_band_bytes(items[express_index].length, 1, 0, 0, 1522, 1);
  waiting_bytes = guard_band_bytes(items[waiting_index].length, 1, 1, 0, 1522);

  // Windows from the lists, hold from the model's edges
  class_windows(1, 0, u_gate_monitor.record[1].change_ps[0], opens, closes);
  class_windows(1, 7, u_gate_monitor.record[1].change_ps[0], express_opens, express_closes);
  rises = u_gate_monitor.hold_rise_ps[1];
  falls = u_gate_monitor.hold_fall_ps[1];
  cut_window = -1;
  foreach (opens[w]) begin
    if (opens[w] < items[cut_index].seen_start_ps - sched_latency.select_to_wire_ps[1] - delay_ps -
        PreemptableLookAheadPs - sched_latency.slack_ps) continue;
    cut_window = w;
    break;
  end
  if (cut_window < 0 || cut_window + 2 >= opens.size()) begin
    tb_error("pre_guard_hold: the class 0 frame did not start in a window the lists give");
    return;
  end
  cut_open_ps = opens[cut_window];
  first_release_ps = opens[cut_window+1];
  second_release_ps = opens[cut_window+2];
  express_open_ps = -1.0;
  foreach (express_opens[w]) begin
    if (express_opens[w] > cut_open_ps) begin
      express_open_ps = express_opens[w];
      break;
    end
  end
  if (express_open_ps < 0.0) begin
    tb_error("pre_guard_hold: no express window after the class 0 window");
    return;
  end

  // The preemptable context selects nothing while the MAC holds the rest of
  // the class 0 frame, so the class 1 selection waits for the stop to end
  wire_frames(1, frames);
  foreach (frames[f]) begin
    if (frames[f].start_ps.size() != 0 &&
        frames[f].start_ps[0] > items[cut_index].seen_start_ps - 1000.0 &&
        frames[f].start_ps[0] < items[cut_index].seen_start_ps + 1000.0) begin
      cut_frame = frames[f];
    end
  end
  if (cut_frame == null) begin
    tb_error("pre_guard_hold: the class 0 frame is not among the preemptable mPackets of port 1");
    return;
  end
  foreach (cut_frame.start_ps[i]) begin
    tb_note($sformatf("pre_guard_hold: class 0 mPacket %0d of %0d frame bytes from byte %0d, %.1f to %.1f ns",
                      i, cut_frame.bytes[i], cut_frame.offset[i], cut_frame.start_ps[i] / 1000.0,
                      cut_frame.end_ps[i] / 1000.0));
  end
  foreach (rises[r]) begin
    if (rises[r] > cut_open_ps && rises[r] < second_release_ps + 1000_000.0) begin
      tb_note($sformatf("pre_guard_hold: hold rises at %.1f ns", rises[r] / 1000.0));
    end
  end
  foreach (falls[f]) begin
    if (falls[f] > cut_open_ps - 1000.0 && falls[f] < second_release_ps + 1000_000.0) begin
      tb_note($sformatf("pre_guard_hold: hold falls at %.1f ns", falls[f] / 1000.0));
    end
  end
  stop = held_rest_stop(cut_frame.end_ps, cut_frame.complete, rises, falls, stop_from_ps, stop_to_ps);
  select_low_ps = second_release_ps;
  select_high_ps = second_release_ps + delay_ps;
  if (stop != 0 && stop_from_ps < select_high_ps && stop_to_ps[1] > select_low_ps) begin
    if (stop == 1 && stop_to_ps[0] > select_low_ps) select_low_ps = stop_to_ps[0];
    if (stop_to_ps[1] + delay_ps > select_high_ps) select_high_ps = stop_to_ps[1] + delay_ps;
  end
  tb_note($sformatf("pre_guard_hold: class 0 frame in %0d mPackets, stop %0d from %.1f ns, last terminate %.1f ns; class 1 selected from %.1f to %.1f ns",
                    cut_frame.start_ps.size(), stop, stop_from_ps / 1000.0,
                    cut_frame.end_ps[cut_frame.end_ps.size()-1] / 1000.0, select_low_ps / 1000.0,
                    select_high_ps / 1000.0));

  // Decisions of the model with the class 0 selection anywhere in its
  // selection delay, at the first and the last cycle a selection may take
  begin
    bit express_alone[2];
    bit express_with_rest[2];
    bit first_window[2];
    bit second_window[2];
    real express_close_ps = first_release_ps;
    real select_at[2] = '{select_low_ps, select_high_ps};
    foreach (express_alone[s]) begin
      real select_ps = cut_open_ps + real'(s) * delay_ps;
      int preemptable_part;
      int express_part;
      real late_ps = real'(s) * delay_ps;
      backlog_parts(select_ps, cut_bytes, -1.0, 0, express_open_ps + late_ps, rises, falls,
                    preemptable_part, express_part);
      express_alone[s] = guard_fits(express_part + express_guard_bytes, 0.0,
                                    (express_close_ps - express_open_ps - late_ps) / 1000.0);
      express_with_rest[s] = guard_fits(preemptable_part + express_part + express_guard_bytes,
                                        0.0, (express_close_ps - express_open_ps - late_ps) / 1000.0);
      backlog_parts(select_ps, cut_bytes, express_open_ps + late_ps, express_bytes,
                    first_release_ps + late_ps, rises, falls, preemptable_part, express_part);
      first_window[s] = guard_fits(preemptable_part + express_part + waiting_bytes, 0.0,
                                   (closes[cut_window+1] - first_release_ps - late_ps) / 1000.0);
      tb_note($sformatf("pre_guard_hold: class 0 selected %.1f ns after its opening: B at the release %0d + %0d bytes",
                        late_ps / 1000.0, preemptable_part, express_part));
      backlog_parts(select_ps, cut_bytes, express_open_ps + late_ps, express_bytes,
                    second_release_ps + late_ps, rises, falls, preemptable_part, express_part);
      second_window[s] = guard_fits(preemptable_part + express_part + waiting_bytes, 0.0,
                                    (closes[cut_window+2] - second_release_ps - late_ps) / 1000.0);
      tb_note($sformatf("pre_guard_hold: B at the second release %0d + %0d bytes", preemptable_part,
                        express_part));

      // and again at both ends of the selection window
      foreach (select_at[e]) begin
        backlog_parts(select_ps, cut_bytes, express_open_ps + late_ps, express_bytes, select_at[e], rises,
                      falls, preemptable_part, express_part);
        if (!guard_fits(preemptable_part + express_part + waiting_bytes, 0.0,
                        (closes[cut_window+2] - select_at[e]) / 1000.0)) begin
          second_window[s] = 0;
        end
      end
    end
    if (!(express_alone[0] && express_alone[1]) || express_with_rest[0] || express_with_rest[1] ||
        first_window[0] || first_window[1] || !(second_window[0] && second_window[1])) begin
      tb_error($sformatf("pre_guard_hold: the stimulus does not decide the model (express %0b%0b, with the rest %0b%0b, first release %0b%0b, second %0b%0b)",
                         express_alone[0], express_alone[1], express_with_rest[0], express_with_rest[1],
                         first_window[0], first_window[1], second_window[0], second_window[1]));
    end
  end

  // Starts on XGMII against the decisions
  begin
    real express_low = express_open_ps + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps;
    real express_high = express_open_ps + sched_latency.select_to_wire_ps[1] + delay_ps +
        express_wait_bound_ps(0) + ExpressAllowanceCycles * CorePeriodPs + sched_latency.slack_ps;
    real waiting_low = select_low_ps + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps;
    real waiting_high = select_high_ps + sched_latency.select_to_wire_ps[1] + PreemptableLookAheadPs +
        sched_latency.slack_ps;
    real express_seen = items[express_index].seen_start_ps;
    real waiting_seen = items[waiting_index].seen_start_ps;

    tb_note($sformatf("pre_guard_hold: class 0 window at %.1f ns, express opening %.1f ns, releases %.1f and %.1f ns; express started %.1f ns, class 1 %.1f ns",
                      cut_open_ps / 1000.0, express_open_ps / 1000.0, first_release_ps / 1000.0,
                      second_release_ps / 1000.0, express_seen / 1000.0, waiting_seen / 1000.0));
    if (express_seen < express_low || express_seen > express_high) begin
      tb_error($sformatf("pre_guard_hold: express frame started at %.1f ns, the model selects it at the opening at %.1f ns (start %.1f to %.1f ns)",
                         express_seen / 1000.0, express_open_ps / 1000.0, express_low / 1000.0,
                         express_high / 1000.0));
    end
    if (waiting_seen < waiting_low || waiting_seen > waiting_high) begin
      tb_error($sformatf("pre_guard_hold: class 1 frame started at %.1f ns, the model keeps it back at the release at %.1f ns and selects it from %.1f to %.1f ns (start %.1f to %.1f ns)",
                         waiting_seen / 1000.0, first_release_ps / 1000.0, select_low_ps / 1000.0,
                         select_high_ps / 1000.0, waiting_low / 1000.0, waiting_high / 1000.0));
    end
  end

  // The class 0 frame is cut by hold, as the cut rule allows
  foreach (express_opens[w]) begin
    express_from.push_back(express_opens[w] + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps);
    express_to.push_back(express_closes[w] + sched_latency.select_to_wire_ps[1] + 150_000.0);
  end
  check_hold_cuts("pre_guard_hold", 1, 0, express_from, express_to, hold_cuts, pinned, first_fragment);
  if (hold_cuts == 0) tb_error("pre_guard_hold: cover: the class 0 frame was not cut by hold");
  sched_check_monitor("pre_guard_hold");
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

// Express guard band against the preemptable mPacket, without hold
localparam longint ExpressGuardCycleNs = 2000;
localparam longint ExpressGuardWindowNs = 800;
localparam int ExpressGuardLength = 300;
localparam int ExpressGuardCycles = 24;
localparam int ExpressGuardFillers = 200;
// Ingress start of an express frame to the head of its queue, about
localparam longint ExpressGuardReadyNs = 340;

task automatic express_guard_run(int add_frag_size);
  string name = $sformatf("pre_express_guard%0d", add_frag_size);
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  real opens[$];
  real closes[$];
  real express_from[$];
  real express_to[$];
  bf_sched_item items[$];
  bf_wire_frame frames[$];
  int express_seen = 0;
  int outside = 0;
  int behind = 0;
  int behind_first = 0;
  int hold_cuts;
  int pinned;
  int first_fragment;
  watchdog_cycles = 3_000_000;
  sched_preempt_setup(1, 8'b0000_0000, 3'd7, add_frag_size);
  load_frames("lengths.pcap", templates);

  list.add(8'h81, ExpressGuardWindowNs);
  list.add(8'h01, ExpressGuardCycleNs - ExpressGuardWindowNs);
  list.cycle_time = ExpressGuardCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, 0, 0, change_at + HoldPlanNs);

  // Preemptable frames from the change on
  for (int i = 0; i < ExpressGuardFillers; i++) begin
    send_at(0, preempt_frame(template_of_length(templates, 124 + $urandom_range(276)), 1, 0, i, 3'd0),
            phc_to_ps(change_at, 3.2));
  end
  for (int c = 1; c <= ExpressGuardCycles; c++) begin
    longint fits_alone_ns = ExpressGuardWindowNs - (ExpressGuardLength + PreambleBytes) * 4 / 5;
    longint uncut_ns = (147 + 64 * add_frag_size) * 4 / 5;
    longint ready_ns = fits_alone_ns - uncut_ns + $urandom_range(uncut_ns + 60);
    send_at(2, preempt_frame(template_of_length(templates, ExpressGuardLength), 1, 2, c, 3'd7),
            phc_to_ps(change_at + c * ExpressGuardCycleNs + ready_ns - ExpressGuardReadyNs, 3.2));
  end
  sched_wait_change(1, change_at);
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Every express frame inside its window, with the selection to wire delay
  // anywhere in its bounds
  sched_collect(1);
  items = sched_ports[1].items;
  wire_frames(1, frames);
  foreach (items[k]) begin
    if (items[k].traffic_class != 7) continue;
    express_seen++;
    if (!sched_ports[1].wire_in_window(items[k], sched_latency, name)) outside++;

    // Cover: the frame started behind a preemptable mPacket, and behind a
    // first fragment that could not be cut
    foreach (frames[f]) begin
      foreach (frames[f].end_ps[i]) begin
        real idle_ps = items[k].seen_start_ps - frames[f].end_ps[i];
        if (idle_ps < 0.0 || idle_ps > real'(GapBytes + PreambleBytes) * ByteTimePs + sched_latency.slack_ps) continue;
        behind++;
        if (i == 0 && frames[f].bytes[0] + MCrcBytes <= min_fragment(add_frag_size) + CutGrainBytes) behind_first++;
      end
    end
  end
  check_count($sformatf("%s: express frames delivered", name), express_seen, ExpressGuardCycles);
  tb_note($sformatf("%s: %0d express frames, %0d outside their window, %0d started behind a preemptable mPacket, %0d of them behind a first fragment of the shortest length",
                    name, express_seen, outside, behind, behind_first));
  if (behind_first == 0) tb_error($sformatf("%s: cover: no express frame waited for a first fragment", name));

  // Cuts only where an express frame waits, at points the cut rule allows
  class_windows(1, 7, u_gate_monitor.record[1].change_ps[0], opens, closes);
  foreach (opens[w]) begin
    express_from.push_back(opens[w] + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps);
    express_to.push_back(closes[w] + sched_latency.select_to_wire_ps[1] + 150_000.0);
  end
  check_hold_cuts(name, 1, add_frag_size, express_from, express_to, hold_cuts, pinned, first_fragment);
  if (hold_cuts != 0) tb_error($sformatf("%s: %0d cuts by hold, which the lists never assert", name, hold_cuts));
  expect_counter($sformatf("%s: CNT_TX_FRAGMENTS of port 1", name), CounterTxFragments, 1,
                 count_mpackets(1, MP_CONTINUE));
  sched_check_monitor(name);
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

task automatic test_pre_express_guard0();
  express_guard_run(0);
endtask

task automatic test_pre_express_guard1();
  express_guard_run(1);
endtask

task automatic test_pre_express_guard2();
  express_guard_run(2);
endtask

task automatic test_pre_express_guard3();
  express_guard_run(3);
endtask

// Frame behind the held rest of a frame cut twice
//
// Each round sends a class 0 frame that is selected under hold and cut
// twice by hold in two release windows of 64 ns, then sends its rest in
// the class 1 window with a class 1 frame waiting behind it. The port runs
// at addFragSize 1, so a fragment is cut no earlier than 128 frame bytes
// after its start. A fragment started at a release therefore reaches its
// first cut point after the rise 64 ns later has crossed to the MAC, and
// the cut and its stop are certain. The rest is 60 to 300 frame bytes, and
// a class 1 frame of 300 bytes needs 140 bytes behind it, so it fits into
// its 500 ns window after the end of the stop.
localparam longint GuardWireHoldNs = 1200;
localparam longint GuardWireReleaseNs = 64;
localparam longint GuardWireGapNs = 336;
localparam longint GuardWireClassOneNs = 500;
localparam longint GuardWireCycleNs = GuardWireHoldNs + 2 * (GuardWireReleaseNs + GuardWireGapNs) +
    GuardWireClassOneNs;
localparam longint GuardWireClassZeroEndNs = 300;
localparam longint GuardWireClassOneSendNs = 1400;
localparam int GuardWireFragSize = 1;
localparam int GuardWireFirstCycle = 2;
localparam int GuardWireRoundCycles = 4;

task automatic test_pre_guard_hold_wire();
  string name = "pre_guard_hold_wire";
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  int lengths[$] = '{320, 360, 400, 440, 480, 520, 560};
  real opens[$];
  real closes[$];
  real zero_opens[$];
  real zero_closes[$];
  real express_none[$];
  real rises[$];
  real falls[$];
  real delay_ps;
  bf_sched_item items[$];
  bf_wire_frame frames[$];
  int class_one_seen = 0;
  int behind_rest = 0;
  int overrun = 0;
  int cut_twice = 0;
  int certain_stops = 0;
  int timed = 0;
  int hold_cuts;
  int pinned;
  int first_fragment;
  watchdog_cycles = 2_000_000;
  model.ports[3].default_pcp = 3'd1;
  sched_preempt_setup(1, 8'b0000_0000, 3'd7, GuardWireFragSize);
  delay_ps = real'(sched_latency.select_delay_cycles) * CorePeriodPs;
  load_frames("lengths.pcap", templates);

  // Class 0 may be selected under hold, class 1 only in its own window
  list.add(8'h81, GuardWireHoldNs, OpSetHold);
  list.add(8'h81, GuardWireReleaseNs, OpSetRelease);
  list.add(8'h81, GuardWireGapNs, OpSetHold);
  list.add(8'h81, GuardWireReleaseNs, OpSetRelease);
  list.add(8'h81, GuardWireGapNs, OpSetHold);
  list.add(8'h02, GuardWireClassOneNs, OpSetRelease);
  list.cycle_time = GuardWireCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  reg_write(sched_reg(1, SchedHoldAdvance), 0);
  reg_write(sched_reg(1, SchedReleaseAdvance), 0);
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, 0, 0, change_at + HoldPlanNs);

  // Class 0 complete early in the first hold entry, class 1 after the
  // first cut of its round
  foreach (lengths[r]) begin
    longint cycle_at = change_at + (GuardWireFirstCycle + GuardWireRoundCycles * r) * GuardWireCycleNs;
    real wire_ps = real'(PreambleBytes + lengths[r]) * ByteTimePs;
    send_at(0, preempt_frame(template_of_length(templates, lengths[r]), 1, 0, r, 3'd0),
            phc_to_ps(cycle_at + GuardWireClassZeroEndNs, 3.2) - wire_ps);
    send_at(3, preempt_frame(template_of_length(templates, 300), 1, 3, r, 3'd1),
            phc_to_ps(cycle_at + GuardWireClassOneSendNs, 3.2));
  end
  sched_wait_change(1, change_at);
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  sched_collect(1);
  items = sched_ports[1].items;
  check_count($sformatf("%s: copies at port 1", name), items.size(), 2 * lengths.size());
  class_windows(1, 1, u_gate_monitor.record[1].change_ps[0], opens, closes);
  class_windows(1, 0, u_gate_monitor.record[1].change_ps[0], zero_opens, zero_closes);
  rises = u_gate_monitor.hold_rise_ps[1];
  falls = u_gate_monitor.hold_fall_ps[1];
  wire_frames(1, frames);
  foreach (items[k]) begin
    int window;
    int ahead;
    int first_bytes;
    real earliest_ps;
    if (items[k].traffic_class != 1) continue;
    window = -1;
    ahead = 0;
    earliest_ps = items[k].seen_start_ps - sched_latency.select_to_wire_ps[0] + sched_latency.slack_ps;
    class_one_seen++;
    foreach (opens[w]) if (opens[w] <= earliest_ps) window = w;
    if (window < 0) begin
      tb_error($sformatf("%s: class 1 copy %0d started at %.1f ns before any window of its class", name,
                         items[k].copy.serial, items[k].seen_start_ps / 1000.0));
      continue;
    end

    // Preemptable mPackets that went on the wire between the opening and
    // the frame were selected before it and had not begun at the opening
    foreach (mm_seen[1][i]) begin
      mpacket_t packet = mm_seen[1][i];
      if (packet.kind != MP_START && packet.kind != MP_CONTINUE) continue;
      if (packet.start_ps < opens[window] || packet.start_ps >= items[k].seen_start_ps) continue;
      ahead += PreambleBytes + packet.length + GapBytes;
    end
    if (ahead != 0) behind_rest++;
    first_bytes = guard_band_bytes(items[k].length, 1, 1, GuardWireFragSize, 1522);
    tb_note($sformatf("%s: class 1 copy %0d in the window at %.1f ns, %0d wire bytes ahead of it, %.1f of %0d ns used",
                      name, items[k].copy.serial, opens[window] / 1000.0, ahead,
                      0.8 * real'(ahead + first_bytes), GuardWireClassOneNs));
    if (!guard_fits(ahead + first_bytes, 0.0, (closes[window] - opens[window]) / 1000.0 + 1.0)) begin
      overrun++;
      tb_error($sformatf("%s: class 1 copy %0d started in the window of %.1f to %.1f ns behind %0d wire bytes, so its first fragment of %0d bytes ends after its gate has closed",
                         name, items[k].copy.serial, opens[window] / 1000.0, closes[window] / 1000.0,
                         ahead, first_bytes));
    end

    // Against the stop behind each class 0 frame cut by hold. A class 1
    // frame that arrived after the stop began is selected after its end,
    // and one waiting at an opening inside the stop that passes its guard
    // band at the end is selected there.
    foreach (items[j]) begin
      bf_wire_frame cut_frame;
      real stop_from_ps;
      real stop_to_ps[2];
      int stop;
      int selected_window;
      int stop_window;
      if (items[j].traffic_class != 0) continue;
      cut_frame = null;
      selected_window = -1;
      foreach (frames[f]) begin
        if (frames[f].start_ps.size() != 0 && frames[f].start_ps[0] > items[j].seen_start_ps - 1000.0 &&
            frames[f].start_ps[0] < items[j].seen_start_ps + 1000.0) begin
          cut_frame = frames[f];
        end
      end
      if (cut_frame == null) begin
        tb_error($sformatf("%s: class 0 copy %0d is not among the preemptable mPackets of port 1", name,
                           items[j].copy.serial));
        continue;
      end
      stop = held_rest_stop(cut_frame.end_ps, cut_frame.complete, rises, falls, stop_from_ps, stop_to_ps);
      if (stop != 1 || items[k].copy.ingress_end_ps < stop_from_ps) continue;
      if (items[k].seen_start_ps < stop_to_ps[0] + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps) begin
        tb_error($sformatf("%s: class 1 copy %0d started at %.1f ns, before it could be selected behind the last fragment of the class 0 frame (terminate %.1f ns)",
                           name, items[k].copy.serial, items[k].seen_start_ps / 1000.0,
                           cut_frame.end_ps[cut_frame.end_ps.size()-1] / 1000.0));
      end

      // The class 0 selection, once it is ready in its window or within
      // the selection delay after that, gives B at the end of the stop
      foreach (zero_opens[w]) begin
        if (zero_opens[w] <= items[j].seen_start_ps - sched_latency.select_to_wire_ps[0] + sched_latency.slack_ps) begin
          selected_window = w;
        end
      end
      stop_window = -1;
      foreach (opens[w]) if (stop_to_ps[0] >= opens[w] && stop_to_ps[1] + delay_ps < closes[w]) stop_window = w;
      if (selected_window < 0 || stop_window < 0) continue;
      if (items[k].copy.ingress_end_ps + sched_latency.end_to_ready_ps[1] > opens[stop_window]) continue;
      begin
        bit fits_both;
        real select_at[2];
        real zero_select[2];
        foreach (zero_select[b]) begin
          zero_select[b] = items[j].copy.ingress_end_ps + sched_latency.end_to_ready_ps[b];
          if (zero_select[b] < zero_opens[selected_window]) zero_select[b] = zero_opens[selected_window];
        end
        zero_select[1] += delay_ps;
        fits_both = 1;
        select_at[0] = stop_to_ps[0];
        select_at[1] = stop_to_ps[1] + delay_ps;
        foreach (select_at[e]) begin
          foreach (zero_select[b]) begin
            int preemptable_part;
            int express_part;
            backlog_parts(zero_select[b], items[j].length + 20, -1.0, 0, select_at[e], rises, falls,
                          preemptable_part, express_part);
            if (!guard_fits(preemptable_part + express_part + first_bytes, 0.0,
                            (closes[stop_window] - select_at[e]) / 1000.0)) begin
              fits_both = 0;
            end
          end
        end
        if (fits_both) begin
          real latest_ps = select_at[1] + sched_latency.select_to_wire_ps[1] + PreemptableLookAheadPs +
              sched_latency.slack_ps;
          timed++;
          tb_note($sformatf("%s: class 1 copy %0d behind a last fragment of %0d bytes, started %.1f ns after its terminate (latest %.1f ns)",
                            name, items[k].copy.serial, cut_frame.bytes[cut_frame.bytes.size()-1],
                            (items[k].seen_start_ps - cut_frame.end_ps[cut_frame.end_ps.size()-1]) / 1000.0,
                            (latest_ps - cut_frame.end_ps[cut_frame.end_ps.size()-1]) / 1000.0));
          if (items[k].seen_start_ps > latest_ps) begin
            tb_error($sformatf("%s: class 1 copy %0d started at %.1f ns, the model selects it at the end of the stop behind the class 0 frame by %.1f ns (start by %.1f ns)",
                               name, items[k].copy.serial, items[k].seen_start_ps / 1000.0,
                               select_at[1] / 1000.0, latest_ps / 1000.0));
          end
        end
      end
    end
  end
  check_count($sformatf("%s: class 1 copies", name), class_one_seen, lengths.size());
  if (behind_rest == 0) tb_error($sformatf("%s: cover: no class 1 frame went behind a held rest", name));
  if (timed == 0) tb_error($sformatf("%s: cover: no class 1 frame was selected at the end of a stop", name));

  // Fragments against hold, and the class 0 frames cut twice
  check_hold_cuts(name, 1, GuardWireFragSize, express_none, express_none, hold_cuts, pinned, first_fragment);
  foreach (frames[f]) begin
    string sizes = "";
    real stop_from_ps;
    real stop_to_ps[2];
    if (held_rest_stop(frames[f].end_ps, frames[f].complete, rises, falls, stop_from_ps, stop_to_ps) == 1) begin
      certain_stops++;
    end
    foreach (frames[f].bytes[i]) sizes = {sizes, $sformatf(" %0d", frames[f].bytes[i])};
    tb_note($sformatf("%s: frame of %0d bytes from %.1f ns in mPackets of%s frame bytes, last terminate %.1f ns",
                      name, frames[f].frame_bytes, frames[f].start_ps[0] / 1000.0, sizes,
                      frames[f].end_ps[frames[f].end_ps.size()-1] / 1000.0));
    cut_twice += frames[f].start_ps.size() >= 3;
  end
  tb_note($sformatf("%s: %0d class 1 frames, %0d behind a held rest, %0d timed from the stop, %0d over their window, %0d cuts by hold (%0d pinned), %0d frames cut twice, %0d with a certain stop",
                    name, class_one_seen, behind_rest, timed, overrun, hold_cuts, pinned, cut_twice,
                    certain_stops));
  if (certain_stops == 0) tb_error($sformatf("%s: cover: no cut by hold was certain to be made under hold", name));
  if (cut_twice == 0) tb_error($sformatf("%s: cover: no class 0 frame was cut twice", name));
  sched_check_monitor(name);
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

// Held rest keeps preemptable selection back
task automatic test_pre_hold_rest();
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  longint cycle_at;
  bf_wire_frame frames[$];
  bf_wire_frame cut_frame;
  bf_wire_frame waiting_frame;
  real earliest_ps;
  real none[$];
  int hold_cuts;
  int pinned;
  int first_fragment;
  watchdog_cycles = 2_000_000;
  model.ports[3].default_pcp = 3'd1;
  sched_preempt_setup(1, 8'b0000_0000, 3'd7);
  load_frames("lengths.pcap", templates);

  list.add(8'h80, GuardHoldExpressNs, OpSetHold);
  list.add(8'h03, GuardHoldCycleNs - GuardHoldExpressNs, OpSetRelease);
  list.cycle_time = GuardHoldCycleNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  reg_write(sched_reg(1, SchedHoldAdvance), 0);
  reg_write(sched_reg(1, SchedReleaseAdvance), 0);
  sched_change(1, list, change_at);
  u_gate_monitor.plan_hold(1, 0, 0, change_at + HoldPlanNs);

  cycle_at = change_at + GuardHoldFirstCycle * GuardHoldCycleNs + GuardHoldExpressNs;
  send_at(0, preempt_frame(template_of_length(templates, 1504), 1, 0, 0, 3'd0),
          phc_to_ps(cycle_at - 1800, 3.2));
  send_at(3, preempt_frame(template_of_length(templates, 1004), 1, 3, 0, 3'd1),
          phc_to_ps(cycle_at, 3.2));
  sched_wait_change(1, change_at);
  wait_sent_and_received();
  while (u_gate_monitor.phc_now < cycle_at + 4 * GuardHoldCycleNs) @(posedge clk_core);
  wait_egress_quiet(2_000_000.0);

  // The two frames on the wire of port 1, by their size after the edits
  wire_frames(1, frames);
  foreach (frames[f]) begin
    if (frames[f].frame_bytes > 1400) cut_frame = frames[f];
    if (frames[f].frame_bytes > 900 && frames[f].frame_bytes < 1100) waiting_frame = frames[f];
  end
  if (cut_frame == null || waiting_frame == null || !cut_frame.complete || !waiting_frame.complete) begin
    tb_error("pre_hold_rest: the class 0 or the class 1 frame did not leave port 1 whole");
    return;
  end
  if (cut_frame.start_ps.size() < 3) begin
    tb_error($sformatf("pre_hold_rest: cover: the class 0 frame went in %0d mPackets, not cut twice",
                       cut_frame.start_ps.size()));
  end

  // The class 1 frame behind the end of the class 0 frame
  earliest_ps = cut_frame.end_ps[$] - CorePeriodPs + sched_latency.select_to_wire_ps[0] -
      sched_latency.slack_ps;
  tb_note($sformatf("pre_hold_rest: class 0 frame in %0d mPackets, last terminate at %.1f ns; class 1 frame started at %.1f ns, %.1f ns later (earliest allowed %.1f ns)",
                    cut_frame.start_ps.size(), cut_frame.end_ps[$] / 1000.0,
                    waiting_frame.start_ps[0] / 1000.0,
                    (waiting_frame.start_ps[0] - cut_frame.end_ps[$]) / 1000.0, earliest_ps / 1000.0));
  if (waiting_frame.start_ps[0] < earliest_ps) begin
    tb_error($sformatf("pre_hold_rest: class 1 frame started %.1f ns after the last fragment of the class 0 frame, so it was selected while the MAC held that rest",
                       (waiting_frame.start_ps[0] - cut_frame.end_ps[$]) / 1000.0));
  end

  // Every cut is made by hold, at a point the cut rule allows
  check_hold_cuts("pre_hold_rest", 1, 0, none, none, hold_cuts, pinned, first_fragment);
  if (hold_cuts < 2) tb_error($sformatf("pre_hold_rest: cover: %0d cuts by hold", hold_cuts));
  sched_check_monitor("pre_hold_rest");
  finish_partners(8'b0000_0010);
  check_end_counters();
endtask

// Preemption made inactive while a preemptable frame is on the wire. Port
// 1 runs preemption without verification and gets long class 0 frames
// from port 0 back to back, with no express frame and no gate list, so
// nothing may cut a frame except the stop of the third case.
localparam int InactivePort = 1;
localparam int InactiveFrameBytes = 1500;
localparam int InactiveWriteFrom = 100;
localparam int InactiveWriteTo = 300;
localparam int InactiveStopFrom = 150;
localparam int InactiveStopTo = 350;
localparam int InactiveSettleCycles = 320;
localparam int InactiveOrderFrames = 10;
localparam int InactiveStopFrames = 12;

function automatic bit [31:0] inactive_ctrl(bit preempt, bit verify, bit tx_enable);
  return {27'd0, verify, preempt, 1'b0, tx_enable, 1'b1};
endfunction

// Writes PORT_CTRL of the port while the given preemptable frame (counted
// from 1) is on its wire, once the frame has been out for about the given
// number of core cycles
task automatic inactive_write_during(int frame_number, int delay_cycles, bit [31:0] value,
                                     output real placed_ps);
  for (int waited = 0; waited < 400_000; waited++) begin
    if (count_mpackets(InactivePort, MP_START) == frame_number - 1 && mm_rx_in_fragment[InactivePort]) break;
    @(posedge clk_core);
  end
  if (!mm_rx_in_fragment[InactivePort]) tb_error($sformatf("preemptable frame %0d never reached the wire", frame_number));
  repeat (delay_cycles) @(posedge clk_core);
  reg_write(RegPortCtrl + 20'(PortStride * InactivePort), value);
  placed_ps = bvalid_first_ps;
endtask

task automatic inactive_write(bit [31:0] value, output real placed_ps);
  reg_write(RegPortCtrl + 20'(PortStride * InactivePort), value);
  placed_ps = bvalid_first_ps;
endtask

// Frame bytes of a wire frame out at a time, for the stimulus window
task automatic inactive_window(string name, bf_wire_frame frame, real at_ps, int low, int high);
  int sent;
  if (frame == null) begin
    tb_error($sformatf("%s: the frame written under is not on the wire", name));
    return;
  end
  sent = bytes_out(at_ps, frame.start_ps[0], 0);
  tb_note($sformatf("%s: write placed at %.1f ns with %0d frame bytes of the frame out", name, at_ps / 1000.0,
                    sent));
  if (sent < low || sent > high) begin
    tb_error($sformatf("%s: stimulus missed its window, the write was placed with %0d frame bytes out, not %0d to %0d",
                       name, sent, low, high));
  end
endtask

// Frame ends on the port must come in the order the frames were sent.
// Returns the order as text, p for a frame reassembled from SMD-S
// mPackets and e for an express frame. Frames that matched no copy are
// listed too.
function automatic string inactive_end_order(string name, int frames);
  bf_frame ended[$];
  string order = "";
  int next = 0;
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.egress == InactivePort) ended.push_back(scoreboard.results[i].seen);
  end
  foreach (scoreboard.unmatched[i]) if (scoreboard.unmatched[i].port == InactivePort) ended.push_back(scoreboard.unmatched[i]);
  for (int i = 1; i < ended.size(); i++) begin
    for (int j = i; j > 0 && ended[j].end_ps < ended[j-1].end_ps; j--) begin
      bf_frame swap = ended[j];
      ended[j] = ended[j-1];
      ended[j-1] = swap;
    end
  end
  foreach (ended[i]) begin
    int marker = frame_marker(ended[i]);
    order = {order, $sformatf(" %0d%s", marker + 1, ended[i].preemptable ? "p" : "e")};
    if (marker != next) begin
      tb_error($sformatf("%s: frame %0d ended on port %0d where frame %0d was due", name, marker + 1,
                         InactivePort, next + 1));
    end
    next = marker + 1;
  end
  check_count($sformatf("%s: frames that ended on port %0d", name, InactivePort), ended.size(), frames);
  return order;
endfunction

task automatic inactive_setup(int frames);
  setup_partners(8'(1) << InactivePort);
  mm_expect_verified[InactivePort] = 0;
  preempt_port(model, InactivePort, 0);
  program_bridge_with(model);
  foreach (model.ports[p]) if (p < HostPort) add_static_mac(0, station(p), p);
  record_free_cells();
  wait_verify_status(0, InactivePort, 0, "port 1 with preemption and no verification", 1);
  for (int i = 0; i < frames; i++) begin
    send(0, build_frame(station(InactivePort), station(0, i), InactiveFrameBytes, 100, 3'd0, 16'h8100, i));
  end
endtask

// Case A: PORT_CTRL written to disable preemption, or to enable
// verification with the partner answering, while frame 2 is on the wire
task automatic inactive_order_run(string name, bit verify);
  bf_wire_frame frames[$];
  bit [31:0] value = inactive_ctrl(verify, verify, 1);
  real placed_ps;
  string order;
  watchdog_cycles = 600_000;
  inactive_setup(InactiveOrderFrames);

  inactive_write_during(2, 40, value, placed_ps);
  model.ports[InactivePort].preempt_enable = value[3];
  model.ports[InactivePort].verify_enable = value[4];
  if (verify) wait_verify_status(0, InactivePort, 2, $sformatf("%s: port 1 verified", name));
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  wire_frames(InactivePort, frames);
  inactive_window(name, frames.size() > 1 ? frames[1] : null, placed_ps, InactiveWriteFrom, InactiveWriteTo);
  order = inactive_end_order(name, InactiveOrderFrames);
  tb_note($sformatf("%s: PORT_CTRL %03h written, frame ends on port 1:%s; %0d frames cut, %0d continuations",
                    name, value, order, frames_cut(InactivePort), count_mpackets(InactivePort, MP_CONTINUE)));
  check_count($sformatf("%s: frames cut on port 1, where no express frame, hold or stop asks for a cut", name),
              frames_cut(InactivePort), 0);
  if (verify) begin
    check_count($sformatf("%s: verifies sent on port 1 after verification was enabled", name),
                count_mpackets(InactivePort, MP_VERIFY), 1);
  end
  finish_partners(8'(1) << InactivePort);
  check_end_counters();
endtask

task automatic test_pre_inactive_order();
  inactive_order_run("pre_inactive_order", 0);
endtask

task automatic test_pre_inactive_verify();
  inactive_order_run("pre_inactive_verify", 1);
endtask

// Case B: transmission stopped while frame 3 is on the wire, which cuts it,
// then preemption disabled, then transmission enabled again. The rest of
// frame 3 must go first and no later frame may be cut.
task automatic test_pre_inactive_stop();
  bf_wire_frame frames[$];
  bf_wire_frame stopped;
  real stop_ps;
  real disable_ps;
  real run_ps;
  string order;
  watchdog_cycles = 600_000;
  inactive_setup(InactiveStopFrames);

  inactive_write_during(3, 50, inactive_ctrl(1, 0, 0), stop_ps);
  repeat (InactiveSettleCycles) @(posedge clk_core);
  inactive_write(inactive_ctrl(0, 0, 0), disable_ps);
  repeat (InactiveSettleCycles) @(posedge clk_core);
  inactive_write(inactive_ctrl(0, 0, 1), run_ps);
  model.ports[InactivePort].preempt_enable = 0;
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  wire_frames(InactivePort, frames);
  stopped = frames.size() > 2 ? frames[2] : null;
  inactive_window("pre_inactive_stop", stopped, stop_ps, InactiveStopFrom, InactiveStopTo);
  order = inactive_end_order("pre_inactive_stop", InactiveStopFrames);
  tb_note($sformatf("pre_inactive_stop: stopped at %.1f ns, preemption disabled at %.1f ns, running again at %.1f ns; frame ends on port 1:%s; %0d frames cut, %0d continuations",
                    stop_ps / 1000.0, disable_ps / 1000.0, run_ps / 1000.0, order, frames_cut(InactivePort),
                    count_mpackets(InactivePort, MP_CONTINUE)));

  // Frame 3 is cut once by the stop, and its rest goes in one piece after it
  if (stopped != null) begin
    if (stopped.start_ps.size() != 2 || !stopped.complete) begin
      tb_error($sformatf("pre_inactive_stop: frame 3 went in %0d mPackets (complete %0b), the stop cuts it once and its rest is not cut again",
                         stopped.start_ps.size(), stopped.complete));
    end else begin
      if (stopped.end_ps[0] < stop_ps || stopped.end_ps[0] > run_ps) begin
        tb_error($sformatf("pre_inactive_stop: first fragment of frame 3 ended at %.1f ns, outside the stop from %.1f to %.1f ns",
                           stopped.end_ps[0] / 1000.0, stop_ps / 1000.0, run_ps / 1000.0));
      end
      if (stopped.start_ps[1] < run_ps) begin
        tb_error($sformatf("pre_inactive_stop: rest of frame 3 started at %.1f ns, before transmission was enabled at %.1f ns",
                           stopped.start_ps[1] / 1000.0, run_ps / 1000.0));
      end
    end
  end
  check_count("pre_inactive_stop: frames cut on port 1, only frame 3 by the stop", frames_cut(InactivePort), 1);
  finish_partners(8'(1) << InactivePort);
  check_end_counters();
endtask

`BF_TEST(uc2_preempt)
`BF_TEST(pre_verify)
`BF_TEST(pre_fragments)
`BF_TEST(pre_sweep)
`BF_TEST(pre_resets)
`BF_TEST(pre_guard_band)
`BF_TEST(pre_hold_release)
`BF_TEST(pre_guard_hold)
`BF_TEST(pre_express_guard0)
`BF_TEST(pre_express_guard1)
`BF_TEST(pre_express_guard2)
`BF_TEST(pre_express_guard3)
`BF_TEST(pre_guard_hold_wire)
`BF_TEST(pre_hold_rest)
`BF_TEST(pre_inactive_order)
`BF_TEST(pre_inactive_verify)
`BF_TEST(pre_inactive_stop)
