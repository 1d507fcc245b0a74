// Top-level tests of tb_top, selected with +test=<name>

localparam int LearnSettleCycles = 2000;

// VLAN 1 untagged and VLAN 100 tagged on every port, sharing FID 1
task automatic setup_basic(bit cut_through = 0, bit [7:0] ct_ports = 8'hFF);
  reset_all();
  wait_init_done();
  foreach (model.ports[p]) begin
    model.ports[p].pvid = 12'd1;
    model.ports[p].ct_enable = cut_through && ct_ports[p];
  end
  model.set_vlan(1, 9'h0FF, 8'hFF, 1);
  model.set_vlan(100, 9'h0FF, 8'h00, 1);
  program_bridge();
  record_free_cells();
endtask

// One broadcast from every port, so that each station(p) is learned
task automatic learn_stations(int count = 1);
  bf_frame templates[$];
  load_frames("len64.pcap", templates);
  for (int p = 0; p < NumPorts; p++) begin
    for (int s = 0; s < count; s++) begin
      send(p, frame_from(templates[0], 48'hFFFF_FFFF_FFFF, station(p, s)));
    end
  end
  wait_sent_and_received();
  repeat (LearnSettleCycles) @(posedge clk_core);
  check_learned();
endtask

// Waits until the model expects nothing more, or until nothing has moved
// for DrainQuietPs, after which the checks report what is missing
task automatic wait_sent_and_received();
  real last_change_ps = $realtime;
  int  last_pending = -1;
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (200) @(posedge clk_core);
  forever begin
    int now_pending = scoreboard.pending();
    if (now_pending == 0) break;
    if (now_pending != last_pending) begin
      last_pending   = now_pending;
      last_change_ps = $realtime;
    end
    if ($realtime - last_change_ps > DrainQuietPs) break;
    repeat (16) @(posedge clk_core);
  end
endtask

// One frame from port 0 floods to every other member of VLAN 1, then a
// reply to the learned source goes back to port 0 alone
task automatic test_smoke();
  bf_frame templates[$];
  watchdog_cycles = 100_000;
  setup_basic();
  load_frames("len64.pcap", templates);

  send(0, frame_from(templates[0], station(5), station(0)));
  wait_sent_and_received();
  check_count("flood", scoreboard.total(scoreboard.matched), 7);
  repeat (LearnSettleCycles) @(posedge clk_core);

  send(3, frame_from(templates[1], station(0), station(3)));
  wait_sent_and_received();
  check_count("learned unicast on port 0", scoreboard.matched[0], 1);
  repeat (LearnSettleCycles) @(posedge clk_core);
  check_learned();
  check_end_counters();
endtask

// Every length from 64 to 1,518 bytes, each to an idle egress, cut-through
// on at both ports
localparam real CutThroughLimitPs = 400_000.0;

task automatic test_cut_through_latency();
  bf_frame templates[$];
  real worst_ps = 0.0;
  int worst_length = 0;
  int measured = 0;
  watchdog_cycles = 2_000_000;
  setup_basic(1, 8'b0000_0011);
  learn_stations();
  load_frames("lengths.pcap", templates);

  foreach (templates[i]) begin
    int count_before = scoreboard.results.size();
    send(0, frame_from(templates[i], station(1), station(0)));
    for (int wait_cycles = 0; wait_cycles < 10000; wait_cycles++) begin
      if (scoreboard.results.size() != count_before) break;
      @(posedge clk_core);
    end
    if (scoreboard.results.size() == count_before) begin
      tb_error($sformatf("%0d-byte frame not forwarded within 32 us", templates[i].data.size()));
      break;
    end
    begin
      bf_match found = scoreboard.results[$];
      measured++;
      if (found.latency_ps > worst_ps) begin
        worst_ps = found.latency_ps;
        worst_length = found.copy.original.data.size();
      end
      if (found.latency_ps > CutThroughLimitPs) begin
        tb_error($sformatf(
                 "%0d-byte frame took %.1f ns start to start",
                 found.copy.original.data.size(),
                 found.latency_ps / 1000.0
                 ));
      end
    end
    // Let the egress go idle before the next frame
    repeat (40) @(posedge clk_core);
  end
  check_count("frames measured", measured, templates.size());
  tb_note($sformatf(
          "cut-through worst start-to-start latency %.1f ns at %0d bytes (limit 400 ns)",
          worst_ps / 1000.0,
          worst_length
          ));
  check_end_counters();
endtask

// All eight ports at line rate, port p to port p+1, so no egress is
// oversubscribed
task automatic test_line_rate();
  string sets[4] = '{"len64.pcap", "len69.pcap", "len1518.pcap", "mixed.pcap"};
  int per_port[4] = '{1000, 1000, 100, 256};
  watchdog_cycles = 4_000_000;
  setup_basic();
  learn_stations();

  foreach (sets[s]) begin
    bf_frame templates[$];
    int count_before = scoreboard.total(scoreboard.matched);
    int first_result = scoreboard.results.size();
    load_frames(sets[s], templates);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < per_port[s]; i++) begin
        send(p, frame_from(templates[i%templates.size()], station((p + 1) % NumPorts), station(p)));
      end
    end
    wait_sent_and_received();
    check_count($sformatf("%s frames delivered", sets[s]), scoreboard.total(scoreboard.matched
                ) - count_before, NumPorts * per_port[s]);
    check_line_rate(sets[s], first_result);
  end
  check_end_counters();
endtask

// Line-rate check
// Each egress is compared with an ideal port that forwards every frame a
// fixed time after its ingress end, so a slow bridge falls further behind
// with every frame.
localparam real LatenessLimitPs = 500_000.0;

function automatic void check_line_rate(string name, int first_result);
  real starts[NumPorts][$];
  int lengths[NumPorts][$];
  real shortest[NumDest];
  real ideal_ps[NumDest];
  real worst_late[NumDest];
  int last_length[NumDest];
  foreach (shortest[e]) begin
    shortest[e]   = 1.0e15;
    ideal_ps[e]   = -1.0;
    worst_late[e] = 0.0;
  end

  // Ingress, in the order each port sent. A frame forwarded to several
  // ports appears once per copy, so equal starts are skipped.
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    bf_match found = scoreboard.results[i];
    if (found.residence_ps < shortest[found.copy.egress]) begin
      shortest[found.copy.egress] = found.residence_ps;
    end
    if (found.copy.ingress >= NumPorts) continue;
    starts[found.copy.ingress].push_back(found.copy.ingress_start_ps);
    lengths[found.copy.ingress].push_back(found.copy.original.data.size());
  end
  foreach (starts[p]) begin
    int order[$];
    for (int k = 0; k < starts[p].size(); k++) order.push_back(k);
    order.sort() with (starts[p][item]);
    for (int k = 1; k < order.size(); k++) begin
      real gap_ps = starts[p][order[k]] - starts[p][order[k-1]];
      int  length = lengths[p][order[k-1]];
      if (gap_ps > 0.0 && gap_ps > (length + 23) * ByteTimePs * 1.0002) begin
        tb_error($sformatf(
                 "%s: port %0d ingress not back to back (%.1f ns after a %0d-byte frame)",
                 name,
                 p,
                 gap_ps / 1000.0,
                 length
                 ));
      end
    end
  end

  // Egress, against the ideal port
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    bf_match found = scoreboard.results[i];
    int egress = found.copy.egress;
    real ready_ps = found.copy.ingress_end_ps + shortest[egress];
    real late_ps;
    if (ideal_ps[egress] >= 0.0) begin
      real back_to_back_ps = ideal_ps[egress] + (last_length[egress] + 20) * ByteTimePs * 1.0002;
      ideal_ps[egress] = ready_ps > back_to_back_ps ? ready_ps : back_to_back_ps;
    end else begin
      ideal_ps[egress] = ready_ps;
    end
    last_length[egress] = found.seen.data.size();
    late_ps = found.seen.start_ps - ideal_ps[egress];
    if (late_ps > worst_late[egress]) worst_late[egress] = late_ps;
  end

  foreach (worst_late[e]) begin
    if (ideal_ps[e] < 0.0) continue;
    tb_note($sformatf(
            "%s: port %0d at most %.1f ns behind an ideal line-rate port",
            name,
            e,
            worst_late[e] / 1000.0
            ));
    if (worst_late[e] > LatenessLimitPs) begin
      tb_error($sformatf(
               "%s: port %0d fell %.1f ns behind line rate", name, e, worst_late[e] / 1000.0));
    end
  end
endfunction

// Four ports at line rate into port 4: admission drops, the rest intact
task automatic test_congestion();
  bf_frame templates[$];
  longint unsigned admission_drops;
  int lost = 0;
  int per_port = 600;
  watchdog_cycles = 4_000_000;
  setup_basic();
  learn_stations();
  load_frames("len1518.pcap", templates);

  // Copies to port 4 may be dropped, but only admission may drop them
  optional_start_ps = $realtime;
  optional_end_ps   = 1.0e15;
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < per_port; i++) begin
      send(p, frame_from(templates[i%templates.size()], station(4), station(p)));
    end
  end
  wait_sent_and_received();
  wait_egress_quiet(20_000_000.0);
  optional_end_ps = $realtime;
  scoreboard.finish();

  read_counter(CounterDropAdmission, 4, admission_drops);
  lost = scoreboard.missing_allowed[4];
  dump_counters();
  tb_note($sformatf(
          "congestion: %0d delivered to port 4, %0d dropped, counter %0d",
          scoreboard.matched[4],
          lost,
          admission_drops
          ));
  if (lost == 0) tb_error("no admission drop at four-to-one oversubscription");
  check_count("admission drop counter of port 4", int'(admission_drops), lost);
  counter_not_predicted(13, 4, "the test compares it with the copies the scoreboard found missing");
  check_end_counters();
endtask

// Receive reset of one port in mid-traffic, released with a start character
task automatic test_reset_rx();
  bf_frame templates[$];
  watchdog_cycles = 2_000_000;
  setup_basic();
  learn_stations();
  load_frames("mixed.pcap", templates);
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 200; i++) begin
      send(p, frame_from(templates[i], station((p + 1) % NumPorts), station(p)));
    end
  end
  repeat (3000) @(posedge clk_core);
  reset_rx(2, 7, 1);
  repeat (3000) @(posedge clk_core);
  reset_rx(5, 1, 1);
  wait_sent_and_received();
  check_after_reset_delivery(2);
  check_truncated(2);
  check_truncated(5);
  check_end_counters();
endtask

// Frame cut by a receive reset. One more may count, for a frame still in
// the receive FIFO.
task automatic check_truncated(int port);
  longint unsigned truncated;
  int in_progress = 0;
  foreach (sent_log[port][i]) begin
    if (sent_log[port][i].start_ps < rx_reset_start_ps[port] &&
        sent_log[port][i].end_ps > rx_reset_start_ps[port])
      in_progress++;
  end
  read_counter(CounterRxTruncated, port, truncated);
  if (truncated < longint'(in_progress) || truncated > longint'(in_progress) + 1) begin
    tb_error($sformatf(
             "CNT_RX_TRUNCATED of port %0d is %0d with %0d frame(s) cut by its reset",
             port,
             truncated,
             in_progress
             ));
  end
endtask

// Transmit reset of one port in mid-traffic
task automatic test_reset_tx();
  bf_frame templates[$];
  watchdog_cycles = 2_000_000;
  setup_basic();
  learn_stations();
  load_frames("mixed.pcap", templates);
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 200; i++) begin
      send(p, frame_from(templates[i], station((p + 1) % NumPorts), station(p)));
    end
  end
  repeat (3000) @(posedge clk_core);
  reset_tx(3, 9);
  repeat (3000) @(posedge clk_core);
  reset_tx(6, 1);
  wait_sent_and_received();
  wait_egress_quiet(10_000_000.0);
  scoreboard.finish();
  check_tx_reset_drops(3);
  check_tx_reset_drops(6);
  counter_not_predicted(14, 3, "the test compares it with the copies its transmit reset cost");
  counter_not_predicted(14, 6, "the test compares it with the copies its transmit reset cost");
  check_end_counters();
endtask

// Copies lost to a transmit reset
task automatic check_tx_reset_drops(int port, int lost_before = 0);
  longint unsigned discarded;
  int lost = scoreboard.missing_allowed[port] - lost_before;
  read_counter(CounterDropTxReset, port, discarded);
  tb_note($sformatf(
          "port %0d: %0d copies lost to its transmit reset (%0d cut on the wire), CNT_DROP_TX_RESET %0d",
          port,
          lost,
          reset_cut[port],
          discarded
          ));
  check_count($sformatf("CNT_DROP_TX_RESET of port %0d", port), int'(discarded), lost);
endtask

// Core reset in mid-traffic
task automatic test_reset_core();
  bf_frame templates[$];
  bit [31:0] value;
  bit [1:0] response;
  watchdog_cycles = 2_000_000;
  setup_basic();
  learn_stations();
  load_frames("mixed.pcap", templates);
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 100; i++) begin
      send(p, frame_from(templates[i], station((p + 1) % NumPorts), station(p)));
    end
  end
  repeat (2000) @(posedge clk_core);

  fork
    reset_core(5);
    begin
      while (!rst_core) @(posedge clk_core);
      // A host frame is offered in the first cycle after the reset as well.
      // Whether the initialization sweep drops it is free, so it is optional.
      optional_start_ps = $realtime;
      optional_end_ps = 1.0e15;
      u_axis_source.start_on_release = 1;
      host_send_modeled(frame_from(templates[0], station(0), station(9)), 1, 8'h01);
      u_axil.access(0, RegInitStatus, 0, 1, value, response);
      if (response != 2'b00) tb_error("register read in the first cycle after core reset refused");
    end
  join
  wait_init_done();
  repeat (2000) @(posedge clk_core);
  optional_end_ps = $realtime;

  foreach (xgmii_send[p]) xgmii_send[p].delete();
  repeat (2000) @(posedge clk_core);
  foreach (model.ports[p]) model.ports[p].pvid = 12'd1;
  model.set_vlan(1, 9'h0FF, 8'hFF, 1);
  model.set_vlan(100, 9'h0FF, 8'h00, 1);
  program_bridge();
  record_free_cells();

  // Must forward again, flooding first
  learn_stations();
  for (int p = 0; p < NumPorts; p++) begin
    for (int i = 0; i < 20; i++) begin
      send(p, frame_from(templates[i], station((p + 3) % NumPorts), station(p)));
    end
  end
  wait_sent_and_received();
  check_end_counters();
endtask

// Delivery after a receive reset
task automatic check_after_reset_delivery(int port);
  int after = 0;
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.ingress == port &&
        scoreboard.results[i].copy.ingress_start_ps > rx_reset_end_ps[port])
      after++;
  end
  if (after == 0) tb_error($sformatf("port %0d forwarded nothing after its receive reset", port));
endtask

// Bad frames between good ones
task automatic test_bad_frames();
  bf_frame templates[$];
  longint unsigned counted[4];
  int expected[4];
  string names[4] = '{"CNT_RX_FCS_ERROR", "CNT_RX_XGMII_ERROR", "CNT_RX_OVERSIZE", "CNT_RX_RUNT"};
  drop_e reasons[4] = '{DROP_FCS, DROP_XGMII_ERROR, DROP_OVERSIZE, DROP_RUNT};
  watchdog_cycles = 1_000_000;
  setup_basic();
  learn_stations();
  load_frames("mixed.pcap", templates);

  for (int i = 0; i < 80; i++) begin
    bf_frame frame = frame_from(templates[i], station(1), station(0));
    case (i % 5)
      1: frame.corrupt_fcs(8'h40);
      2: frame.error_at = 14 + i % 40;
      3: begin
        // Runt of 60 bytes with a good FCS
        while (frame.data.size() > 60) void'(frame.data.pop_back());
        frame.set_fcs();
      end
      4: begin
        // Longer than the 1,522-byte maximum, with a good FCS
        while (frame.data.size() < 1530) frame.data.insert(frame.data.size() - 4, 8'hA5);
        frame.set_fcs();
      end
      default: ;
    endcase
    send(0, frame);
  end
  wait_sent_and_received();
  foreach (reasons[r]) begin
    read_counter(CounterRxFcsError + r, 0, counted[r]);
    expected[r] = model.drops[0][reasons[r]];
    if (counted[r] != longint'(expected[r])) begin
      tb_error($sformatf(
               "%s of port 0 is %0d, the model dropped %0d", names[r], counted[r], expected[r]));
    end
  end

  // Cut-through on ports 0 and 1, bad broadcasts
  model.ports[0].ct_enable = 1;
  model.ports[1].ct_enable = 1;
  program_bridge();
  for (int i = 0; i < 40; i++) begin
    bf_frame frame = frame_from(templates[i], 48'hFFFF_FFFF_FFFF, station(0));
    if (i % 2 == 1) frame.corrupt_fcs(8'h01);
    else if (i % 4 == 2) frame.error_at = 20 + i % 30;
    send(0, frame);
  end
  wait_sent_and_received();
  check_end_counters();
endtask

// Host frames: direct to a port set, and looked up like a port's frames
task automatic test_host_inject();
  bf_frame templates[$];
  watchdog_cycles = 1_000_000;
  setup_basic();
  learn_stations();
  load_frames("mixed.pcap", templates);

  // Tagged frames keep their VID and get the PCP of their class
  for (int i = 0; i < 64; i++) begin
    bf_frame frame = frame_from(templates[i], station(i % NumPorts), station(9, i));
    host_send_modeled(frame, 1, 8'(1 << (i % NumPorts)), 3'(i % 8));
  end
  wait_sent_and_received();
  check_end_counters();
endtask

// Frames to the host port under tready backpressure
task automatic test_host_records();
  bf_frame templates[$];
  watchdog_cycles = 1_000_000;
  setup_basic();
  model.set_vlan(1, 9'h1FF, 8'hFF, 1);
  program_bridge();
  load_frames("mixed.pcap", templates);
  axis_sink_stall_percent = 60;
  for (int i = 0; i < 64; i++) begin
    send(i % NumPorts, frame_from(templates[i], 48'hFFFF_FFFF_FFFF, station(i % NumPorts, i)));
  end
  wait_sent_and_received();
  check_end_counters();
endtask

// Waits until no port has sent a frame for the given time, for tests where
// every copy is optional and the backlog decides when traffic ends
task automatic wait_egress_quiet(real quiet_ps);
  int  last_total = -1;
  real last_change_ps = $realtime;
  forever begin
    int now_total = 0;
    foreach (xgmii_received_count[p]) now_total += xgmii_received_count[p];
    if (now_total != last_total) begin
      last_total = now_total;
      last_change_ps = $realtime;
    end else if ($realtime - last_change_ps > quiet_ps) begin
      break;
    end
    repeat (64) @(posedge clk_core);
  end
endtask

function automatic void check_count(string what, int seen, int expected);
  if (seen != expected) tb_error($sformatf("%s: %0d, expected %0d", what, seen, expected));
endfunction


// One initial block per test, so that each test body becomes its own
// coroutine and the generated C++ stays small enough to compile quickly
`BF_TEST(smoke)
`BF_TEST(cut_through_latency)
`BF_TEST(line_rate)
`BF_TEST(congestion)
`BF_TEST(reset_rx)
`BF_TEST(reset_tx)
`BF_TEST(reset_core)
`BF_TEST(host_inject)
`BF_TEST(host_records)
`BF_TEST(bad_frames)
