// Counter banks at the worst event rate of the bf_csr unit document

// Traffic sizes
localparam int WorstShortFrames = 256;
localparam int WorstLongFrames = 48;
localparam int WorstExpressFrames = 112;
localparam int WorstHostFrames = 256;
localparam int WorstShortLength = 64;
localparam int WorstLongLength = 188;
localparam int WorstFragmentBytes = 60;
localparam int WorstFirstLongPort = 4;
localparam bit [2:0] WorstLongPcp = 3'd6;
localparam bit [47:0] WorstBroadcast = 48'hFFFF_FFFF_FFFF;

// Wire time of one long frame in three mPackets and of one minimum frame,
// preamble, SMD, mCRC and gap included, so that the express frames of a
// long-frame port are spread over its whole run
localparam real WorstLongWirePs = 256.0 * ByteTimePs;
localparam real WorstShortWirePs = 84.0 * ByteTimePs;
localparam real WorstExpressSpacingPs =
    (WorstLongFrames * WorstLongWirePs + WorstExpressFrames * WorstShortWirePs) / WorstExpressFrames;

// Admission limits low enough that every destination refuses copies long
// before the buffer runs out of cells
localparam int WorstClassMax = 48;
localparam int WorstPortMax = 192;

// Stream kinds, one handle per source and kind
localparam int KindPass = 0;
localparam int KindYellow = 1;
localparam int KindRed = 2;
localparam int KindSdu = 3;
localparam int KindTagless = 4;
localparam int KindRtag = 5;
localparam int WorstKinds = 6;
localparam int WorstSduLimit = 40;
localparam int WorstExcessBurst = 32767;
localparam bit [15:0] WorstFirstGenerated = 16'hFFF0;
localparam bit [15:0] WorstFirstReceived = 16'hFFF8;

// Counter blocks outside the per-port codes below 26
localparam bit [19:0] RegClassDrops = 20'hC_1000;
localparam int CounterTxFramesCode = 7;
localparam int CounterTxBytesCode = 8;

int worst_rtag_sent[NumDest];
bit worst_traffic_over = 0;
bit worst_irq_seen = 0;

function automatic int worst_handle(int source, int kind);
  return 16 * source + kind;
endfunction

// Frame i of a source: its stream kind, tag and PCP. One frame in sixteen
// is class 7 (express at every egress), so the preemptable classes still
// get the egress wire between express copies and can be cut.
function automatic void worst_slot(int i, output int kind, output bit with_tag, output bit [2:0] pcp);
  int kinds[16] = '{0, 1, 0, 5, 0, 2, 4, 0, 0, 3, 5, 1, 4, 0, 2, 3};
  bit [2:0] pcps[16] = '{0, 5, 0, 0, 0, 0, 0, 7, 0, 0, 0, 3, 0, 0, 0, 0};
  kind = kinds[i%16];
  with_tag = i % 2 == 1;
  pcp = pcps[i%16];
endfunction

