// Design-review cases at the top level

// Queue and stream registers
localparam bit [19:0] RegQmClassMin = 20'h8_0000;
localparam bit [19:0] RegQmClassMax = 20'h8_0020;
localparam bit [19:0] RegQmClassUsed = 20'h8_0060;
localparam bit [19:0] RegScratch = 20'h0_0008;
localparam bit [19:0] RegStreamCounters = 20'hD_0000;

localparam int TableSidMac = 1;
localparam int TableMulticast = 7;
localparam int TableFilter = 8;
localparam int SidWayDepth = 2048;
localparam int ClassMaxReset = 4096;
localparam int ClassMinReset = 32;

localparam int CounterRxXgmiiError = 3;
localparam int CounterRxOversize = 4;
localparam int CounterRxRunt = 5;
localparam int CounterDropNoDest = 12;
localparam int CounterStreamSdu = 36;

localparam real RxHandshakePs = 33 * XgmiiPeriodPs;

function automatic bit [19:0] qm_address(bit [19:0] base, int destination, int traffic_class = 0);
  return base + 20'('h100 * destination + 4 * traffic_class);
endfunction

task automatic read_stream_counter(int code, int handle, output longint unsigned value);
  bit [19:0] address = RegStreamCounters + 20'('h80 * handle + 8 * (code - 32));
  bit [31:0] low;
  bit [31:0] high;
  reg_read(address, low);
  reg_read(address + 20'd4, high);
  value = {high, low};
endtask

task automatic expect_counter(string what, int code, int index, longint unsigned expected);
  longint unsigned value;
  read_counter(code, index, value);
  if (value != expected) begin
    tb_error($sformatf(
             "%s: counter %0d of port %0d is %0d, expected %0d", what, code, index, value, expected
             ));
  end
endtask

// Every cell must be free again once a part of a test has drained
task automatic expect_cells_back(string part);
  bit [31:0] free_cells;
  bit [31:0] in_use;
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  reg_read(RegFreeCells, free_cells);
  reg_read(RegCellsInUse, in_use);
  tb_note($sformatf("%s: FREE_CELLS %0d, CELLS_IN_USE %0d", part, free_cells, in_use));
  if (free_cells != initial_free_cells || in_use != 0) begin
    tb_error($sformatf(
             "%s: FREE_CELLS %0d and CELLS_IN_USE %0d after traffic, %0d cells",
             part,
             free_cells,
             in_use,
             initial_free_cells
             ));
  end
endtask

function automatic int delivered_from(int ingress, int egress, int first_result = 0);
  int count = 0;
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    if (scoreboard.results[i].copy.ingress == ingress && scoreboard.results[i].copy.egress == egress)
      count++;
  end
  return count;
endfunction

function automatic bit forwarded_by_start(int ingress, real start_ps);
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.ingress == ingress &&
        scoreboard.results[i].copy.ingress_start_ps == start_ps)
      return 1;
  end
  return 0;
endfunction

// Priority 0 keeps a tag with PCP 0. Any other priority drops the tag, so
// the ingress port's default PCP must give it.
function automatic bf_frame with_priority(bf_frame frame, bit [2:0] pcp);
  bf_frame out = frame.copy();
  if (pcp != 0) out.strip_tag();
  else if (out.has_tag()) out.data[14][7:5] = 3'd0;
  out.set_fcs();
  return out;
endfunction

function automatic bf_frame template_of_length(const ref bf_frame templates[$], input int length);
  foreach (templates[i]) if (templates[i].data.size() == length) return templates[i];
  tb_error($sformatf("no %0d-byte template", length));
  return templates[0];
endfunction

// Static MAC entry in way 3 of its bucket, pointing at a multicast set
task automatic write_multicast_mac(int fid, bit [47:0] mac, int set_index, bit [NumDest-1:0] ports);
  bit [383:0] entry = 0;
  entry[8:0] = ports;
  table_write(TableMulticast, set_index, entry);
  entry = 0;
  entry[47:0] = mac;
  entry[59:48] = 12'(fid);
  entry[73:64] = 10'(set_index);
  entry[74] = 1;
  entry[94] = 1;
  entry[95] = 1;
  table_write(TableMac, 4 * mac_bucket(fid, mac) + 3, entry);
  model.set_static_mac(fid, mac, ports);
