`timescale 1ns / 1fs
// bf_mac with one frame each way on every port
module tb_mac_top;
  import bf_pkg::*;
  import bf_unit_pkg::*;

  localparam string TestName = "mac_top";
  localparam reg_window_e RegWindow = WIN_MAC;
  localparam int WatchdogCycles = 100000;
  localparam int FrameLen = 100;
  // Port whose second frame is oversize with an error character at byte 100
  localparam int BadPort = 5;
  localparam int BadLen = 1600;
  localparam int HostRecords = 6;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  logic rst = 1'b1;

  logic [NumPorts-1:0] rx_clk;
  logic [NumPorts-1:0] tx_clk;
  logic [NumPorts-1:0] rx_rst = '1;
  logic [NumPorts-1:0] tx_rst = '1;
  logic [NumPorts-1:0][63:0] rxd;
  logic [NumPorts-1:0][7:0] rxc;
  logic [NumPorts-1:0][63:0] txd;
  logic [NumPorts-1:0][7:0] txc;

  // Each port has its own clock offset within 100 ppm
  for (genvar p = 0; p < NumPorts; p++) begin : g_clk
    localparam realtime Half = 3.2 * (1.0 + (p - 4) * 20.0e-6);
    initial begin
      rx_clk[p] = 1'b0;
      tx_clk[p] = 1'b0;
      #(0.37 * p);
      forever begin
        #Half;
        rx_clk[p] = !rx_clk[p];
        tx_clk[p] = !tx_clk[p];
      end
    end
  end

  tick_t tick = '0;
  always @(posedge clk) tick <= tick + 1'b1;

  bf_rx_if rx[NumCtx] ();
  bf_tx_if tx[NumEgCtx] ();
  bf_txcap_if txcap ();
  bf_txts_if txts ();
  bf_time_if time_base ();
  bf_cfg_if cfg ();
  bf_pstate_if pstate ();
  bf_reg_if regs ();
  bf_cnt_if cnt ();
  logic irq;
  logic s_tready;
  logic m_tvalid;
  logic m_tready = 1'b0;
  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tlast;
  logic ts_valid = 1'b0;
  txts_t ts_value = '0;

  bf_mac dut (
      .clk          (clk),
      .rst          (rst),
      .xgmii_rx_clk (rx_clk),
      .xgmii_rx_rst (rx_rst),
      .xgmii_rxd    (rxd),
      .xgmii_rxc    (rxc),
      .xgmii_tx_clk (tx_clk),
      .xgmii_tx_rst (tx_rst),
      .xgmii_txd    (txd),
      .xgmii_txc    (txc),
      .s_axis_tdata ('0),
      .s_axis_tkeep ('0),
      .s_axis_tlast (1'b0),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .hold         ('0),
      .rx           (rx),
      .tx           (tx),
      .txcap        (txcap),
      .txts         (txts),
      .time_base    (time_base),
      .cfg          (cfg),
      .pstate       (pstate),
      .regs         (regs),
      .cnt          (cnt),
      .irq          (irq)
  );

  assign time_base.tick = tick;
  assign time_base.tick_gray = tick ^ (tick >> 1);
  assign time_base.phc_ns = '0;
  assign time_base.phc_frac = '0;
  assign time_base.phc_ahead_ns = '0;
  assign time_base.step = 1'b0;
  assign txts.valid = ts_valid;
  assign txts.txts = ts_value;

  // Frame bytes of port p, without FCS
  function automatic byte unsigned frame_byte(input int p, input int i);
    return 8'(p * 37 + i * 11 + 5);
  endfunction

  // Receive drivers, one frame each, lane 0
  for (genvar p = 0; p < NumPorts; p++) begin : g_rx_drive
    initial begin
      byte unsigned bytes[$];
      logic [8:0] lanes[$];
      logic [31:0] fcs;
      rxd[p] = {8{8'h07}};
      rxc[p] = 8'hFF;
      wait (rx[2*p].active === 1'b1);
      repeat (3) @(posedge rx_clk[p]);
      for (int i = 0; i < FrameLen - 4; i++) bytes.push_back(frame_byte(p, i));
      fcs = crc32(bytes);
      for (int i = 0; i < 4; i++) bytes.push_back(fcs[8*i+:8]);
      lanes.push_back(9'h1FB);
      for (int i = 0; i < 6; i++) lanes.push_back(9'h055);
      lanes.push_back(9'h0D5);
      foreach (bytes[i]) lanes.push_back({1'b0, bytes[i]});
      lanes.push_back(9'h1FD);
      if (p == BadPort) begin
        for (int i = 0; i < 12 || lanes.size() % 8 != 0; i++) lanes.push_back(9'h107);
        lanes.push_back(9'h1FB);
        for (int i = 0; i < 6; i++) lanes.push_back(9'h055);
        lanes.push_back(9'h0D5);
        for (int i = 0; i < BadLen; i++) begin
          lanes.push_back((i == 100) ? 9'h1FE : {1'b0, frame_byte(p, i)});
        end
        lanes.push_back(9'h1FD);
      end
      while (lanes.size() > 0) begin
        for (int k = 0; k < 8; k++) begin
          logic [8:0] v;
          v = (lanes.size() > 0) ? lanes.pop_front() : 9'h107;
          rxd[p][8*k+:8] <= v[7:0];
          rxc[p][k] <= v[8];
        end
        @(posedge rx_clk[p]);
      end
      rxd[p] <= {8{8'h07}};
      rxc[p] <= 8'hFF;
    end
  end

  // Receive monitors
  int rx_done[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_rx_mon
    initial begin
      int count;
      rx_done[p] = 0;
      count = 0;
      forever begin
        @(posedge clk);
        if (rx[2*p+1].valid) fail("preemptable receive context active");
        if (rx[2*p].valid) begin
          for (int k = 0; k < int'(rx[2*p].nbytes); k++) begin
            byte unsigned want;
            want = (rx_done[p] == 1 && count == 100) ? 8'hFE : frame_byte(p, count);
            if (rx[2*p].data[8*k+:8] != want) fail("receive byte");
            count++;
          end
          if (rx[2*p].eop && rx_done[p] == 0) begin
            if (count != FrameLen - 4 || rx[2*p].status != '0) fail("receive frame");
            rx_done[p] = 1;
            count = 0;
          end else if (rx[2*p].eop) begin
            // The oversize frame is cut, and the error character is seen
            if (p != BadPort || !rx[2*p].status.xgmii_error || !rx[2*p].status.oversize) begin
              fail($sformatf("second frame of port %0d, status %b", p, rx[2*p].status));
            end
            rx_done[p] = 2;
          end
        end
      end
    end
  end

  // Transmit sources, one frame each with a timestamp request
  logic src_valid[NumEgCtx];
  logic src_sop[NumEgCtx];
  logic src_eop[NumEgCtx];
  logic [63:0] src_data[NumEgCtx];
  logic [3:0] src_nbytes[NumEgCtx];
  logic tx_ready[NumEgCtx];
  logic tx_active[NumEgCtx];
  host_rec_t src_rec;

  for (genvar c = 0; c < NumEgCtx; c++) begin : g_tx_bind
    assign tx[c].valid = src_valid[c];
    assign tx[c].sop = src_sop[c];
    assign tx[c].eop = src_eop[c];
    assign tx[c].data = src_data[c];
    assign tx[c].nbytes = src_nbytes[c];
    assign tx[c].stomp = 1'b0;
    assign tx[c].ct = 1'b0;
    assign tx[c].ts_request = c != HostCtx;
    assign tx[c].ts_tag = 16'(c);
    assign tx[c].host_rec = (c == HostCtx) ? src_rec : '0;
    assign tx[c].busy = 1'b0;
    assign tx_ready[c] = tx[c].ready;
    assign tx_active[c] = tx[c].active;
    initial begin
      src_valid[c] = 1'b0;
      src_sop[c] = 1'b0;
      src_eop[c] = 1'b0;
      src_data[c] = '0;
      src_nbytes[c] = '0;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_tx_drive
    initial begin
      int words;
      bit taken;
      wait (tx_active[2*p] === 1'b1);
      words = (FrameLen - 4 + 7) / 8;
      for (int w = 0; w < words; w++) begin
        do begin
          @(negedge clk);
          src_valid[2*p] = 1'b1;
          src_sop[2*p] = (w == 0);
          src_eop[2*p] = (w == words - 1);
          src_nbytes[2*p] = 4'((w == words - 1) ? FrameLen - 4 - 8 * w : 8);
          for (int k = 0; k < 8; k++) src_data[2*p][8*k+:8] = frame_byte(p + 8, 8 * w + k);
          taken = tx_ready[2*p];
          @(posedge clk);
        end while (!taken);
      end
      @(negedge clk);
      src_valid[2*p] = 1'b0;
    end
  end

  // Host frame records with timestamp records between them, and a host
  // sink that stalls
  int host_lengths[HostRecords] = '{60, 61, 64, 100, 333, 1514};
  longint host_bytes_sent = 0;
  int host_records_sent = 0;
  int ts_records_sent = 0;

  always @(negedge clk) m_tready = ($urandom_range(0, 3) != 0);

  initial begin
    src_rec = '0;
    wait (tx_active[HostCtx] === 1'b1);
    repeat (20) @(posedge clk);
    foreach (host_lengths[i]) begin
      int words;
      bit taken;
      words = (host_lengths[i] + 7) / 8;
      for (int w = 0; w < words; w++) begin
        do begin
          @(negedge clk);
          src_valid[HostCtx] = 1'b1;
          src_sop[HostCtx] = (w == 0);
          src_eop[HostCtx] = (w == words - 1);
          src_nbytes[HostCtx] = 4'((w == words - 1) ? host_lengths[i] - 8 * w : 8);
          for (int k = 0; k < 8; k++) src_data[HostCtx][8*k+:8] = 8'(i * 3 + 8 * w + k);
          src_rec = '0;
          src_rec.ctx = ctx_t'(2 * i);
          src_rec.len = len_t'(host_lengths[i]);
          taken = tx_ready[HostCtx];
          @(posedge clk);
        end while (!taken);
      end
      @(negedge clk);
      src_valid[HostCtx] = 1'b0;
      host_records_sent++;
      host_bytes_sent += longint'(host_lengths[i]);
    end
  end

  initial begin
    wait (tx_active[HostCtx] === 1'b1);
    repeat (24) @(posedge clk);
    for (int i = 0; i < 3; i++) begin
      bit taken;
      do begin
        @(negedge clk);
        ts_valid = 1'b1;
        ts_value = '{port: port_t'(i), tag: 16'(100 + i), ts: 64'(1000 * i)};
        #0.1;
        taken = txts.ready;
        @(posedge clk);
      end while (!taken);
      @(negedge clk);
      ts_valid = 1'b0;
      ts_records_sent++;
      repeat (30) @(posedge clk);
    end
  end

  int host_records_seen = 0;
  int ts_records_seen = 0;
  longint host_bytes_seen = 0;
  bit head = 1;
  bit is_frame = 0;
  int beat = 0;
  always @(posedge clk) begin
    if (!rst && m_tvalid && m_tready) begin
      if (head) begin
        is_frame = m_tdata[3:0] == 4'd1;
        beat = 0;
      end
      if (is_frame && beat >= 2) begin
        for (int k = 0; k < 8; k++) host_bytes_seen += longint'(m_tkeep[k]);
      end
      beat++;
      head = m_tlast;
      if (m_tlast && is_frame) host_records_seen++;
      if (m_tlast && !is_frame) ts_records_seen++;
    end
  end

  // Transmit monitors: the frame and its FCS
  int tx_done[NumPorts];
  int verifies_sent[NumPorts];
  for (genvar p = 0; p < NumPorts; p++) begin : g_tx_mon
    initial begin
      byte unsigned got[$];
      byte unsigned want[$];
      logic [31:0] fcs;
      bit in_frame;
      tx_done[p] = 0;
      verifies_sent[p] = 0;
      in_frame = 0;
      for (int i = 0; i < FrameLen - 4; i++) want.push_back(frame_byte(p + 8, i));
      fcs = crc32(want);
      for (int i = 0; i < 4; i++) want.push_back(fcs[8*i+:8]);
      forever begin
        @(posedge tx_clk[p]);
        for (int k = 0; k < 8; k++) begin
          if (txc[p][k] && txd[p][8*k+:8] == 8'hFB) begin
            in_frame = 1;
            got = {};
          end else if (in_frame && txc[p][k] && txd[p][8*k+:8] == 8'hFD) begin
            in_frame = 0;
            if (got.size() > 7 && got[6] == 8'h07) begin
              verifies_sent[p]++;
            end else begin
              // Drop preamble and SFD
              got = got[7:$];
              if (got != want) fail($sformatf("transmit frame of port %0d", p));
              tx_done[p] = 1;
            end
          end else if (in_frame) begin
            got.push_back(txd[p][8*k+:8]);
          end
        end
      end
    end
  end

  // Captures and counters
  bit irq_allowed = 0;
  bit cap_seen[NumPorts];
  longint counts[64][9];
  always @(posedge clk) begin
    if (!rst) begin
      if (txcap.valid) begin
        if (txcap.txcap.tag != 16'(2 * txcap.txcap.port)) fail("capture tag");
        if (cap_seen[txcap.txcap.port]) fail("second capture");
        cap_seen[txcap.txcap.port] = 1;
      end
      if (cnt.valid) begin
        if (cnt.index > 10'd8) fail("counter index");
        counts[cnt.counter][4'(cnt.index)] += longint'(cnt.amount);
      end
      if (irq && !irq_allowed) fail("interrupt");
      if (!s_tready) fail("host stream input not ready");
    end
  end

  `include "bf_unit_regs.svh"

  initial begin
    logic [31:0] rdata;
    logic err;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    cfg.global_cfg = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].rx_enable = 1'b1;
      cfg.port_cfg[p].tx_enable = 1'b1;
      cfg.port_cfg[p].max_frame_len = 12'd1522;
    end
    foreach (cap_seen[p]) cap_seen[p] = 0;
    foreach (counts[i, j]) counts[i][j] = 0;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    rx_rst <= '0;
    tx_rst <= '0;

    for (int p = 0; p < NumPorts; p++) begin
      while (rx_done[p] != ((p == BadPort) ? 2 : 1) || tx_done[p] == 0) @(posedge clk);
    end
    while (host_records_sent < HostRecords || ts_records_sent < 3) @(posedge clk);
    repeat (400) @(posedge clk);

    // Host records: each frame record counts once with its frame bytes and
    // no FCS, a timestamp record counts nothing
    if (host_records_seen != HostRecords || ts_records_seen != 3 ||
        host_bytes_seen != host_bytes_sent) begin
      fail($sformatf(
           "%0d frame records of %0d bytes and %0d timestamp records seen",
           host_records_seen,
           host_bytes_seen,
           ts_records_seen
           ));
    end
    if (counts[CNT_TX_FRAMES][NumPorts] != longint'(HostRecords) ||
        counts[CNT_TX_BYTES][NumPorts] != host_bytes_sent) begin
      fail($sformatf(
           "host transmit counters %0d frames, %0d bytes, expected %0d and %0d",
           counts[CNT_TX_FRAMES][NumPorts],
           counts[CNT_TX_BYTES][NumPorts],
           HostRecords,
           host_bytes_sent
           ));
    end
    for (int k = 0; k < 64; k++) begin
      if (k != int'(CNT_TX_FRAMES) && k != int'(CNT_TX_BYTES) && counts[k][NumPorts] != 0) begin
        fail($sformatf("host counter %0d is %0d", k, counts[k][NumPorts]));
      end
    end

    // The oversize frame with an error character counts as an XGMII error
    if (counts[CNT_RX_XGMII_ERROR][BadPort] != 1 || counts[CNT_RX_OVERSIZE][BadPort] != 0) begin
      fail($sformatf(
           "port %0d counts %0d XGMII errors and %0d oversize frames",
           BadPort,
           counts[CNT_RX_XGMII_ERROR][BadPort],
           counts[CNT_RX_OVERSIZE][BadPort]
           ));
    end

    for (int p = 0; p < NumPorts; p++) begin
      if (!cap_seen[p]) fail($sformatf("no capture from port %0d", p));
      if (counts[CNT_RX_FRAMES][p] != 1 || counts[CNT_RX_BYTES][p] != longint'(FrameLen)) begin
        fail($sformatf("receive counters of port %0d", p));
      end
      if (counts[CNT_TX_FRAMES][p] != 1 || counts[CNT_TX_BYTES][p] != longint'(FrameLen)) begin
        fail($sformatf("transmit counters of port %0d", p));
      end
      if (!pstate.state[p].rx_active || !pstate.state[p].tx_active ||
          pstate.state[p].preempt_active) begin
        fail("port state");
      end
      reg_access(1'b0, 16'(p * 16'h100), '0, rdata, err);
      if (err || rdata != 32'h7) fail($sformatf("status of port %0d is %h", p, rdata));
    end
    reg_access(1'b0, 16'h0800, '0, rdata, err);
    if (err || rdata != 32'h0) fail("host status");
    reg_access(1'b1, 16'h0000, '0, rdata, err);
    if (!err) fail("write to a read-only register answered");
    reg_access(1'b0, 16'h0004, '0, rdata, err);
    if (!err) fail("unmapped address answered");

    // Verify on port 3 against a silent partner: verifying, then failed,
    // each change reported in PREEMPT_EVENT and on irq
    reg_access(1'b0, 16'h0808, '0, rdata, err);
    if (err || rdata != 32'h0) fail("preemption events after reset");
    reg_write(16'h0804, 32'd1, err);
    if (err) fail("verify time refused");
    irq_allowed = 1;
    cfg.port_cfg[3].preempt_enable = 1'b1;
    cfg.port_cfg[3].verify_enable = 1'b1;
    begin
      int guard;
      guard = 0;
      while (!irq) begin
        @(posedge clk);
        if (++guard > 200) fail("no interrupt when verification started");
      end
      reg_access(1'b0, 16'h0300, '0, rdata, err);
      if (err || rdata[5:4] != 2'd1)
        fail($sformatf("verify status %0d while verifying", rdata[5:4]));
      reg_access(1'b0, 16'h0808, '0, rdata, err);
      if (err || rdata != 32'h8) fail($sformatf("preemption events %h while verifying", rdata));
      reg_write(16'h0808, 32'h8, err);
      if (err) fail("event clear refused");
      repeat (3) @(posedge clk);
      if (irq) fail("interrupt after the clear");
      // Three verifies of 409.6 ns each, and the gaps between them
      guard = 0;
      while (!irq) begin
        @(posedge clk);
        if (++guard > 2000) fail("no interrupt when verification failed");
      end
      reg_access(1'b0, 16'h0300, '0, rdata, err);
      if (err || rdata[5:3] != 3'b110) fail($sformatf("port status %h after failure", rdata));
      reg_write(16'h0808, 32'hFF, err);
      repeat (3) @(posedge clk);
      if (irq) fail("interrupt after the second clear");
      reg_access(1'b0, 16'h0808, '0, rdata, err);
      if (err || rdata != 32'h0) fail("preemption events after the clears");
      if (verifies_sent[3] != 3) fail($sformatf("%0d verifies sent", verifies_sent[3]));

      // A core reset keeps the transmit side's verify state and reports no
      // change for it
      @(negedge clk);
      rst = 1'b1;
      repeat (4) @(posedge clk);
      @(negedge clk);
      rst = 1'b0;
      repeat (50) @(posedge clk);
      if (irq) fail("interrupt after a core reset");
      reg_access(1'b0, 16'h0808, '0, rdata, err);
      if (err || rdata != 32'h0) fail($sformatf("preemption events %h after a core reset", rdata));
      reg_access(1'b0, 16'h0300, '0, rdata, err);
      if (err || rdata[5:4] != 2'd3)
        fail($sformatf("verify status %0d after a core reset", rdata[5:4]));
    end
    pass();
  end

endmodule
