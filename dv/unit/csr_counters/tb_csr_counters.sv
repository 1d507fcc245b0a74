// Counter banks under sustained traffic to one bank, with and without host reads
module tb_csr_counters;
  import bf_pkg::*;
  import bf_csr_pkg::*;

  localparam int Streams = 1024;
  localparam int RunCycles = 20000;
  localparam int HostGap = 7;
  localparam int QueueDepth = 8;
  // A source that leaves a gap sends nothing in one cycle of every GapPeriod
  localparam int GapPeriod = 16;
  localparam int HostWaitLimit = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic       [NumCntSrc-1:0] event_valid;
  cnt_event_t [NumCntSrc-1:0] event_data;
  logic                       host_valid;
  bf_csr_pkg::cnt_op_e        host_kind;
  logic       [ CntLaneW-1:0] host_lane;
  logic       [ CntAddrW-1:0] host_addr;
  logic                       host_done;
  logic       [         63:0] host_value;
  logic                       sweep_busy;
  logic                       event_lost;

  bf_csr_counters #(
      .STREAMS(Streams)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .event_valid(event_valid),
      .event_data(event_data),
      .host_valid(host_valid),
      .host_kind (host_kind),
      .host_lane (host_lane),
      .host_addr (host_addr),
      .host_done (host_done),
      .host_value(host_value),
      .sweep_busy(sweep_busy),
      .event_lost(event_lost)
  );

  // Model
  longint unsigned expected[string];
  int failures = 0;
  longint lost_events = 0;
  longint first_loss = -1;

  function automatic string key_of(int code, int index);
    return $sformatf("%0d/%0d", code, index);
  endfunction

  task automatic fail(input string reason);
    $display("FAIL csr_counters: %s", reason);
    failures++;
  endtask

  always @(posedge clk) begin
    if (!rst && event_lost) begin
      lost_events++;
      if (first_loss < 0) first_loss = cycle;
    end
  end

  // Traffic of one phase
  typedef struct {
    bit active;
    int code;
    int index_base;
    int index_span;
    int send_every;
    int phase;
    bit leave_gap;
  } source_plan_t;

  source_plan_t plan[NumCntSrc];
  bit host_on = 0;
  int host_code = 0;
  int host_index = 0;
  int host_reads = 0;
  int host_wait_worst = 0;

  function automatic int lane_of(int code, int index);
    return code >= 32 ? CntPortIndices + code - 32 : index;
  endfunction

  function automatic int addr_of(int code, int index);
    return code >= 32 ? index : code;
  endfunction

  task automatic host_op(bf_csr_pkg::cnt_op_e kind, int code, int index,
                         output longint unsigned value);
    int waited = 0;
    @(negedge clk);
    host_valid = 1'b1;
    host_kind  = kind;
    host_lane  = CntLaneW'(lane_of(code, index));
    host_addr  = CntAddrW'(addr_of(code, index));
    @(negedge clk);
    host_valid = 1'b0;
    while (!host_done) begin
      @(negedge clk);
      waited++;
      if (waited > 100) begin
        fail("host operation not answered in 100 cycles");
        break;
      end
    end
    if (waited > host_wait_worst) host_wait_worst = waited;
    value = host_value;
  endtask

  // Sources drive at the negative edge
  initial begin
    event_valid = '0;
    event_data  = '0;
    forever begin
      @(negedge clk);
      for (int s = 0; s < NumCntSrc; s++) begin
        event_valid[s] = 1'b0;
        if (!rst && plan[s].active && (cycle + plan[s].phase) % plan[s].send_every == 0 &&
            !(plan[s].leave_gap && cycle % GapPeriod == 0)) begin
          int index = plan[s].index_base + int'(cycle % plan[s].index_span);
          event_valid[s] = 1'b1;
          event_data[s].counter = 6'(plan[s].code);
          event_data[s].index = StreamW'(index);
          event_data[s].amount = 16'd1;
          expected[key_of(plan[s].code, index)] += 1;
        end
      end
    end
  end

  // Host reads of the loaded bank, one every HostGap cycles at most
  initial begin
    forever begin
      longint unsigned value;
      wait (host_on);
      host_op(bf_csr_pkg::CNT_OP_READ, host_code, host_index, value);
      host_reads++;
      repeat (HostGap - 3) @(negedge clk);
    end
  end

  task automatic stop_all();
    for (int s = 0; s < NumCntSrc; s++) plan[s].active = 0;
    host_on = 0;
    repeat (200) @(negedge clk);
  endtask

  task automatic check_counts(string phase);
    foreach (expected[key]) begin
      int code;
      int index;
      longint unsigned value;
      void'($sscanf(key, "%d/%d", code, index));
      host_op(bf_csr_pkg::CNT_OP_READ, code, index, value);
      if (value != expected[key]) begin
        fail($sformatf("%s: counter %s is %0d, expected %0d", phase, key, value, expected[key]));
      end
    end
  endtask

  task automatic clear_counts();
    foreach (expected[key]) begin
      int code;
      int index;
      longint unsigned value;
      void'($sscanf(key, "%d/%d", code, index));
      host_op(bf_csr_pkg::CNT_OP_CLEAR, code, index, value);
    end
    expected.delete();
  endtask

  task automatic run_phase(string name, bit expect_loss, int min_first_loss);
    longint start = cycle;
    lost_events = 0;
    first_loss = -1;
    host_reads = 0;
    host_wait_worst = 0;
    repeat (RunCycles) @(negedge clk);
    stop_all();
    if (!expect_loss && lost_events != 0) begin
      fail($sformatf("%s: %0d events lost, first after %0d cycles", name, lost_events,
                     first_loss - start));
    end
    if (expect_loss && lost_events == 0) fail($sformatf("%s: no event lost", name));
    if (expect_loss && lost_events != 0 && first_loss - start < min_first_loss) begin
      fail($sformatf("%s: first event lost after %0d cycles, before a queue could fill", name,
                     first_loss - start));
    end
    $display("csr_counters: %s: %0d host reads (worst wait %0d cycles), %0d events lost%s", name,
             host_reads, host_wait_worst, lost_events,
             first_loss < 0 ? "" : $sformatf(", first after %0d cycles", first_loss - start));
    if (!expect_loss) check_counts(name);
    clear_counts();
  endtask

  initial begin
    host_valid = 1'b0;
    host_kind = bf_csr_pkg::CNT_OP_READ;
    host_lane = '0;
    host_addr = '0;
    foreach (plan[s]) plan[s] = '{0, 0, 0, 1, 1, 0, 0};
    repeat (5) @(negedge clk);
    rst = 1'b0;
    while (sweep_busy) @(negedge clk);

    // One source at 15 events in 16 cycles to one per-stream bank, host reads
    // of that bank as fast as the register engine asks. Nothing is lost,
    // because the host takes the cycles without an event.
    plan[3] = '{1, 33, 0, 64, 1, 0, 1};
    host_on = 1;
    host_code = 33;
    host_index = 7;
    run_phase("one source at 15 events in 16 cycles, host reads", 0, 0);

    // The same on a per-port bank, spread over its codes
    plan[0] = '{1, 0, 4, 1, 1, 0, 1};
    host_on = 1;
    host_code = 1;
    host_index = 4;
    run_phase("per-port bank at 15 events in 16 cycles, host reads", 0, 0);

    // Two sources sharing one bank at one event every two cycles each, which
    // is exactly one per cycle together
    plan[3] = '{1, 36, 0, 32, 2, 0, 0};
    plan[5] = '{1, 36, 100, 32, 2, 1, 0};
    run_phase("two sources at one event per cycle together", 0, 0);

    // Loss begins above one operation per cycle. One source at one event per
    // cycle with host reads: each read waits HostWaitLimit cycles and then
    // takes a cycle from the source, so the queue fills after QueueDepth reads.
    plan[3] = '{1, 34, 0, 16, 1, 0, 0};
    host_on = 1;
    host_code = 34;
    host_index = 2;
    run_phase("one source at one event per cycle, host reads", 1, QueueDepth * HostWaitLimit);

    // Two sources at 1.5 events per cycle together
    plan[3] = '{1, 35, 0, 16, 1, 0, 0};
    plan[5] = '{1, 35, 16, 16, 2, 0, 0};
    run_phase("two sources at 1.5 events per cycle together", 1, 2 * QueueDepth);

    if (failures == 0) $display("PASS csr_counters");
    $finish;
  end

endmodule
