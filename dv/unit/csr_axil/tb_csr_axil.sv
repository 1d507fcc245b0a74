// bf_csr through its AXI4-Lite port, with stand-ins for the units
module tb_csr_axil;
  import bf_pkg::*;

  localparam string TestName = "csr_axil";
  localparam int WatchdogCycles = 1000000;
  localparam int SilentWindow = 9;
  localparam int UnitWords = 16;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  // Register map as documented
  localparam logic [19:0] AddrId = 20'h00000;
  localparam logic [19:0] AddrVersion = 20'h00004;
  localparam logic [19:0] AddrScratch = 20'h00008;
  localparam logic [19:0] AddrRtag = 20'h0000C;
  localparam logic [19:0] AddrInit = 20'h00010;
  localparam logic [19:0] AddrHostPvid = 20'h00014;
  localparam logic [19:0] AddrIrqStatus = 20'h00020;
  localparam logic [19:0] AddrIrqMask = 20'h00024;
  localparam logic [19:0] AddrTableData = 20'h00100;
  localparam logic [19:0] AddrTableCmd = 20'h00140;
  localparam logic [19:0] AddrTableStatus = 20'h00144;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 10)

  logic   rst = 1'b1;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite
  logic [19:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [19:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  logic init_busy_in;
  logic [7:0] irq_src;
  logic irq;

  bf_reg_if regs_if[NumRegWin] ();
  bf_mgmt_if mgmt_host ();
  bf_beat_if mgmt_done ();
  bf_cnt_if cnt_if[NumCntSrc] ();
  bf_cfg_if cfg ();

  bf_csr dut (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .regs          (regs_if),
      .mgmt_host     (mgmt_host),
      .mgmt_done     (mgmt_done),
      .cnt           (cnt_if),
      .cfg           (cfg),
      .init_busy     (init_busy_in),
      .irq_src       (irq_src),
      .irq           (irq)
  );

  // Random sources send forwarding codes they do not own in the bridge
  initial dut.u_counters.u_counters_chk.owners_only = 1'b0;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf(
         "cycle watchdog expired (engine state %0d, arvalid %b, rvalid %b, awvalid %b, wvalid %b, bvalid %b)",
         dut.eng_state,
         arvalid,
         rvalid,
         awvalid,
         wvalid,
         bvalid
         ));
  end

  // AXI4-Lite master

  task automatic axi_write(logic [19:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    int order;
    order = $urandom_range(0, 2);
    fork
      begin
        @(negedge clk);
        if (order == 1) repeat ($urandom_range(1, 5)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 20'($urandom);
      end
      begin
        @(negedge clk);
        if (order == 2) repeat ($urandom_range(1, 5)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
    join
    repeat ($urandom_range(0, 4)) @(negedge clk);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 20'($urandom);
    repeat ($urandom_range(0, 4)) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_expect(logic [19:0] addr, logic [31:0] data, logic [3:0] strb,
                              logic [1:0] want);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    if (resp !== want) fail($sformatf("write %h: response %b, expected %b", addr, resp, want));
  endtask

  task automatic read_expect(logic [19:0] addr, logic [31:0] want, logic [1:0] want_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== want_resp || data !== want) begin
      fail($sformatf("read %h: %h/%b, expected %h/%b", addr, data, resp, want, want_resp));
    end
  endtask

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // Unit windows: a small register file each, word 15 read-only, and one
  // window that never answers

  logic [31:0] unit_model[NumRegWin][UnitWords];
  int unit_accesses;

  for (genvar w = 0; w < NumRegWin; w++) begin : g_unit
    logic [31:0] store[UnitWords];

    initial begin
      for (int k = 0; k < UnitWords; k++) store[k] = 32'h1000_0000 * (w + 1) + k;
      regs_if[w].ack   = 1'b0;
      regs_if[w].err   = 1'b0;
      regs_if[w].rdata = '0;
      forever begin
        @(negedge clk);
        if (regs_if[w].req && w != SilentWindow) begin
          int   word;
          logic in_range;
          repeat ($urandom_range(
              0, 6
          )) begin
            @(negedge clk);
            if (!regs_if[w].req) fail("request dropped before ack");
          end
          word = int'(regs_if[w].addr[5:2]);
          in_range = (regs_if[w].addr[19:16] == 4'(w + 1)) && (regs_if[w].addr[15:6] == '0);
          regs_if[w].err = !in_range || (regs_if[w].we && word == UnitWords - 1);
          regs_if[w].rdata = (!regs_if[w].we && in_range) ? store[word] : 32'($urandom);
          if (regs_if[w].we && !regs_if[w].err) begin
            store[word] = merge(store[word], regs_if[w].wdata, regs_if[w].wstrb);
          end
          regs_if[w].ack = 1'b1;
          unit_accesses++;
          @(negedge clk);
          regs_if[w].ack   = 1'b0;
          regs_if[w].rdata = 32'($urandom);
          if (regs_if[w].req) fail("request still high after ack");
        end
      end
    end
  end

  // Pipeline stand-in: takes the command beat, returns it after a delay, and
  // mixes in beats that are not the command's completion

  logic [MgmtDataW-1:0] table_model[int];
  mgmt_t pending_mgmt[$];
  longint pending_due[$];
  int completions;
  int distractors;
  logic slow_completion;

  function automatic int table_key(table_e table_id, int index);
    return int'(table_id) * 65536 + index;
  endfunction

  // Tables this stand-in owns, and the behaviour of the stages
  function automatic mgmt_t complete(mgmt_t command);
    mgmt_t result;
    int key;
    result = command;
    key = table_key(command.table_id, int'(command.index));
    if (command.table_id == TBL_ATS) begin
      return result;
    end
    if (command.table_id == TBL_METER || int'(command.index) >= StreamsMax) begin
      result.error = 1'b1;
      return result;
    end
    if (command.op == MGMT_WRITE) begin
      table_model[key] = command.data;
    end else begin
      result.data = table_model.exists(key) ? table_model[key] : '0;
    end
    result.done = 1'b1;
    return result;
  endfunction

  initial begin
    mgmt_host.ready = 1'b0;
    forever begin
      @(negedge clk);
      mgmt_host.ready = ($urandom_range(0, 2) == 0);
      if (mgmt_host.valid && mgmt_host.ready) begin
        pending_mgmt.push_back(mgmt_host.mgmt);
        pending_due.push_back(cycle + (slow_completion ? 150 : $urandom_range(8, 40)));
        @(negedge clk);
        mgmt_host.ready = 1'b0;
        if (mgmt_host.valid) fail("command beat held after its handshake");
      end
    end
  end

  initial begin
    mgmt_done.valid = 1'b0;
    mgmt_done.beat  = '0;
    forever begin
      @(negedge clk);
      mgmt_done.valid = 1'b0;
      mgmt_done.beat  = beat_t'({$urandom, $urandom, $urandom});
      if (pending_mgmt.size() != 0 && pending_due[0] <= cycle) begin
        mgmt_done.valid           = 1'b1;
        mgmt_done.beat.mgmt_valid = 1'b1;
        mgmt_done.beat.mgmt       = complete(pending_mgmt.pop_front());
        void'(pending_due.pop_front());
        completions++;
      end else if (pending_mgmt.size() != 0 && $urandom_range(0, 3) == 0) begin
        mgmt_t other;
        int kind;
        kind = $urandom_range(0, 3);
        other = pending_mgmt[0];
        other.data = {12{$urandom}};
        other.done = 1'b1;
        mgmt_done.valid = 1'b1;
        unique case (kind)
          // frame beat whose unused management fields look like the command
          0: begin
            mgmt_done.beat.mgmt_valid = 1'b0;
            mgmt_done.beat.mgmt = other;
          end
          // learn or aging beat of the same index
          1: begin
            mgmt_done.beat.mgmt_valid = 1'b1;
            other.table_id = ($urandom_range(0, 1) != 0) ? TBL_LEARN : TBL_AGE;
            mgmt_done.beat.mgmt = other;
          end
          // completion of the same table at another index
          2: begin
            mgmt_done.beat.mgmt_valid = 1'b1;
            other.index = other.index + 1'b1;
            mgmt_done.beat.mgmt = other;
          end
          // completion of another table at that index
          default: begin
            mgmt_done.beat.mgmt_valid = 1'b1;
            other.table_id = (other.table_id == TBL_VLAN) ? TBL_MCAST : TBL_VLAN;
            mgmt_done.beat.mgmt = other;
          end
        endcase
        distractors++;
      end
    end
  end

  // Counter sources and their model

  typedef enum int {
    SRC_IDLE,
    SRC_RANDOM,
    SRC_SPARSE,
    SRC_HOT,
    SRC_BURST,
    SRC_HAMMER,
    SRC_ILLEGAL,
    SRC_PAIR
  } src_mode_e;

  src_mode_e src_mode[NumCntSrc];
  longint unsigned count_model[int];
  int events_sent;
  int hot_code[8] = '{0, 1, 7, 22, 31, 32, 36, 44};
  int hot_index[8] = '{0, 0, 3, 8, 5, 0, 77, 1023};
  localparam int HammerCode = 1;
  localparam int HammerIndex = 2;
  localparam int PairCode = 3;
  localparam int PairIndex = 6;

  function automatic int count_key(int code, int index);
    return code * 2048 + index;
  endfunction

  function automatic logic [19:0] count_addr(int code, int index);
    if (code < 32) return 20'hC0000 + 20'(index) * 20'h100 + 20'(code) * 20'h8;
    if (code >= 48) return 20'hC1000 + 20'(index) * 20'h40 + 20'(code - 48) * 20'h8;
    return 20'hD0000 + 20'(index) * 20'h80 + 20'(code - 32) * 20'h8;
  endfunction

  for (genvar s = 0; s < NumCntSrc; s++) begin : g_source
    initial begin
      logic phase;
      phase = 1'b0;
      cnt_if[s].valid = 1'b0;
      cnt_if[s].counter = '0;
      cnt_if[s].index = '0;
      cnt_if[s].amount = '0;
      forever begin
        int   code;
        int   index;
        logic send;
        @(negedge clk);
        send  = 1'b0;
        code  = 0;
        index = 0;
        phase = !phase;
        unique case (src_mode[s])
          SRC_RANDOM: begin
            send = ($urandom_range(0, 9) == 0);
            if ($urandom_range(0, 1) == 0) begin
              code  = $urandom_range(0, 31);
              index = $urandom_range(0, 8);
            end else begin
              code  = $urandom_range(32, 47);
              index = $urandom_range(0, 1023);
            end
            // keep clear of the hammered counter's bank
            if (code < 32 && index == HammerIndex) index = 4;
          end
          SRC_SPARSE: begin
            send  = ($urandom_range(0, 15) == 0);
            code  = $urandom_range(0, 31);
            index = $urandom_range(0, 8);
            if (index == HammerIndex) index = 4;
          end
          SRC_ILLEGAL: begin
            send = 1'b1;
            if ($urandom_range(0, 1) == 0) begin
              code  = $urandom_range(0, 31);
              index = $urandom_range(9, 1023);
            end else begin
              code  = $urandom_range(45, 63);
              index = $urandom_range(0, 1023);
            end
          end
          SRC_HOT: begin
            int pick;
            send  = ($urandom_range(0, 9) == 0);
            pick  = $urandom_range(0, 7);
            code  = hot_code[pick];
            index = hot_index[pick];
          end
          SRC_BURST: begin
            send  = 1'b1;
            code  = 36;
            index = 77;
          end
          SRC_HAMMER: begin
            send  = phase;
            code  = HammerCode;
            index = HammerIndex;
          end
          // two sources on alternate cycles, one event every cycle in total
          SRC_PAIR: begin
            send  = (phase == (s % 2 == 1));
            code  = PairCode;
            index = PairIndex;
          end
          default: send = 1'b0;
        endcase
        cnt_if[s].valid   = send;
        cnt_if[s].counter = 6'(code);
        cnt_if[s].index   = StreamW'(index);
        cnt_if[s].amount  = (src_mode[s] inside {SRC_HAMMER, SRC_PAIR}) ? 16'hFFFF : 16'($urandom);
      end
    end

    // The model counts what the design samples, so a reset edge between the
    // two cannot make them disagree
    always @(posedge clk) begin
      // an event without a counter (port index above 8, codes above 55) is
      // dropped by the design
      if (!rst && cnt_if[s].valid &&
          ((cnt_if[s].counter[5] && cnt_if[s].counter <= 6'd47) ||
           ((!cnt_if[s].counter[5] || cnt_if[s].counter inside {[6'd48 : 6'd55]}) &&
            cnt_if[s].index <= 10'd8))) begin
        int key;
        key = count_key(int'(cnt_if[s].counter), int'(cnt_if[s].index));
        if (!count_model.exists(key)) count_model[key] = 0;
        count_model[key] += 64'(cnt_if[s].amount);
        events_sent++;
      end
    end
  end

  task automatic all_sources(src_mode_e mode);
    for (int s = 0; s < NumCntSrc; s++) src_mode[s] = mode;
  endtask

  task automatic read_counter(int code, int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    axi_read(count_addr(code, index), low, resp);
    if (resp != Okay) fail($sformatf("counter %0d/%0d low word refused", code, index));
    repeat ($urandom_range(0, 8)) @(negedge clk);
    axi_read(count_addr(code, index) + 20'h4, high, resp);
    if (resp != Okay) fail($sformatf("counter %0d/%0d high word refused", code, index));
    value = {high, low};
  endtask

  task automatic check_all_counters();
    foreach (count_model[key]) begin
      longint unsigned value;
      int code;
      int index;
      code  = key / 2048;
      index = key % 2048;
      read_counter(code, index, value);
      if (value != count_model[key]) begin
        fail($sformatf("counter %0d/%0d is %0d, model %0d", code, index, value, count_model[key]));
      end
    end
  endtask

  // Global registers

  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] max_frame;
    logic [31:0] express;
    logic [31:0] vlan;
  } port_model_t;

  port_model_t port_model[NumPorts];
  logic [31:0] scratch_model;

  function automatic logic [19:0] port_addr(int port, int offset);
    return 20'h01000 + 20'(port) * 20'h20 + 20'(offset);
  endfunction

  task automatic check_port(int p);
    read_expect(port_addr(p, 0), port_model[p].ctrl, Okay);
    read_expect(port_addr(p, 4), port_model[p].max_frame, Okay);
    read_expect(port_addr(p, 8), port_model[p].express, Okay);
    read_expect(port_addr(p, 12), port_model[p].vlan, Okay);
    if (cfg.port_cfg[p].rx_enable !== port_model[p].ctrl[0] ||
        cfg.port_cfg[p].tx_enable !== port_model[p].ctrl[1] ||
        cfg.port_cfg[p].ct_enable !== port_model[p].ctrl[2] ||
        cfg.port_cfg[p].preempt_enable !== port_model[p].ctrl[3] ||
        cfg.port_cfg[p].verify_enable !== port_model[p].ctrl[4] ||
        cfg.port_cfg[p].add_frag_size !== port_model[p].ctrl[6:5] ||
        cfg.port_cfg[p].sid_null_enable !== port_model[p].ctrl[8] ||
        cfg.port_cfg[p].sid_smac_enable !== port_model[p].ctrl[9] ||
        cfg.port_cfg[p].sid_ip_enable !== port_model[p].ctrl[10] ||
        32'(cfg.port_cfg[p].max_frame_len) !== port_model[p].max_frame ||
        32'(cfg.port_cfg[p].express_class) !== port_model[p].express ||
        32'(cfg.port_cfg[p].pvid) !== 32'(port_model[p].vlan[11:0]) ||
        cfg.port_cfg[p].default_pcp !== port_model[p].vlan[18:16]) begin
      fail($sformatf("port %0d configuration output differs from the registers", p));
    end
  endtask

  // Random port register write, checked against the field rules
  task automatic random_port_write(int p);
    int offset;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] merged;
    logic [1:0] want;
    offset = 4 * $urandom_range(0, 3);
    strb   = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
    data   = $urandom;
    want   = Okay;
    unique case (offset)
      0: begin
        merged = merge(port_model[p].ctrl, data, strb) & 32'h0000_077F;
        port_model[p].ctrl = merged;
      end
      4: begin
        if ($urandom_range(0, 1) == 0) data = $urandom_range(0, 2100);
        merged = merge(port_model[p].max_frame, data, strb);
        if (merged >= 64 && merged <= 2000) port_model[p].max_frame = merged;
        else want = SlvErr;
      end
      8: port_model[p].express = merge(port_model[p].express, data, strb) & 32'hFF;
      default: port_model[p].vlan = merge(port_model[p].vlan, data, strb) & 32'h0007_0FFF;
    endcase
    write_expect(port_addr(p, offset), data, strb, want);
  endtask

  // Table commands

  logic [31:0] shadow_model[12];
  table_e tables_used[5] = '{TBL_FILTER, TBL_VLAN, TBL_FRER_GEN, TBL_SID_IP, TBL_SGATE_LIST};

  task automatic wait_table_idle(output logic [31:0] status);
    logic [1:0] resp;
    int polls;
    polls = 0;
    do begin
      axi_read(AddrTableStatus, status, resp);
      if (resp != Okay) fail("table status refused");
      polls++;
      if (polls > 200) fail("table command never completed");
    end while (status[0]);
  endtask

  task automatic table_command(table_e table_id, logic write, int index);
    logic [31:0] status;
    logic [31:0] command;
    command = {1'b1, 6'd0, write, 3'd0, 5'(table_id), 16'(index)};
    write_expect(AddrTableCmd, command, 4'hF, Okay);
    wait_table_idle(status);

    // Expected status from the stand-in's own rules
    if (table_id == TBL_ATS) begin
      if (status[2:1] != 2'b10) fail($sformatf("table without owner: status %h", status));
    end else if (table_id == TBL_METER || index >= StreamsMax) begin
      if (status[2:1] != 2'b10) fail($sformatf("table error: status %h", status));
    end else begin
      if (status[2:1] != 2'b01) fail($sformatf("table command: status %h", status));
      if (!write) begin
        logic [MgmtDataW-1:0] data;
        int key;
        key  = table_key(table_id, index);
        data = table_model.exists(key) ? table_model[key] : '0;
        for (int k = 0; k < 12; k++) shadow_model[k] = data[32*k+:32];
      end
    end
    for (int k = 0; k < 12; k++) read_expect(AddrTableData + 20'(4 * k), shadow_model[k], Okay);
  endtask

  task automatic fill_shadow();
    for (int k = 0; k < 12; k++) begin
      shadow_model[k] = $urandom;
      write_expect(AddrTableData + 20'(4 * k), shadow_model[k], 4'hF, Okay);
    end
  endtask

  // Sequence

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned value;
    longint unsigned last_value;
    longint started;
    int crossings;

    cycle = 0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b0;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b0;
    init_busy_in = 1'b0;
    irq_src = '0;
    unit_accesses = 0;
    completions = 0;
    distractors = 0;
    slow_completion = 1'b0;
    events_sent = 0;
    all_sources(SRC_IDLE);
    for (int p = 0; p < NumPorts; p++) begin
      port_model[p].ctrl      = 32'h3;
      port_model[p].max_frame = 1522;
      port_model[p].express   = 32'hFF;
      port_model[p].vlan      = 32'h1;
    end
    for (int w = 0; w < NumRegWin; w++) begin
      for (int k = 0; k < UnitWords; k++) unit_model[w][k] = 32'h1000_0000 * (w + 1) + k;
    end
    for (int k = 0; k < 12; k++) shadow_model[k] = '0;
    scratch_model = '0;
    void'($urandom(32'd777));

    repeat (5) @(negedge clk);
    rst = 1'b0;

    // Busy while the counters are swept, and per-port events during the
    // sweep of the per-stream banks are counted
    read_expect(AddrInit, 32'h1, Okay);
    repeat (40) @(negedge clk);
    src_mode[1] = SRC_SPARSE;
    src_mode[5] = SRC_SPARSE;
    repeat (1060) @(negedge clk);
    all_sources(SRC_IDLE);
    read_expect(AddrInit, 32'h0, Okay);
    init_busy_in = 1'b1;
    read_expect(AddrInit, 32'h1, Okay);
    init_busy_in = 1'b0;

    // Identification and plain registers
    read_expect(AddrId, 32'h4246_5453, Okay);
    read_expect(AddrVersion, 32'h0001_0000, Okay);
    write_expect(AddrId, 32'h0, 4'hF, SlvErr);
    read_expect(AddrId, 32'h4246_5453, Okay);
    write_expect(AddrInit, 32'h0, 4'hF, SlvErr);
    read_expect(AddrRtag, 32'h0000_F1C1, Okay);
    if (cfg.global_cfg.rtag_ethertype != 16'hF1C1 || !cfg.global_cfg.init_done) begin
      fail("global configuration output after reset");
    end
    write_expect(AddrRtag, 32'hABCD_88F7, 4'hF, Okay);
    read_expect(AddrRtag, 32'h0000_88F7, Okay);
    write_expect(AddrRtag, 32'h0000_0012, 4'h1, Okay);
    read_expect(AddrRtag, 32'h0000_8812, Okay);
    if (cfg.global_cfg.rtag_ethertype != 16'h8812) fail("R-TAG EtherType output");
    read_expect(AddrHostPvid, 32'h1, Okay);
    if (cfg.global_cfg.host_pvid != 12'd1) fail("host PVID output after reset");
    write_expect(AddrHostPvid, 32'hFFFF_F123, 4'hF, Okay);
    read_expect(AddrHostPvid, 32'h0000_0123, Okay);
    write_expect(AddrHostPvid, 32'h0000_0456, 4'h2, Okay);
    read_expect(AddrHostPvid, 32'h0000_0423, Okay);
    if (cfg.global_cfg.host_pvid != 12'h423) fail("host PVID output");
    for (int k = 0; k < 40; k++) begin
      logic [31:0] value32;
      logic [ 3:0] strb;
      value32 = $urandom;
      strb = 4'($urandom);
      scratch_model = merge(scratch_model, value32, strb);
      write_expect(AddrScratch, value32, strb, Okay);
      read_expect(AddrScratch, scratch_model, Okay);
    end

    // Unmapped addresses and windows
    read_expect(20'h0004C, 32'h0, SlvErr);
    write_expect(20'h0004C, 32'h1, 4'hF, SlvErr);
    read_expect(20'h01010, 32'h0, SlvErr);
    read_expect(20'h01100, 32'h0, SlvErr);
    read_expect(20'h00130, 32'h0, SlvErr);
    read_expect(20'hB0000, 32'h0, SlvErr);
    write_expect(20'hF0010, 32'h1, 4'hF, SlvErr);
    read_expect(20'hC0900, 32'h0, SlvErr);
    read_expect(20'hC1000, 32'h0, Okay);
    read_expect(20'hC123C, 32'h0, Okay);
    read_expect(20'hC1240, 32'h0, SlvErr);
    read_expect(20'hC2000, 32'h0, SlvErr);
    read_expect(20'hCF000, 32'h0, SlvErr);
    read_expect(20'hD0068, 32'h0, Okay);
    read_expect(20'hD006C, 32'h0, Okay);

    // Port configuration: reset values, then random writes
    for (int p = 0; p < NumPorts; p++) check_port(p);
    write_expect(port_addr(2, 4), 63, 4'hF, SlvErr);
    write_expect(port_addr(2, 4), 2001, 4'hF, SlvErr);
    write_expect(port_addr(2, 4), 32'h0001_05F2, 4'hF, SlvErr);
    write_expect(port_addr(2, 4), 32'h0000_0900, 4'h2, SlvErr);
    check_port(2);
    write_expect(port_addr(2, 4), 64, 4'hF, Okay);
    port_model[2].max_frame = 64;
    write_expect(port_addr(3, 4), 2000, 4'hF, Okay);
    port_model[3].max_frame = 2000;
    check_port(2);
    check_port(3);

    // Ports 0 to 3 are written while ports 4 to 7, the ID and the unit
    // windows are read in parallel
    fork
      begin
        for (int k = 0; k < 150; k++) random_port_write($urandom_range(0, 3));
      end
      begin
        for (int k = 0; k < 150; k++) begin
          int p;
          p = $urandom_range(4, 7);
          unique case ($urandom_range(
              0, 3
          ))
            0: read_expect(port_addr(p, 0), port_model[p].ctrl, Okay);
            1: read_expect(port_addr(p, 4), port_model[p].max_frame, Okay);
            2: read_expect(AddrId, 32'h4246_5453, Okay);
            default: begin
              int w;
              int word;
              w = $urandom_range(0, NumRegWin - 2);
              word = $urandom_range(0, UnitWords - 1);
              read_expect(20'((w + 1) << 16) + 20'(4 * word), unit_model[w][word], Okay);
            end
          endcase
        end
      end
    join
    for (int p = 0; p < NumPorts; p++) check_port(p);

    // Unit windows: forwarded address, data and strobes, refused writes
    for (int k = 0; k < 200; k++) begin
      int w;
      int word;
      logic [31:0] value32;
      logic [3:0] strb;
      w = $urandom_range(0, NumRegWin - 2);
      word = $urandom_range(0, UnitWords - 1);
      value32 = $urandom;
      strb = 4'($urandom);
      if ($urandom_range(0, 1) == 0) begin
        if (word == UnitWords - 1) begin
          write_expect(20'((w + 1) << 16) + 20'(4 * word), value32, strb, SlvErr);
        end else begin
          unit_model[w][word] = merge(unit_model[w][word], value32, strb);
          write_expect(20'((w + 1) << 16) + 20'(4 * word), value32, strb, Okay);
        end
      end else begin
        read_expect(20'((w + 1) << 16) + 20'(4 * word), unit_model[w][word], Okay);
      end
    end
    read_expect(20'h40100, 32'h0, SlvErr);

    // A window that never answers
    started = cycle;
    read_expect(20'((SilentWindow + 1) << 16), 32'h0, SlvErr);
    if (cycle - started < 64) fail("watchdog answered early");
    if (cycle - started > 90) fail("watchdog answered late");
    write_expect(20'((SilentWindow + 1) << 16), 32'h1, 4'hF, SlvErr);
    read_expect(20'h10000, unit_model[0][0], Okay);

    // Interrupts
    read_expect(AddrIrqStatus, 32'h0, Okay);
    @(negedge clk);
    irq_src = 8'h04;
    @(negedge clk);
    irq_src = 8'h00;
    read_expect(AddrIrqStatus, 32'h4, Okay);
    if (irq) fail("interrupt with mask clear");
    write_expect(AddrIrqMask, 32'h4, 4'hF, Okay);
    repeat (2) @(negedge clk);
    if (!irq) fail("interrupt missing with mask set");
    write_expect(AddrIrqStatus, 32'h1, 4'hF, Okay);
    read_expect(AddrIrqStatus, 32'h4, Okay);
    write_expect(AddrIrqStatus, 32'h4, 4'hF, Okay);
    read_expect(AddrIrqStatus, 32'h0, Okay);
    repeat (2) @(negedge clk);
    if (irq) fail("interrupt after clear");
    irq_src = 8'h03;
    write_expect(AddrIrqStatus, 32'h3, 4'hF, Okay);
    read_expect(AddrIrqStatus, 32'h3, Okay);
    irq_src = 8'h00;
    write_expect(AddrIrqStatus, 32'h3, 4'hF, Okay);
    read_expect(AddrIrqStatus, 32'h0, Okay);
    write_expect(AddrIrqMask, 32'h0, 4'hF, Okay);

    // Table commands, the first one slow so that it is seen busy
    slow_completion = 1'b1;
    fill_shadow();
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b1, 3'd0, 5'(TBL_FILTER), 16'd5}, 4'hF, Okay);
    axi_read(AddrTableStatus, data, resp);
    if (data[0] !== 1'b1) fail("table command not busy right after go");
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(TBL_FILTER), 16'd6}, 4'hF, SlvErr);
    write_expect(AddrTableData, 32'h5555_5555, 4'hF, SlvErr);
    slow_completion = 1'b0;
    wait_table_idle(data);
    if (data[2:1] != 2'b01) fail("table write did not complete");
    if (table_model[table_key(
            TBL_FILTER, 5
        )][31:0] != shadow_model[0] || table_model[table_key(
            TBL_FILTER, 5
        )][383:352] != shadow_model[11]) begin
      fail("table write carried the wrong data");
    end
    for (int k = 0; k < 12; k++) begin
      shadow_model[k] = '0;
      write_expect(AddrTableData + 20'(4 * k), 32'h0, 4'hF, Okay);
    end
    table_command(TBL_FILTER, 1'b0, 5);
    table_command(TBL_ATS, 1'b0, 5);
    table_command(TBL_METER, 1'b1, 5);
    table_command(TBL_FILTER, 1'b0, 2000);
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(TBL_LEARN), 16'd1}, 4'hF, SlvErr);
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(TBL_NONE), 16'd1}, 4'hF, SlvErr);
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(TBL_FILTER), 16'd1}, 4'h7, SlvErr);
    init_busy_in = 1'b1;
    write_expect(AddrTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(TBL_FILTER), 16'd1}, 4'hF, SlvErr);
    init_busy_in = 1'b0;
    read_expect(AddrTableStatus, 32'h4, Okay);
    for (int k = 0; k < 60; k++) begin
      table_e table_id;
      int index;
      table_id = tables_used[$urandom_range(0, 4)];
      index = $urandom_range(0, 3) * 300;
      if ($urandom_range(0, 1) == 0) begin
        fill_shadow();
        table_command(table_id, 1'b1, index);
      end else begin
        table_command(table_id, 1'b0, index);
      end
    end

    $display("csr_axil: registers, windows and table commands done at cycle %0d", cycle);

    // Counters: nine sources on shared counters, then random counters
    if (count_model.num() < 20) fail("too few events during the sweep");
    check_all_counters();
    read_counter(0, 3, value);
    if (value != (count_model.exists(count_key(0, 3)) ? count_model[count_key(0, 3)] : 0)) begin
      fail("per-port counter not cleared by the sweep");
    end
    read_counter(44, 1023, value);
    if (value != 0) fail("last per-stream counter not cleared by the sweep");
    all_sources(SRC_HOT);
    repeat (3000) @(negedge clk);
    all_sources(SRC_BURST);
    repeat (4) @(negedge clk);
    all_sources(SRC_RANDOM);
    repeat (3000) @(negedge clk);
    all_sources(SRC_IDLE);
    repeat (100) @(negedge clk);
    check_all_counters();

    $display("csr_axil: accumulation checked at cycle %0d", cycle);
    if (count_model.exists(count_key(HammerCode, HammerIndex)))
      fail("hammered counter already used");

    // Atomic 64-bit reads while one counter climbs past 2^32
    src_mode[0] = SRC_HAMMER;
    for (int s = 1; s < NumCntSrc; s++) src_mode[s] = SRC_HOT;
    last_value = 0;
    crossings  = 0;
    while (count_model[count_key(
        HammerCode, HammerIndex
    )] < 64'h2_2000_0000) begin
      longint unsigned ceiling;
      read_counter(HammerCode, HammerIndex, value);
      ceiling = count_model[count_key(HammerCode, HammerIndex)];
      if (value % 64'hFFFF != 0 || value < last_value || value > ceiling) begin
        fail($sformatf(
             "torn or stale 64-bit read %h (last %h, model %h)", value, last_value, ceiling));
      end
      if (value[63:32] != last_value[63:32]) crossings++;
      last_value = value;
    end
    all_sources(SRC_IDLE);
    repeat (100) @(negedge clk);
    if (crossings < 2) fail("too few reads crossed a change of the high word");
    check_all_counters();

    // One event every cycle on one counter past 2^32, so that the carry of
    // the update just ahead is forwarded
    if (!count_model.exists(count_key(PairCode, PairIndex))) begin
      count_model[count_key(PairCode, PairIndex)] = 0;
    end
    src_mode[3] = SRC_PAIR;
    src_mode[4] = SRC_PAIR;
    while (count_model[count_key(PairCode, PairIndex)] < 64'h1_4000_0000) @(negedge clk);
    all_sources(SRC_IDLE);
    repeat (50) @(negedge clk);
    check_all_counters();

    // The high word comes from the last low-word read, whichever counter
    axi_read(count_addr(HammerCode, HammerIndex), data, resp);
    read_expect(count_addr(0, 8) + 20'h4, 32'(count_model[count_key(HammerCode, HammerIndex
                )] >> 32), Okay);

    // Clearing by a write to either word
    write_expect(count_addr(HammerCode, HammerIndex), 32'hFFFF_FFFF, 4'hF, Okay);
    count_model[count_key(HammerCode, HammerIndex)] = 0;
    write_expect(count_addr(36, 77) + 20'h4, 32'h0, 4'h1, Okay);
    count_model[count_key(36, 77)] = 0;
    check_all_counters();

    // A clear needs a strobed byte, and any byte will do
    write_expect(count_addr(PairCode, PairIndex), 32'hFFFF_FFFF, 4'h0, Okay);
    write_expect(count_addr(PairCode, PairIndex) + 20'h4, 32'hFFFF_FFFF, 4'h0, Okay);
    check_all_counters();
    write_expect(count_addr(PairCode, PairIndex) + 20'h4, 32'h0, 4'h8, Okay);
    count_model[count_key(PairCode, PairIndex)] = 0;
    check_all_counters();
    all_sources(SRC_HOT);
    repeat (500) @(negedge clk);
    all_sources(SRC_IDLE);
    repeat (100) @(negedge clk);
    check_all_counters();

    // Events that have no counter are dropped
    src_mode[3] = SRC_ILLEGAL;
    repeat (20) @(negedge clk);
    all_sources(SRC_IDLE);
    repeat (20) @(negedge clk);
    check_all_counters();
    read_expect(AddrIrqStatus, 32'h0, Okay);

    // Reset in the middle of counter traffic, and a read in the first cycle
    // after it
    all_sources(SRC_SPARSE);
    repeat (200) @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    count_model.delete();
    rst = 1'b0;
    arvalid = 1'b1;
    araddr = AddrScratch;
    rready = 1'b1;
    // let ready settle after the reset input changed in this time step
    #1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    if (rdata !== 32'h0 || rresp !== Okay) fail("read right after reset");
    @(negedge clk);
    rready = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      port_model[p].ctrl      = 32'h3;
      port_model[p].max_frame = 1522;
      port_model[p].express   = 32'hFF;
      port_model[p].vlan      = 32'h1;
    end
    read_expect(AddrInit, 32'h1, Okay);
    read_expect(AddrRtag, 32'h0000_F1C1, Okay);
    read_expect(AddrTableStatus, 32'h0, Okay);
    for (int p = 0; p < NumPorts; p++) check_port(p);
    repeat (1100) @(negedge clk);
    all_sources(SRC_IDLE);
    repeat (50) @(negedge clk);
    read_expect(AddrInit, 32'h0, Okay);
    if (count_model.num() < 20) fail("too few events after the reset");
    check_all_counters();
    read_expect(AddrIrqStatus, 32'h0, Okay);

    if (unit_accesses < 200 || completions < 60 || distractors < 20 || events_sent < 20000) begin
      fail($sformatf(
           "too little traffic (%0d unit accesses, %0d completions, %0d distractors, %0d events)",
           unit_accesses,
           completions,
           distractors,
           events_sent
           ));
    end
    $display(
        "csr_axil: %0d unit accesses, %0d table completions, %0d other beats, %0d counter events, %0d counters, %0d high-word crossings",
        unit_accesses, completions, distractors, events_sent, count_model.num(), crossings);
    pass();
  end

endmodule
