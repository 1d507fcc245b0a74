// Test environment tasks of tb_top: resets, traffic, host records, end of test

// Margins around a reset in which a frame may be lost or stomped. A
// receive reset flushes what is still in the port's receive FIFO, and the
// clock-crossing reset handshake takes a few cycles of both clocks after
// the reset ends.
localparam real RxResetBeforePs = 200_000.0;
localparam real RxResetAfterPs = 500_000.0;
localparam real TxResetAfterPs = 1_000_000.0;
localparam real DrainQuietPs = 20_000_000.0;

// Copies whose ingress falls into this window are optional
real optional_start_ps = -1.0;
real optional_end_ps = -1.0;

function automatic bit overlaps(real start_ps, real end_ps, real window_start_ps,
                                real window_end_ps);
  return start_ps <= window_end_ps && end_ps >= window_start_ps;
endfunction

function automatic void apply_reset_windows(bf_ref_copy copy);
  int  ingress = copy.ingress;
  int  egress = copy.egress;
  real rx_end_ps;
  real tx_end_ps;
  if (ingress < NumPorts && (rx_reset_active[ingress] || rx_reset_end_ps[ingress] > 0.0)) begin
    rx_end_ps = rx_reset_active[ingress] ? $realtime : rx_reset_end_ps[ingress];
    if (overlaps(
            copy.ingress_start_ps,
            copy.ingress_end_ps,
            rx_reset_start_ps[ingress] - RxResetBeforePs,
            rx_end_ps + RxResetAfterPs
        )) begin
      copy.expect_kind = EXPECT_ANY;
    end
  end
  if (egress < NumPorts && (tx_reset_active[egress] || tx_reset_end_ps[egress] > 0.0)) begin
    tx_end_ps = tx_reset_active[egress] ? $realtime : tx_reset_end_ps[egress];
    if (overlaps(
            copy.ingress_start_ps,
            copy.ingress_end_ps,
            tx_reset_start_ps[egress],
            tx_end_ps + TxResetAfterPs
        )) begin
      copy.expect_kind = EXPECT_ANY;
    end
  end
  if (optional_end_ps > 0.0 && overlaps(
          copy.ingress_start_ps, copy.ingress_end_ps, optional_start_ps, optional_end_ps
      )) begin
    copy.expect_kind = EXPECT_ANY;
  end
endfunction

// Every copy still waiting for egress becomes optional, for a reset that
// may discard queued frames
function automatic void make_pending_optional(int egress);
  foreach (scoreboard.expected[e, i, c]) begin
    if (egress >= 0 && e != egress) continue;
    foreach (scoreboard.expected[e][i][c][k])
    scoreboard.expected[e][i][c][k].expect_kind = EXPECT_ANY;
  end
endfunction

// Resets, each from its own clock
task automatic reset_rx(int port, int cycles, bit start_after = 0);
  rx_reset_start_after[port] = start_after;
  rx_reset_request[port] = cycles;
  while (!rx_reset_active[port]) @(posedge clk_core);
  while (rx_reset_active[port]) @(posedge clk_core);
  tb_note($sformatf(
          "receive reset of port %0d from %.1f to %.1f ns",
          port,
          rx_reset_start_ps[port] / 1000.0,
          rx_reset_end_ps[port] / 1000.0
          ));
endtask

task automatic reset_tx(int port, int cycles);
  tx_reset_request[port] = cycles;
  while (!tx_reset_active[port]) @(posedge clk_core);
  make_pending_optional(port);
  while (tx_reset_active[port]) @(posedge clk_core);
  tb_note($sformatf(
          "transmit reset of port %0d from %.1f to %.1f ns",
          port,
          tx_reset_start_ps[port] / 1000.0,
          tx_reset_end_ps[port] / 1000.0
          ));
endtask

task automatic reset_core(int cycles);
  core_reset_request = cycles;
  while (!rst_core) @(posedge clk_core);
  make_pending_optional(-1);
  model.core_reset();
  while (rst_core) @(posedge clk_core);
  tb_note(
      $sformatf(
      "core reset from %.1f to %.1f ns", core_reset_start_ps / 1000.0, core_reset_end_ps / 1000.0));
endtask

// Power-on reset of every domain together
task automatic reset_all();
  for (int p = 0; p < NumPorts; p++) begin
    rx_reset_request[p] = 8;
    tx_reset_request[p] = 8;
  end
  core_reset_request = 16;
  repeat (40) @(posedge clk_core);
  while (rst_core) @(posedge clk_core);
  for (int p = 0; p < NumPorts; p++)
    while (rx_reset_active[p] || tx_reset_active[p]) @(posedge clk_core);
  repeat (4) @(posedge clk_core);
