// Error paths at the top level: receive sides that pause or stop mid-frame,
// and a transmit reset under a deep backlog

localparam int CounterRxAssemblyErrors = 21;

// Receive pauses. Port 0 has a merge sublayer partner, port 2 takes every
// copy, and both have cut-through on.
localparam int PauseIngress = 0;
localparam int PauseEgress = 2;
localparam bit [2:0] PausePreemptablePcp = 3'd0;
localparam bit [2:0] PauseExpressPcp = 3'd7;
localparam real PauseHoldPs = 6_000_000.0;
localparam real PauseResetAtPs = 700_000.0;
localparam int PauseResetCycles = 4;

function automatic bf_frame pause_frame(int length, int index, bit [2:0] pcp, bit preemptable);
  bf_frame frame = build_frame(station(PauseEgress), station(PauseIngress), length, 100, pcp,
                               16'h8100, index);
  frame.preemptable = preemptable;
  return frame;
endfunction

function automatic int error_result(int egress, int marker, int from = 0);
  for (int i = from; i < scoreboard.results.size(); i++) begin
    if (scoreboard.results[i].seen.port == egress &&
        frame_marker(scoreboard.results[i].copy.original) == marker)
      return i;
  end
  return -1;
endfunction

task automatic wait_partner_fragment();
  for (int waited = 0; waited < 100_000 && !mm_tx_in_fragment[PauseIngress]; waited++) begin
    @(posedge clk_core);
  end
  if (!mm_tx_in_fragment[PauseIngress]) begin
    tb_error("the partner of port 0 never started its preemptable frame");
  end
endtask

task automatic test_err_rx_pause();
  bf_frame frame;
  bf_frame long_frame;
  real release_ps;
  int first_result;
  int found;
  int marker = 1;
  int express_cut_through = 0;
  int preemptable_copies = 0;
  int fragmented = 0;
  int held = 0;
  longint unsigned underruns;
  watchdog_cycles = 3_000_000;
  foreach (mm_enable[l]) mm_clear(l);
  mm_enable[PauseIngress] = 1;
  setup_basic(1, 8'b0000_0101);
  learn_stations();
  mm_verify_time_ps[PauseIngress] = 5_000_000.0;
  mm_verify_request[PauseIngress] = 1;
  for (int i = 0; i < 400 && mm_verify_status[PauseIngress] != 2; i++) repeat (64) @(posedge clk_core);
  check_count("partner's verification of port 0 (2 is succeeded)", mm_verify_status[PauseIngress], 2);

  // Express frames alone, which cut through
  for (int i = 0; i < 4; i++) send(PauseIngress, pause_frame(1200, marker++, PauseExpressPcp, 0));
  wait_sent_and_received();

  // Preemptable frames preempted by express frames, once or twice
  for (int k = 0; k < 6; k++) begin
    frame = pause_frame(600 + 180 * k, marker++, PausePreemptablePcp, 1);
    frame.cut_after.push_back(128 + 64 * k);
    if (k % 2 == 1) frame.cut_after.push_back(128 + 64 * k + 400);
    send(PauseIngress, frame);
    wait_partner_fragment();
    for (int e = 0; e < 2; e++) send(PauseIngress, pause_frame(1518 - 100 * e, marker++, PauseExpressPcp, 0));
    wait_sent_and_received();
  end

  // Slow continuations: the partner holds the rest of the frame
  for (int k = 0; k < 3; k++) begin
    frame = pause_frame(1400 - 200 * k, marker++, PausePreemptablePcp, 1);
    frame.cut_after.push_back(320);
    send(PauseIngress, frame);
    wait_partner_fragment();
    mm_hold[PauseIngress] = 1;
    while ($realtime < frame.start_ps + PauseHoldPs || frame.start_ps == 0.0) @(posedge clk_core);
    mm_hold[PauseIngress] = 0;
    held++;
    wait_sent_and_received();
  end

  // A preemptable frame whose last fragment ends with a bad FCS, with an
  // express frame between its fragments. No copy may leave.
  frame = pause_frame(900, marker++, PausePreemptablePcp, 1);
  frame.data[700] ^= 8'h01;
  frame.cut_after.push_back(256);
  send(PauseIngress, frame);
  wait_partner_fragment();
  send(PauseIngress, pause_frame(1000, marker++, PauseExpressPcp, 0));
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);
  expect_counter("CNT_RX_ASSEMBLY_ERR of port 0", CounterRxAssemblyErrors, PauseIngress, 1);

  // A cut-through express frame whose receive side stops in a receive
  // reset, then a frame that must pass whole
  first_result = scoreboard.results.size();
  long_frame = pause_frame(1518, marker++, PauseExpressPcp, 0);
  release_ps = $realtime + 1_000_000.0;
  long_frame.release_ps = release_ps;
  send(PauseIngress, long_frame);
  frame = pause_frame(300, marker++, PauseExpressPcp, 0);
  frame.release_ps = release_ps + 4_000_000.0;
  send(PauseIngress, frame);
  while ($realtime < release_ps + PauseResetAtPs) @(posedge clk_core);
  reset_rx(PauseIngress, PauseResetCycles);
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);
  found = error_result(PauseEgress, frame_marker(long_frame), first_result);
  if (found < 0) begin
    tb_error("cover: the copy of the frame cut by the receive reset never started on port 2");
  end else begin
    bf_match cut = scoreboard.results[found];
    tb_note($sformatf("err_rx_pause: copy cut by the receive reset started %.1f ns, reset %.1f ns, %0d bytes, error character %0b, stomped %0b",
                      cut.seen.start_ps / 1000.0, rx_reset_start_ps[PauseIngress] / 1000.0,
                      cut.seen.data.size(), cut.seen.xgmii_error, cut.seen.fcs_stomped()));
    if (cut.seen.start_ps >= rx_reset_start_ps[PauseIngress]) begin
      tb_error("cover: the copy of the frame cut by the receive reset started after the reset");
    end
    if (cut.seen.xgmii_error) begin
      tb_error("the copy cut by a receive reset ended with an error character, not a filler byte and a stomped FCS");
    end else if (!cut.seen.fcs_stomped()) begin
      tb_error("the copy cut by a receive reset does not end with a stomped FCS");
    end
  end
  if (error_result(PauseEgress, frame_marker(frame), first_result) < 0) begin
    tb_error("the frame after the receive reset did not leave port 2");
  end

  // Store-and-forward of every preemptable frame, cut-through of express ones
  foreach (scoreboard.results[i]) begin
    bf_match result = scoreboard.results[i];
    if (result.copy.ingress != PauseIngress || result.seen.port != PauseEgress) continue;
    if (result.seen.xgmii_error) begin
      tb_error($sformatf("port 2 ended the copy of frame %0d with an error character",
                         frame_marker(result.copy.original)));
    end
    if (result.copy.original.sfd == Sfd) begin
      if (result.residence_ps < 0.0) express_cut_through++;
      continue;
    end
    preemptable_copies++;
    if (result.copy.original.fragments > 1) fragmented++;
    if (result.residence_ps <= 0.0) begin
      tb_error($sformatf("copy of preemptable frame %0d started on port 2 %.1f ns before its last fragment ended",
                         frame_marker(result.copy.original), -result.residence_ps / 1000.0));
    end
  end
  read_counter(CounterTxUnderrun, PauseEgress, underruns);
  tb_note($sformatf("err_rx_pause: %0d express copies cut through, %0d preemptable copies stored and forwarded (%0d fragmented, %0d held by the partner), CNT_TX_UNDERRUN of port 2 %0d",
                    express_cut_through, preemptable_copies, fragmented, held, underruns));
  if (express_cut_through == 0) tb_error("cover: no express copy from port 0 started before its frame ended");
  check_count("preemptable copies on port 2", preemptable_copies, 9);
  check_count("preemptable copies that arrived in fragments", fragmented, 9);
  check_count("CNT_TX_UNDERRUN of port 2", int'(underruns), 0);
  check_end_counters();
endtask

// Transmit reset under a deep backlog. Port 3 has no gate list and a shaped
// class 5. Ports 0 to 2 overload its class 0, a transmit reset discards the
// queue, and then port 4 sends class 5 frames. The shaped class is compared
// with a model that starts from an empty backlog at the end of the reset,
// because discarded bytes never reach the wire.
localparam int BacklogEgress = 3;
localparam int BacklogSources = 3;
localparam int BacklogFrames = 32;
localparam int BacklogLength = 1518;
localparam int BacklogResetCycles = 800;
localparam int BacklogBytesMin = 65_536;
localparam int ShapedClass = 5;
localparam int ShapedSlope = 13_107;
localparam int ShapedIngress = 4;
localparam int ShapedLength = 1000;
localparam int ShapedBurst = 12;
localparam real ShapedStartPs = 2_000_000.0;
localparam real ShapedBurstPs = 12_000_000.0;

task automatic test_err_tx_reset_backlog();
  bf_port_sched port_model;
  bf_frame frame;
  bit [31:0] value;
  int queued;
  real reset_end_ps;
  real emptied_ps = -1.0;
  real first_ps = -1.0;
  real last_ps = 0.0;
  real model_first_ps = -1.0;
  real model_last_ps = 0.0;
  real bits = 0.0;
  real measured;
  real predicted;
  int shaped_seen = 0;
  watchdog_cycles = 2_000_000;
  sched_setup();
  raise_thresholds(BacklogEgress);
  reg_write(RegQmSharedSize, ThresholdLimit);
  reg_write(sched_reg(BacklogEgress, SchedIdleSlope + 4 * ShapedClass), ShapedSlope);
  port_model = sched_ports[BacklogEgress];
  port_model.cbs[ShapedClass].enabled = 1;
  port_model.cbs[ShapedClass].idle_slope = real'(ShapedSlope) / SlopeFullRate * LineRateBps;

  // Three ports into one build the backlog
  for (int i = 0; i < BacklogFrames; i++) begin
    for (int s = 0; s < BacklogSources; s++) begin
      send(s, build_frame(station(BacklogEgress), station(s), BacklogLength, 100, 0, 16'h8100,
                          BacklogSources * i + s));
    end
  end
  while (!send_queues_empty()) @(posedge clk_core);
  reg_read(qm_address(RegQmEntriesUsed, BacklogEgress), value);
  queued = int'(value);

  // Reset until the queue is gone
  fork
    reset_tx(BacklogEgress, BacklogResetCycles);
  join_none
  while (!tx_reset_active[BacklogEgress]) @(posedge clk_core);
  while (tx_reset_active[BacklogEgress]) begin
    reg_read(qm_address(RegQmEntriesUsed, BacklogEgress), value);
    if (value == 0 && emptied_ps < 0.0) emptied_ps = $realtime;
  end
  reset_end_ps = tx_reset_end_ps[BacklogEgress];
  tb_note($sformatf("err_tx_reset_backlog: %0d copies (%0d bytes) queued at the reset, queue empty at %.1f ns, reset %.1f to %.1f ns",
                    queued, queued * BacklogLength, emptied_ps / 1000.0,
                    tx_reset_start_ps[BacklogEgress] / 1000.0, reset_end_ps / 1000.0));
  if (queued * BacklogLength < BacklogBytesMin + 2 * BacklogLength) begin
    tb_error($sformatf("cover: only %0d bytes queued for port 3 before its reset", queued * BacklogLength));
  end
  if (emptied_ps < 0.0) tb_error("port 3 still had copies queued when its transmit reset ended");

  // Shaped traffic: one frame, then a burst while that frame's credit
  // would still rise if the discards counted as sent
  frame = build_frame(station(BacklogEgress), station(ShapedIngress), ShapedLength, 100,
                      3'(ShapedClass), 16'h8100, 1000);
  frame.release_ps = reset_end_ps + ShapedStartPs;
  send(ShapedIngress, frame);
  for (int k = 0; k < ShapedBurst; k++) begin
    frame = build_frame(station(BacklogEgress), station(ShapedIngress), ShapedLength, 100,
                        3'(ShapedClass), 16'h8100, 1001 + k);
    if (k == 0) frame.release_ps = reset_end_ps + ShapedStartPs + ShapedBurstPs;
    send(ShapedIngress, frame);
  end
  wait_sent_and_received();
  wait_egress_quiet(2_000_000.0);

  // Starts from the end of the reset against the model
  port_model.items.delete();
  port_model.gates = u_gate_monitor.record[BacklogEgress];
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    bf_sched_item item;
    if (found.copy.egress != BacklogEgress || found.copy.ingress_start_ps <= reset_end_ps) continue;
    item = new;
    item.copy = found.copy;
    item.traffic_class = found.copy.traffic_class;
    item.length = found.copy.frame.data.size();
    item.seen_start_ps = found.seen.start_ps;
    item.seen_end_ps = found.seen.end_ps;
    port_model.items.push_back(item);
  end
  port_model.predict_and_check(sched_latency, "err_tx_reset_backlog");
  port_model.dump($sformatf("%s/%s_sched_port%0d.txt", build_dir, test_name, BacklogEgress));
  foreach (port_model.items[k]) begin
    bf_sched_item item = port_model.items[k];
    if (item.traffic_class != ShapedClass) continue;
    shaped_seen++;
    if (item.copy.original.data.size() != ShapedLength || frame_marker(item.copy.original) == 1000) continue;
    if (first_ps < 0.0 || item.seen_start_ps < first_ps) first_ps = item.seen_start_ps;
    if (item.seen_start_ps > last_ps) last_ps = item.seen_start_ps;
    if (model_first_ps < 0.0 || item.predicted_ps[0] < model_first_ps) model_first_ps = item.predicted_ps[0];
    if (item.predicted_ps[0] > model_last_ps) model_last_ps = item.predicted_ps[0];
    bits += real'(item.length + PreambleBytes + GapBytes) * 8.0;
  end
  check_count("class 5 frames on port 3 after the reset", shaped_seen, ShapedBurst + 1);
  if (last_ps > first_ps && model_last_ps > model_first_ps) begin
    // The last frame's bits end the interval
    bits -= real'(ShapedLength + PreambleBytes + GapBytes) * 8.0;
    measured = bits / ((last_ps - first_ps) * 1.0e-12);
    predicted = bits / ((model_last_ps - model_first_ps) * 1.0e-12);
    tb_note($sformatf("err_tx_reset_backlog: burst of class 5 at %.3f Gb/s, model %.3f Gb/s, %0d starts compared, %0d left open, worst miss %.1f ns",
                      measured / 1.0e9, predicted / 1.0e9, port_model.checked, port_model.undecided,
                      port_model.worst_ps / 1000.0));
    if (measured > predicted * 1.02 || measured < predicted * 0.98) begin
      tb_error($sformatf("err_tx_reset_backlog: class 5 sent its burst at %.3f Gb/s, the model at %.3f Gb/s",
                         measured / 1.0e9, predicted / 1.0e9));
    end
  end else begin
    tb_error("err_tx_reset_backlog: no burst of class 5 to measure");
  end
  if (port_model.checked < ShapedBurst) begin
    tb_error($sformatf("err_tx_reset_backlog: only %0d of %0d start times compared with the model",
                       port_model.checked, shaped_seen));
  end

  // Discards, and the credit once idle
  scoreboard.finish();
  check_tx_reset_drops(BacklogEgress);
  counter_not_predicted(CounterDropTxReset, BacklogEgress,
                        "the test compares it with the copies its transmit reset cost");
  begin
    bf_cbs_class shaper = port_model.cbs[ShapedClass];
    shaper.advance($realtime, 0, port_model.gates.open_at(ShapedClass, $realtime));
    for (int waited = 0; waited < 1000 && shaper.credit < 0.0; waited++) begin
      repeat (64) @(posedge clk_core);
      shaper.advance($realtime, 0, port_model.gates.open_at(ShapedClass, $realtime));
    end
    sched_credit_expected[BacklogEgress][ShapedClass] = int'(shaper.credit * 65536.0);
  end
  check_end_counters();
endtask


// Transmit reset of a port with a gate list after a copy has been selected
// and before it reaches XGMII. A 1,500-byte class 3 frame waits for its
// window, and the reset begins 30 ns after the opening, after the
// selection delay and before the shortest selection-to-XGMII delay. A class
// 5 frame waits through the reset for its window in the same cycle. It and
// the frames of the following cycles are compared with the model,
// which has the aborted copy selected at its opening and counts its bytes
// in B as a frame in the transmit FIFOs (Interface document, Clocks and
// resets).
localparam int ResetSelectedEgress = 4;
localparam longint ResetSelectedThreeNs = 1600;
localparam longint ResetSelectedFiveNs = 800;
localparam longint ResetSelectedClosedNs = 1600;
localparam longint ResetSelectedAfterNs = 30;
localparam int ResetSelectedCycles = 8;
localparam int ResetSelectedRounds = 3;

task automatic test_err_tx_reset_selected();
  bf_gate_list list = new;
  bf_port_sched port_model;
  bf_sched_item aborted_item = null;
  bf_frame aborted;
  longint change_at;
  longint opening;
  real opening_ps = -1.0;
  real reset_end_ps;
  int marker = 1;
  int aborted_marker;
  int compared_after = 0;
  watchdog_cycles = 1_500_000;
  sched_setup();
  sched_ports_used = 8'h10;
  port_model = sched_ports[ResetSelectedEgress];

  list.add(8'h08, ResetSelectedThreeNs);
  list.add(8'h20, ResetSelectedFiveNs);
  list.add(8'h00, ResetSelectedClosedNs);
  list.cycle_time = ResetSelectedThreeNs + ResetSelectedFiveNs + ResetSelectedClosedNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(ResetSelectedEgress, list, change_at);
  sched_wait_change(ResetSelectedEgress, change_at);

  // The reset shortly after the class 3 opening
  opening = change_at + 2 * list.cycle_time;
  aborted_marker = marker;
  aborted = build_frame(station(ResetSelectedEgress), station(2), 1500, 100, 3'd3, 16'h8100, marker++);
  send_at(2, aborted, phc_to_ps(opening - 3000, 3.2));
  send_at(3, build_frame(station(ResetSelectedEgress), station(3), 600, 100, 3'd5, 16'h8100, marker++),
          phc_to_ps(opening - 2500, 3.2));
  while (u_gate_monitor.phc_now < opening + ResetSelectedAfterNs) @(posedge clk_core);
  reset_tx(ResetSelectedEgress, ResetSelectedCycles);
  reset_end_ps = tx_reset_end_ps[ResetSelectedEgress];

  // The aborted copy, found before later copies of its context are
  // matched and take it off the expected list
  foreach (scoreboard.expected[ResetSelectedEgress][i, c]) begin
    foreach (scoreboard.expected[ResetSelectedEgress][i][c][k]) begin
      bf_ref_copy copy = scoreboard.expected[ResetSelectedEgress][i][c][k];
      if (frame_marker(copy.original) != aborted_marker) continue;
      aborted_item = new;
      aborted_item.copy = copy;
      aborted_item.traffic_class = copy.traffic_class;
      aborted_item.length = copy.frame.data.size();
      aborted_item.aborted = 1;
    end
  end

  // Scheduled frames of the following cycles, all sent well after the reset
  for (int r = 0; r < ResetSelectedRounds; r++) begin
    longint next_opening = opening + (2 + r) * list.cycle_time;
    send_at(2, build_frame(station(ResetSelectedEgress), station(2), 1000 + 200 * r, 100, 3'd3, 16'h8100,
                           marker++), phc_to_ps(next_opening - 3000, 3.2));
    send_at(3, build_frame(station(ResetSelectedEgress), station(3), 600 - 100 * r, 100, 3'd5, 16'h8100,
                           marker++), phc_to_ps(next_opening - 2500, 3.2));
  end
  wait_sent_and_received();
  sched_drain();

  // The reset against the opening the gate monitor saw
  foreach (u_gate_monitor.record[ResetSelectedEgress].changes[k]) begin
    gate_change_t change = u_gate_monitor.record[ResetSelectedEgress].changes[k];
    if (change.states == 8'h08 && change.at_ps <= tx_reset_start_ps[ResetSelectedEgress]) opening_ps = change.at_ps;
  end
  tb_note($sformatf("err_tx_reset_selected: class 3 opening at %.1f ns, transmit reset %.1f to %.1f ns",
                    opening_ps / 1000.0, tx_reset_start_ps[ResetSelectedEgress] / 1000.0, reset_end_ps / 1000.0));
  if (opening_ps < 0.0 ||
      tx_reset_start_ps[ResetSelectedEgress] - opening_ps < real'(sched_latency.select_delay_cycles) * CorePeriodPs ||
      tx_reset_start_ps[ResetSelectedEgress] - opening_ps >= sched_latency.select_to_wire_ps[0]) begin
    tb_error("err_tx_reset_selected: cover: the reset did not begin between the selection and the earliest start on XGMII");
  end
  if (reset_cut[ResetSelectedEgress] != 0) begin
    tb_error("err_tx_reset_selected: cover: the reset cut a frame on the wire, so the copy had already started");
  end

  if (aborted_item == null || error_result(ResetSelectedEgress, aborted_marker) >= 0) begin
    tb_error("err_tx_reset_selected: the class 3 copy caught by the reset left port 4");
  end

  // Starts after the reset against the model
  sched_collect(ResetSelectedEgress);
  begin
    bf_sched_item after[$];
    if (aborted_item != null) after.push_back(aborted_item);
    foreach (port_model.items[k]) begin
      if (port_model.items[k].seen_start_ps > reset_end_ps) after.push_back(port_model.items[k]);
    end
    port_model.items = after;
  end
  port_model.predict_and_check(sched_latency, "err_tx_reset_selected");
  port_model.dump($sformatf("%s/%s_sched_port%0d.txt", build_dir, test_name, ResetSelectedEgress));
  foreach (port_model.items[k]) begin
    if (port_model.items[k].seen_start_ps < 0.0) continue;
    compared_after++;
    void'(port_model.wire_in_window(port_model.items[k], sched_latency, "err_tx_reset_selected"));
  end
  tb_note($sformatf("err_tx_reset_selected: %0d frames after the reset, %0d starts compared (%0d left open), worst miss %.1f ns",
                    compared_after, port_model.checked, port_model.undecided, port_model.worst_ps / 1000.0));
  check_count("err_tx_reset_selected: frames after the reset", compared_after, 1 + 2 * ResetSelectedRounds);
  check_count("err_tx_reset_selected: starts compared with the model", port_model.checked, compared_after);
  for (int c = 0; c < NumClasses; c++) begin
    bit [31:0] overruns;
    reg_read(sched_reg(ResetSelectedEgress, SchedOverrun + 4 * c), overruns);
    if (overruns != 0) tb_error($sformatf("err_tx_reset_selected: SCHED_OVERRUN of class %0d is %0d", c, overruns));
  end

  scoreboard.finish();
  check_tx_reset_drops(ResetSelectedEgress);
  counter_not_predicted(CounterDropTxReset, ResetSelectedEgress,
                        "the test compares it with the copies its transmit reset cost");
  sched_check_monitor("err_tx_reset_selected");
  sched_check_counters("err_tx_reset_selected");
  check_end_counters();
endtask


// Oversize frames with an error character. Port 0 receives express frames
// and port 1 preemptable ones from a merge sublayer partner, both
// store-and-forward with PORT_MAX_FRAME at its reset value of 1,522. Each bad
// frame is 1,600 bytes long with an error character at byte 100, or at byte
// 1,521 in the word that takes it past the limit, and a good frame follows
// it. An express frame counts under its XGMII error. A preemptable frame is
// cut after 64 frame bytes, so the error and the oversize point both fall
// in its continuation, and it counts as an assembly error (Frame
// preemption, Receive), not as oversize.
localparam int CounterDropBadFrame = 15;
localparam int OversizeExpressPort = 0;
localparam int OversizePreemptPort = 1;
localparam int OversizeEgress = 2;
localparam int OversizeErrorLength = 1600;
localparam int OversizeFirstFragment = 64;
localparam int OversizeGoodLength = 200;

task automatic test_err_oversize_xgmii();
  int positions[2] = '{100, 1521};
  int first_result;
  int marker = 1;
  watchdog_cycles = 1_000_000;
  foreach (mm_enable[l]) mm_clear(l);
  mm_enable[OversizePreemptPort] = 1;
  setup_basic();
  learn_stations();
  mm_verify_time_ps[OversizePreemptPort] = 5_000_000.0;
  mm_verify_request[OversizePreemptPort] = 1;
  for (int i = 0; i < 400 && mm_verify_status[OversizePreemptPort] != 2; i++) repeat (64) @(posedge clk_core);
  check_count("partner's verification of port 1 (2 is succeeded)", mm_verify_status[OversizePreemptPort], 2);
  first_result = scoreboard.results.size();

  foreach (positions[k]) begin
    bf_frame frame = build_frame(station(OversizeEgress), station(OversizeExpressPort), OversizeErrorLength, -1, 0,
                                 16'h8100, marker++);
    frame.error_at = positions[k];
    send(OversizeExpressPort, frame);
    send(OversizeExpressPort, build_frame(station(OversizeEgress), station(OversizeExpressPort),
                                          OversizeGoodLength, -1, 0, 16'h8100, marker++));
  end
  foreach (positions[k]) begin
    bf_frame frame = build_frame(station(OversizeEgress), station(OversizePreemptPort), OversizeErrorLength, -1, 0,
                                 16'h8100, marker++);
    frame.preemptable = 1;
    frame.cut_after.push_back(OversizeFirstFragment);
    frame.error_at = positions[k];
    send(OversizePreemptPort, frame);
    frame = build_frame(station(OversizeEgress), station(OversizePreemptPort), OversizeGoodLength, -1, 0,
                        16'h8100, marker++);
    frame.preemptable = 1;
    send(OversizePreemptPort, frame);
  end
  wait_sent_and_received();
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);

  foreach (sent_log[OversizePreemptPort][i]) begin
    bf_frame frame = sent_log[OversizePreemptPort][i];
    if (frame.data.size() == OversizeErrorLength && (frame.fragments != 2 || frame.sfd == Sfd)) begin
      tb_error($sformatf("stimulus: preemptable frame %0d sent in %0d mPackets with SFD %02h", frame_marker(frame),
                         frame.fragments, frame.sfd));
    end
  end
  check_count("good frames delivered to port 2 from port 0", delivered_from(OversizeExpressPort, OversizeEgress, first_result),
              $size(positions));
  check_count("good frames delivered to port 2 from port 1", delivered_from(OversizePreemptPort, OversizeEgress, first_result),
              $size(positions));
  expect_counter("express: CNT_RX_XGMII_ERROR", CounterRxXgmiiError, OversizeExpressPort, $size(positions));
  expect_counter("express: CNT_RX_OVERSIZE", CounterRxOversize, OversizeExpressPort, 0);
  expect_counter("preemptable: CNT_RX_ASSEMBLY_ERR", CounterRxAssemblyErrors, OversizePreemptPort,
                 $size(positions));
  expect_counter("preemptable: CNT_RX_OVERSIZE", CounterRxOversize, OversizePreemptPort, 0);
  expect_counter("preemptable: CNT_RX_XGMII_ERROR", CounterRxXgmiiError, OversizePreemptPort, 0);
  expect_counter("preemptable: CNT_RX_FRAGMENTS", CounterRxFragments, OversizePreemptPort, $size(positions));
  finish_partners(8'h02);
  check_end_counters();
endtask


// Runt floods. Port 0 receives 30 runts of 19 frame bytes with a good FCS,
// each 5 bytes behind the one before, so their starts alternate between
// lanes 0 and 4 and come faster than the buffer wheel writes one cell of the
// context. The host sends 21 direct frames of 1 to 7 frame bytes back to
// back. Every runt must be counted in CNT_RX_RUNT, and each is dropped either
// at the buffer stage (CNT_DROP_BAD_FRAME) or at its start for want of
// record room (CNT_DROP_NO_CELL), never both. Good frames follow each flood.
localparam int RuntPort = 0;
localparam int RuntCount = 30;
localparam int RuntLength = 23;
localparam int RuntGap = 5;
localparam int RuntGoodFrames = 8;
localparam int HostRuntCount = 21;
localparam int HostRuntLongest = 7;
localparam int HostRuntEgress = 3;
localparam real RuntPausePs = 2_000_000.0;

task automatic runt_counts(string what, int index, int runts);
  longint unsigned counted;
  longint unsigned bad;
  longint unsigned refused;
  read_counter(CounterRxRunt, index, counted);
  read_counter(CounterDropBadFrame, index, bad);
  read_counter(CounterDropNoCell, index, refused);
  tb_note($sformatf("%s: CNT_RX_RUNT %0d, CNT_DROP_BAD_FRAME %0d, CNT_DROP_NO_CELL %0d of index %0d",
                    what, counted, bad, refused, index));
  if (counted != longint'(runts)) begin
    tb_error($sformatf("%s: CNT_RX_RUNT of index %0d is %0d, %0d runts were sent", what, index, counted, runts));
  end
  if (bad + refused != longint'(runts)) begin
    tb_error($sformatf("%s: CNT_DROP_BAD_FRAME %0d and CNT_DROP_NO_CELL %0d of index %0d, %0d runts were sent",
                       what, bad, refused, index, runts));
  end
  counter_not_predicted(CounterDropBadFrame, index, "the test compares it, with CNT_DROP_NO_CELL, with the runts sent");
  counter_not_predicted(CounterDropNoCell, index, "the test compares it, with CNT_DROP_BAD_FRAME, with the runts sent");
endtask

task automatic test_err_runt_flood_port();
  real previous_ps = -1.0;
  int previous_lane = -1;
  int marker = 1;
  int lanes[2] = '{0, 0};
  int first_result;
  watchdog_cycles = 600_000;
  setup_basic();
  learn_stations();

  for (int i = 0; i < RuntCount; i++) begin
    bf_frame frame = build_frame(48'hFFFF_FFFF_FFFF, station(RuntPort, 1), RuntLength, -1, 0, 16'h8100, marker++);
    frame.gap_after = RuntGap;
    send(RuntPort, frame);
  end
  wait_sent_logged();
  foreach (sent_log[RuntPort][i]) begin
    bf_frame frame = sent_log[RuntPort][i];
    if (frame.data.size() != RuntLength) continue;
    lanes[frame.start_lane / 4]++;
    if (previous_ps >= 0.0 && frame.start_ps - previous_ps > (RuntLength + 8 + RuntGap) * ByteTimePs * 1.001) begin
      tb_error($sformatf("stimulus: runt %0d started %.1f ns after the one before", i,
                         (frame.start_ps - previous_ps) / 1000.0));
    end
    if (frame.start_lane == previous_lane) begin
      tb_error($sformatf("stimulus: runt %0d started on lane %0d, as the one before", i, frame.start_lane));
    end
    previous_ps = frame.start_ps;
    previous_lane = frame.start_lane;
  end
  tb_note($sformatf("err_runt_flood_port: runt starts on lane 0 %0d, on lane 4 %0d", lanes[0], lanes[1]));
  if (lanes[0] + lanes[1] != RuntCount) begin
    tb_error($sformatf("stimulus: %0d runts logged as sent, %0d queued", lanes[0] + lanes[1], RuntCount));
  end
  if (lanes[0] == 0 || lanes[1] == 0) tb_error("stimulus: the runts did not alternate lanes");

  // Later good frames
  wait_until_ps($realtime + RuntPausePs);
  first_result = scoreboard.results.size();
  for (int i = 0; i < RuntGoodFrames; i++) begin
    send(RuntPort, build_frame(station(1 + i % 7), station(RuntPort), 64 + 100 * i, -1, 0, 16'h8100, marker++));
  end
  wait_sent_and_received();
  check_count("good frames after the runts", scoreboard.results.size() - first_result, RuntGoodFrames);
  expect_cells_back("err_runt_flood_port");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  runt_counts("err_runt_flood_port", RuntPort, RuntCount);
  check_end_counters();
endtask

task automatic test_err_runt_flood_host();
  int first_result;
  int marker = 1;
  watchdog_cycles = 600_000;
  axis_source_gap_percent = 0;
  setup_basic();
  learn_stations();

  for (int i = 0; i < HostRuntCount; i++) begin
    bf_frame frame = new;
    for (int k = 0; k < 1 + i % HostRuntLongest; k++) frame.data.push_back(8'(16 * i + k));
    frame.append_fcs();
    host_send_modeled(frame, 1, 8'(1 << HostRuntEgress));
  end
  while (!send_queues_empty()) @(posedge clk_core);

  // Later good frames
  wait_until_ps($realtime + RuntPausePs);
  first_result = scoreboard.results.size();
  for (int i = 0; i < RuntGoodFrames; i++) begin
    host_send_modeled(build_frame(station(HostRuntEgress), station(9, i), 64 + 100 * i, -1, 0, 16'h8100, marker++),
                      1, 8'(1 << HostRuntEgress));
  end
  wait_sent_and_received();
  check_count("good host frames after the runts", scoreboard.results.size() - first_result, RuntGoodFrames);
  expect_cells_back("err_runt_flood_host");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  runt_counts("err_runt_flood_host", HostPort, HostRuntCount);
  check_end_counters();
endtask

// Runts among good frames at the smallest gap, with nothing else loading
// the bridge. A runt here must be dropped as a bad frame and never refused
// for want of a cell or record room, because no flood is offered.
localparam int GroupCount = 40;
localparam int GroupRuntsEach = 2;
localparam int MixFrames = 300;
localparam int MixHostFrames = 200;
localparam int MixPreemptFrames = 200;
localparam int MixPreemptPort = 5;

function automatic bf_frame runt_frame(bit [47:0] destination, bit [47:0] source, int frame_bytes, int marker);
  bf_frame frame = build_frame(destination, source, 64, -1, 0, 16'h8100, marker);
  frame.data = frame.data[0:frame_bytes-1];
  frame.append_fcs();
  return frame;
endfunction

function automatic int other_port(int port);
  return (port + 1 + $urandom_range(NumPorts - 2)) % NumPorts;
endfunction

task automatic runts_not_refused(string what, int index, int runts);
  runt_counts(what, index, runts);
  expect_counter($sformatf("%s: CNT_DROP_NO_CELL", what), CounterDropNoCell, index, 0);
endtask

task automatic check_lanes(string what, int port, int first_logged);
  int lanes[2] = '{0, 0};
  for (int i = first_logged; i < sent_log[port].size(); i++) lanes[sent_log[port][i].start_lane / 4]++;
  tb_note($sformatf("%s: starts on lane 0 %0d, on lane 4 %0d", what, lanes[0], lanes[1]));
  if (lanes[0] == 0 || lanes[1] == 0) tb_error($sformatf("%s: cover: starts did not use both lanes", what));
endtask

task automatic test_err_runt_group();
  int port;
  int runts = 0;
  int good = 0;
  int marker = 1;
  int first_result;
  int first_logged;
  watchdog_cycles = 1_000_000;
  setup_basic();
  learn_stations();
  port = $urandom_range(NumPorts - 1);
  tb_note($sformatf("err_runt_group: port %0d", port));
  first_result = scoreboard.results.size();
  first_logged = sent_log[port].size();

  for (int g = 0; g < GroupCount; g++) begin
    bf_frame frame;

    // Two-cell frame after idle
    frame = build_frame(station(other_port(port)), station(port), $urandom_range(72, 120), -1, 0, 16'h8100,
                        marker++);
    frame.idle_before = 8 * $urandom_range(200, 400);
    frame.gap_after = RuntGap;
    send(port, frame);
    good++;

    // Runts with a good FCS
    for (int r = 0; r < GroupRuntsEach; r++) begin
      frame = runt_frame(station(other_port(port)), station(port), $urandom_range(1, 8), marker++);
      frame.gap_after = RuntGap;
      send(port, frame);
      runts++;
    end

    // Minimum frame
    frame = build_frame(station(other_port(port)), station(port), 64, -1, 0, 16'h8100, marker++);
    frame.gap_after = RuntGap;
    send(port, frame);
    good++;
  end
  wait_sent_and_received();
  check_lanes("err_runt_group", port, first_logged);
  check_count("err_runt_group: good frames delivered", scoreboard.results.size() - first_result, good);
  expect_cells_back("err_runt_group");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  runts_not_refused("err_runt_group", port, runts);
  check_end_counters();
endtask

// The same mix on a port, on the host stream and on the preemptable context
// of a port with a merge sublayer partner
task automatic test_err_runt_mix();
  int port;
  int runts;
  int good;
  int marker = 1;
  int first_result;
  int first_logged;
  watchdog_cycles = 2_000_000;
  axis_source_gap_percent = 0;
  foreach (mm_enable[l]) mm_clear(l);
  mm_enable[MixPreemptPort] = 1;
  setup_basic();
  learn_stations();
  mm_verify_time_ps[MixPreemptPort] = 5_000_000.0;
  mm_verify_request[MixPreemptPort] = 1;
  for (int i = 0; i < 400 && mm_verify_status[MixPreemptPort] != 2; i++) repeat (64) @(posedge clk_core);
  check_count("partner's verification of port 5 (2 is succeeded)", mm_verify_status[MixPreemptPort], 2);

  // Express frames on one port
  port = $urandom_range(NumPorts - 2);
  if (port >= MixPreemptPort) port++;
  tb_note($sformatf("err_runt_mix: port %0d", port));
  runts = 0;
  good = 0;
  first_result = scoreboard.results.size();
  first_logged = sent_log[port].size();
  for (int i = 0; i < MixFrames; i++) begin
    bf_frame frame;
    if ($urandom_range(1)) begin
      frame = runt_frame(station(other_port(port)), station(port), $urandom_range(1, 59), marker++);
      runts++;
    end else begin
      frame = build_frame(station(other_port(port)), station(port), $urandom_range(64, 95), -1, 0, 16'h8100,
                          marker++);
      good++;
    end
    frame.gap_after = RuntGap;
    send(port, frame);
  end
  wait_sent_and_received();
  check_lanes("err_runt_mix", port, first_logged);
  check_count("err_runt_mix: good frames delivered from the port", scoreboard.results.size() - first_result, good);
  expect_cells_back("err_runt_mix port");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  runts_not_refused("err_runt_mix port", port, runts);

  // Host stream, back to back
  runts = 0;
  good = 0;
  first_result = scoreboard.results.size();
  for (int i = 0; i < MixHostFrames; i++) begin
    int egress = $urandom_range(NumPorts - 1);
    bf_frame frame;
    if ($urandom_range(1)) begin
      frame = runt_frame(station(egress), station(9, 0), $urandom_range(1, 59), marker++);
      runts++;
    end else begin
      frame = build_frame(station(egress), station(9, 0), $urandom_range(64, 95), -1, 0, 16'h8100, marker++);
      good++;
    end
    host_send_modeled(frame, 1, 8'(1 << egress));
  end
  wait_sent_and_received();
  check_count("err_runt_mix: good host frames delivered", scoreboard.results.size() - first_result, good);
  expect_cells_back("err_runt_mix host");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  // A host runt takes two beats, so back-to-back host runts offer a record
  // every two core cycles, the whole pipeline rate. That is a flood, and a
  // refused start is allowed here as in err_runt_flood_host.
  runt_counts("err_runt_mix host", HostPort, runts);

  // Preemptable frames from the partner
  runts = 0;
  good = 0;
  first_result = scoreboard.results.size();
  for (int i = 0; i < MixPreemptFrames; i++) begin
    bf_frame frame;
    if ($urandom_range(1)) begin
      frame = runt_frame(station(other_port(MixPreemptPort)), station(MixPreemptPort), $urandom_range(1, 59),
                         marker++);
      runts++;
    end else begin
      frame = build_frame(station(other_port(MixPreemptPort)), station(MixPreemptPort), $urandom_range(64, 95),
                          -1, 0, 16'h8100, marker++);
      good++;
    end
    frame.preemptable = 1;
    frame.gap_after = RuntGap;
    send(MixPreemptPort, frame);
  end
  wait_sent_and_received();
  check_count("err_runt_mix: good preemptable frames delivered", scoreboard.results.size() - first_result, good);
  expect_cells_back("err_runt_mix preemptable");
  repeat (int'(CounterSettlePs / CorePeriodPs)) @(posedge clk_core);
  runts_not_refused("err_runt_mix preemptable", MixPreemptPort, runts);
  finish_partners(8'(1 << MixPreemptPort));
  check_end_counters();
endtask

`BF_TEST(err_rx_pause)
`BF_TEST(err_tx_reset_backlog)
`BF_TEST(err_tx_reset_selected)
`BF_TEST(err_oversize_xgmii)
`BF_TEST(err_runt_flood_port)
`BF_TEST(err_runt_flood_host)
`BF_TEST(err_runt_group)
`BF_TEST(err_runt_mix)
