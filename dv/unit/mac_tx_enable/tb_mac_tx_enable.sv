// Transmit enable at the MAC: starts stop, a preemptable frame is cut as
// under hold, and the waiting frames follow once the enable is back
`timescale 1ns / 1fs
module tb_mac_tx_enable;
  import bf_pkg::*;
  import bf_mac_pkg::*;

  localparam string TestName = "mac_tx_enable";
  localparam int WatchdogCycles = 900_000;
  localparam int Rounds = 60;
  localparam realtime TxPeriod = 6.40064;
  localparam realtime CorePeriod = 3.2;
  localparam bit PreemptEnable = 1'b1;
  localparam bit VerifyEnable = 1'b0;
  localparam int VerifyTime = 8;
  // Interface figures: no start at the 16th transmit edge after a write of 0
  // or later, and a waiting express frame placed by the 17th after a write
  // of 1
  localparam int StopEdge = 16;
  localparam int ResumeEdge = 17;

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, CorePeriod)
  `BF_UNIT_CLOCK(tx_clk, TxPeriod)
  `BF_UNIT_CLOCK(rx_clk, 6.4)
  `BF_UNIT_WATCHDOG(clk, WatchdogCycles)

  `include "bf_mac_port_tb.svh"

  initial {tx_valid, tx_sop, tx_eop, tx_data, tx_nbytes} = '0;
  assign {tx_stomp, tx_ct, tx_ts_request, tx_ts_tag} = '0;

  // Core-side frame source per context, one word per core cycle
  int queued[2][$];

  task automatic send_frame(input int ctx, input int bytes);
    int words;
    bit taken;
    words = (bytes + 7) / 8;
    for (int w = 0; w < words; w++) begin
      do begin
        @(negedge clk);
        tx_valid[ctx] = 1'b1;
        tx_sop[ctx] = w == 0;
        tx_eop[ctx] = w == words - 1;
        tx_data[ctx] = {$urandom, $urandom};
        tx_nbytes[ctx] = 4'((w == words - 1) ? bytes - 8 * w : 8);
        taken = tx_ready[ctx];
        @(posedge clk);
      end while (!taken);
    end
    @(negedge clk);
    tx_valid[ctx] = 1'b0;
  endtask

  for (genvar c = 0; c < 2; c++) begin : g_source
    initial begin
      forever begin
        @(posedge clk);
        while (queued[c].size() > 0) send_frame(c, queued[c].pop_front());
      end
    end
  end

  // mPackets as sampled on txd at the transmit edges
  typedef enum {
    MpExpress,
    MpStart,
    MpContinue,
    MpOther
  } kind_e;

  typedef struct {
    kind_e kind;
    int start_edge;
    realtime end_at;
    int bytes;
  } mpacket_t;

  int edge_count = 0;
  mpacket_t packets[$];
  bit in_packet = 0;
  mpacket_t current;
  byte unsigned header[$];

  function automatic kind_e kind_of(input byte unsigned head[$]);
    if (head.size() < 7) return MpOther;
    if (head[5] == 8'h55) begin
      if (head[6] == 8'hD5) return MpExpress;
      if (head[6] inside {8'hE6, 8'h4C, 8'h7F, 8'hB3}) return MpStart;
      return MpOther;
    end
    if (head[5] inside {8'h61, 8'h52, 8'h9E, 8'h2A}) return MpContinue;
    return MpOther;
  endfunction

  always @(posedge tx_clk) begin
    edge_count++;
    for (int lane = 0; lane < 8; lane++) begin
      logic [7:0] value;
      value = txd[8*lane+:8];
      if (txc[lane] && value == 8'hFB) begin
        in_packet = 1;
        current   = '{kind: MpOther, start_edge: edge_count, end_at: 0, bytes: 0};
        header.delete();
      end else if (in_packet && txc[lane]) begin
        in_packet = 0;
        current.end_at = $realtime;
        current.kind = kind_of(header);
        packets.push_back(current);
      end else if (in_packet) begin
        if (header.size() < 7) header.push_back(value);
        current.bytes++;
      end
    end
  end

  // Held-rest report changes
  int held_rises = 0;
  int held_falls = 0;
  always @(held_rest) begin
    if (!rst) begin
      if (held_rest) held_rises++;
      else held_falls++;
    end
  end

  // The enable is changed at a core edge, and the edge count at that moment
  // is the reference: the first transmit edge after it is edge 1
  task automatic set_enable(input logic value, output int reference);
    @(posedge clk);
    tx_enable <= value;
    reference = edge_count;
  endtask

  function automatic int count_kind(input kind_e kind, input int from);
    int count;
    count = 0;
    for (int k = from; k < packets.size(); k++) if (packets[k].kind == kind) count++;
    return count;
  endfunction

  // Waits until the given numbers of express frames and of preemptable
  // frame starts have ended since a packet index, and the line is idle
  task automatic wait_sent(input int from, input int express, input int starts, input int limit);
    int waited;
    waited = 0;
    while (in_packet || count_kind(
        MpExpress, from
    ) < express || count_kind(
        MpStart, from
    ) < starts) begin
      @(posedge tx_clk);
      if (++waited > limit) fail("waiting frames never sent");
    end
    repeat (40) @(posedge tx_clk);
    if (in_packet) fail("more mPackets than expected");
  endtask

  int last_stop_start = 0;
  int latest_resume = 0;
  int earliest_resume = 1000;
  int cuts = 0;
  int whole_express = 0;
  int express_cut_stops = 0;

  initial begin
    repeat (10) @(posedge tx_clk);
    rst = 1'b0;
    rx_rst = 1'b0;
    tx_rst = 1'b0;
    repeat (200) @(posedge clk);
    if (!preempt_active) fail("preemption not active without verification");

    for (int round = 0; round < Rounds; round++) begin
      string what;
      int first_packet;
      int stop_reference;
      int resume_reference;
      int held_before;
      int express_count;
      int pre_bytes;
      bit on_express;
      bit express_first;
      int extra;
      what = $sformatf("round %0d", round);
      first_packet = packets.size();
      held_before = held_rises;
      on_express = round % 3 == 2;
      express_first = round % 6 == 1;
      extra = (on_express || express_first) ? 1 : 0;

      // A frame on the wire when the enable falls: a 1,500-byte preemptable
      // frame, or every third round a 1,200-byte express frame
      if (on_express) queued[0].push_back(1200);
      else queued[1].push_back(1500);
      while (!(in_packet && header.size() == 7)) @(posedge tx_clk);
      repeat ($urandom_range(10, 100)) @(posedge tx_clk);

      // Every sixth round an express frame cuts the preemptable frame first,
      // and the enable falls while it is on the wire, so the rest waits
      // without a cut under the stop
      if (express_first) begin
        queued[0].push_back(64);
        while (!(in_packet && header.size() == 7 && kind_of(
            header
        ) == MpExpress)) begin
          @(posedge tx_clk);
        end
        express_cut_stops++;
      end
      set_enable(1'b0, stop_reference);

      // Express frames arrive while the port is stopped, and a preemptable
      // frame queues behind the cut one
      express_count = $urandom_range(1, 3);
      for (int k = 0; k < express_count; k++) queued[0].push_back(64 + $urandom_range(0, 300));
      if (!on_express) queued[1].push_back(200);
      repeat ($urandom_range(300, 900)) @(posedge tx_clk);

      // No mPacket starts at the 16th edge or later
      for (int k = first_packet; k < packets.size(); k++) begin
        if (packets[k].start_edge - stop_reference >= StopEdge) begin
          fail($sformatf(
               "%s: mPacket started at edge %0d after the enable fell",
               what,
               packets[k].start_edge - stop_reference
               ));
        end
        if (packets[k].start_edge - stop_reference > last_stop_start) begin
          last_stop_start = packets[k].start_edge - stop_reference;
        end
      end
      if (in_packet) fail($sformatf("%s: still sending long after the enable fell", what));
      if (on_express) begin
        if (count_kind(MpExpress, first_packet) < 1) fail($sformatf("%s: express frame cut", what));
        if (packets[first_packet].bytes != 7 + 1200 + 4) begin
          fail($sformatf(
               "%s: express frame of %0d bytes on the wire", what, packets[first_packet].bytes));
        end
        whole_express++;
      end else begin
        if (packets[first_packet].kind != MpStart || packets[first_packet].bytes >= 7 + 1500 + 4) begin
          fail($sformatf("%s: preemptable frame not cut", what));
        end
        if (held_rises != held_before + 1) fail($sformatf("%s: no held rest for the cut", what));
        cuts++;
      end

      // Enable again: the waiting express frames go first, the first by the
      // 17th edge, then the rest of the cut frame and the queued one
      begin
        int resume_first;
        int express_before;
        resume_first   = packets.size();
        express_before = count_kind(MpExpress, first_packet);
        set_enable(1'b1, resume_reference);
        wait_sent(first_packet, express_count + extra, on_express ? 0 : 2, 20_000);
        if (packets.size() == resume_first)
          fail($sformatf("%s: nothing sent after the enable", what));
        if (packets[resume_first].start_edge - resume_reference > ResumeEdge) begin
          fail($sformatf(
               "%s: first start at edge %0d after the enable rose",
               what,
               packets[resume_first].start_edge - resume_reference
               ));
        end
        if (packets[resume_first].start_edge - resume_reference > latest_resume) begin
          latest_resume = packets[resume_first].start_edge - resume_reference;
        end
        if (packets[resume_first].start_edge - resume_reference < earliest_resume) begin
          earliest_resume = packets[resume_first].start_edge - resume_reference;
        end
        if (count_kind(MpExpress, first_packet) != express_count + extra) begin
          fail($sformatf(
               "%s: %0d express frames sent, %0d expected",
               what,
               count_kind(
                   MpExpress, first_packet
               ),
               express_count + extra
               ));
        end
        if (express_before == count_kind(MpExpress, first_packet) && express_count > 0) begin
          fail($sformatf("%s: no express frame after the enable", what));
        end
      end

      // Every byte of the preemptable frames arrived: the fragments of the
      // cut frame add up to it, followed by the 200-byte frame whole
      if (!on_express) begin
        pre_bytes = 0;
        for (int k = first_packet; k < packets.size(); k++) begin
          if (packets[k].kind == MpStart && k != first_packet) begin
            if (pre_bytes != 1500) fail($sformatf("%s: cut frame has %0d bytes", what, pre_bytes));
            pre_bytes = -1;
            if (packets[k].bytes != 7 + 200 + 4) fail($sformatf("%s: queued frame changed", what));
          end else if (packets[k].kind == MpStart || packets[k].kind == MpContinue) begin
            if (pre_bytes >= 0) pre_bytes += packets[k].bytes - 11;
          end
        end
        if (pre_bytes != -1) fail($sformatf("%s: queued preemptable frame never sent", what));
        if (held_falls != held_rises) fail($sformatf("%s: held rest still reported", what));
      end
      repeat ($urandom_range(10, 200)) @(posedge clk);
    end

    $display("last start %0d edges after a fall, first start %0d to %0d edges after a rise",
             last_stop_start, earliest_resume, latest_resume);
    $display(
        "%0d preemptable frames cut, %0d of them by an express frame before the stop, %0d express frames ended whole",
        cuts, express_cut_stops, whole_express);
    if (cuts < 30 || express_cut_stops < 8 || whole_express < 15) begin
      fail("the run did not cover every case");
    end
    pass();
  end

endmodule