endtask

// Traffic
function automatic bf_frame frame_from(bf_frame template, bit [47:0] destination,
                                       bit [47:0] source);
  bf_frame frame = template.copy();
  frame.set_dmac(destination);
  frame.set_smac(source);
  frame.set_fcs();
  return frame;
endfunction

function automatic void send(int port, bf_frame frame);
  xgmii_send[port].push_back(frame);
endfunction

// Waits until every queued port frame has been sent and is in sent_log. A
// port model hands a frame over at its end and the log takes it at the next
// core edge, so we also wait for the hand-over queues to empty rather than
// race that edge.
task automatic wait_sent_logged();
  forever begin
    bit logged = send_queues_empty();
    for (int p = 0; p < NumPorts; p++) if (xgmii_sent[p].size() != 0) logged = 0;
    if (logged) break;
    @(posedge clk_core);
  end
endtask

function automatic bit [47:0] station(int port, int index = 0);
  return {8'h02, 8'hB1, 8'(port), 8'h00, 16'(index)};
endfunction

task automatic load_frames(string name, ref bf_frame frames[$]);
  string path = {case_dir(), "/", name};
  frames.delete();
  if (pcap_read(path, frames) <= 0) tb_error($sformatf("no frames in %s", path));
endtask

function automatic string case_dir();
  string dir;
  if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
  return dir;
endfunction

// Waits until everything queued has been sent and the model expects nothing
// more, or until the bridge has been quiet for DrainQuietPs
task automatic drain();
  real last_change_ps = $realtime;
  int  last_pending = -1;
  forever begin
    int now_pending;
    repeat (64) @(posedge clk_core);
    now_pending = scoreboard.pending() + (send_queues_empty() ? 0 : 1);
    if (now_pending != last_pending) begin
      last_pending   = now_pending;
      last_change_ps = $realtime;
    end
    if (now_pending == 0 && send_queues_empty()) break;
    if ($realtime - last_change_ps > DrainQuietPs) break;
  end
  // Late extra frames still show up as errors
  repeat (2000) @(posedge clk_core);
endtask

// Host records
localparam int RecordFrame = 1;
localparam int RecordTimestamp = 2;

// A record leaves its two-step queue between the end of the record before
// it on m_axis and the acceptance of its own first beat
typedef struct {
  int port;
  int tag;
  longint unsigned timestamp;
  real seen_ps;
  real start_ps;
  real after_ps;
} tx_timestamp_t;

tx_timestamp_t tx_timestamps[$];

// Kinds of all host records in the order they left
int record_kinds[$];
real record_starts_ps[$];
real last_record_end_ps = 0.0;

// Host frames with a timestamp request, by tag
bf_frame tagged_frame[int];
int tagged_port[int];

// Receive timestamps of frame records, with the copy each one matched
typedef struct {
  bf_match found;
  longint unsigned timestamp;
} rx_timestamp_t;

rx_timestamp_t rx_timestamps[$];

function automatic bit [63:0] packet_word(const ref axis_packet_t packet, input int index);
  bit [63:0] word = 0;
  for (int k = 0; k < 8; k++) begin
    if (8 * index + k < packet.data.size()) word[8*k+:8] = packet.data[8*index+k];
  end
  return word;
endfunction

function automatic void host_record(axis_packet_t packet);
  bit [63:0] header;
  real previous_end_ps;
  if (packet.data.size() < 16) begin
    tb_error($sformatf("host record of %0d bytes", packet.data.size()));
    return;
  end
  header = packet_word(packet, 0);
  record_kinds.push_back(int'(header[3:0]));
  record_starts_ps.push_back(packet.start_ps);
  previous_end_ps = last_record_end_ps;
  last_record_end_ps = packet.end_ps;
  case (int'(header[3:0]))
    RecordFrame: begin
      bf_frame frame = new;
      bf_match found;
      int length = int'(header[42:32]);
      for (int i = 16; i < packet.data.size(); i++) frame.data.push_back(packet.data[i]);
      frame.port = HostPort;
      frame.start_ps = packet.start_ps;
      frame.end_ps = packet.end_ps;
      capture[HostPort].write(frame);
      capture_expect[HostPort].push_back("nofcs");
      if (length != frame.data.size()) begin
        tb_error($sformatf("host record length field %0d for %0d bytes", length, frame.data.size()
                 ));
      end
      if (header[7:4] != 0) tb_error($sformatf("host record reason %0d", header[7:4]));
      if (!model_enable) return;
      found = scoreboard.observe(frame);
      if (found != null) rx_timestamps.push_back('{found, packet_word(packet, 1)});
      // A frame that arrived with an SMD-S came on the preemptable context
      if (found != null && found.copy.ingress < NumPorts &&
          int'(header[12:8]) != 2 * found.copy.ingress + int'(found.copy.original.sfd != Sfd)) begin
        tb_error(
            $sformatf(
            "host record context %0d for a frame from port %0d", header[12:8], found.copy.ingress));
      end
    end
    RecordTimestamp: begin
      tx_timestamp_t record;
      if (packet.data.size() != 16) tb_error("timestamp record is not two beats");
      record.port = int'(header[10:8]);
      record.tag = int'(header[31:16]);
      record.timestamp = packet_word(packet, 1);
      record.seen_ps = packet.end_ps;
      record.start_ps = packet.start_ps;
      record.after_ps = previous_end_ps;
      tx_timestamps.push_back(record);
    end
    default: tb_error($sformatf("host record type %0d", header[3:0]));
  endcase
endfunction

// Host frames: header beat, then the frame without FCS
function automatic void host_send(bf_frame frame, bit direct, bit [7:0] ports,
                                  bit [2:0] traffic_class = 0, bit ts_request = 0,
                                  bit [15:0] ts_tag = 0);
  axis_packet_t packet;
  bit [63:0] header = 0;
  header[7:0] = ports;
  header[8] = direct;
  header[11:9] = traffic_class;
  header[12] = ts_request;
  header[31:16] = ts_tag;
  for (int k = 0; k < 8; k++) packet.data.push_back(header[8*k+:8]);
  for (int i = 0; i < frame.data.size() - 4; i++) packet.data.push_back(frame.data[i]);
  axis_send.push_back(packet);
  if (ts_request) begin
    tagged_frame[int'(ts_tag)] = frame;
    for (int p = 0; p < NumPorts; p++) if (ports[p]) tagged_port[int'(ts_tag)] = p;
  end
endfunction

// Host frames that the model sees once the source has sent them
typedef struct {
  bf_frame frame;
  bit direct;
  bit [7:0] ports;
  bit [2:0] traffic_class;
} host_job_t;

host_job_t host_jobs[$];

function automatic void host_send_modeled(bf_frame frame, bit direct, bit [7:0] ports,
                                          bit [2:0] traffic_class = 0);
  host_job_t job;
  job.frame = frame;
  job.direct = direct;
  job.ports = ports;
  job.traffic_class = traffic_class;
  host_jobs.push_back(job);
  host_send(frame, direct, ports, traffic_class);
endfunction

function automatic void host_frame_sent(axis_packet_t packet);
  host_job_t  job;
  bf_ref_copy copies[$];
  if (host_jobs.size() == 0) return;
  job = host_jobs.pop_front();
  job.frame.start_ps = packet.start_ps;
  job.frame.end_ps = packet.end_ps;
  if (!model_enable) return;
  host_log.push_back(job.frame);
  if (job.direct) begin
    host_reason.push_back(model.forward_direct(job.frame, job.ports, int'(job.traffic_class), copies));
  end else begin
    host_reason.push_back(model.forward(job.frame, HostPort, copies));
  end
  foreach (copies[i]) begin
    apply_reset_windows(copies[i]);
    scoreboard.add(copies[i]);
  end
endfunction

// End of test: captures, lost frames, the clean-stop checks and the result
task automatic finish_test();
  int fd;
  drain();
  resolve_deferred(1);
  if (model_enable) scoreboard.finish();
  end_of_traffic_checks();
  foreach (capture[e]) begin
    capture[e].close();
    fd = $fopen($sformatf("%s/%s_port%0d.pcap.expect", build_dir, test_name, e), "w");
    foreach (capture_expect[e][i]) begin
      $fwrite(fd, "%s\n", capture_expect[e][i]);
    end
    $fclose(fd);
  end
  tb_note($sformatf("%s: %s", test_name, scoreboard.report()));
  if (error_count == 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    $display("FAIL %s: %s (%0d errors)", test_name, first_error, error_count);
    $fatal(1);
  end
endtask
