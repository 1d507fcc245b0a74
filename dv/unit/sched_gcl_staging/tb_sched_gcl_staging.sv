// Gate list writes of all ports interleaved word by word, each entry read
// back against a model of the per-port staging of word 0, and 64-bit reads
// of two ports in turn
module tb_sched_gcl_staging;
  import bf_pkg::*;

  localparam string TestName = "sched_gcl_staging";
  localparam int WatchdogCycles = 400_000;
  localparam logic [19:0] SchedBase = 20'h90000;
  localparam int Entries = 16;
  localparam int Rounds = 6;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string reason);
    $display("FAIL %s: %s", TestName, reason);
    $fatal(1);
  endfunction

  int cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) fail("watchdog");
    end
  end

  bf_beat_if beat_in ();
  bf_beat_if beat_out ();
  bf_egress_if egress[NumDest] ();
  bf_eof_if eof ();
  bf_time_if time_base ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic [NumPorts-1:0] hold;
  logic init_busy;
  logic irq;

  bf_sched #(
      .GCL_ENTRIES(Entries)
  ) u_dut (
      .clk      (clk),
      .rst      (rst),
      .beat_in  (beat_in),
      .beat_out (beat_out),
      .egress   (egress),
      .eof      (eof),
      .time_base(time_base),
      .cfg      (cfg),
      .pstate   (pstate),
      .hold     (hold),
      .regs     (regs),
      .cnt      (cnt),
      .init_busy(init_busy),
      .irq      (irq)
  );

  // Time base at 3.2 ns a cycle
  longint unsigned phc;

  always @(posedge clk) begin
    phc <= phc + 3;
    time_base.phc_ns <= phc;
    time_base.phc_ahead_ns <= phc + 16;
    time_base.phc_frac <= '0;
    time_base.step <= 1'b0;
    time_base.tick <= rst ? '0 : time_base.tick + 1'b1;
  end

  assign time_base.tick_gray = '0;

  for (genvar d = 0; d < NumDest; d++) begin : g_egress
    assign egress[d].head_valid  = '0;
    assign egress[d].reader_idle = 2'b11;
    for (genvar c = 0; c < NumClasses; c++) begin : g_class
      assign egress[d].head[c] = '0;
    end
    assign egress[d].copy_end = '0;
    assign egress[d].copy_unknown_len = '0;
    assign egress[d].copy_len = '{default: '0};
    assign egress[d].out_valid = 1'b0;
    assign egress[d].out_preemptable = 1'b0;
    assign egress[d].out_entry = '0;
    assign egress[d].out_host = '0;
  end

  task automatic reg_access(input logic write, input logic [15:0] offset, input logic [31:0] data,
                            output logic [31:0] rdata, input logic [3:0] strobe = 4'hF);
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = write;
    regs.addr = SchedBase | 20'(offset);
    regs.wdata = data;
    regs.wstrb = strobe;
    for (int k = 0; k < 100 && !regs.ack; k++) @(negedge clk);
    if (!regs.ack) fail($sformatf("no answer at 0x%04h", offset));
    if (regs.err)
      fail($sformatf("access at 0x%04h (write %0b, data 0x%08h) refused", offset, write, data));
    regs.req = 1'b0;
    rdata = regs.rdata;
  endtask

  function automatic logic [15:0] entry_offset(input int port, input int entry, input int word);
    return 16'h8000 + 16'(port * 'h1000) + 16'(8 * entry) + 16'(4 * word);
  endfunction

  // Model: one staged word 0 per port, and the entries as stored
  logic [9:0] staged[NumPorts];
  logic [9:0] stored_word0[NumPorts][Entries];
  logic [31:0] stored_word1[NumPorts][Entries];
  bit written[NumPorts][Entries];

  function automatic logic [31:0] random_word0();
    logic [31:0] word;
    word = '0;
    word[9:8] = 2'($urandom_range(0, 2));
    word[7:0] = 8'($urandom);
    return word;
  endfunction

  typedef struct packed {
    logic [7:0] entry;
    logic word;
    logic [31:0] data;
  } access_t;

  access_t streams[NumPorts][$];

  function automatic access_t list_access(input int entry, input bit word, input logic [31:0] data);
    access_t access;
    access.entry = 8'(entry);
    access.word  = word;
    access.data  = data;
    return access;
  endfunction

  initial begin
    logic [31:0] rdata;
    int checked;
    int split;
    int last_word0_port;
    rst = 1'b1;
    phc = 64'd5_000_000;
    beat_in.valid = 1'b0;
    beat_in.beat = '0;
    eof.valid = 1'b0;
    eof.eof = '0;
    cfg.global_cfg = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].tx_enable = 1'b1;
      cfg.port_cfg[p].max_frame_len = (LenW + 1)'(1522);
      cfg.port_cfg[p].express_class = '1;
      pstate.state[p] = '0;
      pstate.state[p].tx_active = 1'b1;
      staged[p] = '0;
      for (int e = 0; e < Entries; e++) written[p][e] = 0;
    end
    repeat (8) @(negedge clk);
    rst = 1'b0;
    repeat (20) @(negedge clk);

    // Two drivers, each programming its own port, word by word in turn
    reg_access(1'b1, entry_offset(2, 3, 0), 32'h0000_015A, rdata);
    reg_access(1'b1, entry_offset(5, 7, 0), 32'h0000_02A5, rdata);
    reg_access(1'b1, entry_offset(2, 3, 1), 32'd1_000, rdata);
    reg_access(1'b1, entry_offset(5, 7, 1), 32'd2_000, rdata);
    reg_access(1'b0, entry_offset(2, 3, 0), '0, rdata);
    if (rdata !== 32'h0000_015A) fail($sformatf("port 2 entry 3 word 0 reads 0x%08h", rdata));
    reg_access(1'b0, entry_offset(5, 7, 0), '0, rdata);
    if (rdata !== 32'h0000_02A5) fail($sformatf("port 5 entry 7 word 0 reads 0x%08h", rdata));
    reg_access(1'b0, entry_offset(2, 3, 1), '0, rdata);
    if (rdata !== 32'd1_000) fail($sformatf("port 2 entry 3 word 1 reads %0d", rdata));

    // Every port writes its own entries as word 0, word 1 pairs, sometimes
    // with an extra word 0 to another entry first, and the ports take turns
    // at random
    checked = 0;
    split = 0;
    last_word0_port = -1;
    for (int round = 0; round < Rounds; round++) begin
      for (int p = 0; p < NumPorts; p++) begin
        streams[p].delete();
        for (int e = 0; e < Entries; e++) begin
          if ($urandom_range(0, 3) == 0) begin
            streams[p].push_back(list_access($urandom_range(0, Entries - 1), 0, random_word0()));
          end
          streams[p].push_back(list_access(e, 0, random_word0()));
          streams[p].push_back(list_access(e, 1, 32'($urandom_range(64, 1_000_000))));
        end
      end
      forever begin
        int busy[$];
        int p;
        access_t access;
        busy.delete();
        for (int k = 0; k < NumPorts; k++) if (streams[k].size() > 0) busy.push_back(k);
        if (busy.size() == 0) break;
        p = busy[$urandom_range(0, busy.size()-1)];
        access = streams[p].pop_front();
        if (access.word == 1 && last_word0_port != p) split++;
        if (access.word == 0) last_word0_port = p;
        reg_access(1'b1, entry_offset(p, int'(access.entry), int'(access.word)), access.data,
                   rdata);
        if (access.word == 0) begin
          staged[p] = access.data[9:0];
        end else begin
          stored_word0[p][access.entry] = staged[p];
          stored_word1[p][access.entry] = access.data;
          written[p][access.entry] = 1;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        for (int e = 0; e < Entries; e++) begin
          if (!written[p][e]) continue;
          reg_access(1'b0, entry_offset(p, e, 0), '0, rdata);
          if (rdata !== {22'd0, stored_word0[p][e]}) begin
            fail($sformatf(
                 "round %0d port %0d entry %0d word 0 reads 0x%08h, model 0x%03h",
                 round,
                 p,
                 e,
                 rdata,
                 stored_word0[p][e]
                 ));
          end
          reg_access(1'b0, entry_offset(p, e, 1), '0, rdata);
          if (rdata !== stored_word1[p][e]) begin
            fail($sformatf(
                 "round %0d port %0d entry %0d word 1 reads %0d, model %0d",
                 round,
                 p,
                 e,
                 rdata,
                 stored_word1[p][e]
                 ));
          end
          checked++;
        end
      end
    end

    // The two drivers also read 64-bit registers of their ports in turn. A
    // high word comes from the low word read before on the same port.
    reg_access(1'b1, 16'h0208, 32'h0000_1000, rdata);
    reg_access(1'b1, 16'h020C, 32'h0000_0003, rdata);
    reg_access(1'b1, 16'h0508, 32'h0000_2000, rdata);
    reg_access(1'b1, 16'h050C, 32'h0000_0007, rdata);
    reg_access(1'b1, 16'h0204, 32'd1, rdata);
    reg_access(1'b1, 16'h0504, 32'd1, rdata);
    for (int k = 0; k < 400; k++) @(negedge clk);
    reg_access(1'b0, 16'h0204, '0, rdata);
    if (rdata[1:0] != 2'b11) fail($sformatf("port 2 control reads 0x%08h after the arm", rdata));
    reg_access(1'b0, 16'h0504, '0, rdata);
    if (rdata[1:0] != 2'b11) fail($sformatf("port 5 control reads 0x%08h after the arm", rdata));
    reg_access(1'b0, 16'h0234, '0, rdata);
    if (rdata !== 32'h0000_1000) fail($sformatf("port 2 change time low word 0x%08h", rdata));
    reg_access(1'b0, 16'h0534, '0, rdata);
    if (rdata !== 32'h0000_2000) fail($sformatf("port 5 change time low word 0x%08h", rdata));
    reg_access(1'b0, 16'h0238, '0, rdata);
    if (rdata !== 32'h0000_0003) fail($sformatf("port 2 change time high word 0x%08h", rdata));

    // Control writes while the change of port 2 is pending. The register
    // reads status, so the word written merges with 0: bit 0 set in an
    // unstrobed byte is no arm, and the status bits it reads are not written.
    for (int strobe = 0; strobe < 16; strobe++) begin
      logic [31:0] data;
      logic [31:0] merged;
      data = 32'h0000_0001;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : 8'd0;
      // A strobed arm while pending is refused
      if (merged[0]) continue;
      reg_access(1'b1, 16'h0204, data, rdata, 4'(strobe));
      reg_access(1'b0, 16'h0204, '0, rdata);
      if (rdata[1:0] != 2'b11)
        fail($sformatf("port 2 control reads 0x%08h after a write with strobes %h", rdata, strobe));
    end
    reg_access(1'b0, 16'h0538, '0, rdata);
    if (rdata !== 32'h0000_0007) fail($sformatf("port 5 change time high word 0x%08h", rdata));

    $display("%0d entries read back, %0d word 1 writes after a word 0 of another port", checked,
             split);
    if (split < 100) fail("too few interleaved entries");
    $display("PASS %s", TestName);
    $finish;
  end

endmodule
