// Scheduled traffic at the top level: gate lists, guard band, CBS and CQF

// Scheduler registers, from the Interface document, section Scheduler
localparam bit [19:0] RegSchedPorts = 20'h9_0000;
localparam bit [19:0] RegSchedLists = 20'h9_8000;
localparam int SchedGclControl = 'h04;
localparam int SchedAdminBase = 'h08;
localparam int SchedAdminCycle = 'h10;
localparam int SchedAdminExtension = 'h14;
localparam int SchedAdminLength = 'h18;
localparam int SchedChangeTime = 'h34;
localparam int SchedChangeErrors = 'h3C;
localparam int SchedCqf = 'h48;
localparam int SchedIdleSlope = 'h60;
localparam int SchedOverrun = 'h80;
localparam int SchedCredit = 'hA0;
localparam bit [19:0] RegPhcStepLow = 20'h2_0028;
localparam bit [19:0] RegPhcStepHigh = 20'h2_002C;
localparam int CounterTxFrames = 7;
localparam int CounterTxBytes = 8;
localparam int SlopeFullRate = 65536;
localparam int SlopeLimit = 49152;
localparam real SchedDrainLimitPs = 3.0e9;

// Egress scheduler models, one per port, and the latency bounds
bf_sched_latency sched_latency;
bf_port_sched sched_ports[NumPorts];
int sched_list_changes[NumPorts];
bit [7:0] sched_ports_used = 0;

function automatic bit [19:0] sched_reg(int port, int offset);
  return RegSchedPorts + 20'('h100 * port + offset);
endfunction

