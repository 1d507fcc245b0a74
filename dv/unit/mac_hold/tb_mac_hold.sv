// Timing of hold at the transmit MAC and the held-rest report to the core
`timescale 1ns / 1fs
module tb_mac_hold;
  import bf_pkg::*;
  import bf_mac_pkg::*;

  localparam string TestName = "mac_hold";
  localparam int WatchdogCycles = 600_000;
  localparam int Rounds = 90;
  localparam realtime TxPeriod = 6.40064;
  localparam realtime CorePeriod = 3.2;
  // A change within this time before a synchronizer edge may be caught one
  // edge later (BF_SYNC_RANDOM_DELAY)
  localparam realtime MetaWindow = 1.0;
  localparam bit PreemptEnable = 1'b1;
  localparam bit VerifyEnable = 1'b0;
  localparam int VerifyTime = 8;

  `include "bf_unit_tb.svh"

  // Transmit at -100 ppm, so the edges of hold drift across every phase of
  // the transmit clock during the run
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
        tx_data[ctx][7:0] = 8'(ctx);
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

  // Edges of the transmit clock, and mPackets as sampled on txd at them.
  // A word sampled at an edge was launched at the edge before.
  typedef enum {
    MpExpress,
    MpStart,
    MpContinue,
    MpOther
  } kind_e;

  typedef struct {
    kind_e kind;
    realtime start_at;
    realtime end_at;
    int start_lane;
    int bytes;
  } mpacket_t;

  realtime edges[$];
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
    edges.push_back($realtime);
    for (int lane = 0; lane < 8; lane++) begin
      logic [7:0] value;
      value = txd[8*lane+:8];
      if (txc[lane] && value == 8'hFB) begin
        in_packet = 1;
        current = '{kind: MpOther, start_at: $realtime, end_at: 0, start_lane: lane, bytes: 0};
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

  // Changes of the held-rest report, at the core edge that shows them
  realtime held_rises[$];
  realtime held_falls[$];
  always @(held_rest) begin
    if (!rst) begin
      if (held_rest) held_rises.push_back($realtime);
      else held_falls.push_back($realtime);
    end
  end

  // Transmit edge, counted from 1 after a core edge, at which a word was
  // launched that was sampled at the given time
  function automatic int first_index_after(input realtime change);
    int first;
    first = -1;
    for (int k = edges.size() - 1; k >= 0 && edges[k] > change; k--) first = k;
    return first;
  endfunction

  function automatic int launch_edge(input realtime change, input realtime sampled);
    int first;
    first = first_index_after(change);
    if (first < 0) return -1;
    for (int k = first; k < edges.size(); k++) begin
      if (edges[k] >= sampled - 0.001) return k - first;
    end
    return -1;
  endfunction

  function automatic realtime first_edge_after(input realtime change);
    int first;
    first = first_index_after(change);
    return (first < 0) ? -1.0 : edges[first];
  endfunction

  // Measured figures
  int rises_measured = 0;
  int falls_measured = 0;
  int fourth_edge = 0;
  realtime earliest_launch = 1.0e9;
  realtime latest_launch = 0.0;
  realtime phase_low = 1.0e9;
  realtime phase_high = 0.0;
  realtime held_end_low = 1.0e9;
  realtime held_end_high = -1.0e9;
  int cut_twice = 0;
  int express_cuts = 0;

  // The Interface figure: the first word that acts on the change is launched
  // at the third edge after it, or the fourth when the first edge comes
  // inside the metastability window, and in time more than 12.8 ns and at
  // most 25.6 ns after the change
  task automatic check_launch(input string what, input realtime change, input realtime sampled);
    int edge_number;
    realtime first;
    realtime launched;
    first = first_edge_after(change);
    edge_number = launch_edge(change, sampled);
    launched = sampled - TxPeriod;
    if (first - change < phase_low) phase_low = first - change;
    if (first - change > phase_high) phase_high = first - change;
    if (edge_number == 4) fourth_edge++;
    if (!(edge_number == 3 || (edge_number == 4 && first - change < MetaWindow))) begin
      fail($sformatf("%s: hold changed at %.3f ns, first edge %.3f ns later, word launched at edge %0d",
                     what, change, first - change, edge_number));
    end
    if (launched - change <= 12.8 || launched - change > 25.6) begin
      fail($sformatf("%s: word launched %.3f ns after the change of hold", what, launched - change));
    end
    if (launched - change < earliest_launch) earliest_launch = launched - change;
    if (launched - change > latest_launch) latest_launch = launched - change;
  endtask

  task automatic wait_packets(input int count);
    int waited;
    waited = 0;
    while (packets.size() < count) begin
      @(posedge clk);
      if (++waited > 20_000) fail($sformatf("mPacket %0d never ended", count));
    end
  endtask

  task automatic wait_start(input kind_e kind, input int after);
    int waited;
    waited = 0;
    forever begin
      @(posedge tx_clk);
      #0.01;
      if (in_packet && current.start_at > edges[after] && header.size() == 7 &&
          kind_of(header) == kind) begin
        return;
      end
      if (++waited > 20_000) fail("mPacket never started");
    end
  endtask

  // Hold rises while the frame is past its first fragment's minimum. The
  // word launched at the third edge can be the cut, so it must be.
  task automatic raise_hold(input string what, output realtime change);
    int seen_before;
    seen_before = packets.size();
    @(posedge clk);
    hold <= 1'b1;
    change = $realtime;
    wait_packets(seen_before + 1);
    if (packets[seen_before].kind == MpExpress) fail($sformatf("%s: express frame ended first", what));
    check_launch({what, ", cut"}, change, packets[seen_before].end_at);
    rises_measured++;
  endtask

  int express_sent = 0;

  function automatic int express_seen();
    int count;
    count = 0;
    foreach (packets[k]) if (packets[k].kind == MpExpress) count++;
    return count;
  endfunction

  task automatic release_hold(input string what);
    realtime change;
    int edge_index;
    repeat ($urandom_range(60, 300)) @(posedge clk);
    // An express frame sent during hold has ended, so the MAC is idle
    while (express_seen() < express_sent || in_packet) @(posedge clk);
    repeat (8) @(posedge clk);
    edge_index = edges.size() - 1;
    @(posedge clk);
    hold <= 1'b0;
    change = $realtime;
    wait_start(MpContinue, edge_index);
    check_launch({what, ", continuation"}, change, current.start_at);
    falls_measured++;
  endtask

  // The report rises within 6.4 ns of the sampled terminate of the cut and
  // falls between 3.2 ns before and 6.4 ns after that of the last fragment
  task automatic check_held(input string what, input realtime cut_end, input realtime last_end,
                            input int rises_before, input int falls_before);
    if (held_rises.size() != rises_before + 1 || held_falls.size() != falls_before + 1) begin
      fail($sformatf("%s: held rest rose %0d and fell %0d times for one frame", what,
                     held_rises.size() - rises_before, held_falls.size() - falls_before));
    end
    if (held_rises[rises_before] > cut_end + 6.4) begin
      fail($sformatf("%s: held rest reported %.3f ns after the cut", what,
                     held_rises[rises_before] - cut_end));
    end
    if (held_falls[falls_before] < last_end - 3.2 || held_falls[falls_before] > last_end + 6.4) begin
      fail($sformatf("%s: held rest ended %.3f ns from the last terminate", what,
                     held_falls[falls_before] - last_end));
    end
    if (held_falls[falls_before] - last_end < held_end_low) held_end_low = held_falls[falls_before] - last_end;
    if (held_falls[falls_before] - last_end > held_end_high) held_end_high = held_falls[falls_before] - last_end;
  endtask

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
      int rises_before;
      int falls_before;
      int edge_index;
      realtime change;
      realtime cut_end;
      bit twice;
      what = $sformatf("round %0d", round);
      first_packet = packets.size();
      rises_before = held_rises.size();
      falls_before = held_falls.size();
      twice = round % 2 == 1;

      // A 1,504-byte preemptable frame, cut by hold once or twice
      edge_index = edges.size() - 1;
      queued[1].push_back(1500);
      wait_start(MpStart, edge_index);
      repeat ($urandom_range(twice ? 12 : 12, twice ? 60 : 150)) @(posedge tx_clk);
      raise_hold(what, change);
      cut_end = packets[$].end_at;
      if (round % 3 == 0) begin
        queued[0].push_back(64 + $urandom_range(0, 400));
        express_sent++;
      end
      release_hold(what);
      if (twice) begin
        repeat ($urandom_range(12, 40)) @(posedge tx_clk);
        raise_hold({what, ", second cut"}, change);
        if (held_falls.size() != falls_before) fail($sformatf("%s: held rest ended at a cut", what));
        release_hold({what, ", second cut"});
        cut_twice++;
      end
      while (!(packets.size() > first_packet && packets[$].kind == MpContinue &&
               packets[$].bytes > 0 && !in_packet && held_falls.size() > falls_before)) begin
        @(posedge clk);
      end
      repeat (20) @(posedge clk);
      check_held(what, cut_end, packets[$].end_at, rises_before, falls_before);

      // A cut by an express frame alone raises no report
      if (round % 4 == 0) begin
        int seen_before;
        seen_before = held_rises.size();
        edge_index = edges.size() - 1;
        queued[1].push_back(1000);
        wait_start(MpStart, edge_index);
        repeat ($urandom_range(12, 60)) @(posedge tx_clk);
        queued[0].push_back(64);
        express_sent++;
        edge_index = edges.size() - 1;
        wait_start(MpContinue, edge_index);
        while (in_packet) @(posedge tx_clk);
        repeat (20) @(posedge clk);
        if (held_rises.size() != seen_before) fail($sformatf("%s: held rest reported for an express cut", what));
        express_cuts++;
      end
      repeat ($urandom_range(10, 200)) @(posedge clk);
    end

    $display("hold rises %0d, falls %0d: word launched %.3f to %.3f ns after the change, %0d at the fourth edge",
             rises_measured, falls_measured, earliest_launch, latest_launch, fourth_edge);
    $display("first transmit edge %.3f to %.3f ns after the change", phase_low, phase_high);
    $display("held rest ended %.3f to %.3f ns from the last terminate, %0d frames cut twice, %0d express cuts",
             held_end_low, held_end_high, cut_twice, express_cuts);
    if (phase_low > 0.5 || phase_high < 5.9 || cut_twice < 20 || express_cuts < 10) begin
      fail("the run did not cover every phase and case");
    end
    pass();
  end

endmodule
