// Stream filter stage of bf_psfp against a model of the filter table
module tb_psfp_sdu;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  localparam int Streams = 64;
  localparam longint Latency = 7;
  localparam longint CountLatency = 7;
  localparam int WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = ~clk;

  `include "bf_psfp_tb.svh"

  // Filter model, in the management data layout
  typedef struct {
    logic valid;
    logic block_oversize;
    logic blocked;
    logic prio_override;
    logic [2:0] prio;
    int max_sdu;
    logic [9:0] meter;
    logic meter_enable;
    logic [9:0] ats;
    logic ats_enable;
    logic [4:0] gate;
    logic gate_enable;
  } filter_m;

  filter_m model[Streams];
  int viol_queue[$];

  `include "bf_beat_tb.svh"

  int expected_count_code[$];
  int expected_count_index[$];
  longint expected_count_cycle[$];

  longint cycle;
  int checked;
  int counts_checked;
  int stat_pass;
  int stat_sdu;
  int stat_filter;
  int stat_blocks;
  int stat_late;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    $display("FAIL psfp_sdu: %s", reason);
    $fatal(1);
  endtask

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("cycle watchdog expired");
  end

  function automatic logic [MgmtDataW-1:0] pack(filter_m f);
    logic [MgmtDataW-1:0] data;
    data        = '0;
    data[0]     = f.valid;
    data[1]     = f.block_oversize;
    data[2]     = f.blocked;
    data[3]     = f.prio_override;
    data[6:4]   = f.prio;
    data[26:16] = 11'(f.max_sdu);
    data[41:32] = f.meter;
    data[47]    = f.meter_enable;
    data[57:48] = f.ats;
    data[63]    = f.ats_enable;
    data[68:64] = f.gate;
    data[79]    = f.gate_enable;
    return data;
  endfunction

  function automatic filter_m unpack(logic [MgmtDataW-1:0] data);
    filter_m f;
    f.valid          = data[0];
    f.block_oversize = data[1];
    f.blocked        = data[2];
    f.prio_override  = data[3];
    f.prio           = data[6:4];
    f.max_sdu        = int'(data[26:16]);
    f.meter          = data[41:32];
    f.meter_enable   = data[47];
    f.ats            = data[57:48];
    f.ats_enable     = data[63];
    f.gate           = data[68:64];
    f.gate_enable    = data[79];
    return f;
  endfunction

  function automatic void expect_count(int code, int index);
    expected_count_code.push_back(code);
    expected_count_index.push_back(index);
    expected_count_cycle.push_back(cycle + CountLatency);
  endfunction

  // Model of one beat
  function automatic beat_t model_beat(beat_t beat);
    beat_t want;
    want = beat;
    if (beat.mgmt_valid) begin
      int index;
      index = int'(beat.mgmt.index);
      if (beat.mgmt.table_id == TBL_FILTER) begin
        if (index >= Streams || !(beat.mgmt.op inside {MGMT_READ, MGMT_WRITE})) begin
          want.mgmt.error = 1'b1;
        end else if (beat.mgmt.op == MGMT_WRITE) begin
          model[index]   = unpack(beat.mgmt.data);
          want.mgmt.done = 1'b1;
        end else begin
          want.mgmt.data = pack(model[index]);
          want.mgmt.done = 1'b1;
        end
      end
    end else begin
      int stream;
      stream = int'(beat.frame.sid);
      if (beat.frame.sid_valid && stream < Streams && beat.frame.drop == DROP_NONE &&
          !(beat.frame.at_eof && !beat.frame.good) && model[stream].valid) begin
        if (model[stream].blocked) begin
          want.frame.drop = DROP_FILTER;
          want.frame.dest = '0;
          expect_count(CNT_STREAM_FILTER, stream);
          stat_filter++;
        end else if (beat.frame.len_valid && int'(beat.frame.len) > model[stream].max_sdu) begin
          want.frame.drop = DROP_SDU;
          want.frame.dest = '0;
          expect_count(CNT_STREAM_SDU, stream);
          stat_sdu++;
          if (model[stream].block_oversize) begin
            model[stream].blocked = 1'b1;
            stat_blocks++;
          end
        end else begin
          expect_count(CNT_STREAM_PASS, stream);
          stat_pass++;
          if (!beat.frame.len_valid) begin
            want.frame.sdu_check = 1'b1;
            want.frame.max_sdu   = len_t'(model[stream].max_sdu);
          end
          if (model[stream].prio_override) want.frame.prio = model[stream].prio;
          want.frame.ats_valid = model[stream].ats_enable;
          want.frame.ats       = model[stream].ats;
        end
      end
    end
    return want;
  endfunction

  function automatic void model_viol(int stream);
    expect_count(CNT_STREAM_SDU, stream);
    stat_late++;
    if (stream < Streams && model[stream].valid && model[stream].block_oversize &&
        !model[stream].blocked) begin
      model[stream].blocked = 1'b1;
      stat_blocks++;
    end
  endfunction

  // Output checkers
  always @(negedge clk) begin
    if (!rst && beat_out.valid) begin
      beat_t want;
      take_expected(cycle, want);
      if (beat_out.beat !== want) begin
        fail($sformatf(
             "beat mismatch at cycle %0d: sid %0d drop %0d/%0d prio %0d/%0d sdu_check %b/%b max_sdu %0d/%0d done %b/%b error %b/%b",
             cycle,
             want.frame.sid,
             beat_out.beat.frame.drop,
             want.frame.drop,
             beat_out.beat.frame.prio,
             want.frame.prio,
             beat_out.beat.frame.sdu_check,
             want.frame.sdu_check,
             beat_out.beat.frame.max_sdu,
             want.frame.max_sdu,
             beat_out.beat.mgmt.done,
             want.mgmt.done,
             beat_out.beat.mgmt.error,
             want.mgmt.error
             ));
      end
      checked++;
    end
    if (!rst && cnt.valid) begin
      if (expected_count_code.size() == 0) fail("unexpected counter event");
      if (cycle != expected_count_cycle[0] || int'(cnt.counter) != expected_count_code[0] ||
          int'(cnt.index) != expected_count_index[0] || cnt.amount != 16'd1) begin
        fail($sformatf(
             "counter event %0d/%0d amount %0d at %0d, expected %0d/%0d at %0d",
             cnt.counter,
             cnt.index,
             cnt.amount,
             cycle,
             expected_count_code[0],
             expected_count_index[0],
             expected_count_cycle[0]
             ));
      end
      void'(expected_count_code.pop_front());
      void'(expected_count_index.pop_front());
      void'(expected_count_cycle.pop_front());
      counts_checked++;
    end
    if (!rst && expected_count_cycle.size() != 0 && expected_count_cycle[0] < cycle) begin
      fail($sformatf(
           "counter event %0d/%0d missing", expected_count_code[0], expected_count_index[0]));
    end
  end

  // One cycle of stimulus, driven at the negedge. The model takes the beat
  // of this cycle, or else the oldest late event that arrived before it.
  logic last_beat;

  task automatic drive(logic has_beat, beat_t beat, logic has_viol, int viol_stream);
    @(negedge clk);
    if (last_beat) has_beat = 1'b0;
    beat_in.valid  = has_beat;
    beat_in.beat   = has_beat ? beat : '0;
    sdu_viol.valid = has_viol;
    sdu_viol.index = stream_t'(viol_stream);
    if (has_beat) begin
      expect_beat(model_beat(beat), cycle + Latency);
    end else if (viol_queue.size() != 0) begin
      model_viol(viol_queue.pop_front());
    end
    if (has_viol) viol_queue.push_back(viol_stream);
    last_beat = has_beat;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) drive(1'b0, '0, 1'b0, 0);
  endtask

  function automatic beat_t mgmt(table_e table_id, mgmt_op_e op, int index, filter_m f);
    beat_t beat;
    beat = mgmt_request(table_id, op, index,
                        (op == MGMT_WRITE) ? pack(f) : MgmtDataW'({$urandom, $urandom}));
    beat.frame.sid = stream_t'($urandom);
    beat.frame.len = len_t'($urandom);
    return beat;
  endfunction

  function automatic filter_m random_filter();
    filter_m f;
    f.valid          = ($urandom_range(0, 7) != 0);
    f.block_oversize = $urandom_range(0, 1);
    f.blocked        = ($urandom_range(0, 9) == 0);
    f.prio_override  = $urandom_range(0, 1);
    f.prio           = 3'($urandom);
    f.max_sdu        = $urandom_range(60, 1600);
    f.meter          = 10'($urandom);
    // Meters have their own test
    f.meter_enable   = 1'b0;
    f.ats            = 10'($urandom);
    f.ats_enable     = $urandom_range(0, 1);
    f.gate           = 5'($urandom);
    f.gate_enable    = $urandom_range(0, 1);
    return f;
  endfunction

  function automatic beat_t frame(int stream);
    beat_t beat;
    int base;
    beat                    = '0;
    beat.frame.sid_valid    = ($urandom_range(0, 9) != 0);
    beat.frame.sid          = stream_t'(stream);
    beat.frame.ctx          = ctx_t'($urandom_range(0, 16));
    beat.frame.head         = cell_t'($urandom);
    beat.frame.dest         = dest_t'($urandom);
    beat.frame.prio         = 3'($urandom);
    beat.frame.vid          = vid_t'($urandom);
    beat.frame.len_valid    = $urandom_range(0, 1);
    beat.frame.at_eof       = beat.frame.len_valid;
    beat.frame.good         = ($urandom_range(0, 19) != 0);
    beat.frame.ct_candidate = !beat.frame.len_valid;
    base                    = (stream < Streams) ? model[stream].max_sdu : 800;
    beat.frame.len          = len_t'($urandom_range(base > 70 ? base - 10 : 60, base + 10));
    beat.frame.drop         = ($urandom_range(0, 19) == 0) ? DROP_VLAN : DROP_NONE;
    if (beat.frame.drop != DROP_NONE) beat.frame.dest = '0;
    return beat;
  endfunction

  int streams_used[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 40, 63, 64, 70, 1000};

  initial begin
    filter_m f;
    cycle                  = 0;
    checked                = 0;
    counts_checked         = 0;
    stat_pass              = 0;
    stat_sdu               = 0;
    stat_filter            = 0;
    stat_blocks            = 0;
    stat_late              = 0;
    last_beat              = 1'b0;
    idle_inputs();
    time_base.phc_ns       = '0;
    time_base.phc_frac     = '0;
    time_base.phc_ahead_ns = '0;
    time_base.tick         = '0;
    time_base.tick_gray    = '0;
    time_base.step         = 1'b0;
    cfg.global_cfg         = '0;
    for (int p = 0; p < NumPorts; p++) cfg.port_cfg[p] = '0;
    for (int s = 0; s < Streams; s++) model[s] = unpack('0);
    void'($urandom(32'd5120));

    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (!init_busy) fail("init_busy low right after reset");
    while (init_busy) @(negedge clk);

    // Cleared by the sweep
    for (int s = 0; s < Streams; s++) drive(1'b1, mgmt(TBL_FILTER, MGMT_READ, s, f), 1'b0, 0);
    idle(2);

    // Directed: a length above the maximum SDU blocks, and then everything
    // of that stream is dropped as filtered
    f = unpack('0);
    f.valid = 1'b1;
    f.block_oversize = 1'b1;
    f.max_sdu = 200;
    drive(1'b1, mgmt(TBL_FILTER, MGMT_WRITE, 0, f), 1'b0, 0);
    idle(1);
    begin
      beat_t beat;
      beat = frame(0);
      beat.frame.sid_valid = 1'b1;
      beat.frame.drop = DROP_NONE;
      beat.frame.good = 1'b1;
      beat.frame.len_valid = 1'b1;
      beat.frame.at_eof = 1'b1;
      beat.frame.len = 200;
      drive(1'b1, beat, 1'b0, 0);
      idle(1);
      beat.frame.len = 201;
      drive(1'b1, beat, 1'b0, 0);
      idle(1);
      beat.frame.len = 64;
      drive(1'b1, beat, 1'b0, 0);
      idle(1);
      if (stat_pass != 1 || stat_sdu != 1 || stat_filter != 1 || stat_blocks != 1) begin
        fail("directed blocking sequence not modelled as expected");
      end
    end

    // Directed: a late event right after a beat of the same stream
    f.blocked = 1'b0;
    drive(1'b1, mgmt(TBL_FILTER, MGMT_WRITE, 1, f), 1'b0, 0);
    idle(1);
    begin
      beat_t beat;
      beat = frame(1);
      beat.frame.sid_valid = 1'b1;
      beat.frame.drop = DROP_NONE;
      beat.frame.len_valid = 1'b0;
      beat.frame.at_eof = 1'b0;
      drive(1'b1, beat, 1'b1, 1);
      idle(1);
      drive(1'b1, beat, 1'b0, 0);
      idle(1);
    end

    // Random filters on the first streams
    for (int s = 0; s < 12; s++) begin
      drive(1'b1, mgmt(TBL_FILTER, MGMT_WRITE, s, random_filter()), 1'b0, 0);
    end

    // Random traffic with late events in any cycle
    for (int k = 0; k < 20000; k++) begin
      int choice;
      int stream;
      beat_t beat;
      choice = $urandom_range(0, 99);
      stream = streams_used[$urandom_range(0, streams_used.size()-1)];
      if (choice < 70) begin
        beat = frame(stream);
      end else if (choice < 76) begin
        beat = mgmt(TBL_FILTER, MGMT_WRITE, stream, random_filter());
      end else if (choice < 82) begin
        beat = mgmt(TBL_FILTER, MGMT_READ, stream, f);
      end else if (choice < 84) begin
        beat = mgmt(TBL_ATS, mgmt_op_e'($urandom_range(0, 1)), stream, f);
      end else if (choice < 86) begin
        beat = mgmt(TBL_FRER_GEN, MGMT_READ, stream, f);
      end else begin
        beat = frame(stream);
      end
      drive($urandom_range(0, 4) != 0, beat, $urandom_range(0, 6) == 0, streams_used[$urandom_range(
            0, streams_used.size()-1)] % 1024);
    end

    // Drain and read every filter back
    idle(12);
    for (int s = 0; s < Streams; s++) begin
      drive(1'b1, mgmt(TBL_FILTER, MGMT_READ, s, f), 1'b0, 0);
      idle(1);
    end
    idle(8);

    if (expected_beat.size() != 0) fail("beats missing at the output");
    if (expected_count_code.size() != 0) fail("counter events missing");
    if (stat_pass < 500 || stat_sdu < 200 || stat_filter < 200 || stat_blocks < 50 || stat_late < 500) begin
      fail($sformatf(
           "too few cases (pass %0d, sdu %0d, filter %0d, blocks %0d, late %0d)",
           stat_pass,
           stat_sdu,
           stat_filter,
           stat_blocks,
           stat_late
           ));
    end

    // Register window
    @(negedge clk);
    regs.req  = 1'b1;
    regs.we   = 1'b0;
    regs.addr = 20'h50000;
    while (!regs.ack) @(negedge clk);
    if (regs.err || regs.rdata != 32'd0) fail("status register");
    @(negedge clk);
    regs.req = 1'b0;
    @(negedge clk);
    regs.req  = 1'b1;
    regs.addr = 20'h50004;
    while (!regs.ack) @(negedge clk);
    if (!regs.err || regs.rdata != 32'd0) fail("unmapped register answered");
    @(negedge clk);
    regs.req = 1'b0;
    @(negedge clk);
    regs.req  = 1'b1;
    regs.we   = 1'b1;
    regs.addr = 20'h50000;
    while (!regs.ack) @(negedge clk);
    if (!regs.err) fail("write to the status register was not refused");
    @(negedge clk);
    regs.req = 1'b0;
    idle(2);
    $display(
        "psfp_sdu: %0d beats, %0d counter events; pass %0d, sdu %0d, filtered %0d, late %0d, blocked %0d",
        checked, counts_checked, stat_pass, stat_sdu, stat_filter, stat_late, stat_blocks);
    $display("PASS psfp_sdu");
    $finish;
  end

endmodule