function automatic bf_frame worst_frame(int source, int i, int length);
  int kind;
  bit with_tag;
  bit [2:0] pcp;
  int vid;
  int marker = (source << 12) | (i & 'hFFF);
  worst_slot(i, kind, with_tag, pcp);
  vid = with_tag ? 100 : -1;
  if (kind == KindRtag) begin
    bit [15:0] number = WorstFirstReceived + 16'(worst_rtag_sent[source] / 2);
    worst_rtag_sent[source]++;
    return build_rtag_frame(WorstBroadcast, station(source, kind), length, vid, number, marker, pcp);
  end
  return build_frame(WorstBroadcast, station(source, kind), length, vid, pcp, 16'h8100, marker);
endfunction

// Preemptable frame that the partner cuts into minimum fragments. It is
// tagged with PCP 6, above the preemptable classes of the minimum frames
// (0, 3 and 5), so its copies hold the preemptable context of every egress
// while the class 7 copies come. With a lower PCP the minimum frames of
// classes 3 and 5 are selected first and keep the long copies off the wire
// until the express copies have left, so no egress cut happens.
function automatic bf_frame worst_long_frame(int port, int j);
  bf_frame frame = build_frame(WorstBroadcast, station(port, KindPass), WorstLongLength,
                               j % 2 == 1 ? 100 : 1, WorstLongPcp, 16'h8100, (port << 12) | 'h800 | j);
  frame.preemptable = 1;
  for (int at = WorstFragmentBytes; at + MinFrameLen - 4 <= WorstLongLength - 4;
       at += WorstFragmentBytes) begin
    frame.cut_after.push_back(at);
  end
  return frame;
endfunction

function automatic bit [31:0] worst_port_control(int port);
  bf_ref_port settings = model.ports[port];
  return {21'd0, settings.sid_ip_enable, settings.sid_smac_enable, settings.sid_null_enable, 1'b0,
          2'(settings.add_frag_size), settings.verify_enable, settings.preempt_enable,
          settings.ct_enable, settings.tx_enable, settings.rx_enable};
endfunction

// Every port with a verified merge sublayer partner, every frame flooded to
// all ports and the host, and one stream per source and kind
task automatic worst_rate_setup();
  bf_sid_table keys = new(0);
  setup_partners(8'hFF);
  for (int p = 0; p < NumPorts; p++) begin
    preempt_port(model, p, 1);
    model.ports[p].sid_smac_enable = 1;
  end
  model.set_vlan(1, 9'h1FF, 8'h0F, 1, 0);
  model.set_vlan(100, 9'h1FF, 8'h0F, 1, 0);
  program_bridge_with(model);
  for (int p = 0; p < NumPorts; p++) begin
    reg_write(RegPortCtrl + 20'(PortStride * p), worst_port_control(p));
  end
  for (int d = 0; d < NumDest; d++) begin
    for (int c = 0; c < NumClasses; c++) reg_write(qm_address(RegQmClassMax, d, c), WorstClassMax);
    reg_write(qm_address(RegQmPortMax, d), WorstPortMax);
  end
  record_free_cells();

  // Streams
  for (int source = 0; source < NumDest; source++) begin
    for (int kind = 0; kind < WorstKinds; kind++) begin
      add_stream(keys, 1, station(source, kind), 1, worst_handle(source, kind), 0);
      add_stream(keys, 1, station(source, kind), 100, worst_handle(source, kind), 0);
    end
  end
  write_sid_table(keys);
  for (int source = 0; source < NumDest; source++) begin
    int meter_yellow = 2 * source;
    int meter_red = 2 * source + 1;
    bit [15:0] first = WorstFirstGenerated + 16'(source);
    set_meter(meter_yellow, 0, 0, 0, WorstExcessBurst);
    set_meter(meter_red, 0, 0, 0, 0);
    set_policed_filter(worst_handle(source, KindPass), 2047);
    set_policed_filter(worst_handle(source, KindYellow), 2047, meter_yellow);
    set_policed_filter(worst_handle(source, KindRed), 2047, meter_red);
    set_policed_filter(worst_handle(source, KindSdu), WorstSduLimit, -1, -1, -1, source % 2 == 1);
    set_policed_filter(worst_handle(source, KindTagless), 2047);
    set_policed_filter(worst_handle(source, KindRtag), 2047);
    set_recovery(worst_handle(source, KindTagless), 0, 1);
    set_recovery(worst_handle(source, KindRtag), 0, 0, 1);
    table_write_words(TableFrerGen, worst_handle(source, KindTagless), 384'({first, 15'd0, 1'b1}), 1);
    model.sequence_next[worst_handle(source, KindTagless)] = first;
  end

  // Preemption verified in both directions on every port
  for (int p = 0; p < NumPorts; p++) begin
    mm_verify_time_ps[p] = 5_000_000.0;
    mm_verify_request[p] = 1;
  end
  for (int p = 0; p < NumPorts; p++) wait_verify_status(0, p, 2, $sformatf("port %0d", p));
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 200 && mm_verify_status[p] == 1; i++) repeat (64) @(posedge clk_core);
    check_count($sformatf("partner's verification of port %0d (2 is succeeded)", p),
                mm_verify_status[p], 2);
  end
endtask

// A lost event raises irq through IRQ_MASK bit 8 at once, whenever it comes
task automatic watch_lost_event();
  reg_write(RegIrqMask, 32'h0000_0100);
  fork
    begin
      while (!worst_traffic_over) begin
        @(posedge clk_core);
        if (irq && !worst_irq_seen) begin
          worst_irq_seen = 1;
          tb_error($sformatf("irq rose at %.1f ns with only IRQ_STATUS bit 8 enabled: a counter event was lost",
                             $realtime / 1000.0));
        end
      end
    end
  join_none
endtask

// Host reads of a wire, a forwarding, a class and a per-stream bank while
// the traffic runs. No low word may go back.
task automatic worst_poll(output int reads, output int backwards);
  bit [19:0] addresses[$];
  bit [31:0] previous[$];
  bit lost_reported = 0;
  for (int index = 0; index < NumDest; index++) begin
    addresses.push_back(RegCounters + 20'('h100 * index + 8 * CounterRxFrames));
    addresses.push_back(RegCounters + 20'('h100 * index + 8 * CounterDropAdmission));
    addresses.push_back(RegClassDrops + 20'('h40 * index));
    addresses.push_back(RegStreamCountersAt + 20'('h80 * worst_handle(index, KindPass)));
  end
  foreach (addresses[k]) previous.push_back(0);
  reads = 0;
  backwards = 0;
  u_axil.max_delay = 0;
  u_axil.ready_stall_percent = 0;
  while (!send_queues_empty()) begin
    bit [31:0] status;
    foreach (addresses[k]) begin
      bit [31:0] value;
      reg_read(addresses[k], value);
      reads++;
      if (value < previous[k]) begin
        backwards++;
        tb_error($sformatf("counter at %05h went back from %0d to %0d while read under traffic",
                           addresses[k], previous[k], value));
      end
      previous[k] = value;
    end
    reg_read(RegInterruptStatus, status);
    if (status[IrqCounterLost] && !lost_reported) begin
      lost_reported = 1;
      tb_error($sformatf("IRQ_STATUS bit 8 set at %.1f ns under traffic: a counter event was lost",
                         $realtime / 1000.0));
    end
  end
endtask

task automatic worst_read64(bit [19:0] address, output longint unsigned value);
  bit [31:0] low;
  bit [31:0] high;
  reg_read(address, low);
  reg_read(address + 20'd4, high);
  value = {high, low};
endtask

task automatic worst_compare(string name, bit [19:0] address, longint unsigned seen,
                             longint expected, ref int compared);
  compared++;
  if (seen != longint'(expected)) begin
    tb_error($sformatf("%s at %05h is %0d, the model counts %0d", name, address, seen, expected));
  end
endtask

// Edit codes of every copy that reached its egress, from the model's
// metadata of the copy
function automatic longint expected_edit_count(int code, int index);
  longint count = 0;
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    if (found.seen.port != index || before_core_reset(found.seen.end_ps)) continue;
    if (!found.copy.edit_known && index < HostPort) begin
      tb_error($sformatf("copy %0d to port %0d has no modelled edit", found.copy.serial, index));
    end
    count += copy_counts_edit(found.copy, code);
  end
  return count;
endfunction

// Refused copies per destination and class, edit codes per port, and the
// host's transmit codes
task automatic worst_check_counters(output int compared);
  string edit_names[5] = '{
      "CNT_EDIT_TAG_INSERT",
      "CNT_EDIT_TAG_STRIP",
      "CNT_EDIT_RTAG_INSERT",
      "CNT_EDIT_RTAG_STRIP",
      "CNT_EDIT_TAG_REWRITE"
  };
  longint unsigned value;
  longint record_bytes = 0;
  int records = 0;
  compared = 0;
  u_axil.max_delay = 0;
  u_axil.ready_stall_percent = 0;

  for (int d = 0; d < NumDest; d++) begin
    bit [19:0] address = RegCounters + 20'('h100 * d + 8 * CounterDropAdmission);
    longint unsigned class_sum = 0;
    longint unsigned admission;
    worst_read64(address, admission);
    worst_compare($sformatf("CNT_DROP_ADMISSION of index %0d", d), address, admission,
                  scoreboard.missing_allowed[d], compared);
    for (int c = 0; c < NumClasses; c++) begin
      bit [19:0] class_address = RegClassDrops + 20'('h40 * d + 8 * c);
      worst_read64(class_address, value);
      class_sum += value;
      worst_compare($sformatf("CNT_DROP_CLASS%0d of index %0d", c, d), class_address, value,
                    scoreboard.missing_by_class[d][c], compared);
    end
    if (class_sum != admission) begin
      tb_error($sformatf("class counters of index %0d sum to %0d, CNT_DROP_ADMISSION (%05h) is %0d",
                         d, class_sum, address, admission));
    end
  end

  for (int d = 0; d < NumDest; d++) begin
    for (int code = CodeEditTagInsert; code <= CodeEditTagRewrite; code++) begin
      bit [19:0] address = RegCounters + 20'('h100 * d + 8 * code);
      worst_read64(address, value);
      worst_compare($sformatf("%s of index %0d", edit_names[code-CodeEditTagInsert], d), address,
                    value, expected_edit_count(code, d), compared);
    end
  end

  // Frame records sent, and their frame bytes, which have no FCS (Counters)
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].seen.port != HostPort) continue;
    records++;
    record_bytes += scoreboard.results[i].seen.data.size();
  end
  begin
    bit [19:0] frames_address = RegCounters + 20'('h100 * HostPort + 8 * CounterTxFramesCode);
    bit [19:0] bytes_address = RegCounters + 20'('h100 * HostPort + 8 * CounterTxBytesCode);
    worst_read64(frames_address, value);
    worst_compare("CNT_TX_FRAMES of index 8", frames_address, value, records, compared);
    worst_read64(bytes_address, value);
    worst_compare("CNT_TX_BYTES of index 8", bytes_address, value, record_bytes, compared);
  end
