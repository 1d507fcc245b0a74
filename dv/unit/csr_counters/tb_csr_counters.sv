// Counter banks at the worst event rates of each bank kind, with host reads
module tb_csr_counters;
  import bf_pkg::*;
  import bf_csr_pkg::*;

  localparam int Streams = 1024;
  localparam int RunCycles = 20000;
  localparam int HostGap = 7;
  // A source that leaves a gap sends nothing in one cycle of every GapPeriod
  localparam int GapPeriod = 16;
  // Longest run of MAC events to one wire bank (scan of one index with hold turns)
  localparam int MacRun = 52;
  localparam int HostWaitBound = CntHostWaitLimit + 4;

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

  // Codes by bank kind, as in the Counters section of the unit document
  int wire_codes[$] = '{0, 1, 2, 3, 4, 5, 7, 8, 9, 10, 19, 20, 21, 23, 24, 25};
  int owned[NumCntSrc][$];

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

  // Lane and bank entry of a counter, written from the register map
  function automatic bit is_wire(int code);
    foreach (wire_codes[k]) if (wire_codes[k] == code) return 1;
    return 0;
  endfunction

  function automatic int lane_of(int code, int index);
    if (code >= 32 && code < 48) return 2 * 9 + code - 32;
    return is_wire(code) ? index : 9 + index;
  endfunction

  function automatic int addr_of(int code, int index);
    if (code >= 48) return 32 + code - 48;
    return code >= 32 ? index : code;
  endfunction

  // Traffic of one phase
  typedef enum int {
    PLAN_FIXED,
    PLAN_MAC_SCAN,
    PLAN_OWNED,
    PLAN_BEAT
  } plan_kind_e;

  typedef struct {
    bit active;
    plan_kind_e kind;
    int code;
    int index_base;
    int index_span;
    int send_every;
    int phase;
    bit leave_gap;
    int amount_max;
  } source_plan_t;

  source_plan_t plan[NumCntSrc];
  int beat_codes[NumCntSrc][$];
  bit host_on = 0;
  int host_codes[$];
  int host_indices[$];
  int host_reads = 0;
  int host_wait_worst = 0;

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
      if (waited > 200) begin
        fail("host operation not answered in 200 cycles");
        break;
      end
    end
    if (waited > host_wait_worst) host_wait_worst = waited;
    value = host_value;
  endtask

  // One event of a source in this cycle
  task automatic make_event(int s, output bit valid, output int code, output int index,
                            output int amount);
    longint t = cycle + longint'(plan[s].phase);
    int wire_count = wire_codes.size();
    int list_count = beat_codes[s].size();
    int pick;
    valid = 0;
    code = plan[s].code;
    index = plan[s].index_base + int'(t % plan[s].index_span);
    amount = plan[s].amount_max > 1 ? $urandom_range(1, plan[s].amount_max) : 1;
    if (t % plan[s].send_every != 0) return;
    if (plan[s].leave_gap && cycle % GapPeriod == 0) return;
    valid = 1;
    unique case (plan[s].kind)
      PLAN_FIXED: ;
      PLAN_MAC_SCAN: begin
        // Every wire pair of one index in turn, then the next index
        index = int'((t / MacRun) % 9);
        pick  = int'(t % longint'(wire_count));
        code  = wire_codes[pick];
      end
      PLAN_OWNED: begin
        code  = owned[s][$urandom_range(0, owned[s].size() - 1)];
        index = $urandom_range(0, 3) == 0 ? plan[s].index_base : $urandom_range(0, 8);
      end
      PLAN_BEAT: begin
        // One code of the list per cycle, each code at most every other cycle
        pick  = int'((t / longint'(plan[s].send_every)) % longint'(list_count));
        code  = beat_codes[s][pick];
        index = $urandom_range(plan[s].index_base, plan[s].index_base + plan[s].index_span - 1);
      end
      default: ;
    endcase
  endtask

  // Sources drive at the negative edge
  initial begin
    event_valid = '0;
    event_data  = '0;
    forever begin
      @(negedge clk);
      for (int s = 0; s < NumCntSrc; s++) begin
        bit valid;
        int code;
        int index;
        int amount;
        event_valid[s] = 1'b0;
        if (!rst && plan[s].active) begin
          make_event(s, valid, code, index, amount);
          if (valid) begin
            event_valid[s] = 1'b1;
            event_data[s].counter = 6'(code);
            event_data[s].index = StreamW'(index);
            event_data[s].amount = 16'(amount);
            expected[key_of(code, index)] += longint'(amount);
          end
        end
      end
    end
  end

  // Host reads, one every HostGap cycles at most
  initial begin
    forever begin
      longint unsigned value;
      int pick;
      wait (host_on);
      pick = $urandom_range(0, host_codes.size() - 1);
      host_op(bf_csr_pkg::CNT_OP_READ, host_codes[pick], host_indices[pick], value);
      host_reads++;
      repeat (HostGap - 3) @(negedge clk);
    end
  end

  task automatic host_reads_of(int code, int index);
    host_codes.push_back(code);
    host_indices.push_back(index);
    host_on = 1;
  endtask

  task automatic stop_all();
    for (int s = 0; s < NumCntSrc; s++) plan[s].active = 0;
    host_on = 0;
    host_codes.delete();
    host_indices.delete();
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
    dut.u_counters_chk.overload_expected = expect_loss;
    repeat (RunCycles) @(negedge clk);
    stop_all();
    dut.u_counters_chk.overload_expected = 1'b0;
    if (!expect_loss && lost_events != 0) begin
      fail($sformatf("%s: %0d events lost, first after %0d cycles", name, lost_events,
                     first_loss - start));
    end
    if (!expect_loss && host_wait_worst > HostWaitBound) begin
      fail($sformatf("%s: host waited %0d cycles", name, host_wait_worst));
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

  function automatic source_plan_t fixed(int code, int base, int span, int every, int phase,
                                         bit gap);
    return '{1, PLAN_FIXED, code, base, span, every, phase, gap, 1};
  endfunction

  // Worst load of every bank kind, as derived in the unit document
  task automatic plan_mac_scan();
    plan[CntSrcMac] = '{1, PLAN_MAC_SCAN, 0, 0, 1, 1, 0, 0, 4000};
  endtask

  task automatic plan_forwarding(int hot_index);
    foreach (owned[s]) begin
      if (s != CntSrcMac && owned[s].size() != 0) begin
        plan[s] = '{1, PLAN_OWNED, 0, hot_index, 1, 1, 0, 0, 65535};
      end
    end
  endtask

  task automatic plan_streams();
    plan[CntSrcParse] = '{1, PLAN_BEAT, 32, 0, Streams, 2, 0, 0, 1};
    plan[CntSrcPsfp] = '{1, PLAN_BEAT, 33, 0, Streams, 2, 1, 0, 1};
    plan[CntSrcFrer] = '{1, PLAN_BEAT, 38, 0, Streams, 1, 0, 0, 1};
    plan[CntSrcSched] = '{1, PLAN_BEAT, 44, 0, Streams, 2, 0, 0, 1};
    plan[CntSrcColor] = '{1, PLAN_BEAT, 45, 0, Streams, 2, 1, 0, 1};
  endtask

  initial begin
    host_valid = 1'b0;
    host_kind = bf_csr_pkg::CNT_OP_READ;
    host_lane = '0;
    host_addr = '0;
    foreach (plan[s]) plan[s] = '{0, PLAN_FIXED, 0, 0, 1, 1, 0, 0, 1};
    owned[CntSrcMac] = '{6, 14};
    owned[CntSrcParse] = '{17};
    owned[CntSrcFdb] = '{11, 12, 16, 17};
    owned[CntSrcBuf] = '{6, 14, 15, 18};
    owned[CntSrcQm] = '{13, 48, 49, 50, 51, 52, 53, 54, 55};
    owned[CntSrcEdit] = '{26, 27, 28, 29, 30};
    beat_codes[CntSrcParse] = '{32};
    beat_codes[CntSrcPsfp] = '{33, 34, 35, 36, 37};
    // Two events per beat, first and second, each code every other cycle
    beat_codes[CntSrcFrer] = '{38, 42};
    beat_codes[CntSrcSched] = '{44};
    beat_codes[CntSrcColor] = '{45};
    repeat (5) @(negedge clk);
    rst = 1'b0;
    while (sweep_busy) @(negedge clk);

    // One source at 15 events in 16 cycles to one per-stream bank, host reads
    // of that bank as fast as the register engine asks
    plan[CntSrcPsfp] = fixed(33, 0, 64, 1, 0, 1);
    host_reads_of(33, 7);
    run_phase("one source at 15 events in 16 cycles, host reads", 0, 0);

    // The same on a wire bank
    plan[CntSrcMac] = fixed(0, 4, 1, 1, 0, 1);
    host_reads_of(1, 4);
    run_phase("wire bank at 15 events in 16 cycles, host reads", 0, 0);

    // Two sources sharing one bank at one event every two cycles each, which
    // is exactly one per cycle together
    plan[CntSrcPsfp] = fixed(36, 0, 32, 2, 0, 0);
    plan[CntSrcBuf] = fixed(36, 100, 32, 2, 1, 0);
    run_phase("two sources at one event per cycle together", 0, 0);

    // MAC scan at one event per cycle in runs of MacRun per index, host reads
    // of the wire counters of two indices
    plan_mac_scan();
    host_reads_of(0, 3);
    host_reads_of(25, 3);
    host_reads_of(8, 8);
    run_phase("MAC scan at one event per cycle, host reads", 0, 0);

    // Every owner of a forwarding code at one event per cycle with amounts up
    // to 65,535, a quarter to index 5, host reads of that bank
    plan_forwarding(5);
    host_reads_of(6, 5);
    host_reads_of(14, 5);
    host_reads_of(53, 5);
    host_reads_of(30, 5);
    run_phase("forwarding owners at one event per cycle each, host reads", 0, 0);

    // Per-stream sources at one event per beat and code, two for FRER
    plan_streams();
    host_reads_of(38, 17);
    host_reads_of(42, 17);
    host_reads_of(33, 900);
    run_phase("per-stream sources at the pipeline rate, host reads", 0, 0);

    // All of the above at once, host reads across the bank kinds
    plan_mac_scan();
    plan_forwarding(2);
    plan_streams();
    host_reads_of(1, 2);
    host_reads_of(13, 2);
    host_reads_of(50, 8);
    host_reads_of(44, 3);
    host_reads_of(27, 7);
    run_phase("every source at its worst rate together, host reads", 0, 0);

    // Overload, which the units never offer. One source at one event per
    // cycle with host reads: each read waits CntHostWaitLimit cycles and then
    // takes a cycle from the source, so the queue fills after about
    // CntQueueDepth reads.
    plan[CntSrcPsfp] = fixed(34, 0, 16, 1, 0, 0);
    host_reads_of(34, 2);
    run_phase("overload: one source at one event per cycle, host reads", 1,
              (CntQueueDepth - 1) * CntHostWaitLimit);

    // Two sources at 1.5 events per cycle together on one per-stream bank
    plan[CntSrcPsfp] = fixed(35, 0, 16, 1, 0, 0);
    plan[CntSrcBuf] = fixed(35, 16, 16, 2, 0, 0);
    run_phase("overload: two sources at 1.5 events per cycle together", 1,
              2 * (CntQueueDepth - 1));

    if (failures == 0) $display("PASS csr_counters");
    $finish;
  end

endmodule
