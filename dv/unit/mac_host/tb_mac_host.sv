// Host stream adapter: AXI4-Stream frames in, records out, with stalls
`timescale 1ns / 1ps
module tb_mac_host;
  import bf_pkg::*;
  import bf_mac_pkg::*;

  localparam string TestName = "mac_host";
  localparam int WatchdogCycles = 200000;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)

  logic rst = 1'b1;
  tick_t tick = '0;
  always @(posedge clk) tick <= tick + 1'b1;

  // Receive direction
  logic [63:0] s_tdata = '0;
  logic [7:0] s_tkeep = '0;
  logic s_tlast = 1'b0;
  logic s_tvalid = 1'b0;
  logic s_tready;
  logic rx_valid;
  logic rx_sop;
  logic rx_eop;
  logic [63:0] rx_data;
  logic [3:0] rx_nbytes;
  rx_status_t rx_status;
  cap_t rx_cap;
  host_meta_t rx_host;
  logic rx_active;
  logic rx_busy;
  logic [MacCntCodes-1:0][CntAddW-1:0] rx_add;

  bf_mac_host_rx u_rx (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .tick         (tick),
      .valid        (rx_valid),
      .sop          (rx_sop),
      .eop          (rx_eop),
      .data         (rx_data),
      .nbytes       (rx_nbytes),
      .status       (rx_status),
      .cap          (rx_cap),
      .host         (rx_host),
      .active       (rx_active),
      .busy         (rx_busy),
      .cnt_add      (rx_add)
  );

  // Transmit direction
  logic f_valid = 1'b0;
  logic f_ready;
  logic f_sop = 1'b0;
  logic f_eop = 1'b0;
  logic [63:0] f_data = '0;
  logic [3:0] f_nbytes = '0;
  host_rec_t f_rec = '0;
  logic t_valid = 1'b0;
  logic t_ready;
  txts_t t_ts = '0;
  logic [63:0] m_tdata;
  logic [7:0] m_tkeep;
  logic m_tlast;
  logic m_tvalid;
  logic m_tready = 1'b0;
  logic tx_busy;
  logic [MacCntCodes-1:0][CntAddW-1:0] tx_add;

  bf_mac_host_tx u_tx (
      .clk          (clk),
      .rst          (rst),
      .frame_valid  (f_valid),
      .frame_ready  (f_ready),
      .frame_sop    (f_sop),
      .frame_eop    (f_eop),
      .frame_data   (f_data),
      .frame_nbytes (f_nbytes),
      .frame_rec    (f_rec),
      .ts_valid     (t_valid),
      .ts_ready     (t_ready),
      .ts           (t_ts),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .busy         (tx_busy),
      .cnt_add      (tx_add)
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("sent %0d got %0d tx %0d ts %0d beats %0d state %0d", sent.size(), got.size(),
             tx_sent.size(), ts_sent.size(), beats.size(), u_tx.state);
    fail("watchdog");
  end

  typedef struct {
    logic [31:0]  header;
    byte unsigned bytes[$];
  } host_frame_t;

  typedef struct {
    host_meta_t   host;
    byte unsigned bytes[$];
    rx_status_t   status;
  } rx_frame_t;

  host_frame_t sent[$];
  rx_frame_t got[$];
  rx_frame_t now_rx;
  bit in_rx = 0;
  bit took_last = 0;

  // Counter increments of both directions
  longint rx_counts[MacCntCodes];
  longint tx_counts[MacCntCodes];

  always @(posedge clk) begin
    if (!rst) begin
      for (int k = 0; k < MacCntCodes; k++) begin
        rx_counts[k] += longint'(rx_add[k]);
        tx_counts[k] += longint'(tx_add[k]);
      end
    end
  end

  // Receive monitor
  always @(posedge clk) begin
    if (!rst) begin
      if (s_tvalid && s_tready) begin
        if (took_last) fail("beats accepted in consecutive cycles");
        took_last = 1;
      end else begin
        took_last = 0;
      end
      if (rx_valid) begin
        if (rx_sop) begin
          if (in_rx) fail("sop inside a frame");
          now_rx.bytes = {};
          now_rx.host = rx_host;
          in_rx = 1;
        end else if (!in_rx) begin
          fail("word outside a frame");
        end
        for (int k = 0; k < int'(rx_nbytes); k++) now_rx.bytes.push_back(rx_data[8*k+:8]);
        if (rx_eop) begin
          now_rx.status = rx_status;
          got.push_back(now_rx);
          in_rx = 0;
        end
      end
    end
  end

  task automatic send_host(input host_frame_t f);
    int beats;
    beats = (f.bytes.size() + 7) / 8;
    for (int b = -1; b < beats; b++) begin
      bit taken;
      while ($urandom_range(
          0, 3
      ) == 0) begin
        @(negedge clk);
        s_tvalid = 1'b0;
        @(posedge clk);
      end
      do begin
        @(negedge clk);
        s_tvalid = 1'b1;
        if (b < 0) begin
          s_tdata = {32'd0, f.header};
          s_tkeep = 8'hFF;
          s_tlast = 1'b0;
        end else begin
          int n;
          n = (b == beats - 1) ? f.bytes.size() - 8 * b : 8;
          s_tdata = '0;
          for (int k = 0; k < n; k++) s_tdata[8*k+:8] = f.bytes[8*b+k];
          s_tkeep = 8'((1 << n) - 1);
          s_tlast = (b == beats - 1);
        end
        // Sampled after the sink's stall pattern has changed at this edge
        #0.1;
        taken = s_tready;
        @(posedge clk);
      end while (!taken);
    end
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  // Transmit side model and monitor
  typedef struct {
    host_rec_t rec;
    byte unsigned bytes[$];
  } tx_frame_t;

  tx_frame_t tx_sent[$];
  txts_t ts_sent[$];
  logic [63:0] beats[$];
  logic [7:0] keeps[$];
  logic lasts[$];

  always @(negedge clk) m_tready = ($urandom_range(0, 2) != 0);

  always @(posedge clk) begin
    if (!rst && m_tvalid && m_tready) begin
      beats.push_back(m_tdata);
      keeps.push_back(m_tkeep);
      lasts.push_back(m_tlast);
    end
  end

  // A frame record counts in the cycle after its last beat is taken, and
  // not before
  bit at_record_head = 1;
  bit frame_record = 0;
  longint records_done = 0;

  always @(posedge clk) begin
    if (!rst && m_tvalid && m_tready) begin
      if (at_record_head) frame_record = m_tdata[3:0] == 4'd1;
      at_record_head = m_tlast;
      if (m_tlast && frame_record) records_done++;
    end
  end

  always @(negedge clk) begin
    if (!rst && (tx_counts[CNT_TX_FRAMES] > records_done ||
                 tx_counts[CNT_TX_FRAMES] < records_done - 1)) begin
      fail($sformatf(
           "%0d frame records counted after %0d sent", tx_counts[CNT_TX_FRAMES], records_done));
    end
  end

  task automatic send_tx(input tx_frame_t f);
    int words;
    words = (f.bytes.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      bit taken;
      do begin
        @(negedge clk);
        f_valid = 1'b1;
        f_sop = (w == 0);
        f_eop = (w == words - 1);
        f_nbytes = 4'((w == words - 1) ? f.bytes.size() - 8 * w : 8);
        f_data = '0;
        for (int k = 0; k < int'(f_nbytes); k++) f_data[8*k+:8] = f.bytes[8*w+k];
        f_rec = (w == 0) ? f.rec : 'x;
        // Sampled after the sink's stall pattern has changed at this edge
        #0.1;
        taken = f_ready;
        @(posedge clk);
      end while (!taken);
    end
    @(negedge clk);
    f_valid = 1'b0;
  endtask

  task automatic send_ts(input txts_t ts);
    bit taken;
    do begin
      @(negedge clk);
      t_valid = 1'b1;
      t_ts = ts;
      #0.1;
      taken = t_ready;
      @(posedge clk);
    end while (!taken);
    @(negedge clk);
    t_valid = 1'b0;
  endtask

  initial begin
    int lengths[$];
    void'($urandom(32'd5));
    foreach (rx_counts[k]) begin
      rx_counts[k] = 0;
      tx_counts[k] = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    repeat (2) @(posedge clk);
    if (!rx_active) fail("host context not active after reset");

    // Host frames in: normal, runt and oversize
    lengths = {60, 61, 64, 1514, 59, 20, 2100, 100, 1996, 1997};
    for (int i = 0; i < 30; i++) lengths.push_back($urandom_range(60, 1514));
    fork
      foreach (lengths[i]) begin
        host_frame_t f;
        f.header = $urandom & 32'hFFFF_1FFF;
        f.bytes  = {};
        for (int k = 0; k < lengths[i]; k++) f.bytes.push_back(8'($urandom));
        sent.push_back(f);
        send_host(f);
      end
      // Records out, frames and timestamps at once
      for (int i = 0; i < 20; i++) begin
        tx_frame_t f;
        f.rec = host_rec_t'({$urandom, $urandom, $urandom});
        f.rec.len = len_t'($urandom_range(60, 600));
        f.bytes = {};
        for (int k = 0; k < int'(f.rec.len); k++) f.bytes.push_back(8'($urandom));
        tx_sent.push_back(f);
        send_tx(f);
      end
      for (int i = 0; i < 25; i++) begin
        txts_t ts;
        ts = txts_t'({$urandom, $urandom, $urandom});
        ts_sent.push_back(ts);
        repeat ($urandom_range(0, 60)) @(posedge clk);
        send_ts(ts);
      end
    join
    repeat (200) @(posedge clk);

    // Host frames against their headers
    if (got.size() != sent.size())
      fail($sformatf("%0d frames out of %0d", got.size(), sent.size()));
    foreach (sent[i]) begin
      rx_status_t want;
      int keep;
      want = '0;
      want.runt = sent[i].bytes.size() < 60;
      want.oversize = sent[i].bytes.size() > 1996;
      if (got[i].status != want) fail($sformatf("frame %0d status %b", i, got[i].status));
      if (got[i].host.ports != sent[i].header[7:0] || got[i].host.direct != sent[i].header[8] ||
          got[i].host.tclass != sent[i].header[11:9] ||
          got[i].host.ts_request != sent[i].header[12] ||
          got[i].host.ts_tag != sent[i].header[31:16]) begin
        fail($sformatf("frame %0d host header", i));
      end
      keep = want.oversize ? got[i].bytes.size() : sent[i].bytes.size();
      if (!want.oversize && got[i].bytes.size() != sent[i].bytes.size()) fail("frame length");
      if (want.oversize && (keep > 2003 || keep < 1996)) fail("cut length of an oversize frame");
      for (int k = 0; k < keep; k++) begin
        if (got[i].bytes[k] != sent[i].bytes[k]) fail($sformatf("frame %0d byte %0d", i, k));
      end
    end

    // Receive counters: host frames carry no FCS, so the byte count is
    // the frame bytes alone
    begin
      longint want[MacCntCodes];
      foreach (want[k]) want[k] = 0;
      foreach (sent[i]) begin
        if (sent[i].bytes.size() < 60) want[CNT_RX_RUNT]++;
        else if (sent[i].bytes.size() > 1996) want[CNT_RX_OVERSIZE]++;
        else begin
          want[CNT_RX_FRAMES]++;
          want[CNT_RX_BYTES] += longint'(sent[i].bytes.size());
        end
      end
      foreach (want[k]) begin
        if (rx_counts[k] != want[k])
          fail($sformatf("receive counter %0d is %0d, expected %0d", k, rx_counts[k], want[k]));
      end
    end

    // Transmit counters: one frame and its bytes per frame record, without
    // FCS, and nothing for a timestamp record
    begin
      longint want[MacCntCodes];
      foreach (want[k]) want[k] = 0;
      foreach (tx_sent[i]) begin
        want[CNT_TX_FRAMES]++;
        want[CNT_TX_BYTES] += longint'(tx_sent[i].bytes.size());
      end
      foreach (want[k]) begin
        if (tx_counts[k] != want[k])
          fail($sformatf("transmit counter %0d is %0d, expected %0d", k, tx_counts[k], want[k]));
      end
    end

    // Records: parse in order, frames and timestamps each in their order
    begin
      int b;
      int fi;
      int ti;
      b  = 0;
      fi = 0;
      ti = 0;
      while (b < beats.size()) begin
        if (beats[b][3:0] == 4'd1) begin
          tx_frame_t f;
          int words;
          if (fi >= tx_sent.size()) fail("extra frame record");
          f = tx_sent[fi];
          if (beats[b] != {21'd0, f.rec.len, 6'd0, f.rec.sid, 2'd0, f.rec.sid_valid, f.rec.ctx,
                           f.rec.reason, 4'd1})
            fail("frame record header");
          if (beats[b+1] != f.rec.rx_ts || lasts[b] || lasts[b+1]) fail("frame record time");
          words = (f.bytes.size() + 7) / 8;
          for (int w = 0; w < words; w++) begin
            int n;
            n = (w == words - 1) ? f.bytes.size() - 8 * w : 8;
            if (keeps[b+2+w] != 8'((1 << n) - 1)) fail("frame tkeep");
            if (lasts[b+2+w] != (w == words - 1)) fail("frame tlast");
            for (int k = 0; k < n; k++) begin
              if (beats[b+2+w][8*k+:8] != f.bytes[8*w+k]) fail("frame data");
            end
          end
          b += 2 + words;
          fi++;
        end else if (beats[b][3:0] == 4'd2) begin
          if (ti >= ts_sent.size()) fail("extra timestamp record");
          if (beats[b] != {32'd0, ts_sent[ti].tag, 5'd0, ts_sent[ti].port, 4'd0, 4'd2}) begin
            fail("timestamp record header");
          end
          if (beats[b+1] != ts_sent[ti].ts || lasts[b] || !lasts[b+1]) fail("timestamp value");
          b += 2;
          ti++;
        end else begin
          fail("unknown record type");
        end
      end
      if (fi != tx_sent.size() || ti != ts_sent.size()) fail("records missing");
      $display("checked %0d host frames, %0d frame records, %0d timestamp records", sent.size(),
               fi, ti);
    end
    pass();
  end

endmodule