endtask

// Null stream identification key: kind 0, destination MAC, VID
function automatic int sid_mac_way0(bit kind, bit [47:0] mac, bit [11:0] vid);
  byte unsigned key[$];
  key.push_back(8'(kind));
  for (int k = 0; k < 6; k++) key.push_back(mac[47-8*k-:8]);
  key.push_back(8'(vid >> 8));
  key.push_back(vid[7:0]);
  return int'(crc32(key, key.size()) % SidWayDepth);
endfunction

task automatic write_null_stream(bit [47:0] mac, bit [11:0] vid, int handle, int max_sdu);
  bit [383:0] entry = 0;
  entry[47:0] = mac;
  entry[59:48] = vid;
  entry[73:64] = 10'(handle);
  entry[95] = 1;
  table_write(TableSidMac, sid_mac_way0(0, mac, vid), entry);
  entry = 0;
  entry[0] = 1;
  entry[26:16] = 11'(max_sdu);
  table_write(TableFilter, handle, entry);
endtask

// Cut-through frames without a copy
task automatic test_dr_ct_no_copy();
  bf_frame templates[$];
  bf_frame long_frames[$];
  longint unsigned value;
  int refused_frames = 80;
  int delivered_before;
  int resets = 0;
  int reset_lengths[4] = '{1, 3, 7, 2};
  int lost_before;
  int first_result;
  int side_before;
  watchdog_cycles = 3_000_000;
  setup_basic(1, 8'b0000_1111);
  learn_stations();
  load_frames("mixed.pcap", templates);
  load_frames("len1518.pcap", long_frames);

  // No class of port 1 admits anything
  for (int c = 0; c < NumClasses; c++) begin
    reg_write(qm_address(RegQmClassMin, 1, c), 0);
    reg_write(qm_address(RegQmClassMax, 1, c), 0);
  end
  optional_start_ps = $realtime;
  optional_end_ps   = 1.0e15;
  delivered_before  = delivered_from(0, 1);
  side_before       = delivered_from(2, 3);
  for (int i = 0; i < refused_frames; i++) begin
    send(0, frame_from(templates[i], station(1), station(0)));
    if (i % 4 == 0) send(2, frame_from(templates[i], station(3), station(2)));
  end
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  optional_end_ps = $realtime;
  check_count("copies to port 1 past a class maximum of 0", delivered_from(0, 1) - delivered_before,
              0);
  check_count("frames from port 2 to port 3 meanwhile", delivered_from(2, 3) - side_before,
              refused_frames / 4);
  expect_counter("refused cut-through copies", CounterDropAdmission, 1, longint'(refused_frames));
  expect_cells_back("all copies refused");
  scoreboard.finish();

  // Only the ingress port, interleaved with good frames to port 2
  for (int i = 0; i < 60; i++) begin
    bf_frame frame = templates[i+refused_frames];
    send(0, frame_from(frame, station(0), station(0, 1)));
    if (i % 3 == 0) send(0, frame_from(frame, station(2), station(0)));
  end
  wait_sent_and_received();
  expect_counter("frames back to their ingress", CounterDropNoDest, 0,
                 longint'(model.drops[0][DROP_NO_DEST]));
  expect_cells_back("destination is the ingress port");

  // Transmit resets of port 1 in the middle of cut-through copies
  for (int c = 0; c < NumClasses; c++) begin
    reg_write(qm_address(RegQmClassMin, 1, c), ClassMinReset);
    reg_write(qm_address(RegQmClassMax, 1, c), ClassMaxReset);
  end
  repeat (20) @(posedge clk_core);
  lost_before  = scoreboard.missing_allowed[1];
  first_result = scoreboard.results.size();
  for (int i = 0; i < 40; i++) begin
    send(0, frame_from(long_frames[i%long_frames.size()], station(1), station(0)));
    send(2, frame_from(templates[i], station(3), station(2)));
  end
  foreach (reset_lengths[k]) begin
    repeat (1500 + 377 * k) @(posedge clk_core);
    reset_tx(1, reset_lengths[k]);
    resets++;
  end
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  read_counter(CounterDropTxReset, 1, value);
  tb_note($sformatf(
          "dr_ct_no_copy: %0d copies to port 1 lost to %0d resets, CNT_DROP_TX_RESET %0d",
          scoreboard.missing_allowed[1] - lost_before,
          resets,
          value
          ));
  check_count("CNT_DROP_TX_RESET of port 1", int'(value), scoreboard.missing_allowed[1] - lost_before);
  if (delivered_from(0, 1, first_result) == 0)
    tb_error("port 1 sent nothing through its transmit resets");
  counter_not_predicted(13, 1, "the test compares it with the copies refused by the class maximum of 0");
  counter_not_predicted(14, 1, "the test compares it with the copies its transmit resets cost");
  check_end_counters();
endtask

// One port floods broadcasts, unknown multicasts and two multicast sets
// to the seven others at line rate, every port cut-through and idle
task automatic test_dr_multicast_ct();
  bf_frame templates[$];
  bit [47:0] destinations[4] = '{
      48'hFFFF_FFFF_FFFF,
      48'h0100_5E00_0001,
      48'h0100_5E00_0002,
      48'h0100_5E7F_0009
  };
  int expected_copies = 0;
  int matched_before;
  int sent = 0;
  watchdog_cycles = 3_000_000;
  setup_basic(1);
  learn_stations();
  write_multicast_mac(1, destinations[1], 3, 9'h0FE);
  write_multicast_mac(1, destinations[2], 4, 9'h0AA);
  load_frames("lengths.pcap", templates);

  matched_before = scoreboard.total(scoreboard.matched);
  for (int i = 0; i < templates.size(); i += 3) begin
    bit [47:0] destination = destinations[sent%4];
    send(0, frame_from(templates[i], destination, station(0)));
    expected_copies += destination == destinations[2] ? 4 : 7;
    sent++;
  end
  send(0, frame_from(templates[templates.size()-1], destinations[0], station(0)));
  expected_copies += 7;
  sent++;
  wait_sent_and_received();
  check_count("multicast copies delivered byte for byte", scoreboard.total(scoreboard.matched
              ) - matched_before, expected_copies);
  tb_note($sformatf(
          "dr_multicast_ct: %0d frames from port 0, %0d of %0d copies matched",
          sent,
          scoreboard.total(
              scoreboard.matched
          ) - matched_before,
          expected_copies
          ));
  check_end_counters();
endtask

// Charges of cut-through frames held back in class 0
localparam int TrimClassMax = 100;

bit trim_marking = 0;

task automatic test_dr_trim();
  bf_frame long_frames[$];
  bf_frame short_frames[$];
  bit [31:0] class_used;
  longint unsigned refused;
  int burst = 160;
  int delivered;
  int first_result;
  watchdog_cycles = 3_000_000;
  setup_basic(1, 8'b0000_0011);
  learn_stations();
  first_result = scoreboard.results.size();
  model.ports[2].default_pcp = 3'd7;
  model.ports[3].default_pcp = 3'd7;
  program_bridge();
  reg_write(qm_address(RegQmClassMin, 1), 0);
  reg_write(qm_address(RegQmClassMax, 1), TrimClassMax);
  load_frames("len1518.pcap", long_frames);
  load_frames("len64.pcap", short_frames);

  // Class 7 oversubscribes port 1 two to one
  for (int i = 0; i < 30; i++) begin
    send(2, with_priority(frame_from(long_frames[i%long_frames.size()], station(1), station(2)), 7
         ));
    send(3, with_priority(frame_from(long_frames[i%long_frames.size()], station(1), station(3)), 7
         ));
  end
  repeat (1500) @(posedge clk_core);

  // Copies of the burst are admitted or refused by admission alone
  trim_marking = 1;
  fork
    while (trim_marking) begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int k = 0; k < scoreboard.expected[1][0][c].size(); k++)
        scoreboard.expected[1][0][c][k].expect_kind = EXPECT_MAYBE;
      end
      @(posedge clk_core);
    end
  join_none
  for (int i = 0; i < burst; i++) begin
    send(0, with_priority(frame_from(short_frames[i%short_frames.size()], station(1), station(0)), 0
         ));
  end
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (300) @(posedge clk_core);
  reg_read(qm_address(RegQmClassUsed, 1, 0), class_used);
  if (xgmii_received_count[1] == 0 || delivered_from(0, 1, first_result) != 0) begin
    tb_error("class 0 of port 1 was not held back during the burst");
  end
  trim_marking = 0;

  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  delivered = delivered_from(0, 1, first_result);
  read_counter(CounterDropAdmission, 1, refused);
  tb_note($sformatf(
          "dr_trim: QM_CLASS_USED %0d while held, %0d of %0d frames delivered, %0d refused (class maximum %0d)",
          class_used,
          delivered,
          burst,
          refused,
          TrimClassMax
          ));
  check_count("QM_CLASS_USED of class 0 at port 1 while held", int'(class_used), TrimClassMax);
  check_count("64-byte frames admitted under the class maximum", delivered, TrimClassMax);
  check_count("CNT_DROP_ADMISSION of port 1", int'(refused), burst - TrimClassMax);
  counter_not_predicted(13, 1, "the test compares it with the frames past the class maximum");
  check_end_counters();
endtask

// 69-byte and 64-byte frames on every port at line rate, cut-through,
// port p to port p+1, with direct host frames on top
task automatic test_dr_line_rate_69_ct();
  string sets[2] = '{"len69.pcap", "len64.pcap"};
  int per_port = 600;
  int host_frames = 48;
  watchdog_cycles = 4_000_000;
  setup_basic(1);
  learn_stations();

  foreach (sets[s]) begin
    bf_frame templates[$];
    int count_before = scoreboard.total(scoreboard.matched);
    load_frames(sets[s], templates);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < per_port; i++) begin
        send(p, frame_from(templates[i%templates.size()], station((p + 1) % NumPorts), station(p)));
      end
    end
    for (int i = 0; i < host_frames; i++) begin
      host_send_modeled(frame_from(
                        templates[i%templates.size()], station(i % NumPorts), station(9, i)), 1,
                        8'(1 << (i % NumPorts)), 3'(i % 8));
    end
    wait_sent_and_received();
    check_count($sformatf("%s frames delivered", sets[s]), scoreboard.total(scoreboard.matched
                ) - count_before, NumPorts * per_port + host_frames);
  end
  expect_cells_back("dr_line_rate_69_ct");
  check_end_counters();
endtask

// Oversize frames of a stream with a 72-byte maximum SDU, cut through and
// interleaved with legal frames of the same and of another stream
localparam int SduLimit = 72;
localparam int OversizeLength = 90;
localparam int StreamA = 5;
localparam int StreamB = 6;

bit sdu_marking = 0;

task automatic test_dr_sdu_late_ct();
  bf_frame templates[$];
  bf_frame short_frame;
  bf_frame long_frame;
  byte unsigned example[$] = '{8'h00, 8'h00, 8'h1b, 8'h21, 8'h3a, 8'h4c, 8'h5d, 8'h00, 8'h64};
  longint unsigned sdu_a;
  longint unsigned sdu_b;
  int oversize = 0;
  int legal = 0;
  int delivered_long = 0;
  int delivered_legal = 0;
  int first_result;
  watchdog_cycles = 2_000_000;

  // The key hash against the example of the Interface document
  if (crc32(
          example, example.size()
      ) != 32'h5BC8_5509 || sid_mac_way0(
          0, 48'h001B_213A_4C5D, 12'd100
      ) != 1289) begin
    tb_error("stream key hash does not give the documented example");
  end

  setup_basic(1, 8'b0000_0111);
  learn_stations();
  reg_write(RegPortCtrl, 32'h0000_0107);
  write_null_stream(station(1), 12'd1, StreamA, SduLimit);
  write_null_stream(station(2), 12'd1, StreamB, SduLimit);
  load_frames("lengths.pcap", templates);
  short_frame  = template_of_length(templates, 64);
  long_frame   = template_of_length(templates, OversizeLength);

  // Oversize copies may leave stomped or not at all, never intact
  first_result = scoreboard.results.size();
  sdu_marking  = 1;
  fork
    while (sdu_marking) begin
      for (int e = 0; e < NumDest; e++) begin
        for (int c = 0; c < NumClasses; c++) begin
          for (int k = 0; k < scoreboard.expected[e][0][c].size(); k++) begin
            if (scoreboard.expected[e][0][c][k].original.data.size() == OversizeLength)
              scoreboard.expected[e][0][c][k].expect_kind = EXPECT_STOMP_OR_NONE;
          end
        end
      end
      @(posedge clk_core);
    end
  join_none
  for (int i = 0; i < 240; i++) begin
    case (i % 6)
      0, 3: begin
        send(0, frame_from(long_frame, station(1), station(0)));
        oversize++;
      end
      1, 4: send(0, frame_from(short_frame, station(2), station(0)));
      2: send(0, frame_from(short_frame, station(1), station(0)));
      default: begin
        if (i % 12 == 5) begin
          send(0, frame_from(long_frame, station(1), station(0)));
          oversize++;
        end else begin
          send(0, frame_from(short_frame, station(1), station(0)));
        end
      end
    endcase
  end
  legal = 240 - oversize;
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  sdu_marking = 0;
  scoreboard.finish();

  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    if (scoreboard.results[i].copy.ingress != 0) continue;
    if (scoreboard.results[i].copy.original.data.size() == OversizeLength) delivered_long++;
    else if (!scoreboard.results[i].stomped) delivered_legal++;
  end
  read_stream_counter(CounterStreamSdu, StreamA, sdu_a);
  read_stream_counter(CounterStreamSdu, StreamB, sdu_b);
  tb_note($sformatf(
          "dr_sdu_late_ct: %0d oversize frames (%0d left stomped), %0d legal, CNT_STREAM_SDU %0d and %0d",
          oversize,
          delivered_long,
          legal,
          sdu_a,
          sdu_b
          ));
  if (sdu_a != longint'(oversize)) begin
    tb_error($sformatf(
             "CNT_STREAM_SDU of handle %0d is %0d for %0d oversize frames", StreamA, sdu_a, oversize
             ));
  end
  if (sdu_b != 0) begin
    tb_error($sformatf("CNT_STREAM_SDU of handle %0d is %0d with no oversize frame", StreamB, sdu_b
             ));
  end
  check_count("legal frames delivered intact", delivered_legal, legal);
  counter_extra_handles = '{StreamA, StreamB};
  foreach (counter_extra_handles[i]) begin
    counter_not_predicted(32, counter_extra_handles[i], "the streams of this test are written to the bridge only, not to the model");
    counter_not_predicted(33, counter_extra_handles[i], "the streams of this test are written to the bridge only, not to the model");
    counter_not_predicted(36, counter_extra_handles[i], "the test compares it with the oversize frames it sent");
  end
  check_end_counters();
endtask

// A reset of each domain in mid-traffic with a transfer in the first cycle
// after it: an XGMII start character, an AXI4-Lite write and a host beat
bit handshake_fixing = 0;
bit rx_reset_done = 0;

task automatic test_dr_reset_first_cycle();
  bf_frame templates[$];
  bf_frame first_after = null;
  bit [31:0] value;
  bit [1:0] response;
  int rx_port = 2;
  int tx_port = 4;
  int tx_lost_before;
  watchdog_cycles = 3_000_000;
  setup_basic(1);
  learn_stations();
  load_frames("mixed.pcap", templates);

  // The receive reset outlasts a maximum frame, so that the partner is idle
  // when it ends and can release it with a start character.
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 150; i++) begin
      send(p, frame_from(templates[i], station((p + 1) % NumPorts), station(p)));
    end
  end
  repeat (2500) @(posedge clk_core);
  handshake_fixing = 1;
  fork
    while (handshake_fixing) begin
      for (int e = 0; e < NumDest; e++) begin
        for (int c = 0; c < NumClasses; c++) begin
          for (int k = 0; k < scoreboard.expected[e][rx_port][c].size(); k++) begin
            if (rx_reset_done && scoreboard.expected[e][rx_port][c][k].ingress_start_ps >
                rx_reset_end_ps[rx_port] + RxHandshakePs)
              scoreboard.expected[e][rx_port][c][k].expect_kind = EXPECT_EXACT;
          end
        end
      end
      @(posedge clk_core);
    end
  join_none
  reset_rx(rx_port, 200, 1);
  rx_reset_done = 1;
  wait_sent_and_received();
  foreach (sent_log[rx_port][i]) begin
    if (sent_log[rx_port][i].start_ps >= rx_reset_end_ps[rx_port] &&
        (first_after == null || sent_log[rx_port][i].start_ps < first_after.start_ps))
      first_after = sent_log[rx_port][i];
  end
  if (first_after == null ||
      first_after.start_ps > rx_reset_end_ps[rx_port] + XgmiiPeriodPs * 1.5) begin
    tb_error("no start character in the first cycle after the receive reset");
  end else begin
    tb_note($sformatf(
            "first frame after the receive reset starts %.1f ns after it and was%s forwarded",
            (first_after.start_ps - rx_reset_end_ps[rx_port]) / 1000.0,
            forwarded_by_start(
                rx_port, first_after.start_ps
            ) ? "" : " not"
            ));
  end
  handshake_fixing = 0;
  check_after_reset_delivery(rx_port);
  check_truncated(rx_port);
  expect_counter("receive errors after the reset", CounterRxFcsError, rx_port, 0);
  expect_counter("receive errors after the reset", CounterRxXgmiiError, rx_port, 0);
  expect_counter("receive errors after the reset", CounterRxRunt, rx_port, 0);
  expect_counter("receive errors after the reset", CounterRxOversize, rx_port, 0);
  expect_cells_back("receive reset");
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  tx_lost_before = scoreboard.missing_allowed[tx_port];

  // Transmit reset of two cycles while cut-through copies run to the port
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 150; i++) begin
      send(p, frame_from(templates[i+100], station((p + 1) % NumPorts), station(p)));
    end
  end
  repeat (2500) @(posedge clk_core);
  reset_tx(tx_port, 2);
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  check_tx_reset_drops(tx_port, tx_lost_before);
  begin
    int after = 0;
    foreach (scoreboard.results[i]) begin
      if (scoreboard.results[i].copy.egress == tx_port &&
          scoreboard.results[i].seen.start_ps > tx_reset_end_ps[tx_port])
        after++;
    end
    if (after == 0) tb_error($sformatf("port %0d sent nothing after its transmit reset", tx_port));
  end
  expect_cells_back("transmit reset");

  // Core reset of three cycles, with a register write and a host beat in
  // the first cycle after it
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 60; i++) begin
      send(p, frame_from(templates[i], station((p + 2) % NumPorts), station(p)));
    end
  end
  repeat (1500) @(posedge clk_core);
  fork
    reset_core(3);
    begin
      while (!rst_core) @(posedge clk_core);
      optional_start_ps = $realtime;
      optional_end_ps = 1.0e15;
      u_axis_source.start_on_release = 1;
      host_send_modeled(frame_from(templates[3], station(1), station(9)), 1, 8'h02);
      u_axil.access(1, RegScratch, 32'h5A3C_C3A5, 1, value, response);
      if (response != 2'b00) tb_error("register write in the first cycle after core reset refused");
    end
  join
  reg_read(RegScratch, value);
  if (value != 32'h5A3C_C3A5) begin
    tb_error($sformatf("SCRATCH reads %08h after a write in the first cycle after core reset", value
             ));
  end
  wait_init_done();
  repeat (2000) @(posedge clk_core);
  foreach (xgmii_send[p]) xgmii_send[p].delete();
  wait_egress_quiet(2_000_000.0);
  optional_end_ps = $realtime;

  foreach (model.ports[p]) begin
    model.ports[p].pvid = 12'd1;
    model.ports[p].ct_enable = 1;
  end
  model.set_vlan(1, 9'h0FF, 8'hFF, 1);
  model.set_vlan(100, 9'h0FF, 8'h00, 1);
  program_bridge();
  record_free_cells();
  learn_stations();
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 20; i++) begin
      send(p, frame_from(templates[i], station((p + 3) % NumPorts), station(p)));
    end
  end
  wait_sent_and_received();
  counter_not_predicted(14, 4, "the test compares it with the copies its transmit reset cost");
  check_end_counters();
endtask


// One initial block per test, so that each test body becomes its own
// coroutine and the generated C++ stays small enough to compile quickly
`BF_TEST(dr_ct_no_copy)
`BF_TEST(dr_multicast_ct)
`BF_TEST(dr_trim)
`BF_TEST(dr_line_rate_69_ct)
`BF_TEST(dr_sdu_late_ct)
`BF_TEST(dr_reset_first_cycle)
