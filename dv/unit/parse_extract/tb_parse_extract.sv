// Header extractor against the decoder in gen.py
module tb_parse_extract;
  import bf_pkg::*;

  localparam string TestName = "parse_extract";
  localparam int Watchdog = 2_000_000;
  localparam int Lanes = 2;
  localparam int HdrW = $bits(hdr_t);

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 2)
  `BF_UNIT_WATCHDOG(clk, Watchdog)

  logic rst = 1'b1;
  int   cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Two extractors, an express context and the host
  logic rx_valid[Lanes];
  logic rx_sop;
  logic rx_eop;
  logic [63:0] rx_data;
  logic [3:0] rx_nbytes;
  rx_status_t rx_status;
  cap_t rx_cap;
  host_meta_t rx_host;
  cell_t head;
  logic head_valid;
  logic ct_enable;
  logic rec_valid[Lanes];
  logic rec_ready[Lanes];
  hdr_t rec[Lanes];
  logic [2:0] level[Lanes];

  for (genvar n = 0; n < Lanes; n++) begin : g_dut
    bf_parse_extract #(
        .CTX        (n == 0 ? 0 : HostCtx),
        .QUEUE_DEPTH(4)
    ) u_dut (
        .clk           (clk),
        .rst           (rst),
        .rx_valid      (rx_valid[n]),
        .rx_sop        (rx_sop),
        .rx_eop        (rx_eop),
        .rx_data       (rx_data),
        .rx_nbytes     (rx_nbytes),
        .rx_status     (rx_status),
        .rx_cap        (rx_cap),
        .rx_host       (rx_host),
        .head          (head),
        .head_valid    (head_valid),
        .ct_enable     (ct_enable),
        .rtag_ethertype(16'hF1C1),
        .rec_valid     (rec_valid[n]),
        .rec_ready     (rec_ready[n]),
        .rec           (rec[n]),
        .level         (level[n])
    );
  end

  // Expected records per lane, in order
  typedef struct {
    logic [HdrW-1:0] value;
    int frame;
    int send_word;
    int phase;
  } expect_t;

  expect_t expected[Lanes][$];
  int word_cycle[int][int];
  int errors = 0;
  int checked = 0;
  bit done_driving = 0;
  int phase = 1;
  int drive_frame;
  int drive_word;

  // Cycle of each word, sampled like the records
  always @(posedge clk) begin
    if (rx_valid[0] || rx_valid[1]) begin
      word_cycle[drive_frame][drive_word] = cycle;
    end
  end

  // Driver
  initial begin
    int fd;
    string tag;
    int frame_phase, ctx, ct, hv, status, length, gap, send_word;
    logic [CellW-1:0] head_value;
    logic [34:0] cap_value;
    logic [28:0] host_value;
    logic [HdrW-1:0] expect_value;
    logic [7:0] bytes[$];
    int lane;
    int frame;

    frame = 0;
    rx_valid[0] = 0;
    rx_valid[1] = 0;
    rx_sop = 0;
    rx_eop = 0;
    rx_data = '0;
    rx_nbytes = '0;
    rx_status = '0;
    rx_cap = '0;
    rx_host = '0;
    head = '0;
    head_valid = 0;
    ct_enable = 0;
    fd = $fopen("vectors.txt", "r");
    if (fd == 0) fail("no vectors.txt");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);

    forever begin
      if ($fscanf(fd, "%s", tag) != 1) fail("vector file ends without END");
      if (tag == "END") break;
      if (tag != "F") fail({"bad vector line ", tag});
      if ($fscanf(
              fd,
              "%d %d %d %h %h %h %h %h %d %d",
              frame_phase,
              ctx,
              ct,
              hv,
              head_value,
              cap_value,
              host_value,
              status,
              length,
              gap
          ) != 10)
        fail("bad frame line");
      bytes.delete();
      for (int i = 0; i < length; i++) begin
        logic [7:0] value;
        if ($fscanf(fd, "%h", value) != 1) fail("short byte list");
        bytes.push_back(value);
      end
      if ($fscanf(fd, "%s", tag) != 1) fail("missing expectation");
      lane = (ctx == HostCtx) ? 1 : 0;
      if (tag == "E") begin
        if ($fscanf(fd, "%d %h", send_word, expect_value) != 2) fail("bad expectation");
        expected[lane].push_back('{expect_value, frame, send_word, frame_phase});
      end else if (tag != "N") begin
        fail("bad expectation tag");
      end
      phase = frame_phase;

      // Words, with random idle cycles inside the frame
      for (int w = 0; w * 8 < length; w++) begin
        logic [63:0] word;
        while ($urandom_range(
            0, 3
        ) == 0) begin
          rx_valid[lane] <= 1'b0;
          rx_data <= {$urandom, $urandom};
          head_valid <= $urandom_range(0, 1) == 1;
          @(posedge clk);
        end
        for (int k = 0; k < 8; k++) begin
          word[k*8+:8] = (w * 8 + k < length) ? bytes[w*8+k] : 8'($urandom);
        end
        rx_valid[lane] <= 1'b1;
        rx_sop <= w == 0;
        rx_eop <= (w + 1) * 8 >= length;
        rx_nbytes <= ((w + 1) * 8 >= length) ? 4'(length - w * 8) : 4'd8;
        rx_data <= word;
        rx_status <= rx_status_t'(status);
        rx_cap <= cap_value;
        rx_host <= host_value;
        head <= head_value;
        head_valid <= hv[0];
        ct_enable <= ct[0];
        drive_frame <= frame;
        drive_word <= w;
        @(posedge clk);
      end
      rx_valid[lane] <= 1'b0;
      repeat (gap) @(posedge clk);
      frame++;
    end
    $fclose(fd);
    done_driving = 1;
  end

  // Monitors
  for (genvar n = 0; n < Lanes; n++) begin : g_mon
    int   seen_since;
    logic was_valid;

    always @(posedge clk) begin
      if (rst) begin
        rec_ready[n] <= 1'b1;
        was_valid <= 1'b0;
      end else begin
        rec_ready[n] <= (phase == 1) ? 1'b1 : ($urandom_range(0, 2) != 0);
        was_valid <= rec_valid[n] && !rec_ready[n];
        if (rec_valid[n] && !was_valid) begin
          seen_since = cycle;
        end
        if (rec_valid[n] && rec_ready[n]) begin
          expect_t e;
          int due;
          if (expected[n].size() == 0) fail($sformatf("lane %0d: record with none expected", n));
          e = expected[n].pop_front();
          if (!word_cycle.exists(e.frame) || !word_cycle[e.frame].exists(e.send_word))
            fail($sformatf("frame %0d: record before its send word", e.frame));
          due = word_cycle[e.frame][e.send_word] + 3;
          if (rec[n] !== e.value) begin
            $display("frame %0d lane %0d\n got %h\n exp %h", e.frame, n, rec[n], e.value);
            fail($sformatf("frame %0d: record differs", e.frame));
          end
          if (e.phase == 1 && seen_since != due) begin
            fail($sformatf("frame %0d: record at cycle %0d, expected %0d", e.frame, seen_since, due
                 ));
          end
          if (seen_since < due) fail($sformatf("frame %0d: record too early", e.frame));
          checked++;
        end
      end
    end
  end

  initial begin
    wait (done_driving);
    repeat (50) @(posedge clk);
    if (expected[0].size() != 0 || expected[1].size() != 0) fail("records missing at end");
    if (checked < 1000) fail("too few records checked");
    $display("checked %0d records", checked);
    pass();
  end

endmodule