endtask

// Stimulus checks: the traffic must be the worst case it claims to be
function automatic void worst_check_stimulus();
  int continuations[NumPorts];
  int egress_fragments = 0;
  for (int p = 0; p < NumPorts; p++) begin
    int sent = count_mpackets(p, MP_CONTINUE);
    continuations[p] = 0;
    foreach (sent_log[p][i]) continuations[p] += sent_log[p][i].fragments - 1;
    egress_fragments += sent;
    if (sent == 0) tb_error($sformatf("stimulus: port %0d sent no continuation mPacket", p));
  end
  for (int p = 0; p < WorstFirstLongPort; p++) begin
    for (int i = 1; i < sent_log[p].size(); i++) begin
      real gap_ps = sent_log[p][i].start_ps - sent_log[p][i-1].start_ps;
      if (gap_ps > (sent_log[p][i-1].data.size() + 23) * ByteTimePs * 1.0002) begin
        tb_error($sformatf("stimulus: port %0d idle for %.1f ns after frame %0d", p,
                           gap_ps / 1000.0, i - 1));
        break;
      end
    end
  end
  for (int p = WorstFirstLongPort; p < NumPorts; p++) begin
    check_count($sformatf("stimulus: continuations received on port %0d", p), continuations[p],
                2 * WorstLongFrames);
  end
  if (egress_fragments == 0) tb_error("stimulus: no port sent a continuation mPacket");
  for (int d = 0; d < NumDest; d++) begin
    if (scoreboard.missing_allowed[d] == 0) begin
      tb_error($sformatf("stimulus: admission refused no copy at destination %0d", d));
    end
  end
  tb_note($sformatf("cnt_worst_rate: %0d continuation mPackets sent by the bridge, refused copies %0d",
                    egress_fragments, scoreboard.total(scoreboard.missing_allowed)));