task automatic expect_refused(bit [19:0] address, bit [31:0] data, string what);
  bit [1:0] response;
  u_axil.write(address, data, response);
  if (response != 2'b10) tb_error($sformatf("%s: write of %0h answered %0d, not SLVERR", what, data, response));
endtask

task automatic reg_read64(bit [19:0] address, output longint value);
  bit [31:0] low;
  bit [31:0] high;
  reg_read(address, low);
  reg_read(address + 20'd4, high);
  value = {high, low};
endtask

// Frames of one priority from a scapy template: tagged in VLAN 100, so
// they keep their length through the bridge
function automatic bf_frame sched_frame(bf_frame template, int egress, int ingress, bit [2:0] pcp);
  bf_frame frame = template.copy();
  frame.set_tag(16'h8100, pcp, 1'b0, 12'd100);
  frame.set_dmac(station(egress));
  frame.set_smac(station(ingress));
  frame.set_fcs();
  return frame;
endfunction

task automatic sched_setup(bit cut_through = 0, bit [7:0] ct_ports = 8'hFF);
  setup_basic(cut_through, ct_ports);
  learn_stations();
  scoreboard.check_priority = 0;
  sched_latency = new;
  foreach (sched_ports[p]) begin
    sched_ports[p] = new(p);
    sched_ports[p].byte_ps = ByteTimePs / (1.0 + tx_offset_ppm(p) * 1.0e-6);
    sched_list_changes[p] = 0;
  end
  u_gate_monitor.restart();
  u_gate_monitor.enabled = 1;
endtask

// Administrative list and parameters of a port
// Word 0 of an entry is staged once for all ports, so lists are written one
// at a time.
semaphore sched_list_lock = new(1);

task automatic sched_write_list(int port, bf_gate_list list);
  sched_list_lock.get();
  foreach (list.states[e]) begin
    bit [19:0] address = RegSchedLists + 20'('h1000 * port + 8 * e);
    bit [1:0] operation = e < list.operations.size() ? list.operations[e] : OpSetGates;
    reg_write(address, {22'd0, operation, list.states[e]});
    reg_write(address + 20'd4, 32'(list.intervals[e]));
  end
  reg_write(sched_reg(port, SchedAdminBase), list.base_time[31:0]);
  reg_write(sched_reg(port, SchedAdminBase + 4), list.base_time[63:32]);
  reg_write(sched_reg(port, SchedAdminCycle), 32'(list.cycle_time));
  reg_write(sched_reg(port, SchedAdminExtension), 32'(list.extension));
  reg_write(sched_reg(port, SchedAdminLength), 32'(list.states.size()));
  sched_list_lock.put();
endtask

// Arms a change and checks the reported change time against the rule
task automatic sched_arm(int port, bf_gate_list list, output longint change_at);
  longint phc_before;
  longint phc_after;
  longint earliest;
  longint latest;
  longint reported;
  bit [31:0] control;
  phc_before = u_gate_monitor.phc_now;
  reg_write(sched_reg(port, SchedGclControl), 32'd1);
  phc_after = u_gate_monitor.phc_now;
  earliest = change_time(list.base_time, list.cycle_time, phc_before + ChangeLeadNs);
  latest = change_time(list.base_time, list.cycle_time, phc_after + ChangeLeadNs);
  // The change time is computed in up to 128 cycles after the arm
  for (int polls = 0; polls < 40; polls++) begin
    reg_read(sched_reg(port, SchedGclControl), control);
    if (control[1]) break;
    repeat (8) @(posedge clk_core);
  end
  reg_read64(sched_reg(port, SchedChangeTime), reported);
  if (!control[1]) tb_error($sformatf("port %0d: change time not valid after the arm", port));
  if (reported != earliest && reported != latest) begin
    tb_error($sformatf(
             "port %0d: change time %0d ns, the rule gives %0d ns (T0 from %0d to %0d ns)",
             port,
             reported,
             earliest,
             phc_before + ChangeLeadNs,
             phc_after + ChangeLeadNs
             ));
  end
  change_at = reported == latest ? latest : earliest;
  tb_note($sformatf(
          "port %0d: %0d entries, base %0d, cycle %0d, extension %0d ns, armed at PHC %0d ns, change at %0d ns",
          port,
          list.states.size(),
          list.base_time,
          list.cycle_time,
          list.extension,
          phc_after,
          change_at
          ));
  u_gate_monitor.timeline[port].configure(list, change_at, phc_after + ChangeLeadNs);
  u_gate_monitor.arm(port, change_at);
  sched_list_changes[port]++;
endtask

task automatic sched_change(int port, bf_gate_list list, output longint change_at);
  sched_write_list(port, list);
  sched_arm(port, list, change_at);
endtask

// Waits until a change has been taken, and checks that it is no longer
// pending
task automatic sched_wait_change(int port, longint change_at);
  bit [31:0] control;
  while (u_gate_monitor.phc_now < change_at + 64) @(posedge clk_core);
  reg_read(sched_reg(port, SchedGclControl), control);
  if (control[0]) tb_error($sformatf("port %0d: change at %0d ns still pending after it", port, change_at));
  if (!control[2]) tb_error($sformatf("port %0d: no operational list after a change", port));
endtask

// A base time up to range_ns in the past, and never before PHC zero
function automatic longint past_base(longint range_ns);
  longint now = u_gate_monitor.phc_now;
  return now - longint'($urandom_range(int'(now < range_ns ? now : range_ns)));
endfunction

// Random list with one wide all-open entry, so that the queues drain
function automatic bf_gate_list random_list(int entries, longint short_max, longint wide_ns);
  bf_gate_list list = new;
  int wide_at = $urandom_range(entries - 1);
  int shape = $urandom_range(9);
  longint total;
  for (int e = 0; e < entries; e++) begin
    if (e == wide_at) list.add(8'hFF, wide_ns);
    else list.add(8'($urandom), MinIntervalNs + longint'($urandom_range(int'(short_max - MinIntervalNs))));
  end
  total = list.total();
  list.cycle_time = total;
  // A longer cycle keeps the last entry, a shorter one cuts entries
  // behind the wide one
  if (shape >= 7 && shape < 9) list.cycle_time = total + longint'($urandom_range(2000));
  if (shape == 9 && wide_at < entries - 1) begin
    longint after_wide = 0;
    for (int e = 0; e <= wide_at; e++) after_wide += list.intervals[e];
    list.cycle_time = after_wide + MinIntervalNs +
        longint'($urandom_range(int'(total - after_wide - MinIntervalNs)));
  end
  if (list.cycle_time < MinCycleNs) list.cycle_time = MinCycleNs;
  list.extension = longint'($urandom_range(int'(list.cycle_time / 2)));
  return list;
endfunction

// Waits until the model expects nothing more, with a hard limit, because
// gate cycles can keep a port quiet longer than the common drain allows
task automatic sched_drain();
  real start_ps = $realtime;
  while (!send_queues_empty()) @(posedge clk_core);
  while (scoreboard.pending() != 0 && $realtime - start_ps < SchedDrainLimitPs) begin
    repeat (64) @(posedge clk_core);
  end
  repeat (500) @(posedge clk_core);
endtask

// Copies seen at a port, as items of its egress model
function automatic void sched_collect(int port, int first_result = 0);
  sched_ports[port].items.delete();
  sched_ports[port].gates = u_gate_monitor.record[port];
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    bf_match found = scoreboard.results[i];
    bf_sched_item item;
    if (found.copy.egress != port) continue;
    item = new;
    item.copy = found.copy;
    item.traffic_class = found.copy.traffic_class;
    item.length = found.copy.frame.data.size();
    item.seen_start_ps = found.seen.start_ps;
    item.seen_end_ps = found.seen.end_ps;
    sched_ports[port].items.push_back(item);
  end
endfunction

// The lists the model ran, for a look at a failing run
function automatic void sched_dump_lists(int port, string path);
  int fd = $fopen(path, "w");
  if (fd == 0) return;
  foreach (u_gate_monitor.timeline[port].eras[e]) begin
    bf_gate_era era = u_gate_monitor.timeline[port].eras[e];
    $fwrite(fd, "era %0d start %0d end %0d cycle %0d extension %0d extend_from %0d\n", e, era.start_time,
            era.end_time, era.list.cycle_time, era.end_extension, era.extend_from);
    foreach (era.list.states[k]) $fwrite(fd, "  %0d %02h %0d\n", k, era.list.states[k], era.list.intervals[k]);
  end
  $fclose(fd);
endfunction

// Start times against the model, wire times against the gates, and the
// overrun counters, for every port used
task automatic sched_check_ports(string name, int first_result = 0, bit need_compared = 1);
  for (int p = 0; p < NumPorts; p++) begin
    bf_port_sched port_model = sched_ports[p];
    int outside = 0;
    if (!sched_ports_used[p]) continue;
    if (port_model.items.size() == 0) sched_collect(p, first_result);
    port_model.predict_and_check(sched_latency, name);
    port_model.dump($sformatf("%s/%s_sched_port%0d.txt", build_dir, test_name, p));
    sched_dump_lists(p, $sformatf("%s/%s_lists_port%0d.txt", build_dir, test_name, p));
    foreach (port_model.items[k]) begin
      if (!port_model.wire_in_window(port_model.items[k], sched_latency, name)) outside++;
    end
    tb_note($sformatf(
            "%s: port %0d, %0d frames, %0d start times compared (%0d left open by the model), %0d outside a window, worst miss %.1f ns",
            name,
            p,
            port_model.items.size(),
            port_model.checked,
            port_model.undecided,
            outside,
            port_model.worst_ps / 1000.0
            ));
    if (need_compared && port_model.checked == 0 && port_model.items.size() != 0) begin
      tb_error($sformatf("%s: port %0d, no start time could be compared", name, p));
    end
    for (int c = 0; c < NumClasses; c++) begin
      bit [31:0] overruns;
      reg_read(sched_reg(p, SchedOverrun + 4 * c), overruns);
      if (overruns != 0) tb_error($sformatf("%s: SCHED_OVERRUN of port %0d class %0d is %0d", name, p, c, overruns));
    end
  end
endtask

// Counters of every port against the model: frames and bytes sent, and
// no admission drop unless the test expects some
task automatic sched_check_counters(string name, bit [NumDest-1:0] drops_allowed = 0);
  for (int p = 0; p < NumPorts; p++) begin
    longint unsigned frames;
    longint unsigned bytes;
    longint unsigned model_frames = 0;
    longint unsigned model_bytes = 0;
    longint unsigned refused;
    foreach (scoreboard.results[i]) begin
      if (scoreboard.results[i].copy.egress == p) begin
        model_frames++;
        model_bytes += scoreboard.results[i].copy.frame.data.size();
      end
    end
    read_counter(CounterTxFrames, p, frames);
    read_counter(CounterTxBytes, p, bytes);
    if (frames != model_frames) begin
      tb_error($sformatf("%s: CNT_TX_FRAMES of port %0d is %0d, the model sent %0d", name, p, frames,
                         model_frames));
    end
    if (bytes != model_bytes) begin
      tb_error($sformatf("%s: CNT_TX_BYTES of port %0d is %0d, the model sent %0d", name, p, bytes,
                         model_bytes));
    end
    read_counter(CounterDropAdmission, p, refused);
    if (refused != 0 && !drops_allowed[p]) begin
      tb_error($sformatf("%s: CNT_DROP_ADMISSION of port %0d is %0d", name, p, refused));
    end
  end
endtask

task automatic sched_check_monitor(string name);
  tb_note($sformatf(
          "%s: gate monitor compared %0d cycles, %0d changes (%0d exact, %0d one cycle late), %0d at list changes, %0d mismatches",
          name,
          u_gate_monitor.cycles_compared,
          u_gate_monitor.changes_exact + u_gate_monitor.changes_late,
          u_gate_monitor.changes_exact,
          u_gate_monitor.changes_late,
          u_gate_monitor.changes_at_list_change,
          u_gate_monitor.mismatches
          ));
  if (!u_gate_monitor.PROBE_PRESENT) begin
    tb_error($sformatf("%s: the gate probe is not compiled in, so no gate change was compared", name));
  end
endtask

// Use case 3: random lists of 2 to 256 entries down to the minimum
// interval, with list changes at random times under traffic on every class
localparam int Uc3FramesPerPort = 40;
localparam int Uc3Changes = 3;

task automatic uc3_traffic(int ingress, int egress, int load_percent, const ref bf_frame templates[$]);
  for (int i = 0; i < Uc3FramesPerPort; i++) begin
    bf_frame frame;
    int length = $urandom_range(9) == 0 ? 1514 : 64 + $urandom_range(436);
    frame = sched_frame(template_of_length(templates, length), egress, ingress, 3'($urandom));
    frame.idle_before = frame.data.size() * (100 - load_percent) / load_percent;
    send(ingress, frame);
  end
endtask

task automatic uc3_changes(int port, longint first_change);
  sched_wait_change(port, first_change);
  for (int k = 0; k < Uc3Changes; k++) begin
    bf_gate_list list;
    longint change_at;
    int entries = $urandom_range(3) == 0 ? 256 : 2 + $urandom_range(60);
    repeat (2000 + $urandom_range(8000)) @(posedge clk_core);
    list = random_list(entries, entries > 64 ? 128 : 900, 2000);
    // Base times in the past and in the future
    if ($urandom_range(1)) list.base_time = past_base(40000);
    else list.base_time = u_gate_monitor.phc_now + 20000 + longint'($urandom_range(20000));
    sched_change(port, list, change_at);
    sched_wait_change(port, change_at);
  end
endtask

task automatic test_sched_uc3_gates();
  bf_frame templates[$];
  int sizes[4] = '{2, 256, 3 + $urandom_range(29), 33 + $urandom_range(222)};
  int loads[4] = '{40, 12, 20, 15};
  longint first_changes[4];
  watchdog_cycles = 1_500_000;
  sched_setup();
  load_frames("lengths.pcap", templates);
  sched_ports_used = 8'hF0;

  // First lists, from a base time in the future
  for (int k = 0; k < 4; k++) begin
    bf_gate_list list = random_list(sizes[k], sizes[k] > 64 ? 128 : 900, 2000);
    list.base_time = u_gate_monitor.phc_now + 30000;
    sched_change(4 + k, list, first_changes[k]);
  end

  for (int k = 0; k < 4; k++) begin
    uc3_traffic(k, 4 + k, loads[k], templates);
  end
  for (int k = 0; k < 4; k++) begin
    automatic int port = 4 + k;
    automatic longint first_change = first_changes[k];
    fork
      uc3_changes(port, first_change);
    join_none
  end
  wait fork;
  sched_drain();

  sched_check_monitor("uc3");
  sched_check_ports("uc3");
  sched_check_counters("uc3");
  for (int p = 4; p < 8; p++) begin
    check_count($sformatf("list changes taken at port %0d", p), sched_list_changes[p], Uc3Changes + 1);
  end
  if (u_gate_monitor.changes_at_list_change < 4 * (Uc3Changes + 1)) begin
    tb_error("uc3: not every list change was seen by the monitor");
  end
  check_end_counters();
endtask

// A list change that lands while class 0 waits for its guard band: the
// change time cuts the horizon, and the new list opens class 0 at once
task automatic test_sched_change_in_guard();
  bf_frame templates[$];
  bf_gate_list old_list = new;
  bf_gate_list new_list = new;
  longint change_at;
  int refusals_before;
  watchdog_cycles = 600_000;
  sched_setup();
  load_frames("len1518.pcap", templates);
  sched_ports_used = 8'h10;

  old_list.add(8'h01, 3000);
  old_list.add(8'h00, 1000);
  old_list.cycle_time = 4000;
  old_list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(4, old_list, change_at);
  sched_wait_change(4, change_at);

  for (int i = 0; i < 40; i++) send(0, sched_frame(templates[i%templates.size()], 4, 0, 3'd0));

  // The change lands 600 ns before the end of an open window, where a
  // 1,518-byte frame no longer fits
  repeat (4000) @(posedge clk_core);
  new_list.add(8'h01, 1500);
  new_list.add(8'h80, 500);
  new_list.cycle_time = 2000;
  new_list.base_time = (u_gate_monitor.phc_now - old_list.base_time) / 4000 * 4000 +
      old_list.base_time + 5 * 4000 + 2400;
  sched_change(4, new_list, change_at);
  sched_wait_change(4, change_at);
  sched_drain();

  sched_check_monitor("change_in_guard");
  sched_collect(4);
  sched_check_ports("change_in_guard");
  sched_check_counters("change_in_guard");
  if (sched_ports[4].guard_at_change == 0) begin
    tb_error("change_in_guard: no frame was held by the guard band up to a list change (cover)");
  end
  check_end_counters();
endtask

// Steps of the PHC during a gate cycle: the gates keep their states until
// the restart time, and the list starts again there
task automatic sched_step(longint delta_ns);
  reg_write(RegPhcStepLow, delta_ns[31:0]);
  reg_write(RegPhcStepHigh, delta_ns[63:32]);
  u_gate_monitor.own_step(delta_ns);
endtask

// Step runs draw lengths from their own generator, because the simulator's
// random stream also seeds the design and moved the traffic against the step.
longint unsigned step_draw_state;

function automatic int unsigned step_draw(int unsigned limit);
  step_draw_state = step_draw_state * 64'd6364136223846793005 + 64'd1442695040888963407;
  return 32'(step_draw_state >> 33) % (limit + 1);
endfunction

task automatic sched_step_run(string name, longint delta_ns, longint cycle_ns);
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  bit [31:0] errors;
  step_draw_state = 64'h5DEE_CE66_D1CE_4E5B ^ 64'(delta_ns);
  watchdog_cycles = 800_000;
  sched_setup();
  load_frames("lengths.pcap", templates);
  sched_ports_used = 8'h10;
  list.add(8'h80, cycle_ns / 10);
  list.add(8'h01, cycle_ns * 6 / 10);
  list.add(8'h7E, cycle_ns * 3 / 10);
  list.cycle_time = cycle_ns;
  list.base_time = u_gate_monitor.phc_now + 10000;
  sched_change(4, list, change_at);
  sched_wait_change(4, change_at);

  for (int i = 0; i < 90; i++) begin
    int ingress = i % 3;
    int length = ingress == 0 ? 64 + step_draw(192) : 64 + step_draw(1450);
    bit [2:0] pcp = ingress == 0 ? 3'd7 : ingress == 1 ? 3'd0 : 3'd3;
    bf_frame frame = sched_frame(template_of_length(templates, length), 4, ingress, pcp);
    frame.idle_before = 3 * frame.data.size();
    send(ingress, frame);
  end

  // Into the window of class 0, then the step
  // Class 7 frames fit its window of a tenth of the cycle
  while ((u_gate_monitor.phc_now - list.base_time) % cycle_ns < cycle_ns / 2) @(posedge clk_core);
  sched_step(delta_ns);
  repeat (200) @(posedge clk_core);
  sched_drain();

  reg_read(sched_reg(4, SchedChangeErrors), errors);
  check_count($sformatf("%s: SCHED_CHANGE_ERRORS without a pending change", name), int'(errors), 0);
  if (u_gate_monitor.holds_ended == 0) tb_error($sformatf("%s: the gates were never held after the step (cover)", name));
  sched_check_monitor(name);
  sched_check_ports(name);
  sched_check_counters(name);
endtask

task automatic test_sched_step_back();
  sched_step_run("step_back", -7000, 20000);
  if (u_gate_monitor.steps_backward == 0) tb_error("step_back: no backward step seen (cover)");
  check_end_counters();
endtask

task automatic test_sched_step_forward();
  sched_step_run("step_forward", 23000, 5000);
  if (u_gate_monitor.steps_forward == 0) tb_error("step_forward: no forward step seen (cover)");
  check_end_counters();
endtask

// Base times in the past on two ports, one on the lattice of T0
task automatic test_sched_base_past();
  bf_frame templates[$];
  longint change_at;
  watchdog_cycles = 600_000;
  // The worked example of the Interface document
  if (change_time(1_000_000, 250_000, 1_600_000) != 1_750_000) begin
    tb_error("change_time does not give the example of the Interface document");
  end
  sched_setup();
  load_frames("mixed.pcap", templates);
  sched_ports_used = 8'h30;
  for (int k = 0; k < 2; k++) begin
    bf_gate_list list = new;
    list.add(8'h0F, 1700);
    list.add(8'hF0, 1300);
    list.cycle_time = 3000;
    list.base_time = u_gate_monitor.phc_now / 2 - 1000 * k;
    sched_change(4 + k, list, change_at);
  end
  for (int i = 0; i < 120; i++) begin
    bf_frame frame = sched_frame(templates[i%templates.size()], 4 + i % 2, i % 2, 3'($urandom));
    frame.idle_before = frame.data.size();
    send(i % 2, frame);
  end
  sched_drain();
  sched_check_monitor("base_past");
  sched_check_ports("base_past");
  sched_check_counters("base_past");
  check_end_counters();
endtask

// Cycle time extension at its limit
task automatic sched_extension_run(string name, longint armed_port4, longint armed_port5);
  bf_frame templates[$];
  longint change_at[2];
  watchdog_cycles = 600_000;
  sched_setup();
  load_frames("mixed.pcap", templates);
  sched_ports_used = 8'h30;
  for (int k = 0; k < 2; k++) begin
    bf_gate_list list = new;
    list.add(8'h03, 2500);
    list.add(8'hFC, 1500);
    list.cycle_time = 4000;
    list.extension = 1000;
    list.base_time = u_gate_monitor.phc_now + 10000;
    sched_change(4 + k, list, change_at[k]);
    sched_wait_change(4 + k, change_at[k]);
  end
  for (int i = 0; i < 100; i++) begin
    bf_frame frame = sched_frame(templates[i%templates.size()], 4 + i % 2, i % 2, 3'($urandom));
    frame.idle_before = frame.data.size();
    send(i % 2, frame);
  end
  repeat (3000) @(posedge clk_core);
  for (int k = 0; k < 2; k++) begin
    bf_gate_list list = new;
    longint cycle_end = change_at[k] + ((u_gate_monitor.phc_now - change_at[k]) / 4000 + 6) * 4000;
    longint taken;
    list.add(8'h81, 1800);
    list.add(8'h7E, 1800);
    list.cycle_time = 3600;
    list.extension = k == 0 ? armed_port4 : armed_port5;
    list.base_time = cycle_end + 1000 + k;
    sched_change(4 + k, list, taken);
  end
  sched_drain();
  sched_check_monitor(name);
  sched_check_ports(name);
  sched_check_counters(name);
  if (u_gate_monitor.timeline[4].extended == 0) tb_error($sformatf("%s: port 4 ran no extended cycle (cover)", name));
  if (u_gate_monitor.timeline[5].extended != 0) tb_error($sformatf("%s: port 5 extended a cycle past its limit", name));
endtask

task automatic test_sched_extension();
  sched_extension_run("extension", 1000, 1000);
  check_end_counters();
endtask

// The armed lists carry 400 ns and 2,500 ns, so both ports would show the
// opposite outcome if the armed list's extension were taken
task automatic test_sched_extension_armed();
  sched_extension_run("extension_armed", 400, 2500);
  check_end_counters();
endtask

// CBS: two shaped classes between strict-priority traffic above and below
localparam int CbsSlopeHigh = 19_661;
localparam int CbsSlopeLow = 13_107;

task automatic test_sched_cbs();
  bf_frame templates[$];
  bf_frame long_frames[$];
  bit [31:0] value;
  real credit_low[NumClasses];
  real credit_high[NumClasses];
  real sampled_low[NumClasses];
  real sampled_high[NumClasses];
  watchdog_cycles = 1_200_000;
  sched_setup();
  load_frames("lengths.pcap", templates);
  load_frames("len1518.pcap", long_frames);
  sched_ports_used = 8'h10;

  // The 75 % limit on the sum of idle slopes
  reg_write(sched_reg(4, SchedIdleSlope + 4 * 6), CbsSlopeHigh);
  reg_write(sched_reg(4, SchedIdleSlope + 4 * 5), CbsSlopeLow);
  expect_refused(sched_reg(4, SchedIdleSlope + 4 * 4), SlopeLimit - CbsSlopeHigh - CbsSlopeLow + 1,
                 "idle slope sum above 75 %");
  reg_read(sched_reg(4, SchedIdleSlope + 4 * 4), value);
  check_count("idle slope after a refused write", int'(value), 0);
  reg_write(sched_reg(4, SchedIdleSlope + 4 * 4), SlopeLimit - CbsSlopeHigh - CbsSlopeLow);
  reg_write(sched_reg(4, SchedIdleSlope + 4 * 4), 0);
  sched_ports[4].cbs[6].enabled = 1;
  sched_ports[4].cbs[6].idle_slope = real'(CbsSlopeHigh) / SlopeFullRate * LineRateBps;
  sched_ports[4].cbs[5].enabled = 1;
  sched_ports[4].cbs[5].idle_slope = real'(CbsSlopeLow) / SlopeFullRate * LineRateBps;

  // Class 7 above at a tenth of the line, classes 6 and 5 and class 0
  // below from ports at line rate
  for (int i = 0; i < 60; i++) begin
    bf_frame frame;
    if (i % 4 == 0) begin
      frame = sched_frame(template_of_length(templates, 124), 4, 0, 3'd7);
      frame.idle_before = 9 * frame.data.size();
      send(0, frame);
    end
    send(1, sched_frame(template_of_length(templates, 256 + 4 * (i % 64)), 4, 1, 3'd6));
    send(2, sched_frame(template_of_length(templates, 400 + 2 * (i % 50)), 4, 2, 3'd5));
    send(3, sched_frame(long_frames[i%long_frames.size()], 4, 3, 3'd0));
  end

  // Credits read while the traffic runs
  foreach (sampled_low[c]) begin
    sampled_low[c]  = 0.0;
    sampled_high[c] = 0.0;
  end
  while (!send_queues_empty()) begin
    for (int c = 5; c <= 6; c++) begin
      real bits;
      reg_read(sched_reg(4, SchedCredit + 4 * c), value);
      bits = real'($signed(value)) / 65536.0;
      if (bits < sampled_low[c]) sampled_low[c] = bits;
      if (bits > sampled_high[c]) sampled_high[c] = bits;
    end
    repeat (37) @(posedge clk_core);
  end
  sched_drain();
  // Starts are compared only where no shaped class competes, because the
  // two runs cannot bound the credits.
  sched_check_ports("cbs", 0, 0);
  sched_check_counters("cbs");

  // Measured bandwidth and credit bounds of each shaped class
  for (int c = 5; c <= 6; c++) begin
    real first_ps = -1.0;
    real last_ps = 0.0;
    real bits = 0.0;
    real model_first_ps = -1.0;
    real model_last_ps = 0.0;
    real model_bits = 0.0;
    real slope = sched_ports[4].cbs[c].idle_slope;
    real tolerance_bits = slope * 0.2e-6 + 64.0;
    real measured;
    real predicted;
    int count = 0;
    foreach (sched_ports[4].items[k]) begin
      bf_sched_item item = sched_ports[4].items[k];
      if (item.traffic_class != c) continue;
      count++;
      // The last frame's bits end the interval, so they are not counted
      if (first_ps < 0.0 || item.seen_start_ps < first_ps) first_ps = item.seen_start_ps;
      if (item.seen_start_ps > last_ps) last_ps = item.seen_start_ps;
      bits += real'(item.length + PreambleBytes + GapBytes) * 8.0;
      if (model_first_ps < 0.0 || item.predicted_ps[0] < model_first_ps) model_first_ps = item.predicted_ps[0];
      if (item.predicted_ps[0] > model_last_ps) model_last_ps = item.predicted_ps[0];
      model_bits += real'(item.length + PreambleBytes + GapBytes) * 8.0;
    end
    measured = bits / ((last_ps - first_ps) * 1.0e-12);
    predicted = model_bits / ((model_last_ps - model_first_ps) * 1.0e-12);
    credit_low[c] = sched_ports[4].cbs[c].low_seen;
    credit_high[c] = sched_ports[4].cbs[c].high_seen;
    tb_note($sformatf(
            "cbs: class %0d, %0d frames, %.3f Gb/s measured, %.3f Gb/s in the model, idle slope %.3f Gb/s, credit read %.0f to %.0f bits, model %.0f to %.0f bits",
            c,
            count,
            measured / 1.0e9,
            predicted / 1.0e9,
            slope / 1.0e9,
            sampled_low[c],
            sampled_high[c],
            credit_low[c],
            credit_high[c]
            ));
    if (measured > predicted * 1.02 || measured < predicted * 0.98) begin
      tb_error($sformatf("cbs: class %0d sent %.3f Gb/s, the model %.3f Gb/s", c, measured / 1.0e9, predicted / 1.0e9));
    end
    if (measured > slope * 1.05) begin
      tb_error($sformatf("cbs: class %0d sent %.3f Gb/s above its idle slope", c, measured / 1.0e9));
    end
    if (sampled_low[c] < credit_low[c] - tolerance_bits || sampled_high[c] > credit_high[c] + tolerance_bits) begin
      tb_error($sformatf("cbs: class %0d credit read %.0f to %.0f bits, outside the model's %.0f to %.0f bits",
                         c, sampled_low[c], sampled_high[c], credit_low[c], credit_high[c]));
    end
    if (credit_high[c] <= 0.0) tb_error($sformatf("cbs: class %0d never built up credit while blocked (cover)", c));
  end

  // Credits of the shaped classes once idle, from the model's shaper
  for (int c = 5; c <= 6; c++) begin
    bf_cbs_class shaper = sched_ports[4].cbs[c];
    shaper.advance($realtime, 0, sched_ports[4].gates.open_at(c, $realtime));
    for (int waited = 0; waited < 1000 && shaper.credit < 0.0; waited++) begin
      repeat (64) @(posedge clk_core);
      shaper.advance($realtime, 0, sched_ports[4].gates.open_at(c, $realtime));
    end
    sched_credit_expected[4][c] = int'(shaper.credit * 65536.0);
  end
  check_end_counters();
endtask

// CQF on port 4 with classes 6 and 7: every frame leaves in the window of
// its steered class that follows its arrival
localparam longint CqfIntervalNs = 8000;
localparam real CqfBoundaryPs = 60_000.0;

function automatic int cqf_check(string name, int port, int class_a, int class_b);
  bf_port_sched port_model = sched_ports[port];
  int checked = 0;
  foreach (port_model.items[k]) begin
    bf_sched_item item = port_model.items[k];
    real arrival_ps = item.copy.ingress_start_ps;
    real from_ps;
    real to_ps;
    int steered;
    int index;
    if (item.traffic_class != class_a && item.traffic_class != class_b) continue;
    steered = port_model.gates.open_at(class_a, arrival_ps) ? class_b : class_a;
    item.traffic_class = steered;
    index = port_model.gates.index_at(arrival_ps);
    if (index >= 0 && (arrival_ps - port_model.gates.changes[index].at_ps < CqfBoundaryPs ||
        port_model.gates.next_after(arrival_ps) - arrival_ps < CqfBoundaryPs)) begin
      item.uncertain = 1;
      item.other_class = steered == class_a ? class_b : class_a;
      continue;
    end

    // The first window of the steered class after the arrival
    from_ps = port_model.gates.next_after(arrival_ps);
    for (int guard = 0; guard < 8 && !port_model.gates.open_at(steered, from_ps); guard++) begin
      from_ps = port_model.gates.next_after(from_ps);
    end
    port_model.gates.window_at(steered, from_ps, from_ps, to_ps);
    if (item.seen_start_ps - sched_latency.select_to_wire_ps[1] - sched_latency.slack_ps > to_ps ||
        item.seen_start_ps - sched_latency.select_to_wire_ps[0] + sched_latency.slack_ps < from_ps) begin
      tb_error($sformatf(
               "%s: CQF copy %0d arrived at %.1f ns, left at %.1f ns, outside the next window of class %0d (%.1f to %.1f ns)",
               name,
               item.copy.serial,
               arrival_ps / 1000.0,
               item.seen_start_ps / 1000.0,
               steered,
               from_ps / 1000.0,
               to_ps / 1000.0
               ));
    end
    checked++;
  end
  return checked;
endfunction

task automatic sched_cqf_run(string name, longint step_ns);
  bf_frame templates[$];
  bf_gate_list list = new;
  longint change_at;
  int checked;
  int steered_to[NumClasses];
  watchdog_cycles = 1_000_000;
  sched_setup();
  load_frames("mixed.pcap", templates);
  sched_ports_used = 8'h10;
  reg_write(sched_reg(4, SchedCqf), 32'h0000_0761);
  expect_refused(sched_reg(5, SchedCqf), 32'h0000_0661, "CQF with a equal to b");
  list.add(8'h40, CqfIntervalNs);
  list.add(8'h80, CqfIntervalNs);
  list.cycle_time = 2 * CqfIntervalNs;
  list.base_time = u_gate_monitor.phc_now + 10000;
  sched_change(4, list, change_at);
  sched_wait_change(4, change_at);

  // A few frames of priority 6 in every interval, from one port, because
  // between receive contexts the order within a class is free
  for (int i = 0; i < 100; i++) begin
    bf_frame frame = sched_frame(templates[i%templates.size()], 4, 0, 3'd6);
    if (frame.data.size() > 600) frame = sched_frame(templates[0], 4, 0, 3'd6);
    frame.idle_before = 500 + $urandom_range(1000);
    send(0, frame);
  end
  if (step_ns != 0) begin
    repeat (12000) @(posedge clk_core);
    while ((u_gate_monitor.phc_now - list.base_time) % list.cycle_time < CqfIntervalNs / 2) @(posedge clk_core);
    sched_step(step_ns);
  end
  sched_drain();
  sched_check_monitor(name);
  sched_collect(4);
  checked = cqf_check(name, 4, 6, 7);
  foreach (steered_to[c]) steered_to[c] = 0;
  foreach (sched_ports[4].items[k]) steered_to[sched_ports[4].items[k].traffic_class]++;
  tb_note($sformatf("%s: %0d CQF frames checked, %0d in class 6, %0d in class 7", name, checked,
                    steered_to[6], steered_to[7]));
  if (steered_to[6] == 0 || steered_to[7] == 0) tb_error($sformatf("%s: frames were not steered to both classes (cover)", name));
  if (checked < 60) tb_error($sformatf("%s: only %0d CQF frames away from a boundary", name, checked));
  sched_check_ports(name);
  sched_check_counters(name);
endtask

task automatic test_sched_cqf();
  sched_cqf_run("cqf", 0);
  check_end_counters();
endtask

// Design review case 5: a backward PHC step with CQF. Steering follows the
// receive tick, so frames received before the step keep their queue.
task automatic test_sched_dr_step_cqf();
  sched_cqf_run("dr_step_cqf", -5000);
  if (u_gate_monitor.steps_backward == 0) tb_error("dr_step_cqf: no backward step seen (cover)");
  check_end_counters();
endtask

// Design review case 7: a gate held closed while 64-byte cut-through frames
// fill class 0 of port 1. Admission must charge each the one cell it uses.
localparam int GateTrimClassMax = 100;

task automatic test_sched_dr_gate_trim();
  bf_frame short_frames[$];
  bf_gate_list closed = new;
  bf_gate_list open = new;
  longint change_at;
  bit [31:0] class_used;
  longint unsigned refused;
  int burst = 160;
  int delivered;
  watchdog_cycles = 1_000_000;
  sched_setup(1, 8'b0000_0011);
  load_frames("len64.pcap", short_frames);
  sched_ports_used = 8'h02;
  reg_write(qm_address(RegQmClassMin, 1), 0);
  reg_write(qm_address(RegQmClassMax, 1), GateTrimClassMax);

  closed.add(8'hFE, 1000);
  closed.cycle_time = 1000;
  closed.base_time = u_gate_monitor.phc_now + 5000;
  sched_change(1, closed, change_at);
  sched_wait_change(1, change_at);

  // Copies of the burst are admitted or refused by admission alone
  optional_start_ps = $realtime;
  optional_end_ps = 1.0e15;
  for (int i = 0; i < burst; i++) send(0, sched_frame(short_frames[i%short_frames.size()], 1, 0, 3'd0));
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (300) @(posedge clk_core);
  optional_end_ps = $realtime;
  reg_read(qm_address(RegQmClassUsed, 1, 0), class_used);
  check_count("copies sent through a closed gate", xgmii_received_count[1] - NumPorts + 1, 0);

  open.add(8'hFF, 1000);
  open.cycle_time = 1000;
  open.base_time = u_gate_monitor.phc_now + 5000;
  sched_change(1, open, change_at);
  sched_wait_change(1, change_at);
  wait_egress_quiet(5_000_000.0);
  scoreboard.finish();
  delivered = delivered_from(0, 1);
  read_counter(CounterDropAdmission, 1, refused);
  tb_note($sformatf("dr_gate_trim: QM_CLASS_USED %0d while closed, %0d of %0d delivered, %0d refused",
                    class_used, delivered - 1, burst, refused));
  check_count("QM_CLASS_USED of class 0 at port 1 behind the closed gate", int'(class_used), GateTrimClassMax);
  // One frame to port 1 came from learning before the burst
  check_count("64-byte frames admitted under the class maximum", delivered - 1, GateTrimClassMax);
  check_count("CNT_DROP_ADMISSION of port 1", int'(refused), burst - GateTrimClassMax);
  sched_check_monitor("dr_gate_trim");
  // The burst leaves back to back from the change, in the cycles where the
  // horizon is not known yet, so no start is compared here
  sched_check_ports("dr_gate_trim", 0, 0);
  sched_check_counters("dr_gate_trim", 9'h002);
  counter_not_predicted(CounterDropAdmission, 1, "the test compares it with the burst less the class maximum");
  check_end_counters();
endtask

// Strict priority with every gate open
task automatic test_sched_priority();
  bf_frame templates[$];
  watchdog_cycles = 600_000;
  sched_setup();
  load_frames("mixed.pcap", templates);
  sched_ports_used = 8'h10;
  for (int i = 0; i < 120; i++) begin
    int ingress = i % 2;
    bf_frame frame = sched_frame(templates[i%templates.size()], 4, ingress, 3'(i * 5 / 2));
    frame.idle_before = frame.data.size() * 3 / 2;
    send(ingress, frame);
  end
  sched_drain();
  sched_check_ports("priority");
  sched_check_counters("priority");
  check_end_counters();
endtask

// Start decisions at gate windows and overrun counters

localparam bit [19:0] RegIncFrac = 20'h2_0020;
localparam bit [19:0] RegIncNs = 20'h2_0024;

// Openings and closings of one class after the list change
function automatic void class_windows(int port, int traffic_class, real after_ps, ref real opens[$],
                                      ref real closes[$]);
  bf_gate_record record = u_gate_monitor.record[port];
  bit open = 1;
  bit first = 1;
  opens.delete();
  closes.delete();
  foreach (record.changes[k]) begin
    bit now_open = record.changes[k].states[traffic_class];
    if (record.changes[k].at_ps < after_ps) continue;
    // A gate open at the list change opens a window there
    if (first) open = 0;
    first = 0;
    if (now_open && !open) opens.push_back(record.changes[k].at_ps);
    if (!now_open && open && opens.size() != 0) closes.push_back(record.changes[k].at_ps);
    open = now_open;
  end
  if (closes.size() < opens.size()) void'(opens.pop_back());
endfunction

// Start decisions of one class's heads at a series of windows
task automatic predict_windows(string name, bf_sched_item items[$], real opens[$], real closes[$],
                               longint lengths_ns[$], real increment_ns, bit preemptable,
                               int add_frag_size, int max_frame, ref int window_of[$],
                               ref bit overrun_of[$], output int overruns);
  int head = 0;
  real delay_ns = real'(sched_latency.select_delay_cycles) * increment_ns;
  overruns = 0;
  window_of.delete();
  overrun_of.delete();
  foreach (items[k]) begin
    window_of.push_back(-1);
    overrun_of.push_back(0);
  end
  for (int w = 0; w < opens.size() && head < items.size(); w++) begin
    bf_sched_item item = items[head];
    real length_ns = real'(lengths_ns[w % lengths_ns.size()]);
    real ready_early = (item.copy.cut_through ? item.copy.ingress_start_ps : item.copy.ingress_end_ps) +
        sched_latency.end_to_ready_ps[0];
    real ready_late = (item.copy.cut_through ? item.copy.ingress_start_ps : item.copy.ingress_end_ps) +
        sched_latency.end_to_ready_ps[1];
    int options[$];
    bit all = 1;
    bit none = 1;
    bit overrun_all = 1;
    bit overrun_none = 1;
    if (ready_early > closes[w]) continue;
    if (ready_late > opens[w]) begin
      tb_error($sformatf("%s: copy %0d may become ready inside window %0d, so the test leaves it open",
                         name, item.copy.serial, w));
      return;
    end
    if (!item.copy.cut_through || item.copy.ingress_end_ps + sched_latency.end_to_ready_ps[1] < opens[w]) begin
      options.push_back(guard_band_bytes(item.length, 1, preemptable, add_frag_size, max_frame));
    end
    if (item.copy.cut_through && item.copy.ingress_end_ps > opens[w] - real'(sched_latency.select_delay_cycles) * CorePeriodPs) begin
      options.push_back(guard_band_bytes(item.length, 0, preemptable, add_frag_size, max_frame));
    end
    if (options.size() == 0) begin
      tb_error($sformatf("%s: copy %0d ends too close to window %0d to know its length", name,
                         item.copy.serial, w));
      return;
    end
    foreach (options[o]) begin
      if (!guard_fits(options[o], delay_ns, length_ns)) all = 0;
      if (guard_fits(options[o], 0.0, length_ns)) none = 0;
      for (int k = -1; k <= sched_latency.select_delay_cycles + 1; k++) begin
        if (overrun_at(options[o], real'(k) * increment_ns, length_ns, increment_ns)) overrun_none = 0;
        else overrun_all = 0;
      end
    end
    if (none) continue;
    if (!all || !(overrun_all || overrun_none)) begin
      tb_error($sformatf("%s: window %0d of %0d ns does not decide copy %0d (%0d bytes)", name, w,
                         lengths_ns[w % lengths_ns.size()], item.copy.serial, item.length));
      return;
    end
    window_of[head] = w;
    overrun_of[head] = overrun_all;
    if (overrun_all) overruns++;
    // Second head, two cycles after this selection at the earliest
    if (head + 1 < items.size()) begin
      int next_bytes = guard_band_bytes(items[head+1].length, 1, preemptable, add_frag_size, max_frame);
      int wire_bytes = item.length + 20;
      for (int d = 2; d <= wire_bytes / 4 + 2; d++) begin
        int backlog = wire_bytes - 4 * (d - 1);
        if (backlog < 0) backlog = 0;
        if (guard_fits(backlog + next_bytes, real'(d) * increment_ns, length_ns)) begin
          tb_error($sformatf("%s: window %0d could take a second frame (copy %0d), which the test does not decide",
                             name, w, items[head+1].copy.serial));
          break;
        end
      end
    end
    head++;
  end
endtask

// Predicted starts against the capture
function automatic int check_window_starts(string name, int port, bf_sched_item items[$],
                                           real opens[$], int window_of[$], bit use_hold,
                                           real extra_ps = 0.0);
  int compared = 0;
  real falls[$] = u_gate_monitor.hold_fall_ps[port];
  foreach (items[k]) begin
    bf_sched_item item = items[k];
    int w = window_of[k];
    real low;
    real high;
    bit ok;
    if (w < 0) begin
      tb_error($sformatf("%s: port %0d copy %0d (%0d bytes) started at %.1f ns, but the model gives it no window",
                         name, port, item.copy.serial, item.length, item.seen_start_ps / 1000.0));
      continue;
    end
    low = opens[w] + sched_latency.select_to_wire_ps[0] - sched_latency.slack_ps;
    high = opens[w] + sched_latency.select_to_wire_ps[1] +
        real'(sched_latency.select_delay_cycles) * CorePeriodPs + sched_latency.slack_ps + extra_ps;
    ok = item.seen_start_ps >= low && item.seen_start_ps <= high;
    if (!ok && use_hold) begin
      foreach (falls[f]) begin
        if (falls[f] < opens[w]) continue;
        ok = item.seen_start_ps >= falls[f] - sched_latency.slack_ps &&
            item.seen_start_ps <= falls[f] + sched_latency.hold_to_cut_ps[1] +
            sched_latency.select_to_wire_ps[1] + sched_latency.slack_ps + extra_ps;
        break;
      end
    end
    compared++;
    if (!ok) begin
      tb_error($sformatf("%s: port %0d copy %0d (%0d bytes) started at %.1f ns, the model selects it in the window from %.1f ns (start %.1f to %.1f ns)",
                         name, port, item.copy.serial, item.length, item.seen_start_ps / 1000.0,
                         opens[w] / 1000.0, low / 1000.0, high / 1000.0));
    end
  end
  return compared;
endfunction

// Simulation time at which the PHC reaches a value, at the present rate
function automatic real phc_to_ps(longint phc, real increment_ns);
  return $realtime + real'(phc - u_gate_monitor.phc_now) * CorePeriodPs / increment_ns;
endfunction

// Overrun with a fast PHC
// At 3.5 ns the PHC gains 9.4 % on the 4 bytes a cycle that the guard band
// takes off, so a 1,500-byte frame needs 1,320 ns of PHC time.
localparam longint TrimGapNs = 4000;
localparam int TrimFrames = 6;

task automatic test_sched_overrun_trim();
  bf_frame templates[$];
  bf_frame template = null;
  bf_gate_list list = new;
  longint change_at;
  longint lengths_ns[$] = '{1150, 1266, 1420, 1300};
  longint used = 0;
  real opens[$];
  real closes[$];
  int window_of[$];
  bit overrun_of[$];
  int overruns;
  int compared;
  bf_sched_item items[$];
  int before_list = 0;
  watchdog_cycles = 3_000_000;
  sched_setup();
  load_frames("lengths.pcap", templates);
  foreach (templates[i]) begin
    if (templates[i].data.size() >= 1496 && templates[i].data.size() <= 1504 && templates[i].has_tag()) begin
      template = templates[i];
      break;
    end
  end
  if (template == null) begin
    tb_error("sched_overrun_trim: no tagged template of about 1,500 bytes");
    return;
  end

  // PHC at 3.5 ns a cycle
  reg_write(RegIncFrac, 32'h8000_0000);
  reg_write(RegIncNs, 32'd3);
  repeat (100) @(posedge clk_core);

  foreach (lengths_ns[w]) begin
    list.add(8'hDF, TrimGapNs);
    list.add(8'hFF, lengths_ns[w]);
    used += TrimGapNs + lengths_ns[w];
  end
  list.add(8'hDF, TrimGapNs);
  list.cycle_time = used + TrimGapNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(4, list, change_at);
  sched_wait_change(4, change_at);
  for (int i = 0; i < TrimFrames; i++) send(0, frame_with_pcp(template, station(4), station(0, 50 + i), 3'd5));
  wait_sent_and_received();
  while (u_gate_monitor.phc_now < change_at + 2 * list.cycle_time + TrimGapNs) @(posedge clk_core);
  wait_egress_quiet(1_000_000.0);

  // Copies that left before the list began (the learning frames) are in no
  // window of the list
  sched_collect(4);
  foreach (sched_ports[4].items[k]) begin
    if (sched_ports[4].items[k].seen_start_ps < u_gate_monitor.record[4].change_ps[0]) before_list++;
    else items.push_back(sched_ports[4].items[k]);
  end
  items.sort() with (item.copy.ingress_start_ps);
  class_windows(4, 5, u_gate_monitor.record[4].change_ps[0], opens, closes);
  foreach (opens[w]) begin
    real shown_ns = (closes[w] - opens[w]) / CorePeriodPs * 3.5;
    if (shown_ns < real'(lengths_ns[w % lengths_ns.size()]) - 4.0 ||
        shown_ns > real'(lengths_ns[w % lengths_ns.size()]) + 4.0) begin
      tb_error($sformatf("sched_overrun_trim: window %0d lasts %.1f ns of PHC, the list gives %0d ns", w, shown_ns,
                         lengths_ns[w % lengths_ns.size()]));
    end
  end
  // The expected overruns are the model's: the guard band and the overrun
  // rule applied to the windows of the list
  predict_windows("sched_overrun_trim", items, opens, closes, lengths_ns, 3.5, 0, 0, 1522, window_of, overrun_of,
                  overruns);
  compared = check_window_starts("sched_overrun_trim", 4, items, opens, window_of, 0);
  for (int c = 0; c < NumClasses; c++) begin
    bit [31:0] count;
    reg_read(sched_reg(4, SchedOverrun + 4 * c), count);
    check_count($sformatf("sched_overrun_trim: SCHED_OVERRUN of port 4 class %0d", c), int'(count),
                c == 5 ? overruns : 0);
  end
  tb_note($sformatf("sched_overrun_trim: %0d starts compared, %0d overruns expected, %0d copies before the list",
                    compared, overruns, before_list));
  check_count("sched_overrun_trim: starts compared", compared, TrimFrames);
  if (overruns == 0) tb_error("sched_overrun_trim: cover: the model expects no overrun");
  sched_check_monitor("sched_overrun_trim");
  sched_check_counters("sched_overrun_trim");
  sched_overrun_expected[4][5] = overruns;
  check_end_counters();
endtask

// Scheduled class 5 behind cut-through frames of class 0 on port 4. Each
// cycle sends a burst of short class 0 frames early in the closed part and
// one more class 0 frame 700 ns before the class 5 window. That copy is
// selected before its frame has ended, so it counts as a maximum frame in B
// until the end gives its length. A class 5 frame of 688 bytes then fits
// its 1,000 ns window at the opening only if the count was corrected. Class
// 0 starts are not compared, because the model's ready bound is that of a
// complete frame.
localparam int GuardCtEgress = 4;
localparam int GuardCtIngress = 0;
localparam int GuardCtSource = 1;
localparam int GuardCtClass = 5;
localparam longint GuardCtClosedNs = 4000;
localparam longint GuardCtWindowNs = 1000;
localparam int GuardCtCycles = 8;
localparam int GuardCtBurst = 4;
localparam longint GuardCtBurstNs = 3500;
localparam longint GuardCtLastNs = 700;
localparam longint GuardCtScheduledNs = 2500;
localparam int GuardCtLength = 688;

task automatic test_sched_guard_ct();
  bf_gate_list list = new;
  longint change_at;
  int marker = 0;
  int cut_through = 0;
  int unknown_at_select = 0;
  watchdog_cycles = 1_500_000;
  sched_setup(1, 8'b0001_0001);
  sched_ports_used = 8'h10;
  sched_ports[GuardCtEgress].compare_classes = 8'(1) << GuardCtClass;

  list.add(8'hDF, GuardCtClosedNs);
  list.add(8'hFF, GuardCtWindowNs);
  list.cycle_time = GuardCtClosedNs + GuardCtWindowNs;
  list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(GuardCtEgress, list, change_at);

  // Per cycle: the burst, the late class 0 frame, the scheduled frame
  for (int c = 1; c <= GuardCtCycles; c++) begin
    longint opening = change_at + c * list.cycle_time + GuardCtClosedNs;
    for (int i = 0; i < GuardCtBurst; i++) begin
      bf_frame frame = build_frame(station(GuardCtEgress), station(GuardCtIngress),
                                   64 + $urandom_range(136), 100, 3'd0, 16'h8100, marker++);
      if (i == 0) send_at(GuardCtIngress, frame, phc_to_ps(opening - GuardCtBurstNs, 3.2));
      else send(GuardCtIngress, frame);
    end
    send_at(GuardCtIngress, build_frame(station(GuardCtEgress), station(GuardCtIngress),
                                        160 + $urandom_range(40), 100, 3'd0, 16'h8100, marker++),
            phc_to_ps(opening - GuardCtLastNs, 3.2));
    send_at(GuardCtSource, build_frame(station(GuardCtEgress), station(GuardCtSource), GuardCtLength,
                                       100, 3'(GuardCtClass), 16'h8100, marker++),
            phc_to_ps(opening - GuardCtScheduledNs, 3.2));
  end
  sched_wait_change(GuardCtEgress, change_at);
  wait_sent_and_received();
  sched_drain();

  sched_check_monitor("guard_ct");
  sched_collect(GuardCtEgress);
  sched_check_ports("guard_ct");
  foreach (sched_ports[GuardCtEgress].items[k]) begin
    bf_sched_item item = sched_ports[GuardCtEgress].items[k];
    if (item.traffic_class != 0 || !item.copy.cut_through) continue;
    cut_through++;
    if (!item.known_at[0] || !item.known_at[1]) unknown_at_select++;
  end
  tb_note($sformatf("guard_ct: %0d class 0 copies cut through, %0d selected without length in a model run, %0d class 5 starts compared",
                    cut_through, unknown_at_select, sched_ports[GuardCtEgress].checked));
  if (cut_through == 0) tb_error("guard_ct: cover: no class 0 copy cut through");
  if (unknown_at_select == 0) tb_error("guard_ct: cover: the model selected no copy without its length");
  check_count("guard_ct: class 5 starts compared with the model", sched_ports[GuardCtEgress].checked,
              GuardCtCycles);
  sched_check_counters("guard_ct");
  check_end_counters();
endtask

// Two drivers program the lists of ports 5 and 6 at once. Every entry is
// written word by word in turn with the other port's words in between,
// then both lists run under traffic against the gate monitor and are read
// back.
localparam int StagingEntries[2] = '{12, 9};
localparam int StagingPortBase = 5;
localparam int StagingLoad = 25;

int staging_turn;
bit staging_done[2];

task automatic sched_write_params(int port, bf_gate_list list);
  reg_write(sched_reg(port, SchedAdminBase), list.base_time[31:0]);
  reg_write(sched_reg(port, SchedAdminBase + 4), list.base_time[63:32]);
  reg_write(sched_reg(port, SchedAdminCycle), 32'(list.cycle_time));
  reg_write(sched_reg(port, SchedAdminExtension), 32'(list.extension));
  reg_write(sched_reg(port, SchedAdminLength), 32'(list.states.size()));
endtask

task automatic staging_driver(int side, bf_gate_list list);
  int port = StagingPortBase + side;
  foreach (list.states[e]) begin
    bit [19:0] address = RegSchedLists + 20'('h1000 * port + 8 * e);
    for (int word = 0; word < 2; word++) begin
      wait (staging_turn == side || staging_done[1-side]);
      if (word == 0) reg_write(address, {22'd0, list.operations[e], list.states[e]});
      else reg_write(address + 20'd4, 32'(list.intervals[e]));
      staging_turn = 1 - side;
    end
  end
  staging_done[side] = 1;
  sched_write_params(port, list);
endtask

// Entries of one list of a port against what was written
task automatic staging_read_back(string what, int port, bf_gate_list list, bit operational);
  for (int e = 0; e < list.states.size(); e++) begin
    bit [19:0] address = RegSchedLists + 20'('h1000 * port + 8 * e + (operational ? 'h800 : 0));
    bit [31:0] first;
    bit [31:0] second;
    reg_read(address, first);
    reg_read(address + 20'd4, second);
    if (first[9:0] != {list.operations[e], list.states[e]} || second != 32'(list.intervals[e])) begin
      tb_error($sformatf("list_staging: %s list of port %0d entry %0d reads %03h %0d ns, written %03h %0d ns",
                         what, port, e, first[9:0], second, {list.operations[e], list.states[e]},
                         list.intervals[e]));
    end
  end
endtask

task automatic test_sched_list_staging();
  bf_frame templates[$];
  bf_gate_list lists[2];
  longint change_at[2];
  watchdog_cycles = 1_500_000;
  sched_setup();
  load_frames("lengths.pcap", templates);
  sched_ports_used = 8'h60;

  foreach (lists[side]) begin
    lists[side] = random_list(StagingEntries[side], 900, 2000);
    lists[side].base_time = u_gate_monitor.phc_now + 40000;
  end

  // Both drivers, one word each in turn
  staging_turn = 0;
  staging_done = '{0, 0};
  fork
    staging_driver(0, lists[0]);
    staging_driver(1, lists[1]);
  join
  foreach (lists[side]) staging_read_back("administrative", StagingPortBase + side, lists[side], 0);
  foreach (lists[side]) sched_arm(StagingPortBase + side, lists[side], change_at[side]);

  // Traffic of every class through both lists
  for (int side = 0; side < 2; side++) uc3_traffic(1 + side, StagingPortBase + side, StagingLoad, templates);
  foreach (lists[side]) sched_wait_change(StagingPortBase + side, change_at[side]);
  foreach (lists[side]) staging_read_back("operational", StagingPortBase + side, lists[side], 1);
  sched_drain();

  sched_check_monitor("list_staging");
  if (u_gate_monitor.changes_at_list_change < 2) tb_error("list_staging: the monitor saw fewer than two list changes");
  sched_check_ports("list_staging");
  sched_check_counters("list_staging");
  check_end_counters();
endtask

`BF_TEST(sched_priority)
`BF_TEST(sched_uc3_gates)
`BF_TEST(sched_change_in_guard)
`BF_TEST(sched_step_back)
`BF_TEST(sched_step_forward)
`BF_TEST(sched_base_past)
`BF_TEST(sched_extension)
`BF_TEST(sched_extension_armed)
`BF_TEST(sched_cbs)
`BF_TEST(sched_cqf)
`BF_TEST(sched_dr_step_cqf)
`BF_TEST(sched_dr_gate_trim)
`BF_TEST(sched_overrun_trim)
`BF_TEST(sched_guard_ct)
`BF_TEST(sched_list_staging)

// CQF edges. Classes 6 (a) and 7 (b) of port 4 open in alternate windows
// of 2 us, and a 100-byte frame of priority 6 from port 0 starts near every
// opening and every closing of gate a, from 40 ns before to 40 ns after it.
// A frame may be steered by the state of gate a in the cycle before or
// after the one of its start character, so a frame with a change of gate
// a in that span may take either class. Each must leave in the window of
// its class that follows its arrival.
localparam longint CqfEdgeWindowNs = 2000;
localparam int CqfEdgePort = 4;
localparam int CqfEdgeA = 6;
localparam int CqfEdgeB = 7;
localparam real CqfEdgeSweepPs = 40_000.0;
localparam real CqfEdgeStepPs = 2_000.0;
localparam real CqfEdgeReleaseLeadPs = 1.5 * XgmiiPeriodPs;
localparam real CqfEdgeBeforePs = 2 * CorePeriodPs + 1_000.0;
localparam real CqfEdgeAfterPs = CorePeriodPs + 1_000.0;

// Window of the class that a frame is steered to when gate a is judged at
// the given time: the next window of that class after it
function automatic void cqf_edge_window(bf_gate_record gates, real judged_ps, output int steered,
                                        output real from_ps, output real to_ps);
  steered = gates.open_at(CqfEdgeA, judged_ps) ? CqfEdgeB : CqfEdgeA;
  from_ps = gates.next_after(judged_ps);
  for (int guard = 0; guard < 8 && !gates.open_at(steered, from_ps); guard++) from_ps = gates.next_after(from_ps);
  gates.window_at(steered, from_ps, from_ps, to_ps);
endfunction

task automatic test_sched_cqf_edge();
  bf_gate_list list = new;
  longint change_at;
  longint first_ns;
  int steps = int'(2.0 * CqfEdgeSweepPs / CqfEdgeStepPs) + 1;
  int marker = 0;
  int wrong = 0;
  int undecided = 0;
  int decided_to[2];
  int checked = 0;
  watchdog_cycles = 1_000_000;
  sched_setup();
  sched_ports_used = 8'(1) << CqfEdgePort;
  reg_write(sched_reg(CqfEdgePort, SchedCqf), {21'd0, 3'(CqfEdgeB), 1'b0, 3'(CqfEdgeA), 4'h1});
  list.add(8'(1) << CqfEdgeA, CqfEdgeWindowNs);
  list.add(8'(1) << CqfEdgeB, CqfEdgeWindowNs);
  list.cycle_time = 2 * CqfEdgeWindowNs;
  list.base_time = u_gate_monitor.phc_now + 10000;
  sched_change(CqfEdgePort, list, change_at);
  sched_wait_change(CqfEdgePort, change_at);

  // Gate a opens at the cycle start and closes after one window
  first_ns = change_at + (((u_gate_monitor.phc_now - change_at) / list.cycle_time) + 2) * list.cycle_time;
  for (int k = 0; k < steps; k++) begin
    real offset_ps = -CqfEdgeSweepPs + real'(k) * CqfEdgeStepPs;
    for (int half = 0; half < 2; half++) begin
      longint edge_ns = first_ns + longint'(2 * k + half) * CqfEdgeWindowNs;
      send_at(0, build_frame(station(CqfEdgePort), station(0), 100, 100, 3'(CqfEdgeA), 16'h8100, marker),
              phc_to_ps(edge_ns, 3.2) + offset_ps - CqfEdgeReleaseLeadPs);
      marker++;
    end
  end
  sched_drain();
  sched_check_monitor("cqf_edge");
  sched_collect(CqfEdgePort);

  foreach (sched_ports[CqfEdgePort].items[i]) begin
    bf_sched_item item = sched_ports[CqfEdgePort].items[i];
    bf_gate_record gates = sched_ports[CqfEdgePort].gates;
    real start_ps = item.copy.ingress_start_ps;
    real edge_ps = start_ps - real'(item.copy.original.start_lane) * ByteTimePs;
    real judged_ps[2];
    int steered[2];
    real from_ps[2];
    real to_ps[2];
    real selected_late;
    real selected_early;
    bit fits = 0;
    real nearest;
    string side;
    string change;
    if (item.traffic_class != CqfEdgeA && item.traffic_class != CqfEdgeB) continue;
    checked++;
    judged_ps[0] = edge_ps - CqfEdgeBeforePs;
    judged_ps[1] = start_ps + CqfEdgeAfterPs;
    foreach (judged_ps[j]) cqf_edge_window(gates, judged_ps[j], steered[j], from_ps[j], to_ps[j]);
    selected_late = item.seen_start_ps - sched_latency.select_to_wire_ps[0] + sched_latency.slack_ps;
    selected_early = item.seen_start_ps - sched_latency.select_to_wire_ps[1] - sched_latency.slack_ps;
    foreach (judged_ps[j]) fits |= selected_late >= from_ps[j] && selected_early <= to_ps[j];
    if (steered[0] != steered[1]) undecided++;
    else decided_to[steered[0] == CqfEdgeB]++;
    nearest = gates.changes[gates.index_at(start_ps + CqfEdgeSweepPs + 8_000.0)].at_ps;
    if (!fits) begin
      wrong++;
      side = start_ps > nearest ? "after" : "before";
      change = gates.open_at(CqfEdgeA, nearest) ? "opened" : "closed";
      tb_error($sformatf("cqf_edge: frame with its start character %.1f ns %s gate a %s left at %.1f ns, outside the next window of class %0d (%.1f to %.1f ns)%s",
                         (start_ps > nearest ? start_ps - nearest : nearest - start_ps) / 1000.0, side, change,
                         item.seen_start_ps / 1000.0,
                         steered[0], from_ps[0] / 1000.0, to_ps[0] / 1000.0,
                         steered[0] == steered[1] ? "" : $sformatf(" or of class %0d (%.1f to %.1f ns)", steered[1],
                                                                   from_ps[1] / 1000.0, to_ps[1] / 1000.0)));
    end
  end
  tb_note($sformatf("cqf_edge: %0d frames, %0d undecided, %0d decided for class a and %0d for class b, %0d outside their window",
                    checked, undecided, decided_to[0], decided_to[1], wrong));
  check_count("cqf_edge: CQF frames that left port 4", checked, marker);
  if (decided_to[0] == 0 || decided_to[1] == 0) tb_error("cqf_edge: cover: no frame decided for one of the two classes");
  sched_check_counters("cqf_edge");
  check_end_counters();
endtask

// SCHED_GATE_STATUS read back to back under a list of three entries.
// Every read must show an entry and the gate states of that entry. The
// entry must also be one in force during the read or up to 64 ns before
// it, because the documents give the register no read latency.
localparam int SchedGateStatus = 'h4C;
localparam int StatusPort = 3;
localparam int StatusReads = 400;
localparam longint StatusLagNs = 64;

function automatic int list_entry_at(bf_gate_list list, longint change_at, longint phc);
  longint offset = (phc - change_at) % list.cycle_time;
  for (int e = 0; e < list.intervals.size(); e++) begin
    if (offset < list.intervals[e]) return e;
    offset -= list.intervals[e];
  end
  return list.intervals.size() - 1;
endfunction

task automatic test_sched_gate_status();
  bf_gate_list list = new;
  longint change_at;
  int seen[3];
  int mixed = 0;
  int stale = 0;
  watchdog_cycles = 400_000;
  sched_setup();
  list.add(8'h0F, 200);
  list.add(8'hF0, 232);
  list.add(8'h3C, 264);
  list.cycle_time = 696;
  list.base_time = u_gate_monitor.phc_now + 20000;
  sched_change(StatusPort, list, change_at);
  sched_wait_change(StatusPort, change_at);

  for (int i = 0; i < StatusReads; i++) begin
    bit [31:0] value;
    longint phc_before = u_gate_monitor.phc_now;
    longint phc_after;
    int entry;
    int entry_before;
    int entry_after;
    reg_read(sched_reg(StatusPort, SchedGateStatus), value);
    phc_after = u_gate_monitor.phc_now;
    entry = int'(value[23:16]);
    entry_before = list_entry_at(list, change_at, phc_before - StatusLagNs);
    entry_after = list_entry_at(list, change_at, phc_after);
    if (entry >= list.states.size() || value[7:0] != list.states[entry] || value[8] != 0 || value[31:24] != 0 ||
        value[15:9] != 0) begin
      mixed++;
      if (mixed <= 5) begin
        tb_error($sformatf("sched_gate_status: read %0d gives %06h, entry %0d with gate states %02h and hold %0b, the list gives states %02h and hold 0 for entry %0d",
                           i, value, entry, value[7:0], value[8], entry < list.states.size() ? list.states[entry] : 8'h00,
                           entry));
      end
      continue;
    end
    seen[entry]++;
    if (entry != entry_before && entry != entry_after) begin
      stale++;
      if (stale <= 5) begin
        tb_error($sformatf("sched_gate_status: read %0d from PHC %0d to %0d ns shows entry %0d, the list shows %0d then %0d",
                           i, phc_before, phc_after, entry, entry_before, entry_after));
      end
    end
  end
  tb_note($sformatf("sched_gate_status: %0d reads, entries 0, 1 and 2 seen %0d, %0d and %0d times, %0d with states of another entry, %0d with an entry not in force",
                    StatusReads, seen[0], seen[1], seen[2], mixed, stale));
  foreach (seen[e]) if (seen[e] == 0) tb_error($sformatf("sched_gate_status: cover: entry %0d never read", e));
  sched_check_monitor("sched_gate_status");
  check_end_counters();
endtask

`BF_TEST(sched_cqf_edge)
`BF_TEST(sched_gate_status)
