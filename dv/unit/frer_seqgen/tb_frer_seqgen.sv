// Sequence generation of bf_frer against a model of the generation table
module tb_frer_seqgen;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  localparam string TestName = "frer_seqgen";
  localparam int Streams = 64;
  localparam longint Latency = 4;
  localparam int WatchdogCycles = 200000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst = 1'b1;

  `include "bf_frer_tb.svh"

  // Model of the generation table
  logic model_enable[Streams];
  seq_t model_next[Streams];

  `include "bf_beat_tb.svh"

  longint cycle = 0;
  int checked = 0;
  int numbered = 0;
  int wraps = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Output checker
  always @(negedge clk) begin
    if (!rst && beat_out.valid) begin
      beat_t want;
      take_expected(cycle, want);
      if (beat_out.beat !== want) begin
        fail($sformatf(
             "beat mismatch: seq %h op %0d mgmt done %b error %b data %h, expected seq %h op %0d done %b error %b data %h",
             beat_out.beat.frame.seq,
             beat_out.beat.frame.rtag_op,
             beat_out.beat.mgmt.done,
             beat_out.beat.mgmt.error,
             beat_out.beat.mgmt.data[31:0],
             want.frame.seq,
             want.frame.rtag_op,
             want.mgmt.done,
             want.mgmt.error,
             want.mgmt.data[31:0]
             ));
      end
      checked++;
    end
    // No recovery instance is enabled here, so nothing is counted
    if (!rst && (cnt.valid || irq)) fail("counter or interrupt not idle");
  end

  // Drive one beat at the next negedge, and the expected result with it
  task automatic send(beat_t beat, beat_t want);
    @(negedge clk);
    beat_in.valid = 1'b1;
    beat_in.beat  = beat;
    expect_beat(want, cycle + Latency);
    @(negedge clk);
    beat_in.valid = 1'b0;
    beat_in.beat  = '0;
  endtask

  function automatic beat_t frame_beat(int stream, logic sid_valid);
    beat_t beat;
    beat                 = '0;
    beat.frame.sid_valid = sid_valid;
    beat.frame.sid       = stream_t'(stream);
    beat.frame.good      = 1'b1;
    beat.frame.len_valid = 1'b1;
    beat.frame.len       = len_t'(64 + $urandom_range(0, 1400));
    beat.frame.seq       = seq_t'($urandom);
    beat.frame.rtag_op   = RTAG_KEEP;
    beat.frame.dest      = dest_t'($urandom);
    return beat;
  endfunction

  // Model of one frame beat
  function automatic beat_t model_frame(beat_t beat);
    beat_t want;
    int stream;
    want   = beat;
    stream = int'(beat.frame.sid);
    if (beat.frame.sid_valid && stream < Streams && !beat.frame.rtag_valid &&
        beat.frame.drop == DROP_NONE && !(beat.frame.at_eof && !beat.frame.good) &&
        model_enable[stream]) begin
      want.frame.seq     = model_next[stream];
      want.frame.rtag_op = RTAG_INSERT;
      if (model_next[stream] == 16'hFFFF) wraps++;
      model_next[stream] = model_next[stream] + 16'd1;
      numbered++;
    end
    return want;
  endfunction

  function automatic beat_t mgmt_beat(table_e table_id, mgmt_op_e op, int index, logic enable,
                                      seq_t next);
    beat_t beat;
    beat = mgmt_request(table_id, op, index, '0);
    beat.mgmt.data[0] = enable;
    beat.mgmt.data[31:16] = next;
    beat.frame.sid = stream_t'($urandom);
    return beat;
  endfunction

  function automatic beat_t model_mgmt(beat_t beat);
    beat_t want;
    int index;
    want  = beat;
    index = int'(beat.mgmt.index);
    // Recovery entries are never written here and read back cleared
    if (beat.mgmt.table_id == TBL_FRER_REC) begin
      if (index >= Streams || beat.mgmt.op != MGMT_READ) begin
        want.mgmt.error = 1'b1;
      end else begin
        want.mgmt.data = '0;
        want.mgmt.done = 1'b1;
      end
    end else if (beat.mgmt.table_id == TBL_FRER_GEN) begin
      if (index >= Streams || !(beat.mgmt.op inside {MGMT_READ, MGMT_WRITE})) begin
        want.mgmt.error = 1'b1;
      end else if (beat.mgmt.op == MGMT_WRITE) begin
        model_enable[index] = beat.mgmt.data[0];
        model_next[index]   = beat.mgmt.data[31:16];
        want.mgmt.done      = 1'b1;
      end else begin
        want.mgmt.data        = '0;
        want.mgmt.data[0]     = model_enable[index];
        want.mgmt.data[31:16] = model_next[index];
        want.mgmt.done        = 1'b1;
      end
    end
    return want;
  endfunction

  task automatic send_frame(int stream);
    beat_t beat;
    beat = frame_beat(stream, 1'b1);
    send(beat, model_frame(beat));
  endtask

  task automatic send_mgmt(table_e table_id, mgmt_op_e op, int index, logic enable, seq_t next);
    beat_t beat;
    beat = mgmt_beat(table_id, op, index, enable, next);
    send(beat, model_mgmt(beat));
  endtask

  task automatic gap(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    idle_inputs();
    for (int s = 0; s < Streams; s++) begin
      model_enable[s] = 1'b0;
      model_next[s]   = '0;
    end
    void'($urandom(32'd20261220));

    repeat (4) @(negedge clk);
    rst = 1'b0;
    @(negedge clk);
    if (!init_busy) fail("init_busy low right after reset");
    while (init_busy) @(negedge clk);

    // Every entry reads back cleared after the sweep
    for (int s = 0; s < Streams; s++) send_mgmt(TBL_FRER_GEN, MGMT_READ, s, 1'b0, '0);

    // Enable half of the streams, some just below the wrap
    for (int s = 0; s < Streams; s += 2) begin
      seq_t start;
      start = (s % 4 == 0) ? 16'hFFFF - seq_t'(s % 7) : seq_t'($urandom);
      send_mgmt(TBL_FRER_GEN, MGMT_WRITE, s, 1'b1, start);
    end

    // Back-to-back beats of one stream across the wrap
    for (int k = 0; k < 20; k++) send_frame(0);
    for (int k = 0; k < 20; k++) send_frame(4);

    // Two streams interleaved, and a disabled one between
    for (int k = 0; k < 30; k++) begin
      send_frame(8);
      send_frame(12);
      send_frame(9);
    end

    // A write right before a frame of the same stream takes effect for it
    send_mgmt(TBL_FRER_GEN, MGMT_WRITE, 16, 1'b1, 16'hFFFE);
    send_frame(16);
    send_frame(16);
    send_frame(16);
    send_mgmt(TBL_FRER_GEN, MGMT_READ, 16, 1'b0, '0);
    send_mgmt(TBL_FRER_GEN, MGMT_WRITE, 16, 1'b0, 16'h1234);
    send_frame(16);

    // Frames that must not take a number
    begin
      beat_t beat;
      beat = frame_beat(20, 1'b0);
      send(beat, model_frame(beat));
      beat = frame_beat(20, 1'b1);
      beat.frame.rtag_valid = 1'b1;
      send(beat, model_frame(beat));
      beat = frame_beat(20, 1'b1);
      beat.frame.drop = DROP_FILTER;
      send(beat, model_frame(beat));
      beat = frame_beat(20, 1'b1);
      beat.frame.at_eof = 1'b1;
      beat.frame.good = 1'b0;
      send(beat, model_frame(beat));
    end

    // Tables without an owner here, a cleared recovery entry, and indexes out of range
    send_mgmt(TBL_FRER_REC, MGMT_READ, 3, 1'b0, '0);
    send_mgmt(TBL_FRER_GEN, MGMT_READ, Streams + 5, 1'b0, '0);
    send_mgmt(TBL_FRER_GEN, MGMT_WRITE, Streams, 1'b1, '0);
    send_mgmt(TBL_FILTER, MGMT_READ, 3, 1'b0, '0);

    // Random mix with random gaps
    for (int k = 0; k < 3000; k++) begin
      int choice;
      int stream;
      choice = $urandom_range(0, 99);
      stream = $urandom_range(0, 7) * 4 + $urandom_range(0, 1);
      if (choice < 85) begin
        send_frame(stream);
      end else if (choice < 92) begin
        send_mgmt(TBL_FRER_GEN, MGMT_WRITE, stream, $urandom_range(0, 3) != 0,
                  16'hFFFF - seq_t'($urandom_range(0, 3)));
      end else begin
        send_mgmt(TBL_FRER_GEN, MGMT_READ, stream, 1'b0, '0);
      end
      if ($urandom_range(0, 3) == 0) gap($urandom_range(1, 3));
    end

    // Final table contents
    for (int s = 0; s < Streams; s++) send_mgmt(TBL_FRER_GEN, MGMT_READ, s, 1'b0, '0);

    gap(10);
    if (expected_beat.size() != 0) fail("beats missing at the output");
    if (numbered < 1000 || wraps < 10)
      fail($sformatf("too little numbering (%0d beats, %0d wraps)", numbered, wraps));

    // Register window
    @(negedge clk);
    regs.req  = 1'b1;
    regs.we   = 1'b0;
    regs.addr = 20'h60000;
    while (!regs.ack) @(negedge clk);
    if (regs.err || regs.rdata != 32'd0) fail("status register");
    @(negedge clk);
    regs.req = 1'b0;
    @(negedge clk);
    regs.req = 1'b1;
    regs.we  = 1'b1;
    while (!regs.ack) @(negedge clk);
    if (!regs.err) fail("write to the status register was not refused");
    @(negedge clk);
    regs.req = 1'b0;
    gap(2);

    $display("frer_seqgen: %0d beats checked, %0d numbered, %0d wraps", checked, numbered, wraps);
    pass();
  end

endmodule
