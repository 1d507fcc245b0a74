// Frames, FCS, pcap files and the mailboxes between tests and bus models
`timescale 1ps / 1fs
package bf_tb_pkg;

  localparam int NumPorts = 8;
  // Link partners of the second bridge of the pair tests use indices 8 to 15
  localparam int NumLinks = 16;
  localparam real ByteTimePs = 800.0;
  localparam real XgmiiPeriodPs = 6400.0;
  localparam real CorePeriodPs = 3200.0;

  // XGMII control characters
  localparam byte unsigned XgmiiIdle = 8'h07;
  localparam byte unsigned XgmiiStart = 8'hFB;
  localparam byte unsigned XgmiiTerminate = 8'hFD;
  localparam byte unsigned XgmiiError = 8'hFE;
  localparam byte unsigned Preamble = 8'h55;
  localparam byte unsigned Sfd = 8'hD5;

  // Failures are collected so that a test reports its first one
  int error_count = 0;
  string first_error = "";

  function automatic void tb_error(string message);
    if (error_count == 0) first_error = message;
    error_count++;
    if (error_count <= 20) $display("[%0t] ERROR %s", $time, message);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  // Ethernet CRC-32, reflected polynomial, one bit at a time
  function automatic bit [31:0] crc32(const ref byte unsigned data[$], input int count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  class bf_frame;
    // Destination MAC up to and including the FCS
    byte unsigned data[$];
    int port = -1;
    int id = -1;
    real start_ps = 0.0;
    real end_ps = 0.0;
    int start_lane = 0;
    byte unsigned sfd = Sfd;
    bit xgmii_error = 0;
    bit unterminated = 0;
    bit framing_error = 0;
    string framing_note = "";

    // Transmit options
    real release_ps = 0.0;
    int idle_before = 0;
    int error_at = -1;
    // Shortest gap behind the frame, 0 for the deficit idle count
    int gap_after = 0;
    // Merge sublayer: sent as a preemptable frame, cut after these byte
    // counts when given, and the fragments it arrived in
    bit preemptable = 0;
    int cut_after[$];
    int fragments = 1;

    function automatic bf_frame copy();
      bf_frame other = new;
      other.data = data;
      other.port = port;
      other.id = id;
      other.start_ps = start_ps;
      other.end_ps = end_ps;
      other.start_lane = start_lane;
      other.sfd = sfd;
      other.xgmii_error = xgmii_error;
      other.unterminated = unterminated;
      other.framing_error = framing_error;
      other.release_ps = release_ps;
      other.idle_before = idle_before;
      other.error_at = error_at;
      other.gap_after = gap_after;
      other.preemptable = preemptable;
      other.cut_after = cut_after;
      other.fragments = fragments;
      return other;
    endfunction

    function automatic int length();
      return data.size();
    endfunction

    function automatic bit [31:0] fcs();
      int n = data.size();
      return {data[n-1], data[n-2], data[n-3], data[n-4]};
    endfunction

    function automatic bit fcs_good();
      if (data.size() < 5) return 0;
      return crc32(data, data.size() - 4) == fcs();
    endfunction

    // Stomped FCS: the correct CRC of the bytes sent, inverted
    function automatic bit fcs_stomped();
      if (data.size() < 5) return 0;
      return ~crc32(data, data.size() - 4) == fcs();
    endfunction

    function automatic void set_fcs();
      bit [31:0] value;
      value = crc32(data, data.size() - 4);
      for (int k = 0; k < 4; k++) data[data.size()-4+k] = value[8*k+:8];
    endfunction

    function automatic void corrupt_fcs(byte unsigned mask);
      int last = data.size() - 1;
      data[last] ^= mask;
    endfunction

    function automatic void append_fcs();
      repeat (4) data.push_back(8'h00);
      set_fcs();
    endfunction

    function automatic bit [47:0] dmac();
      return {data[0], data[1], data[2], data[3], data[4], data[5]};
    endfunction

    function automatic bit [47:0] smac();
      return {data[6], data[7], data[8], data[9], data[10], data[11]};
    endfunction

    function automatic void set_dmac(bit [47:0] mac);
      for (int k = 0; k < 6; k++) data[k] = mac[47-8*k-:8];
    endfunction

    function automatic void set_smac(bit [47:0] mac);
      for (int k = 0; k < 6; k++) data[6+k] = mac[47-8*k-:8];
    endfunction

    function automatic bit [15:0] ethertype_at(int offset);
      return {data[offset], data[offset+1]};
    endfunction

    function automatic bit has_tag();
      bit [15:0] tpid = ethertype_at(12);
      return tpid == 16'h8100 || tpid == 16'h88A8;
    endfunction

    // Insert or replace the outer VLAN tag
    function automatic void set_tag(bit [15:0] tpid, bit [2:0] pcp, bit dei, bit [11:0] vid);
      byte unsigned tag[4];
      tag = '{tpid[15:8], tpid[7:0], {pcp, dei, vid[11:8]}, vid[7:0]};
      if (has_tag()) for (int k = 0; k < 4; k++) data[12+k] = tag[k];
      else for (int k = 3; k >= 0; k--) data.insert(12, tag[k]);
    endfunction

    function automatic void strip_tag();
      if (has_tag()) repeat (4) data.delete(12);
    endfunction

    function automatic bit same_bytes(bf_frame other);
      if (other.data.size() != data.size()) return 0;
      foreach (data[i]) if (data[i] != other.data[i]) return 0;
      return 1;
    endfunction

    // First byte index where two frames differ, or -1
    function automatic int first_difference(bf_frame other);
      int n = data.size() < other.data.size() ? data.size() : other.data.size();
      for (int i = 0; i < n; i++) if (data[i] != other.data[i]) return i;
      return data.size() == other.data.size() ? -1 : n;
    endfunction

    function automatic string summary();
      return $sformatf(
          "id %0d port %0d len %0d da %012h sa %012h type %04h",
          id,
          port,
          data.size(),
          data.size() >= 14 ? dmac() : 48'h0,
          data.size() >= 14 ? smac() : 48'h0,
          data.size() >= 14 ? ethertype_at(
              12
          ) : 16'h0
      );
    endfunction
  endclass

  // pcap files, nanosecond variant, link type Ethernet. The frames keep
  // their FCS, so readers must be told that the FCS is present.
  localparam bit [31:0] PcapMagicNs = 32'hA1B2_3C4D;
  localparam bit [31:0] PcapMagicUs = 32'hA1B2_C3D4;

  function automatic bit [31:0] read_le32(int fd);
    bit [31:0] value = 0;
    for (int k = 0; k < 4; k++) begin
      int c = $fgetc(fd);
      if (c < 0) return 32'hFFFF_FFFF;
      value[8*k+:8] = 8'(c);
    end
    return value;
  endfunction

  function automatic int pcap_read(string path, ref bf_frame frames[$]);
    int fd;
    int count = 0;
    bit [31:0] magic;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return -1;
    end
    magic = read_le32(fd);
    if (magic != PcapMagicUs && magic != PcapMagicNs) begin
      tb_error($sformatf("%s is not a little-endian pcap file", path));
      $fclose(fd);
      return -1;
    end
    repeat (5) void'(read_le32(fd));
    forever begin
      bit [31:0] seconds, fraction, captured, original;
      bf_frame frame;
      seconds = read_le32(fd);
      if ($feof(fd)) break;
      fraction = read_le32(fd);
      captured = read_le32(fd);
      original = read_le32(fd);
      if (captured != original || captured > 16384) begin
        tb_error($sformatf("%s record %0d has a bad length", path, count));
        break;
      end
      frame = new;
      frame.id = count;
      for (int i = 0; i < int'(captured); i++) begin
        int c = $fgetc(fd);
        if (c < 0) begin
          tb_error($sformatf("%s ends inside record %0d", path, count));
          $fclose(fd);
          return -1;
        end
        frame.data.push_back(8'(c));
      end
      frames.push_back(frame);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  class bf_pcap_writer;
    int fd = 0;
    int records = 0;

    function automatic void put32(bit [31:0] value);
      for (int k = 0; k < 4; k++) $fwrite(fd, "%c", value[8*k+:8]);
    endfunction

    function automatic bit open(string path);
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        tb_error($sformatf("cannot create %s", path));
        return 0;
      end
      put32(PcapMagicNs);
      put32({16'd4, 16'd2});
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
      return 1;
    endfunction

    function automatic void write(bf_frame frame);
      longint unsigned ns = longint'(frame.start_ps / 1000.0);
      if (fd == 0) return;
      put32(32'(ns / 64'd1_000_000_000));
      put32(32'(ns % 64'd1_000_000_000));
      put32(frame.data.size());
      put32(frame.data.size());
      foreach (frame.data[i]) $fwrite(fd, "%c", frame.data[i]);
      records++;
    endfunction

    function automatic void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Mailboxes between tests and port models (index p + 8 is port p of the
  // second bridge)
  bf_frame xgmii_send[NumLinks][$];
  bf_frame xgmii_sent[NumLinks][$];
  bf_frame xgmii_received[NumLinks][$];
  int xgmii_sent_count[NumLinks];
  // Frames taken from xgmii_send[p] but not yet reported on xgmii_sent[p]
  int xgmii_in_flight[NumLinks];
  int xgmii_received_count[NumLinks];

  // Reset requests, in cycles of the port clock. The receive model releases
  // a receive reset together with a start character when
  // rx_reset_start_after is set and a frame is waiting.
  int rx_reset_request[NumLinks];
  bit rx_reset_start_after[NumLinks];
  int tx_reset_request[NumLinks];
  bit rx_reset_active[NumLinks];
  bit tx_reset_active[NumLinks];
  real rx_reset_start_ps[NumLinks];
  real rx_reset_end_ps[NumLinks];
  // Every receive reset of a link, for the end-of-test counter check
  real rx_reset_starts_ps[NumLinks][$];
  real rx_reset_ends_ps[NumLinks][$];
  real tx_reset_start_ps[NumLinks];
  real tx_reset_end_ps[NumLinks];

  // Host stream
  typedef struct {
    byte unsigned data[$];
    real start_ps;
    real end_ps;
  } axis_packet_t;

  axis_packet_t axis_send[$];
  axis_packet_t axis_sent[$];
  axis_packet_t axis_received[$];
  int axis_in_flight = 0;
  int axis_source_gap_percent = 20;
  int axis_sink_stall_percent = 30;

  function automatic bit send_queues_empty();
    foreach (xgmii_send[p]) if (xgmii_send[p].size() != 0 || xgmii_in_flight[p] != 0) return 0;
    return axis_send.size() == 0 && axis_in_flight == 0;
  endfunction

endpackage
