// Capture mapping and two-step queues of bf_time
module tb_time_map;
  // Output arguments of the register tasks and the unit's unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  import bf_pkg::*;
  import tb_time_model_pkg::*;

  localparam string TestName = "time_map";
  localparam int WatchdogCycles = 1500000;
  localparam int RandomCycles = 60000;
  localparam real TargetNs = 3.2;
  // The MAC samples the tick this many core cycles before the defining edge
  localparam longint RxSampleCycles = 4;
  localparam longint TxSampleCycles = 8;
  localparam longint HistoryAge = 1020;
  // Commands the log holds, and quarter-tick capture delays after reset
  localparam int LogHeld = 4;
  localparam int RxDelayQuarters = 18;
  localparam int TxDelayQuarters = 34;
  // Port 2 overflows while port 5 still has room
  localparam port_t OverflowPorts[9] = '{3'd2, 3'd5, 3'd2, 3'd2, 3'd5, 3'd2, 3'd2, 3'd5, 3'd2};
  localparam int TxtsDepth = 4;

  `include "bf_unit_tb.svh"
  `include "bf_time_tb.svh"

  // Expected results
  typedef struct {
    bit clamped;
    bit lane_window_step;
    longint unsigned phc_cycle;
    real fraction;
    real offset_ns;
    port_t port;
    logic [15:0] tag;
    // Checked against the reference model of dv/model
    bit reference;
    bit dropped;
    bit lane4;
    longint position_tick;
    int position_quarter;
    longint anchor_tick;
    longint request_tick;
    int latency_ns;
  } expect_t;

  expect_t rx_expect[longint unsigned];
  expect_t tx_expect[longint unsigned];
  expect_t txts_expect[$];
  int rx_count;
  int lane_window_skips;
  int tx_count;
  int rx_clamped_count;
  int tx_clamped_count;
  int txts_count;
  int txts_dropped;
  int txts_held[NumPorts];
  int txts_port_drops[NumPorts];
  int txts_drops_beside_take;
  real worst_error;
  real worst_random_error;
  real worst_clamped_error;
  real worst_long_error;
  real worst_long_rounding;
  int long_count;
  int long_ideal_count;
  int long_dropped_count;
  longint longest_age;
  int shift_requests;
  bf_ref_time_pkg::bf_ref_phc reference;
  int reference_commands;
  logic signed [31:0] rx_latency[NumPorts];
  logic signed [31:0] tx_latency[NumPorts];
  bit txts_random_ready;
  int txts_ready_percent;
  port_t tx_port_low;
  port_t tx_port_high;

  // Error of a result against the model, in nanoseconds
  function automatic real error_of(input logic [63:0] ts, input expect_t e);
    logic [63:0] base;
    real ideal;
    base  = model.phc_of[e.phc_cycle][95:32];
    ideal = model.time_at(e.phc_cycle, e.fraction, base) + e.offset_ns;
    return real'($signed(ts - base)) - ideal;
  endfunction

  // The reference model follows the commands written so far
  function automatic void update_reference();
    bf_ref_time_pkg::time_command_t command;
    if (reference_commands == model.commands.size()) return;
    reference = new();
    foreach (model.commands[i]) begin
      command.ack_cycle = longint'(model.command_acks[i] - model.reset_cycle);
      command.fraction  = model.commands[i].value[31:0];
      case (model.commands[i].kind)
        EV_INC: begin
          command.kind  = bf_ref_time_pkg::TIME_INCREMENT;
          command.value = model.commands[i].value[63:0];
        end
        EV_STEP: begin
          command.kind  = bf_ref_time_pkg::TIME_STEP;
          command.value = model.commands[i].value[95:32];
        end
        default: begin
          command.kind  = bf_ref_time_pkg::TIME_SET;
          command.value = model.commands[i].value[95:32];
        end
      endcase
      reference.commands.push_back(command);
    end
    reference.build();
    reference_commands = model.commands.size();
  endfunction

  // A capture of long age. Its PHC comes from the reference model, at its
  // own tick or, past the log, extrapolated from the oldest command held, and
  // the quarter steps and latency are added as the bf_time unit document
  // gives them. The result is that rounded to the nanosecond. Where no step
  // lands near the edge it must also be within the target of the ideal.
  task automatic check_reference(input string name, input logic [63:0] ts, input expect_t e);
    bit [95:0] value;
    bit [95:0] interpolation;
    bit [63:0] increment;
    real rounding;
    real error;
    longint edge_cycle;
    update_reference();
    if (e.dropped) begin
      // The increment that led up to the anchor tick, which the model files
      // under the tick before it
      value = reference.at_cycle(e.anchor_tick) -
          96'(e.anchor_tick - e.position_tick) * 96'(reference.increment_at(e.anchor_tick - 1));
    end else begin
      value = reference.at_cycle(e.position_tick);
    end
    // The quarter steps use the increment in force at the request
    increment = reference.increment_at(e.request_tick);
    interpolation = (96'(e.position_quarter) * 96'(increment)) >> 2;
    if (e.lane4) interpolation += 96'(increment);
    value += interpolation + {32'(e.latency_ns < 0 ? -1 : 0), 32'(e.latency_ns), 32'd0};
    rounding = reference.error_ns(ts, value);
    if (rounding > 0.51 || rounding < -0.51) begin
      fail($sformatf("%s capture at tick %0d (anchor %0d, log passed %0d): %0d is %f ns off",
                     name, e.position_tick, e.anchor_tick, e.dropped, ts, rounding));
    end
    if (rounding < 0) rounding = -rounding;
    if (rounding > worst_long_rounding) worst_long_rounding = rounding;
    long_count++;
    if (e.dropped) return;
    edge_cycle = longint'(e.phc_cycle - model.reset_cycle);
    if (reference.near_jump(edge_cycle, 12)) return;
    error = reference.error_ns(
        ts,
        reference.ideal(
            (real'(edge_cycle) + e.fraction) * bf_ref_time_pkg::CyclePs, e.lane4, e.latency_ns
        )
    );
    if (error > TargetNs || error < -TargetNs) begin
      fail($sformatf("%s capture at tick %0d: %0d is %f ns from the ideal", name, e.position_tick,
                     ts, error));
    end
    if (error < 0) error = -error;
    if (error > worst_long_error) worst_long_error = error;
    long_ideal_count++;
  endtask

  task automatic check_result(input string name, input logic [63:0] ts, input expect_t e);
    real error;
    if (e.reference) begin
      check_reference(name, ts, e);
      return;
    end
    error = error_of(ts, e);
    if (e.clamped) begin
      // The fallback is computed exactly, only rounding remains
      if (error > 0.501 || error < -0.501) begin
        fail($sformatf("%s fallback %0d, error %f ns", name, ts, error));
      end
      if (error < 0) error = -error;
      if (error > worst_clamped_error) worst_clamped_error = error;
    end else begin
      if (error > TargetNs || error < -TargetNs) begin
        fail($sformatf(
             "%s timestamp %0d, error %f ns (edge in cycle %0d + %f, offset %f, PHC there %h, next %h)",
             name,
             ts,
             error,
             e.phc_cycle,
             e.fraction,
             e.offset_ns,
             model.phc_of[e.phc_cycle],
             model.phc_of[e.phc_cycle+1]
             ));
      end
      if (error < 0) error = -error;
      if (error > worst_error) worst_error = error;
    end
  endtask

  // Model, result and queue checks at every edge
  initial
    forever begin
      @(posedge clk);
      step_model();
      if (model_running) begin
        if ({time_base.phc_ns, time_base.phc_frac} !== model.phc) begin
          fail($sformatf(
               "cycle %0d: PHC %h.%h, model %h",
               cycle,
               time_base.phc_ns,
               time_base.phc_frac,
               model.phc
               ));
        end
        if (rx_expect.exists(cycle)) begin
          if (tsmap.rsp_valid !== 1'b1)
            fail($sformatf(
                 "cycle %0d: receive result missing (fallback %0d)", cycle, rx_expect[cycle].clamped
                 ));
          check_result("receive", tsmap.rsp_ts, rx_expect[cycle]);
          rx_expect.delete(cycle);
          rx_count++;
        end else if (tsmap.rsp_valid !== 1'b0) begin
          fail($sformatf("cycle %0d: receive result without request", cycle));
        end
        // A result finds its port's queue full by the level at the start of
        // its cycle, so a record taken in the same cycle makes no room
        if (tx_expect.exists(cycle)) begin
          expect_t e;
          e = tx_expect[cycle];
          tx_expect.delete(cycle);
          tx_count++;
          if (txts_held[e.port] == TxtsDepth) begin
            txts_port_drops[e.port]++;
            txts_dropped++;
            if (txts.valid === 1'b1 && txts.ready === 1'b1 && txts.txts.port === e.port) begin
              txts_drops_beside_take++;
            end
          end else begin
            txts_expect.push_back(e);
            txts_held[e.port]++;
          end
        end
        // Records leave in capture order across all ports
        if (txts.valid === 1'b1 && txts.ready === 1'b1) begin
          expect_t e;
          if (txts_expect.size() == 0) fail("two-step record without capture");
          e = txts_expect.pop_front();
          txts_held[e.port]--;
          if (txts.txts.port !== e.port || txts.txts.tag !== e.tag) begin
            fail($sformatf(
                 "two-step record port %0d tag %h, expected port %0d tag %h",
                 txts.txts.port,
                 txts.txts.tag,
                 e.port,
                 e.tag
                 ));
          end
          check_result("transmit", txts.txts.ts, e);
          txts_count++;
        end
      end
    end

  // A capture as the MAC makes it: the tick sampled a fixed number of cycles
  // before the defining edge, which lies a random fraction into its cycle, a
  // quarter-tick offset, and the lane 4 flag for quarters of 4 and up.
  // Returns the expectation for a request presented in cycle request_cycle.
  function automatic expect_t make_capture(input bit transmit, input longint unsigned request_cycle,
                                           input int age, input int quarters, input port_t port,
                                           output cap_t cap);
    expect_t e;
    longint unsigned sampled_cycle;
    longint sample_cycles;
    int unsigned position;
    sample_cycles = transmit ? TxSampleCycles : RxSampleCycles;
    sampled_cycle = request_cycle - longint'(age);
    position = 4 * int'(sampled_cycle - model.reset_cycle) + quarters % 4;
    cap.tick = tick_t'(position >> 2);
    cap.frac = position[1:0];
    cap.lane4 = quarters >= 4;
    e.clamped = 1'b0;
    e.phc_cycle = sampled_cycle + sample_cycles;
    // Edge strictly after the sampled cycle began, up to its end
    e.fraction = real'($urandom_range(1000, 1)) / 1000.0;
    // The unit maps from the tick of the capture position, which lies after
    // the lane offset. A step between the edge and that tick puts the result
    // in the new time base, while section Timestamps of the Interface adds
    // the lane offset in the old one. Such captures are tested on their own.
    e.lane_window_step = model.changed_between(
        e.phc_cycle, model.reset_cycle + (longint'(position) + (transmit ? 34 : 18)) / 4);
    e.offset_ns = 0.8 * quarters + real'(transmit ? tx_latency[port] : rx_latency[port]);
    e.port = port;
    e.tag = '0;
    e.reference = 1'b0;
    e.dropped = 1'b0;
    e.lane4 = cap.lane4;
    e.position_tick = (longint'(position) + (transmit ? TxDelayQuarters : RxDelayQuarters)) / 4;
    e.position_quarter = (int'(position) + (transmit ? TxDelayQuarters : RxDelayQuarters)) % 4;
    e.anchor_tick = 0;
    e.latency_ns = int'(transmit ? tx_latency[port] : rx_latency[port]);
    return e;
  endfunction

  // Fallback of a capture outside the history, from the section on
  // captures outside the history
  function automatic expect_t make_fallback(
      input bit transmit, input longint unsigned request_cycle, input longint unsigned used_cycle,
      input int quarters, input port_t port);
    expect_t e;
    int delay;
    delay = transmit ? 34 : 18;
    e.clamped = 1'b1;
    e.lane_window_step = 1'b0;
    e.phc_cycle = used_cycle;
    e.fraction = real'((quarters % 4 + delay) % 4) / 4.0 + ((quarters >= 4) ? 1.0 : 0.0);
    e.offset_ns = real'(transmit ? tx_latency[port] : rx_latency[port]);
    e.port = port;
    e.tag = '0;
    e.reference = 1'b0;
    e.dropped = 1'b0;
    return e;
  endfunction

  // A capture of the given sampled cycle, requested in the next cycle and
  // checked against the reference model. The log holds the commands that
  // landed up to the cycle before the request. When more than it holds
  // landed after the capture, the fallback extrapolates from the oldest one
  // held and the capture is counted.
  task automatic send_long(input bit transmit, input longint unsigned sampled_cycle,
                           input int quarters, input port_t port);
    longint unsigned request_cycle;
    longint unsigned landings[$];
    longint age;
    cap_t cap;
    expect_t e;
    request_cycle = cycle + 1;
    e = make_capture(transmit, request_cycle, int'(request_cycle - sampled_cycle), quarters, port,
                     cap);
    e.reference = 1'b1;
    e.request_tick = longint'(request_cycle - model.reset_cycle);
    foreach (model.command_acks[i]) begin
      if (model.command_acks[i] + PhcDelay < request_cycle) begin
        landings.push_back(model.command_acks[i] + PhcDelay - model.reset_cycle);
      end
    end
    // A request in the cycle of a landing whose anchor is a logged command
    foreach (model.command_acks[i]) begin
      if (model.command_acks[i] + PhcDelay == request_cycle && landings.size() != 0 &&
          longint'(landings[landings.size()-1]) > e.position_tick) begin
        shift_requests++;
      end
    end
    if (landings.size() > LogHeld && longint'(landings[landings.size()-LogHeld-1]) >
        e.position_tick) begin
      e.dropped = 1'b1;
      e.anchor_tick = longint'(landings[landings.size()-LogHeld]) - 1;
      long_dropped_count++;
      if (transmit) tx_clamped_count++;
      else rx_clamped_count++;
    end
    age = longint'(request_cycle - model.reset_cycle) - e.position_tick;
    if (age > longest_age) longest_age = age;
    if (transmit) begin
      e.tag = 16'($urandom());
      tx_expect[request_cycle+longint'(TsMapLatency)] = e;
      txcap.valid <= 1'b1;
      txcap.txcap <= '{port: port, tag: e.tag, cap: cap};
      drive_rx(1'b0, '0, '0);
    end else begin
      rx_expect[request_cycle+longint'(TsMapLatency)] = e;
      drive_rx(1'b1, port, cap);
      txcap.valid <= 1'b0;
    end
    @(posedge clk);
  endtask

  task automatic idle_requests(input int cycles);
    txcap.valid <= 1'b0;
    drive_rx(1'b0, '0, '0);
    repeat (cycles) @(posedge clk);
  endtask

  // Captures of random long age between a first cycle and the last cycle
  // that the ring no longer holds
  task automatic long_burst(input longint unsigned first_cycle, input int count);
    longint unsigned last_cycle;
    last_cycle = cycle - HistoryAge - 20;
    for (int i = 0; i < count; i++) begin
      send_long(1'($urandom_range(1, 0)), longint'($urandom_range(
                int'(last_cycle - first_cycle), 0)) + first_cycle, 4 * $urandom_range(1, 0),
                port_t'($urandom_range(NumPorts - 1, 0)));
      last_cycle++;
    end
    idle_requests(20);
  endtask

  // A random command at the rate far off nominal used by the long captures
  task automatic long_command();
    case ($urandom_range(4, 0))
      0, 1: write_inc(4'd3, 32'hE666_6666 + 32'($signed($urandom_range(16000, 0)) - 8000));
      2: write_step(64'($signed($urandom_range(2000000, 0)) - 1000000));
      3: write_step(-64'($urandom_range(100000000, 0)));
      default: write_set({$urandom(), $urandom()}, $urandom());
    endcase
  endtask

  // One request of each kind may be presented per cycle
  task automatic drive_rx(input bit valid, input port_t port, input cap_t cap);
    tsmap.req_valid <= valid;
    tsmap.req_port  <= port;
    tsmap.req_cap   <= cap;
  endtask

  task automatic random_traffic(input int cycles, input int max_age, input int rx_percent,
                                input int tx_percent);
    for (int i = 0; i < cycles; i++) begin
      longint unsigned request_cycle;
      cap_t cap;
      expect_t e;
      port_t port;
      int quarters;
      bit valid_rx;
      bit valid_tx;
      request_cycle = cycle + 1;
      valid_rx = 1'b0;
      valid_tx = 1'b0;
      if ($urandom_range(99, 0) < rx_percent) begin
        port = port_t'($urandom_range(NumPorts - 1, 0));
        quarters = ($urandom_range(3, 0) == 0) ? $urandom_range(7, 0) : 4 * $urandom_range(1, 0);
        e = make_capture(1'b0, request_cycle, $urandom_range(max_age, 12), quarters, port, cap);
        if (e.lane_window_step) begin
          lane_window_skips++;
        end else begin
          rx_expect[request_cycle+longint'(TsMapLatency)] = e;
          drive_rx(1'b1, port, cap);
          valid_rx = 1'b1;
        end
      end
      if ($urandom_range(99, 0) < tx_percent) begin
        port = port_t'($urandom_range(int'(tx_port_high), int'(tx_port_low)));
        quarters = ($urandom_range(3, 0) == 0) ? $urandom_range(7, 0) : 4 * $urandom_range(1, 0);
        e = make_capture(1'b1, request_cycle, $urandom_range(max_age, 20), quarters, port, cap);
        e.tag = 16'($urandom());
        if (e.lane_window_step) begin
          lane_window_skips++;
        end else begin
          tx_expect[request_cycle+longint'(TsMapLatency)] = e;
          txcap.valid <= 1'b1;
          txcap.txcap <= '{port: port, tag: e.tag, cap: cap};
          valid_tx = 1'b1;
        end
      end
      if (!valid_rx) drive_rx(1'b0, '0, '0);
      if (!valid_tx) txcap.valid <= 1'b0;
      if (txts_random_ready) txts.ready <= ($urandom_range(99, 0) < txts_ready_percent);
      @(posedge clk);
    end
    drive_rx(1'b0, '0, '0);
    txcap.valid <= 1'b0;
  endtask

  // Time changes while captures are in flight
  bit changes_running;

  initial begin
    int kind;
    @(posedge changes_running);
    while (changes_running) begin
      repeat ($urandom_range(400, 50)) @(posedge clk);
      if (!changes_running) break;
      kind = $urandom_range(5, 0);
      case (kind)
        // Rate trims up to about 500 ppm either way
        0, 1, 2: write_inc(4'd3, 32'h3333_3333 + 32'($signed($urandom_range(13744, 0)) - 6872));
        3: write_step(64'($signed($urandom_range(2000000, 0)) - 1000000));
        4: write_step(-64'($urandom_range(100000000, 0)));
        default: write_set({$urandom(), $urandom()}, $urandom());
      endcase
    end
  end

  task automatic check_counter(input logic [15:0] offset, input int expected, input string name);
    logic [31:0] value;
    longint unsigned ack_cycle;
    reg_read(offset, value, ack_cycle);
    if (value != 32'(expected))
      fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
  endtask

  // Levels and drop counts of every port against the queue model, while no
  // result is in flight and the levels cannot move
  task automatic check_txts_registers(input string when);
    for (int p = 0; p < NumPorts; p++) begin
      check_counter(RegTxtsLevelBase + 16'(8 * p), txts_held[p], $sformatf(
                    "TXTS_LEVEL[%0d] %s", p, when));
      check_counter(RegTxtsDropsBase + 16'(8 * p), txts_port_drops[p], $sformatf(
                    "TXTS_DROPS[%0d] %s", p, when));
    end
  endtask

  // One transmit capture on the given port, presented in the next cycle.
  // The caller clears txcap.valid after the last one.
  task automatic send_tx(input port_t port);
    longint unsigned request_cycle;
    cap_t cap;
    expect_t e;
    request_cycle = cycle + 1;
    e = make_capture(1'b1, request_cycle, $urandom_range(40, 20), 4 * $urandom_range(1, 0), port,
                     cap);
    if (e.lane_window_step) fail("directed transmit capture spans a time change");
    e.tag = 16'($urandom());
    tx_expect[request_cycle+longint'(TsMapLatency)] = e;
    txcap.valid <= 1'b1;
    txcap.txcap <= '{port: port, tag: e.tag, cap: cap};
    @(posedge clk);
  endtask

  // Random ready until the model holds no record, within a bound
  task automatic drain_txts(input int ready_percent, input int max_cycles, input string when);
    for (int i = 0; i < max_cycles && txts_expect.size() != 0; i++) begin
      txts.ready <= ($urandom_range(99, 0) < ready_percent);
      @(posedge clk);
    end
    txts.ready <= 1'b1;
    repeat (10) @(posedge clk);
    if (txts_expect.size() != 0) begin
      fail($sformatf("%0d two-step records missing %s", txts_expect.size(), when));
    end
  endtask

  initial begin
    longint unsigned ignored;
    longint unsigned request_cycle;
    cap_t cap;
    expect_t e;
    logic [31:0] value;
    int gap;
    longint unsigned set_cycle;
    int dummy;
    dummy = $urandom(32'h7115_0002);
    model = new();
    model_running = 1'b0;
    changes_running = 1'b0;
    txts_random_ready = 1'b1;
    txts_ready_percent = 75;
    tx_port_low = '0;
    tx_port_high = port_t'(NumPorts - 1);
    worst_error = 0.0;
    worst_clamped_error = 0.0;
    worst_long_error = 0.0;
    worst_long_rounding = 0.0;
    reference_commands = -1;
    reset_unit(20);

    // Port latencies
    for (int p = 0; p < NumPorts; p++) begin
      rx_latency[p] = 32'($signed($urandom_range(2000, 0)) - 1000);
      tx_latency[p] = 32'($signed($urandom_range(2000, 0)) - 1000);
      reg_write(RegLatencyBase + 16'(8 * p), rx_latency[p], ignored);
      reg_write(RegLatencyBase + 16'(8 * p + 4), tx_latency[p], ignored);
    end
    // Let the history fill
    repeat (1100) @(posedge clk);

    // Steady rate, then trims, steps and sets between capture and mapping
    random_traffic(2000, 1000, 50, 50);
    changes_running = 1'b1;
    random_traffic(RandomCycles, 1000, 50, 50);
    changes_running = 1'b0;
    txts.ready <= 1'b1;
    repeat (200) @(posedge clk);
    if (rx_expect.size() != 0 || tx_expect.size() != 0) fail("results missing at the end");
    if (txts_expect.size() != 0) fail("two-step records missing at the end");
    check_txts_registers("after the random phase");
    $display("time_map: %0d two-step records dropped in the random phase", txts_dropped);
    worst_random_error = worst_error;

    // Every tick and quarter across a carry out of the low nanosecond word,
    // with zero latency, so the rounding carry meets an all-ones low word
    rx_latency[0] = '0;
    reg_write(RegLatencyBase, 32'd0, ignored);
    write_set({32'h0000_1234, 32'hFFFF_FF00}, 32'h8000_0000);
    set_cycle = cycle + PhcDelay - 1;
    repeat (200) @(posedge clk);
    for (longint unsigned c = set_cycle; c < set_cycle + 100; c++) begin
      for (int q = 0; q < 8; q++) begin
        request_cycle = cycle + 1;
        e = make_capture(1'b0, request_cycle, int'(request_cycle - (c - RxSampleCycles)), q, '0,
                         cap);
        if (e.lane_window_step) fail("carry sweep crosses the set");
        rx_expect[request_cycle+longint'(TsMapLatency)] = e;
        drive_rx(1'b1, '0, cap);
        @(posedge clk);
      end
    end
    drive_rx(1'b0, '0, '0);
    repeat (10) @(posedge clk);

    // Captures of long age. A rate far off nominal with the top fraction
    // bit set checks the products of the extrapolation.
    txts_ready_percent = 100;
    write_inc(4'd3, 32'hE666_6666);
    repeat (5200) @(posedge clk);

    // The oldest positions read from the ring and the first ones from the
    // log, both ways
    for (int i = 0; i < 4; i++) begin
      send_long(1'b0, cycle + 1 - longint'(HistoryAge + RxSampleCycles) - i + 2, 0, port_t'(i));
      send_long(1'b1, cycle + 1 - longint'(HistoryAge + TxSampleCycles) - i + 2, 4, port_t'(i));
    end
    idle_requests(20);

    // Rounds of zero to six commands between the captures and their
    // requests. Five or more after a capture pass the log.
    for (int round = 0; round < 14; round++) begin
      longint unsigned first_cycle;
      first_cycle = cycle - 4000;
      repeat (round % 7) begin
        repeat ($urandom_range(3000, 300)) @(posedge clk);
        long_command();
      end
      repeat ($urandom_range(3000, 1100)) @(posedge clk);
      long_burst(first_cycle, 30);
    end

    // Requests in every cycle while a command lands, so that the slots shift
    // between the spans and the anchor
    for (int i = 0; i < 8; i++) begin
      longint unsigned first_cycle;
      first_cycle = cycle - 30000;
      fork
        long_command();
        long_burst(first_cycle, 60);
      join
      repeat ($urandom_range(2000, 500)) @(posedge clk);
    end
    if (shift_requests == 0) fail("no long capture requested in the cycle of a landing");

    // Spans that need the upper partial products: a command, a long wait,
    // a trim, and later a quiet stretch from the previous tick
    begin
      longint unsigned first_cycle;
      first_cycle = cycle;
      write_step(64'd123_456_789);
      repeat (150000) @(posedge clk);
      write_inc(4'd3, 32'hE666_6666 + 32'd4321);
      repeat (2000) @(posedge clk);
      long_burst(first_cycle, 30);
      first_cycle = cycle;
      repeat (250000) @(posedge clk);
      long_burst(first_cycle, 30);
    end

    // Captures newer than their request are mapped at the request tick
    for (int i = 0; i < 10; i++) begin
      port_t port;
      port = port_t'($urandom_range(NumPorts - 1, 0));
      request_cycle = cycle + 1;
      e = make_capture(1'b0, request_cycle, -(int'(RxSampleCycles) + int'($urandom_range(3, 1))),
                       0, port, cap);
      e = make_fallback(1'b0, request_cycle, request_cycle, 0, port);
      rx_expect[request_cycle+longint'(TsMapLatency)] = e;
      rx_clamped_count++;
      drive_rx(1'b1, port, cap);
      @(posedge clk);
      gap = $urandom_range(3, 0);
      if (gap != 0) begin
        drive_rx(1'b0, '0, '0);
        repeat (gap) @(posedge clk);
      end
    end
    drive_rx(1'b0, '0, '0);
    repeat (10) @(posedge clk);
    if (long_dropped_count == 0) fail("no long capture passed the log");
    txts_ready_percent = 75;
    write_inc(4'd3, 32'h3333_3333);
    check_counter(RegRxClamped, rx_clamped_count, "receive clamp count");
    check_counter(RegTxClamped, tx_clamped_count, "transmit clamp count");
    reg_read(RegIrqStatus, value, ignored);
    if (value[2] !== 1'b1) fail("clamp interrupt cause not set");

    // Host stream stopped. Port 2 overflows while port 5 still accepts.
    txts_random_ready = 1'b0;
    txts.ready <= 1'b0;
    reg_write(RegIrqStatus, 32'h7, ignored);
    reg_write(RegIrqMask, 32'h1, ignored);
    repeat (50) @(posedge clk);
    foreach (OverflowPorts[i]) send_tx(OverflowPorts[i]);
    txcap.valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (txts_held[2] != TxtsDepth || txts_held[5] != 3 || txts_port_drops[2] != 2) begin
      fail("model of the overflow sequence does not reach its intended state");
    end
    check_txts_registers("with port 2 full");
    if (irq !== 1'b1) fail("no interrupt for a two-step drop");
    send_tx(3'd5);
    send_tx(3'd2);
    txcap.valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (txts_held[5] != TxtsDepth || txts_port_drops[5] != 0)
      fail("port 5 did not take its fourth");
    check_txts_registers("after port 5 took a record beside a full port 2");

    // Every port full, so the order queue holds one port number per record
    begin
      port_t fill[$];
      for (int p = 0; p < NumPorts; p++) begin
        repeat (TxtsDepth + 1) fill.push_back(port_t'(p));
      end
      fill.shuffle();
      foreach (fill[i]) send_tx(fill[i]);
      txcap.valid <= 1'b0;
    end
    repeat (10) @(posedge clk);
    foreach (txts_held[p]) begin
      if (txts_held[p] != TxtsDepth) fail($sformatf("model of port %0d not full", p));
    end
    check_txts_registers("with every port full");
    drain_txts(50, 400, "after every port was full");
    check_txts_registers("after the drain");
    reg_write(RegIrqStatus, 32'h1, ignored);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("interrupt still high after clearing its cause");

    // Two busy ports against a slow host stream, so results meet full
    // queues while records are taken
    txts_random_ready = 1'b1;
    txts_ready_percent = 40;
    tx_port_low = 3'd3;
    tx_port_high = 3'd4;
    random_traffic(4000, 200, 0, 80);
    txts_random_ready = 1'b0;
    tx_port_low = '0;
    tx_port_high = port_t'(NumPorts - 1);
    repeat (10) @(posedge clk);
    drain_txts(100, 100, "after the busy ports");
    check_txts_registers("after the busy ports");
    if (txts_drops_beside_take == 0) fail("no result met a full queue in a cycle with a take");

    // The receive capture delay also goes to stream identification, which
    // places the arrival tick of port frames with it
    if (tsmap.rx_delay !== 8'(RxDelayQuarters)) fail("receive capture delay out of reset value");
    begin
      longint unsigned ack_cycle;
      reg_write(16'h040, 32'd61, ack_cycle);
      repeat (2) @(posedge clk);
      if (tsmap.rx_delay !== 8'd61) fail("receive capture delay out does not follow the register");
      reg_write(16'h040, 32'(RxDelayQuarters), ack_cycle);
    end

    $display("time_map: %0d receive and %0d transmit captures, %0d two-step records, %0d dropped",
             rx_count, tx_count, txts_count, txts_dropped);
    $display("time_map: %0d drops in a cycle in which the same port's record was taken",
             txts_drops_beside_take);
    $display("time_map: worst timestamp error %.3f ns in the random phase, %.3f ns overall %s",
             worst_random_error, worst_error, "(target 3.2 ns)");
    $display("time_map: worst fallback error %.3f ns", worst_clamped_error);
    $display("time_map: %0d captures of long age (up to %0d ticks), %0d past the log, %s %.3f ns",
             long_count, longest_age, long_dropped_count, "worst rounding", worst_long_rounding);
    $display("time_map: %0d long captures requested in the cycle of a landing", shift_requests);
    $display("time_map: worst error of %0d long captures against the ideal %.3f ns (target 3.2 ns)",
             long_ideal_count, worst_long_error);
    $display(
        "time_map: %0d captures with a step inside their lane offset not issued (test time_lane_step)",
        lane_window_skips);
    pass();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
