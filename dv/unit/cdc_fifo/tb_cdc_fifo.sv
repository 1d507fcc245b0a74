// bf_cdc_fifo between unrelated clocks, with resets of each side
module tb_cdc_fifo;

  localparam string TestName = "cdc_fifo";
  localparam int Width = 32;
  localparam int DepthLog2 = 4;
  localparam int Depth = 1 << DepthLog2;

  // Delays are in the simulator's default unit (1 ps in Verilator)
  localparam real FastPeriod = 3200.0;
  localparam real SlowPeriod = 6400.0;
  localparam int HandshakeLimit = 64;
  localparam int WatchdogCycles = 2_000_000;

  logic wr_clk;
  logic wr_rst;
  logic wr_valid;
  logic wr_ready;
  logic [Width-1:0] wr_data;
  logic [DepthLog2:0] wr_level;
  logic wr_active;
  logic rd_clk;
  logic rd_rst;
  logic rd_valid;
  logic rd_ready;
  logic [Width-1:0] rd_data;
  logic [DepthLog2:0] rd_level;
  logic rd_active;

  bf_cdc_fifo #(
      .WIDTH     (Width),
      .DEPTH_LOG2(DepthLog2)
  ) u_fifo (
      .wr_clk   (wr_clk),
      .wr_rst   (wr_rst),
      .wr_valid (wr_valid),
      .wr_ready (wr_ready),
      .wr_data  (wr_data),
      .wr_level (wr_level),
      .wr_active(wr_active),
      .rd_clk   (rd_clk),
      .rd_rst   (rd_rst),
      .rd_valid (rd_valid),
      .rd_ready (rd_ready),
      .rd_data  (rd_data),
      .rd_level (rd_level),
      .rd_active(rd_active)
  );

  `include "bf_unit_tb.svh"

  // Clocks
  // Edges are placed from an accumulated real time, so the average period
  // carries the ppm offset although the time step is coarser. The periods
  // are set at declaration, so they are valid before any initial block runs.
  real wr_period = FastPeriod;
  real rd_period = SlowPeriod;
  real wr_phase = 1234.0;
  real rd_phase = 555.0;

  // Waiver: the clock delays come from real periods and phases set at run
  // time, which are never zero
  /* verilator lint_off ZERODLY */
  initial begin
    real edge_time;
    wr_clk = 1'b0;
    #(wr_phase);
    edge_time = $realtime;
    forever begin
      edge_time += wr_period / 2.0;
      #(edge_time - $realtime);
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    real edge_time;
    rd_clk = 1'b0;
    #(rd_phase);
    edge_time = $realtime;
    forever begin
      edge_time += rd_period / 2.0;
      #(edge_time - $realtime);
      rd_clk = ~rd_clk;
    end
  end

  /* verilator lint_on ZERODLY */

  `BF_UNIT_WATCHDOG(wr_clk, WatchdogCycles)

  int rd_cycle;
  `BF_UNIT_CYCLES(rd_clk, rd_cycle)


  // Pulse and counter crossings on the same clocks
  // bf_sync_pulse and bf_gray_sync run beside the FIFO. Their own resets are
  // asserted only at the start.
  logic           side_wr_rst;
  logic           side_rd_rst;
  logic           src_pulse;
  logic           dst_pulse;
  logic    [31:0] count_bin;
  logic    [31:0] count_gray;
  logic    [31:0] count_seen;
  int             src_pulses;
  int             dst_pulses;
  realtime        pulse_times  [$];
  logic    [31:0] count_history[$];
  // Pulses start once the destination has settled after its reset
  bit             pulses_on;

  bf_sync_pulse u_pulse (
      .src_clk  (wr_clk),
      .src_rst  (side_wr_rst),
      .src_pulse(src_pulse),
      .dst_clk  (rd_clk),
      .dst_rst  (side_rd_rst),
      .dst_pulse(dst_pulse)
  );

  bf_gray_sync #(
      .WIDTH(32)
  ) u_gray (
      .clk    (rd_clk),
      .rst    (side_rd_rst),
      .gray_in(count_gray),
      .bin_out(count_seen)
  );

  // Source side: pulses two read periods apart or more, count in Gray code
  initial begin
    realtime last_pulse;
    side_wr_rst = 1'b1;
    src_pulse   = 1'b0;
    count_bin   = '0;
    count_gray  = '0;
    src_pulses  = 0;
    last_pulse  = 0;
    repeat (4) @(posedge wr_clk);
    forever begin
      @(negedge wr_clk);
      side_wr_rst = 1'b0;
      src_pulse = pulses_on && ($realtime - last_pulse > 2.0 * rd_period + wr_period) &&
          ($urandom_range(3, 0) == 0);
      if (src_pulse) begin
        last_pulse = $realtime;
        pulse_times.push_back($realtime);
        src_pulses++;
      end
      if ($urandom_range(1, 0) == 1) begin
        count_bin  = count_bin + 1;
        count_gray = count_bin ^ (count_bin >> 1);
      end
    end
  end

  // Destination side: every pulse arrives once and soon, and every count
  // sample is one the source held within the last few read cycles
  initial begin
    side_rd_rst = 1'b1;
    dst_pulses  = 0;
    pulses_on   = 1'b0;
    repeat (4) @(posedge rd_clk);
    @(negedge rd_clk);
    side_rd_rst = 1'b0;
    fork
      begin
        repeat (10) @(posedge rd_clk);
        pulses_on = 1'b1;
      end
    join_none
    forever begin
      @(posedge rd_clk);
      if (dst_pulse) begin
        if (pulse_times.size() == 0) fail("bf_sync_pulse: pulse without a source pulse");
        if ($realtime - pulse_times[0] > 5.0 * rd_period + wr_period) begin
          fail("bf_sync_pulse: pulse arrived late");
        end
        void'(pulse_times.pop_front());
        dst_pulses++;
      end
      count_history.push_back(count_bin);
      if (count_history.size() > 6) void'(count_history.pop_front());
      if (count_history.size() == 6) begin
        if (count_seen > count_bin || count_seen < count_history[0]) begin
          fail(
              $sformatf(
              "bf_gray_sync: sample %0d outside %0d to %0d", count_seen, count_history[0], count_bin
              ));
        end
      end
    end
  end

  // Test controls
  int write_percent;
  int read_percent;
  logic wr_reset_request;
  logic rd_reset_request;
  int wr_reset_cycles;
  int rd_reset_cycles;

  // Scoreboard
  // The writer sends consecutive sequence numbers. Between flushes every
  // number must come out once and in order. Once the read side has gone
  // inactive nothing may come out until the write side is active again, and
  // then the next number out must be the first one written after that, so an
  // entry from before the flush is caught as well as a lost entry.
  int next_write;
  int expect_read;
  logic expect_known;
  int writes;
  int reads;
  int flushes;
  int full_cycles;

  // Handshake bookkeeping
  logic wr_reset_open;
  logic rd_reset_open;
  logic rd_fell_since_wr_reset;
  logic wr_fell_since_rd_reset;
  realtime last_reset_time;
  logic wr_first_after_reset;
  logic rd_first_after_reset;
  logic wr_hold_valid;
  logic rd_hold_ready;
  logic wr_active_last;
  logic rd_active_last;
  int wr_resets;
  int rd_resets;

  // A handshake must end within a bounded time after the last reset of either side
  function automatic logic handshake_overdue();
    real slower_period;
    slower_period = (wr_period > rd_period) ? wr_period : rd_period;
    return ($realtime - last_reset_time) > HandshakeLimit * slower_period;
  endfunction

  // Write side driver and monitor
  initial begin
    wr_rst = 1'b1;
    wr_valid = 1'b0;
    wr_data = '0;
    wr_active_last = 1'b0;
    wr_first_after_reset = 1'b0;
    wr_hold_valid = 1'b0;
    forever begin
      @(posedge wr_clk);

      if (wr_first_after_reset && (wr_ready || wr_active)) begin
        fail("write side active in the first cycle after its reset");
      end
      if (wr_active && !wr_active_last) begin
        // First active cycle: empty after the flush, so a write must be taken
        if (!wr_ready) fail("write side active but not ready in its first active cycle");
        if (wr_reset_open) begin
          if (!rd_fell_since_wr_reset)
            fail("write side resumed before the read side went inactive");
          wr_reset_open = 1'b0;
        end
        // Every resume follows a pointer clear, so only new entries count
        expect_read  = next_write;
        expect_known = 1'b1;
      end
      // Sample what this edge takes
      if (wr_valid && wr_ready) begin
        if (wr_rst) fail("write accepted during write reset");
        next_write++;
        writes++;
        wr_hold_valid = 1'b0;
      end
      if (!wr_active && wr_active_last) wr_fell_since_rd_reset = 1'b1;
      if (wr_active && (int'(wr_level) == Depth)) full_cycles++;
      wr_active_last = wr_active;
      if (wr_reset_open && handshake_overdue()) fail("write side did not resume after its reset");

      @(negedge wr_clk);
      wr_first_after_reset = 1'b0;
      if (wr_rst) begin
        if (wr_reset_cycles > 0) begin
          wr_reset_cycles--;
        end else begin
          wr_rst = 1'b0;
          wr_first_after_reset = 1'b1;
        end
      end else if (wr_reset_request) begin
        wr_rst = 1'b1;
        wr_reset_request = 1'b0;
        wr_reset_open = 1'b1;
        rd_fell_since_wr_reset = !rd_active_last;
        last_reset_time = $realtime;
        wr_hold_valid = 1'b1;
        wr_resets++;
      end
      // A write is offered in the first cycle after reset and held until taken
      wr_valid = wr_hold_valid || (int'($urandom % 100) < write_percent);
      wr_data  = Width'(next_write);
    end
  end

  // Read side driver and monitor
  initial begin
    rd_rst = 1'b1;
    rd_ready = 1'b0;
    rd_active_last = 1'b0;
    rd_first_after_reset = 1'b0;
    rd_hold_ready = 1'b0;
    forever begin
      @(posedge rd_clk);

      if (rd_valid && rd_ready) begin
        if (rd_rst) fail("read during read reset");
        if (!expect_known)
          fail($sformatf("read %0d before the write side resumed after a flush", rd_data));
        if (int'(rd_data) != expect_read) begin
          fail($sformatf("read %0d, expected %0d", rd_data, expect_read));
        end
        expect_read++;
        reads++;
        rd_hold_ready = 1'b0;
      end
      if (rd_first_after_reset && (rd_valid || rd_active)) begin
        fail("read side active in the first cycle after its reset");
      end
      if (!rd_active && rd_active_last) begin
        // From here on every entry still in the FIFO must be discarded
        rd_fell_since_wr_reset = 1'b1;
        expect_known = 1'b0;
        flushes++;
      end
      if (32'(rd_level) > Depth) fail("read level beyond depth");
      if (rd_active && !rd_active_last && rd_reset_open) begin
        if (!wr_fell_since_rd_reset) fail("read side resumed before the write side went inactive");
        rd_reset_open = 1'b0;
      end
      rd_active_last = rd_active;
      if (rd_reset_open && handshake_overdue()) fail("read side did not resume after its reset");

      @(negedge rd_clk);
      rd_first_after_reset = 1'b0;
      if (rd_rst) begin
        if (rd_reset_cycles > 0) begin
          rd_reset_cycles--;
        end else begin
          rd_rst = 1'b0;
          rd_first_after_reset = 1'b1;
        end
      end else if (rd_reset_request) begin
        rd_rst = 1'b1;
        rd_reset_request = 1'b0;
        rd_reset_open = 1'b1;
        wr_fell_since_rd_reset = !wr_active_last;
        last_reset_time = $realtime;
        rd_hold_ready = 1'b1;
        rd_resets++;
        // The read side is inactive from its reset on
        expect_known = 1'b0;
      end
      // A read is tried in the first cycle after reset and until one is taken
      rd_ready = rd_hold_ready || (int'($urandom % 100) < read_percent);
    end
  end

  task automatic run_traffic(input int count);
    int target;
    target = reads + count;
    while (reads < target) begin
      @(posedge rd_clk);
      if (rd_cycle % 200 == 0) begin
        write_percent = 20 + int'($urandom % 81);
        read_percent  = 20 + int'($urandom % 81);
      end
    end
  endtask

  task automatic wait_settled();
    repeat (HandshakeLimit) @(posedge rd_clk);
    repeat (HandshakeLimit) @(posedge wr_clk);
    if (!wr_active || !rd_active || wr_reset_open || rd_reset_open)
      fail("handshake did not finish");
  endtask

  task automatic run_scenario(input string name, input real write_period, input real read_period,
                              input int resets_each);
    int start_reads;
    int start_flushes;
    wr_period = write_period;
    rd_period = read_period;
    start_reads = reads;
    start_flushes = flushes;

    // Both sides in reset together, for a few cycles
    wr_reset_cycles = 4;
    rd_reset_cycles = 2;
    wr_reset_request = 1'b1;
    rd_reset_request = 1'b1;
    wait_settled();
    run_traffic(3000);

    // One-cycle resets of one side at a time, in mid-traffic
    for (int i = 0; i < resets_each; i++) begin
      repeat (int'($urandom % 300)) @(posedge wr_clk);
      wr_reset_request = 1'b1;
      wait_settled();
      run_traffic(500);
      repeat (int'($urandom % 300)) @(posedge rd_clk);
      rd_reset_request = 1'b1;
      wait_settled();
      run_traffic(500);
    end
    $display("cdc_fifo: %s, %0d reads, %0d flushes", name, reads - start_reads,
             flushes - start_flushes);
  endtask

  // Resets of either side at random, many of them landing in a handshake
  // that is still running
  task automatic run_reset_storm(input string name, input real write_period, input real read_period,
                                 input int count);
    int start_flushes;
    wr_period = write_period;
    rd_period = read_period;
    start_flushes = flushes;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(1, 0) == 1) begin
        repeat (int'($urandom % 30)) @(posedge wr_clk);
        wr_reset_request = 1'b1;
      end else begin
        repeat (int'($urandom % 30)) @(posedge rd_clk);
        rd_reset_request = 1'b1;
      end
    end
    wait_settled();
    run_traffic(2000);
    $display("cdc_fifo: %s, %0d resets, %0d flushes", name, count, flushes - start_flushes);
  endtask

  initial begin
    void'($urandom(32'd20261223));
    write_percent = 70;
    read_percent = 70;
    wr_reset_request = 1'b0;
    rd_reset_request = 1'b0;
    wr_reset_cycles = 3;
    rd_reset_cycles = 3;
    next_write = 0;
    expect_read = 0;
    expect_known = 1'b0;
    writes = 0;
    reads = 0;
    flushes = 0;
    full_cycles = 0;
    wr_reset_open = 1'b0;
    rd_reset_open = 1'b0;
    rd_fell_since_wr_reset = 1'b0;
    wr_fell_since_rd_reset = 1'b0;
    wr_resets = 0;
    rd_resets = 0;
    last_reset_time = 0;
    wait_settled();

    run_scenario("write 312.5 MHz +100 ppm, read 156.25 MHz -100 ppm", FastPeriod / 1.0001,
                 SlowPeriod / 0.9999, 8);
    run_scenario("write 156.25 MHz -100 ppm, read 312.5 MHz +100 ppm", SlowPeriod / 0.9999,
                 FastPeriod / 1.0001, 8);
    run_scenario("write 312.5 MHz -100 ppm, read 312.5 MHz +100 ppm", FastPeriod / 0.9999,
                 FastPeriod / 1.0001, 8);

    run_reset_storm("reset storm, write fast", FastPeriod / 1.0001, SlowPeriod / 0.9999, 400);
    run_reset_storm("reset storm, read fast", SlowPeriod / 0.9999, FastPeriod / 1.0001, 400);
    run_reset_storm("reset storm, same nominal clock", FastPeriod / 0.9999, FastPeriod / 1.0001,
                    400);

    repeat (8) @(posedge rd_clk);
    if (pulse_times.size() > 1 || src_pulses < 1000 || dst_pulses + 1 < src_pulses) begin
      fail($sformatf("bf_sync_pulse: %0d pulses sent, %0d received", src_pulses, dst_pulses));
    end
    if (count_bin < 10000) fail("bf_gray_sync: counter hardly moved");
    $display("cdc_fifo: bf_sync_pulse carried %0d pulses, bf_gray_sync sampled a count up to %0d",
             dst_pulses, count_seen);

    if (full_cycles < 1000) fail($sformatf("FIFO full in only %0d write cycles", full_cycles));
    if (wr_resets < 24 || rd_resets < 24) fail("too few resets");
    $display("cdc_fifo: %0d writes, %0d reads, %0d write resets, %0d read resets, %0d full cycles",
             writes, reads, wr_resets, rd_resets, full_cycles);
    pass();
  end

endmodule