endfunction

task automatic test_cnt_worst_rate();
  real start_ps;
  int reads;
  int backwards;
  int compared;
  bit [31:0] status;
  watchdog_cycles = 1_500_000;
  axis_source_gap_percent = 0;
  axis_sink_stall_percent = 0;
  worst_rate_setup();
  watch_lost_event();

  // Every copy may be refused, and the scoreboard then knows which were
  model.optional_egress = 9'h1FF;
  start_ps = $realtime;
  for (int p = 0; p < WorstFirstLongPort; p++) begin
    for (int i = 0; i < WorstShortFrames; i++) send(p, worst_frame(p, i, WorstShortLength));
  end
  for (int p = WorstFirstLongPort; p < NumPorts; p++) begin
    for (int j = 0; j < WorstLongFrames; j++) send(p, worst_long_frame(p, j));
    for (int i = 0; i < WorstExpressFrames; i++) begin
      send_at(p, worst_frame(p, i, WorstShortLength), start_ps + 100_000.0 + i * WorstExpressSpacingPs);
    end
  end
  for (int i = 0; i < WorstHostFrames; i++) begin
    host_send_modeled(worst_frame(HostPort, i, WorstShortLength), 0, 8'h00);
  end

  worst_poll(reads, backwards);
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  tb_note($sformatf("cnt_worst_rate: traffic from %.1f to %.1f ns, %0d bank reads under traffic",
                    start_ps / 1000.0, $realtime / 1000.0, reads));
  worst_check_stimulus();

  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  worst_check_counters(compared);
  finish_partners(8'hFF);
  counter_not_predicted(CounterDropAdmission, -1, "the test compares it with the copies the scoreboard found refused");
  counter_not_predicted(CounterTxFramesCode, HostPort, "the test compares it with the frame records received");
  counter_not_predicted(CounterTxBytesCode, HostPort, "the test compares it with the frame records received");
  check_end_counters();

  reg_read(RegInterruptStatus, status);
  if (status[IrqCounterLost]) tb_error("IRQ_STATUS bit 8 is set after the traffic: a counter event was lost");
  worst_traffic_over = 1;
  tb_note($sformatf("cnt_worst_rate: %0d refused-copy, edit and host counters compared, %0d low words went back",
                    compared, backwards));
endtask

`BF_TEST(cnt_worst_rate)


// Host transmit counters. Every port floods broadcasts into VLAN 1, of
// which the host is a member, and CNT_TX_FRAMES and CNT_TX_BYTES of index 8
// must count the frame records, read once after one frame from each port
// and once after the rest.
localparam int HostTxRounds = 10;
localparam int HostTxReadCycles = 600;

function automatic int host_tx_length(int round, int port);
  int lengths[8] = '{64, 65, 128, 300, 577, 1000, 1514, 1518};
  return lengths[(round + port) % 8];
endfunction

task automatic host_tx_compare(string part, ref int compared);
  longint unsigned value;
  while ($realtime < last_record_end_ps + HostTxReadCycles * CorePeriodPs) @(posedge clk_core);
  check_count($sformatf("%s: frame records received", part), scoreboard.matched[HostPort],
              model.forwarded_copies[HostPort]);
  read_counter(CounterTxFramesCode, HostPort, value);
  compare_counter($sformatf("%s: CNT_TX_FRAMES of index 8", part), value,
                  expected_host_records(CounterTxFramesCode), compared);
  read_counter(CounterTxBytesCode, HostPort, value);
  compare_counter($sformatf("%s: CNT_TX_BYTES of index 8", part), value,
                  expected_host_records(CounterTxBytesCode), compared);
endtask

task automatic test_cnt_host_tx();
  counter_range_t bytes;
  int marker = 1;
  int compared = 0;
  watchdog_cycles = 1_000_000;
  setup_basic();
  model.set_vlan(1, 9'h1FF, 8'hFF, 1);
  program_bridge();

  for (int p = 0; p < NumPorts; p++) begin
    send(p, build_frame(WorstBroadcast, station(p), host_tx_length(0, p), -1, 0, 16'h8100, marker++));
  end
  wait_sent_and_received();
  host_tx_compare("one frame from each port", compared);

  for (int round = 1; round < HostTxRounds; round++) begin
    for (int p = 0; p < NumPorts; p++) begin
      send(p, build_frame(WorstBroadcast, station(p, round), host_tx_length(round, p), -1, 0, 16'h8100,
                          marker++));
    end
  end
  wait_sent_and_received();
  host_tx_compare("all frames", compared);
  bytes = expected_host_records(CounterTxBytesCode);
  tb_note($sformatf("cnt_host_tx: %0d frame records of %0d bytes without FCS", scoreboard.matched[HostPort],
                    bytes.low));
  check_end_counters();
endtask

`BF_TEST(cnt_host_tx)
