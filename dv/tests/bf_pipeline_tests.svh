// Ingress pipeline features at the top level

`include "../model/bf_sid_place.svh"

localparam bit [19:0] RegRtagEthertype = 20'h0_000C;
localparam bit [19:0] RegStreamCounterBase = 20'hD_0000;
localparam int TableStatic = 6;
localparam int TableMcast = 7;
localparam int TableStreamFilter = 8;
localparam int TableFrerGen = 10;
localparam int CounterDropVlan = 11;
localparam int CounterDropNoDestination = 12;
localparam int CounterStreamMatch = 32;
localparam int CounterStreamPass = 33;
localparam int CounterSdu = 36;
localparam int CounterStreamFilter = 37;

// Frames
function automatic bf_frame build_frame(bit [47:0] destination, bit [47:0] source, int length,
                                        int vid = -1, bit [2:0] pcp = 0, bit [15:0] tpid = 16'h8100,
                                        int marker = 0);
  bf_frame frame = new;
  for (int k = 0; k < 6; k++) frame.data.push_back(destination[47-8*k-:8]);
  for (int k = 0; k < 6; k++) frame.data.push_back(source[47-8*k-:8]);
  if (vid >= 0) begin
    frame.data.push_back(tpid[15:8]);
    frame.data.push_back(tpid[7:0]);
    frame.data.push_back({pcp, 1'b0, 4'(vid >> 8)});
    frame.data.push_back(8'(vid));
  end
  frame.data.push_back(8'h88);
  frame.data.push_back(8'hB5);
  frame.data.push_back(8'(marker >> 8));
  frame.data.push_back(8'(marker));
  while (frame.data.size() < length - 4) frame.data.push_back(8'(frame.data.size()));
  frame.append_fcs();
  return frame;
endfunction

function automatic int frame_marker(bf_frame frame);
  int offset = frame.has_tag() ? 16 : 12;
  return int'({frame.data[offset+2], frame.data[offset+3]});
endfunction

typedef struct {
  int version;
  bit [127:0] source;
  bit [127:0] destination;
  bit [7:0] protocol;
  bit [15:0] source_port;
  bit [15:0] destination_port;
} ip_tuple_t;

function automatic ip_tuple_t ipv4_tuple(bit [31:0] source, bit [31:0] destination,
                                         bit [7:0] protocol, bit [15:0] source_port,
                                         bit [15:0] destination_port);
  ip_tuple_t tuple;
  tuple.version = 1;
  tuple.source = 128'(source);
  tuple.destination = 128'(destination);
  tuple.protocol = protocol;
  tuple.source_port = source_port;
  tuple.destination_port = destination_port;
  return tuple;
endfunction

// IPv4 (with option words when asked) or IPv6, then the L4 ports and a
// payload up to the length
function automatic bf_frame build_ip_frame(bit [47:0] destination, bit [47:0] source, int vid,
                                           ip_tuple_t tuple, int length, int option_words = 0,
                                           int marker = 0);
  bf_frame frame = new;
  int ip_at;
  for (int k = 0; k < 6; k++) frame.data.push_back(destination[47-8*k-:8]);
  for (int k = 0; k < 6; k++) frame.data.push_back(source[47-8*k-:8]);
  if (vid >= 0) begin
    frame.data.push_back(8'h81);
    frame.data.push_back(8'h00);
    frame.data.push_back(8'(vid >> 8) & 8'h0F);
    frame.data.push_back(8'(vid));
  end
  ip_at = frame.data.size() + 2;
  if (tuple.version == 1) begin
    int header_len = 20 + 4 * option_words;
    int total_len = length - 4 - ip_at;
    bit [31:0] sum = 0;
    frame.data.push_back(8'h08);
    frame.data.push_back(8'h00);
    frame.data.push_back({4'd4, 4'(header_len / 4)});
    frame.data.push_back(8'h00);
    frame.data.push_back(8'(total_len >> 8));
    frame.data.push_back(8'(total_len));
    repeat (4) frame.data.push_back(8'h00);
    frame.data.push_back(8'd64);
    frame.data.push_back(tuple.protocol);
    repeat (2) frame.data.push_back(8'h00);
    for (int k = 0; k < 4; k++) frame.data.push_back(tuple.source[31-8*k-:8]);
    for (int k = 0; k < 4; k++) frame.data.push_back(tuple.destination[31-8*k-:8]);
    repeat (4 * option_words) frame.data.push_back(8'h01);
    for (int k = 0; k < header_len; k += 2) sum += {frame.data[ip_at+k], frame.data[ip_at+k+1]};
    sum = (sum & 32'hFFFF) + (sum >> 16);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    frame.data[ip_at+10] = ~sum[15:8];
    frame.data[ip_at+11] = ~sum[7:0];
  end else begin
    int payload_len = length - 4 - ip_at - 40;
    frame.data.push_back(8'h86);
    frame.data.push_back(8'hDD);
    frame.data.push_back(8'h60);
    repeat (3) frame.data.push_back(8'h00);
    frame.data.push_back(8'(payload_len >> 8));
    frame.data.push_back(8'(payload_len));
    frame.data.push_back(tuple.protocol);
    frame.data.push_back(8'd64);
    for (int k = 0; k < 16; k++) frame.data.push_back(tuple.source[127-8*k-:8]);
    for (int k = 0; k < 16; k++) frame.data.push_back(tuple.destination[127-8*k-:8]);
  end
  add_l4_header(frame, tuple, length, marker);
  frame.append_fcs();
  return frame;
endfunction

// UDP or TCP header with its length and checksum, then the payload. The
// headers must be well formed, because tshark dissects every capture.
function automatic void add_l4_header(bf_frame frame, ip_tuple_t tuple, int length, int marker);
  int l4_at = frame.data.size();
  int l4_len = length - 4 - l4_at;
  int address_len = tuple.version == 1 ? 4 : 16;
  bit [31:0] sum = 0;
  frame.data.push_back(tuple.source_port[15:8]);
  frame.data.push_back(tuple.source_port[7:0]);
  frame.data.push_back(tuple.destination_port[15:8]);
  frame.data.push_back(tuple.destination_port[7:0]);
  if (tuple.protocol == 8'd17) begin
    frame.data.push_back(8'(l4_len >> 8));
    frame.data.push_back(8'(l4_len));
    repeat (2) frame.data.push_back(8'h00);
  end else begin
    repeat (8) frame.data.push_back(8'h00);
    frame.data.push_back(8'h50);
    frame.data.push_back(8'h18);
    frame.data.push_back(8'h10);
    frame.data.push_back(8'h00);
    repeat (4) frame.data.push_back(8'h00);
  end
  frame.data.push_back(8'(marker >> 8));
  frame.data.push_back(8'(marker));
  while (frame.data.size() < length - 4) frame.data.push_back(8'(frame.data.size()));

  // Checksum over the pseudo-header and the segment
  for (int k = 0; k < address_len; k += 2) begin
    sum += {tuple.source[8*(address_len-k)-1-:8], tuple.source[8*(address_len-k)-9-:8]};
    sum += {tuple.destination[8*(address_len-k)-1-:8], tuple.destination[8*(address_len-k)-9-:8]};
  end
  sum += 32'(tuple.protocol) + 32'(l4_len);
  for (int k = 0; k < l4_len; k += 2) begin
    sum += {frame.data[l4_at+k], k + 1 < l4_len ? frame.data[l4_at+k+1] : 8'h00};
  end
  while (sum >> 16 != 0) sum = (sum & 32'hFFFF) + (sum >> 16);
  if (sum[15:0] == 16'hFFFF) sum = 0;
  begin
    int at = l4_at + (tuple.protocol == 8'd17 ? 6 : 16);
    frame.data[at]   = ~sum[15:8];
    frame.data[at+1] = ~sum[7:0];
  end
endfunction

function automatic void ip_key_of(ip_tuple_t tuple, bit [11:0] vid, ref byte unsigned key[$]);
  key.delete();
  key.push_back(8'(tuple.version));
  for (int k = 0; k < 16; k++) key.push_back(tuple.source[127-8*k-:8]);
  for (int k = 0; k < 16; k++) key.push_back(tuple.destination[127-8*k-:8]);
  key.push_back(tuple.protocol);
  key.push_back(tuple.source_port[15:8]);
  key.push_back(tuple.source_port[7:0]);
  key.push_back(tuple.destination_port[15:8]);
  key.push_back(tuple.destination_port[7:0]);
  key.push_back(8'(vid >> 8));
  key.push_back(8'(vid));
endfunction

// Registers and tables
task automatic table_write_words(int table_id, int index, bit [383:0] entry, int words);
  bit [31:0] status;
  for (int k = 0; k < words; k++) reg_write(RegTableData + 20'(4 * k), entry[32*k+:32]);
  reg_write(RegTableCmd, {1'b1, 6'd0, 1'b1, 3'd0, 5'(table_id), 16'(index)});
  for (int polls = 0; polls < TableTimeoutCycles; polls++) begin
    reg_read(RegTableStatus, status);
    if (!status[0]) break;
  end
  if (status[0] || status[2] || !status[1]) begin
    tb_error($sformatf(
             "table %0d write of index %0d ended with status %0h", table_id, index, status[2:0]));
  end
endtask

task automatic table_read(int table_id, int index, output bit [383:0] entry);
  bit [31:0] status;
  bit [31:0] word;
  entry = 0;
  reg_write(RegTableCmd, {1'b1, 6'd0, 1'b0, 3'd0, 5'(table_id), 16'(index)});
  for (int polls = 0; polls < TableTimeoutCycles; polls++) begin
    reg_read(RegTableStatus, status);
    if (!status[0]) break;
  end
  if (status[0] || status[2] || !status[1]) begin
    tb_error($sformatf(
             "table %0d read of index %0d ended with status %0h", table_id, index, status[2:0]));
  end
  for (int k = 0; k < 12; k++) begin
    reg_read(RegTableData + 20'(4 * k), word);
    entry[32*k+:32] = word;
  end
endtask

task automatic read_handle_counter(int code, int handle, output longint unsigned value);
  bit [19:0] address = RegStreamCounterBase + 20'('h80 * handle + 8 * (code - 32));
  bit [31:0] low;
  bit [31:0] high;
  reg_read(address, low);
  reg_read(address + 20'd4, high);
  value = {high, low};
endtask

task automatic check_stream_counter(string name, int code, int handle, int expected);
  longint unsigned value;
  read_handle_counter(code, handle, value);
  if (value != longint'(expected)) begin
    tb_error($sformatf(
             "%s of handle %0d is %0d, the model counts %0d", name, handle, value, expected));
  end
endtask

function automatic int model_count(const ref int counts[int], input int handle);
  return counts.exists(handle) ? counts[handle] : 0;
endfunction

task automatic check_port_counter(string name, int code, drop_e reason);
  longint unsigned value;
  for (int p = 0; p < NumDest; p++) begin
    read_counter(code, p, value);
    if (value != longint'(model.drops[p][reason])) begin
      tb_error(
          $sformatf(
          "%s of port %0d is %0d, the model dropped %0d", name, p, value, model.drops[p][reason]));
    end
  end
endtask

// Port control with the stream identification enables of the model
task automatic write_port_controls();
  for (int p = 0; p < NumPorts; p++) begin
    bf_ref_port port = model.ports[p];
    reg_write(RegPortCtrl + 20'(PortStride * p), {
              21'd0,
              port.sid_ip_enable,
              port.sid_smac_enable,
              port.sid_null_enable,
              5'd0,
              port.ct_enable,
              port.tx_enable,
              port.rx_enable
              });
  end
endtask

task automatic write_sid_table(bf_sid_table table_model);
  int table_id = table_model.is_ip ? TableStreamIp : TableStreamMac;
  int words = table_model.is_ip ? 11 : 3;
  for (int way = 0; way < 2; way++) begin
    foreach (table_model.slot[way][entry]) begin
      table_write_words(table_id, way * SidDepth + entry, table_model.entry_of(
                        table_model.slot[way][entry]), words);
    end
  end
  foreach (table_model.stash[i]) begin
    table_write_words(TableStreamStash, {table_model.is_ip, 3'(i)}, table_model.entry_of(
                      table_model.stash[i]), words);
  end
endtask

// Static stream entry to a port set, in the bridge and in the model
task automatic set_static_stream(int handle, bit [NumDest-1:0] ports);
  table_write_words(TableStatic, handle, 384'({1'b1, 6'd0, 9'(ports)}), 1);
  model.static_ports[handle] = ports;
endtask

task automatic set_filter(int handle, int max_sdu, bit block_on_oversize, bit priority_override = 0,
                          bit [2:0] priority_code = 0);
  bit [383:0] entry = 0;
  bf_ref_filter filter = new;
  filter.max_sdu = max_sdu;
  filter.block_on_oversize = block_on_oversize;
  filter.priority_override = priority_override;
  filter.priority_code = priority_code;
  entry[0] = 1;
  entry[1] = block_on_oversize;
  entry[3] = priority_override;
  entry[6:4] = priority_code;
  entry[26:16] = 11'(max_sdu);
  table_write_words(TableStreamFilter, handle, entry, 3);
  model.filters[handle] = filter;
endtask

// MAC table entry in way 3 of its bucket, to one port or a multicast set
task automatic write_mac_entry(int fid, bit [47:0] mac, int destination, bit multicast);
  bit [383:0] entry = 0;
  entry[47:0] = mac;
  entry[59:48] = 12'(fid);
  entry[73:64] = 10'(destination);
  entry[74] = multicast;
  entry[94] = 1;
  entry[95] = 1;
  table_write_words(TableMac, 4 * mac_bucket(fid, mac) + 3, entry, 3);
endtask

// Setup: VLAN 1 untagged on every port (PVID), VLAN 100 tagged everywhere
task automatic setup_pipeline();
  reset_all();
  wait_init_done();
  model.set_vlan(1, 9'h0FF, 8'hFF, 1);
  model.set_vlan(100, 9'h0FF, 8'h00, 1);
  program_bridge();
endtask

// Hash examples of the Interface document, section Hash functions
function automatic void check_hash_examples();
  byte unsigned key[$];
  sid_mac_key(0, 48'h001B_213A_4C5D, 12'd100, key);
  if (crc32(
          key, key.size()
      ) != 32'h5BC8_5509 || sid_entry(
          key, 0
      ) != 1289 || sid_entry(
          key, 1
      ) != 968)
    tb_error("null key hash differs from the documented example");
  sid_mac_key(1, 48'h001B_213A_4C5D, 12'd100, key);
  if (crc32(
          key, key.size()
      ) != 32'h4CB3_414A || sid_entry(
          key, 0
      ) != 330 || sid_entry(
          key, 1
      ) != 1203)
    tb_error("source MAC key hash differs from the documented example");
  ip_key_of(ipv4_tuple(32'hC0A8_010A, 32'h0A00_0005, 8'd17, 16'd5000, 16'd6000), 12'd100, key);
  if (crc32(
          key, key.size()
      ) != 32'hE06B_89F6 || sid_entry(
          key, 0
      ) != 502 || sid_entry(
          key, 1
      ) != 107)
    tb_error("IPv4 key hash differs from the documented example");
endfunction

// VLAN filtering, tagging, PVID, multicast sets and static MAC entries
task automatic test_pipe_vlan();
  bit [47:0] unicast_static = 48'h0200_0000_0A01;
  bit [47:0] group_10 = 48'h0100_5E00_0007;
  bit [47:0] group_40 = 48'h0100_5E00_0009;
  bit [47:0] unicast_fid20 = 48'h0200_0000_1401;
  int lengths[4] = '{64, 65, 300, 1500};
  int serial = 0;
  watchdog_cycles = 1_500_000;
  reset_all();
  wait_init_done();

  // Ports 6 and 7 have a PVID whose VLAN they are not in, or that is invalid
  foreach (model.ports[p]) model.ports[p].pvid = 12'd10;
  model.ports[4].pvid = 12'd20;
  model.ports[5].pvid = 12'd20;
  model.ports[7].pvid = 12'd30;
  model.ports[0].default_pcp = 3'd5;
  model.ports[2].pcp_remap = '{7, 6, 5, 4, 3, 2, 1, 0};
  model.set_vlan(10, 9'h00F, 8'h03, 10);
  model.set_vlan(20, 9'h031, 8'h10, 20);
  model.set_vlan(40, 9'h0C3, 8'h00, 40, 0);
  program_bridge();

  // Static entries written here, because two of them name multicast sets
  write_mac_entry(10, unicast_static, 3, 0);
  model.set_static_mac(10, unicast_static, 9'h008);
  table_write_words(TableMcast, 5, 384'(9'h02A), 1);
  write_mac_entry(10, group_10, 5, 1);
  model.set_static_mac(10, group_10, 9'h02A);
  table_write_words(TableMcast, 6, 384'(9'h1C2), 1);
  write_mac_entry(40, group_40, 6, 1);
  model.set_static_mac(40, group_40, 9'h1C2);
  write_mac_entry(20, unicast_fid20, 1, 0);
  model.set_static_mac(20, unicast_fid20, 9'h002);
  record_free_cells();

  foreach (lengths[i]) begin
    int n = lengths[i];
    bit [47:0] broadcast = 48'hFFFF_FFFF_FFFF;
    send(0, build_frame(broadcast, station(0, serial++), n));
    send(0, build_frame(broadcast, station(0, serial++), n, 0, 3'd3));
    send(1, build_frame(unicast_static, station(1, serial++), n, 10, 3'd6));
    send(2, build_frame(group_10, station(2, serial++), n, 10, 3'd1));
    send(4, build_frame(broadcast, station(4, serial++), n));
    send(5, build_frame(broadcast, station(5, serial++), n, 20, 3'd2));
    send(6, build_frame(broadcast, station(6, serial++), n));
    send(1, build_frame(broadcast, station(1, serial++), n, 20));
    send(7, build_frame(broadcast, station(7, serial++), n));
    send(3, build_frame(broadcast, station(3, serial++), n, 99));
    send(0, build_frame(group_40, station(0, serial++), n, 40, 3'd4));
    send(0, build_frame(unicast_fid20, station(0, serial++), n, 20));
    send(0, build_frame(broadcast, station(0, serial++), n, 10, 3'd7, 16'h88A8));
  end
  wait_sent_and_received();
  repeat (LearnSettleCycles) @(posedge clk_core);

  check_port_counter("CNT_DROP_VLAN", CounterDropVlan, DROP_VLAN);
  check_port_counter("CNT_DROP_NO_DEST", CounterDropNoDestination, DROP_NO_DEST);
  if (model.drops[6][DROP_VLAN] == 0 || model.drops[7][DROP_VLAN] == 0 ||
      model.drops[0][DROP_NO_DEST] == 0)
    tb_error("the stimulus produced no VLAN or empty-set drop");
  check_learned();
  tb_note($sformatf(
          "pipe_vlan: %0d VLAN drops, %0d empty-set drops in the model",
          model.drops[1][
          DROP_VLAN] + model.drops[3][DROP_VLAN] + model.drops[6][DROP_VLAN] + model.drops[7][
          DROP_VLAN],
          model.drops[0][DROP_NO_DEST]
          ));
  check_end_counters();
endtask

// Streams of every key kind, the per-port enables, the precedence and both stashes
task automatic test_pipe_stream_id();
  bf_sid_table mac_table = new(0);
  bf_sid_table ip_table = new(1);
  byte unsigned key[$];
  bit [47:0] null_mac = 48'h025D_0000_0001;
  bit [47:0] source_mac = 48'h025E_0000_0002;
  ip_tuple_t v4 = ipv4_tuple(32'hC0A8_010A, 32'h0A00_0005, 8'd17, 16'd5000, 16'd6000);
  ip_tuple_t v4_other = ipv4_tuple(32'hC0A8_010A, 32'h0A00_0005, 8'd17, 16'd5000, 16'd6001);
  ip_tuple_t v6;
  ip_tuple_t stash_ip;
  ip_tuple_t filler_ip[2];
  bit [47:0] stash_mac = 48'h025F_0000_0003;
  bit [47:0] filler_mac[2];
  int handles[$] = '{5, 17, 300, 511, 900, 901, 902, 910, 911, 912};
  int place;
  watchdog_cycles = 2_000_000;
  check_hash_examples();
  setup_pipeline();

  // Port 0 null, 1 source MAC, 2 IP, 3 all three, 4 none, 5 null and source MAC
  model.ports[0].sid_null_enable = 1;
  model.ports[1].sid_smac_enable = 1;
  model.ports[2].sid_ip_enable   = 1;
  model.ports[3].sid_null_enable = 1;
  model.ports[3].sid_smac_enable = 1;
  model.ports[3].sid_ip_enable   = 1;
  model.ports[5].sid_null_enable = 1;
  model.ports[5].sid_smac_enable = 1;
  write_port_controls();

  v6.version = 2;
  v6.source = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
  v6.destination = 128'h2001_0DB8_0000_0000_0000_0000_0000_0002;
  v6.protocol = 8'd6;
  v6.source_port = 16'd4000;
  v6.destination_port = 16'd80;

  // Keys, placed by cuckoo insert
  sid_mac_key(0, null_mac, 12'd100, key);
  void'(mac_table.insert(key, 5, 32));
  model.set_sid_mac(0, null_mac, 12'd100, 5);
  sid_mac_key(1, source_mac, 12'd100, key);
  void'(mac_table.insert(key, 17, 32));
  model.set_sid_mac(1, source_mac, 12'd100, 17);
  ip_key_of(v4, 12'd100, key);
  void'(ip_table.insert(key, 300, 32));
  model.sid_keys[key_text(key)] = 300;
  ip_key_of(v6, 12'd1, key);
  void'(ip_table.insert(key, 511, 32));
  model.sid_keys[key_text(key)] = 511;

  // Stash of the MAC table: two fillers take both ways of the stash key
  begin
    byte unsigned target[$];
    int found = 0;
    sid_mac_key(0, stash_mac, 12'd100, target);
    for (int i = 0; found < 2 && i < 1_000_000; i++) begin
      bit [47:0] candidate = 48'h0260_0000_0000 | 48'(i);
      sid_mac_key(0, candidate, 12'd100, key);
      if (sid_entry(
              key, found
          ) == sid_entry(
              target, found
          ) && mac_table.slot_free(
              key, found
          )) begin
        filler_mac[found] = candidate;
        void'(mac_table.place_at(key, 901 + found, found));
        model.set_sid_mac(0, candidate, 12'd100, 901 + found);
        found++;
      end
    end
    place = mac_table.insert(target, 900, 0);
    if (place != 2) tb_error($sformatf("MAC stash key placed in %0d, not the stash", place));
    model.set_sid_mac(0, stash_mac, 12'd100, 900);
  end

  // Stash of the IP table, the same way with IPv4 keys
  begin
    byte unsigned target[$];
    int found = 0;
    stash_ip = ipv4_tuple(32'hC0A8_0214, 32'h0A00_0009, 8'd17, 16'd7000, 16'd7001);
    ip_key_of(stash_ip, 12'd100, target);
    for (int i = 0; found < 2 && i < 1_000_000; i++) begin
      ip_tuple_t candidate = ipv4_tuple(32'hC0A8_0215, 32'h0A00_0009, 8'd17, 16'(i), 16'd7001);
      ip_key_of(candidate, 12'd100, key);
      if (sid_entry(key, found) == sid_entry(target, found) && ip_table.slot_free(key, found)) begin
        filler_ip[found] = candidate;
        void'(ip_table.place_at(key, 911 + found, found));
        model.sid_keys[key_text(key)] = 911 + found;
        found++;
      end
    end
    place = ip_table.insert(target, 910, 0);
    if (place != 2) tb_error($sformatf("IP stash key placed in %0d, not the stash", place));
    model.sid_keys[key_text(target)] = 910;
  end

  write_sid_table(mac_table);
  write_sid_table(ip_table);
  set_static_stream(5, 9'h040);
  set_static_stream(17, 9'h080);
  set_static_stream(300, 9'h020);
  set_static_stream(511, 9'h010);
  set_static_stream(900, 9'h002);
  set_static_stream(901, 9'h004);
  set_static_stream(902, 9'h008);
  set_static_stream(910, 9'h040);
  set_static_stream(911, 9'h080);
  set_static_stream(912, 9'h010);
  record_free_cells();

  for (int round = 0; round < 3; round++) begin
    int n = 128 + 200 * round;
    // One payload byte names the ingress, because copies from two ports
    // may meet at one egress in either order
    for (int p = 0; p < 6; p++) send(p, build_ip_frame(null_mac, source_mac, 100, v4, n, 0, p));
    send(3, build_ip_frame(null_mac, source_mac, 100, v4_other, n));
    send(3, build_ip_frame(null_mac, station(3, round), 100, v4_other, n));
    send(2, build_ip_frame(null_mac, station(2, round), 100, v4, n, 3));
    send(2, build_ip_frame(station(7, 50), station(2, 10 + round), -1, v6, n));
    send(0, build_ip_frame(station(7, 51), station(0, 10 + round), -1, v6, n));
    send(0, build_frame(stash_mac, station(0, 20 + round), n, 100));
    send(0, build_frame(filler_mac[0], station(0, 30 + round), n, 100));
    send(0, build_frame(filler_mac[1], station(0, 40 + round), n, 100));
    send(2, build_ip_frame(station(7, 52), station(2, 20 + round), 100, stash_ip, n));
    send(2, build_ip_frame(station(7, 52), station(2, 30 + round), 100, filler_ip[0], n));
    send(2, build_ip_frame(station(7, 52), station(2, 40 + round), 100, filler_ip[1], n));
  end
  wait_sent_and_received();
  repeat (200) @(posedge clk_core);

  foreach (handles[i]) begin
    check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, handles[i], model_count(
                         model.stream_match, handles[i]));
    if (model_count(model.stream_match, handles[i]) == 0)
      tb_error($sformatf("the stimulus never identified handle %0d", handles[i]));
  end
  tb_note($sformatf(
          "pipe_stream_id: MAC table %0d keys (%0d in the stash), IP table %0d keys (%0d in the stash)",
          mac_table.count(),
          mac_table.stash.size(),
          ip_table.count(),
          ip_table.stash.size()
          ));
  check_end_counters();
endtask

// 1,024 null keys at full table size, each stream to its own static port
task automatic test_pipe_stream_1024();
  bf_sid_table mac_table = new(0);
  byte unsigned key[$];
  bit [47:0] macs[1024];
  bit [11:0] vids[1024];
  bit [11:0] vid_choice[3] = '{12'd100, 12'd200, 12'd300};
  int used[bit [59:0]];
  int failed = 0;
  int in_way[3];
  watchdog_cycles = 6_000_000;
  void'($urandom(1024));
  setup_pipeline();
  model.set_vlan(200, 9'h0FF, 8'h00, 2);
  model.set_vlan(300, 9'h0FF, 8'h00, 3);
  program_bridge();
  foreach (model.ports[p]) model.ports[p].sid_null_enable = 1;
  write_port_controls();

  for (int h = 0; h < 1024; h++) begin
    int place;
    do begin
      macs[h] = {$urandom(), $urandom()} & 48'hFEFF_FFFF_FFFF;
      vids[h] = vid_choice[$urandom_range(2)];
    end while (used.exists(
        {vids[h], macs[h]}
    ));
    used[{vids[h], macs[h]}] = h;
    sid_mac_key(0, macs[h], vids[h], key);
    place = mac_table.insert(key, h, 64);
    if (place < 0) failed++;
    else model.set_sid_mac(0, macs[h], vids[h], h);
  end
  foreach (mac_table.slot[w]) in_way[w] = mac_table.slot[w].size();
  in_way[2] = mac_table.stash.size();
  if (failed != 0) tb_error($sformatf("%0d of 1024 keys found no place", failed));
  write_sid_table(mac_table);
  for (int h = 0; h < 1024; h++) begin
    int ingress = h % NumPorts;
    set_static_stream(h, 9'(1) << ((ingress + 1 + (h / NumPorts) % 7) % NumPorts));
  end
  record_free_cells();

  for (int h = 0; h < 1024; h++) begin
    send(h % NumPorts, build_frame(
         macs[h], station(h % NumPorts, h), 64 + h % 64, int'(vids[h]), 0, 16'h8100, h));
  end
  wait_sent_and_received();
  repeat (200) @(posedge clk_core);
  for (int h = 0; h < 1024; h++) begin
    check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, h, model_count(
                         model.stream_match, h));
  end
  tb_note($sformatf(
          "pipe_stream_1024: %0d keys, %0d in way 0, %0d in way 1, %0d in the stash, %0d cuckoo moves",
          mac_table.count(),
          in_way[0],
          in_way[1],
          in_way[2],
          mac_table.kicks
          ));
  // The burst of 1,024 new source addresses overflows the learn queue, as
  // the Interface document allows, so every address is either learnt or
  // counted as a learn drop
  begin
    longint unsigned drops = 0;
    longint unsigned value;
    bit [31:0] learned;
    drain();
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(16, p, value);
      drops += value;
    end
    reg_read(RegFdbLearned, learned);
    if (longint'(learned) + drops != longint'(model.learn_inserts))
      tb_error($sformatf("%0d addresses learnt and %0d learn drops, the model saw %0d new addresses",
                         learned, drops, model.learn_inserts));
  end
  counter_not_predicted(16, -1, "the learn queue overflows in the burst; learnt plus dropped is checked above");
  counter_not_predicted(CodeLearnCounters, 0, "the learn queue overflows in the burst; learnt plus dropped is checked above");
  check_end_counters();
endtask

// Sequence generation with R-TAG insertion
task automatic test_pipe_seqgen();
  bf_sid_table mac_table = new(0);
  byte unsigned key[$];
  bit [47:0] tagged_mac = 48'h0261_0000_0040;
  bit [47:0] untagged_mac = 48'h0261_0000_0041;
  bit [47:0] plain_mac = 48'h0261_0000_0042;
  bit [31:0] value;
  bit [383:0] entry;
  watchdog_cycles = 2_000_000;
  setup_pipeline();
  model.ports[0].sid_null_enable = 1;
  write_port_controls();

  reg_read(RegRtagEthertype, value);
  if (value != 32'h0000_F1C1) tb_error($sformatf("RTAG_ETHERTYPE reads %08h after reset", value));

  sid_mac_key(0, tagged_mac, 12'd100, key);
  void'(mac_table.insert(key, 40, 32));
  model.set_sid_mac(0, tagged_mac, 12'd100, 40);
  sid_mac_key(0, untagged_mac, 12'd1, key);
  void'(mac_table.insert(key, 41, 32));
  model.set_sid_mac(0, untagged_mac, 12'd1, 41);
  sid_mac_key(0, plain_mac, 12'd100, key);
  void'(mac_table.insert(key, 42, 32));
  model.set_sid_mac(0, plain_mac, 12'd100, 42);
  write_sid_table(mac_table);
  set_static_stream(40, 9'h004);
  set_static_stream(41, 9'h008);
  set_static_stream(42, 9'h010);
  table_write_words(TableFrerGen, 40, 384'({16'd65526, 15'd0, 1'b1}), 1);
  model.sequence_next[40] = 16'd65526;
  table_write_words(TableFrerGen, 41, 384'({16'h1234, 15'd0, 1'b1}), 1);
  model.sequence_next[41] = 16'h1234;
  table_write_words(TableFrerGen, 42, 384'({16'h0100, 15'd0, 1'b0}), 1);
  record_free_cells();

  // Interleaved, then a back-to-back burst of one stream
  for (int i = 0; i < 24; i++) begin
    int n = 64 + 37 * i;
    send(0, build_frame(tagged_mac, station(0, i), n, 100, 3'(i), 16'h8100, i));
    send(0, build_frame(untagged_mac, station(0, 100 + i), n, -1, 0, 16'h8100, i));
    send(0, build_frame(plain_mac, station(0, 200 + i), n, 100, 0, 16'h8100, i));
  end
  for (int i = 0; i < 40; i++) begin
    send(0, build_frame(tagged_mac, station(0, 300 + i), 64, 100, 0, 16'h8100, 100 + i));
  end
  wait_sent_and_received();

  // New EtherType, and numbering of one stream restarted
  reg_write(RegRtagEthertype, 32'h0000_ABCD);
  model.rtag_ethertype = 16'hABCD;
  table_write_words(TableFrerGen, 41, 384'({16'd7, 15'd0, 1'b1}), 1);
  model.sequence_next[41] = 16'd7;
  for (int i = 0; i < 8; i++) begin
    send(0, build_frame(tagged_mac, station(0, 400 + i), 80 + i, 100, 0, 16'h8100, 200 + i));
    send(0, build_frame(untagged_mac, station(0, 500 + i), 80 + i, -1, 0, 16'h8100, 200 + i));
  end
  wait_sent_and_received();
  repeat (200) @(posedge clk_core);

  table_read(TableFrerGen, 40, entry);
  if (entry[31:16] != model.sequence_next[40] || !entry[0]) begin
    tb_error($sformatf(
             "sequence entry of handle 40 reads %08h, next %0d expected",
             entry[31:0],
             model.sequence_next[40]
             ));
  end
  tb_note($sformatf(
          "pipe_seqgen: %0d and %0d numbers taken, next %0d and %0d",
          model_count(
              model.sequence_taken, 40
          ),
          model_count(
              model.sequence_taken, 41
          ),
          model.sequence_next[40],
          model.sequence_next[41]
          ));
  check_end_counters();
endtask

// A table write racing the lookups of its own entry: every frame of the
// stream goes to the old or the new port, exactly once, and the ports
// switch once in frame order
task automatic check_switch(string what, bit [47:0] destination, int old_port, int new_port,
                            int first_marker, int count);
  int seen_count[int];
  int seen_port[int];
  int last_old = -1;
  int first_new = 1 << 30;
  foreach (scoreboard.results[i]) begin
    bf_match found = scoreboard.results[i];
    int marker;
    if (found.copy.original.dmac() != destination) continue;
    marker = frame_marker(found.copy.original);
    if (seen_count.exists(marker)) seen_count[marker]++;
    else seen_count[marker] = 1;
    seen_port[marker] = found.copy.egress;
    if (found.copy.egress == old_port && marker > last_old) last_old = marker;
    if (found.copy.egress == new_port && marker < first_new) first_new = marker;
  end
  for (int m = first_marker; m < first_marker + count; m++) begin
    if (!seen_count.exists(m)) tb_error($sformatf("%s: frame %0d reached no port", what, m));
    else if (seen_count[m] != 1)
      tb_error($sformatf("%s: frame %0d reached %0d ports", what, m, seen_count[m]));
  end
  if (last_old >= first_new) begin
    tb_error($sformatf(
             "%s: frame %0d went to the old port after frame %0d went to the new one",
             what,
             last_old,
             first_new
             ));
  end
  tb_note($sformatf(
          "%s: frames %0d to %0d to port %0d, the rest to port %0d",
          what,
          first_marker,
          last_old,
          old_port,
          new_port
          ));
endtask

task automatic race_run(string what, int port, bit [47:0] destination, int marker_base,
                        int old_port, int new_port, bit is_stream, int handle);
  int count = 400;
  int sent_before = sent_log[port].size();
  for (int i = 0; i < count; i++) begin
    send(port, build_frame(
         destination, station(port, marker_base + i), 64 + i % 64, 100, 0, 16'h8100, marker_base + i
         ));
  end
  while (sent_log[port].size() < sent_before + count / 3) @(posedge clk_core);

  // Either port until well after the write is done
  model.optional_egress = 9'(1) << old_port | 9'(1) << new_port;
  if (is_stream) begin
    model.static_ports[handle] = model.optional_egress;
    table_write_words(TableStatic, handle, 384'({1'b1, 6'd0, 9'(1) << new_port}), 1);
  end else begin
    model.mac_table[{12'd1, destination}].ports = model.optional_egress;
    write_mac_entry(1, destination, new_port, 0);
  end
  repeat (400) @(posedge clk_core);
  if (is_stream) model.static_ports[handle] = 9'(1) << new_port;
  else model.mac_table[{12'd1, destination}].ports = 9'(1) << new_port;
  model.optional_egress = 0;
  if (sent_log[port].size() >= sent_before + count)
    tb_error($sformatf("%s: write after the last frame", what));
  wait_sent_and_received();
  check_switch(what, destination, old_port, new_port, marker_base, count);
endtask

task automatic test_pipe_table_race();
  bf_sid_table mac_table = new(0);
  byte unsigned key[$];
  bit [47:0] stream_mac = 48'h0262_0000_0060;
  bit [47:0] station_mac = 48'h0262_0000_0061;
  watchdog_cycles = 3_000_000;
  scoreboard.check_priority = 0;
  setup_pipeline();
  model.ports[0].sid_null_enable = 1;
  write_port_controls();
  sid_mac_key(0, stream_mac, 12'd100, key);
  void'(mac_table.insert(key, 60, 32));
  model.set_sid_mac(0, stream_mac, 12'd100, 60);
  write_sid_table(mac_table);
  set_static_stream(60, 9'h004);
  write_mac_entry(1, station_mac, 3, 0);
  model.set_static_mac(1, station_mac, 9'h008);
  record_free_cells();

  race_run("static stream entry", 0, stream_mac, 0, 2, 5, 1, 60);
  race_run("static MAC entry", 1, station_mac, 1000, 3, 6, 0, 0);
  check_end_counters();
endtask

// Maximum SDU on store-and-forward frames, with and without blocking
task automatic test_pipe_sdu_sf();
  bf_sid_table mac_table = new(0);
  byte unsigned key[$];
  bit [47:0] macs[4] = '{
      48'h0263_0000_0070,
      48'h0263_0000_0071,
      48'h0263_0000_0072,
      48'h0263_0000_0073
  };
  int lengths[4][$];
  bit [383:0] entry;
  int marker = 0;
  watchdog_cycles = 2_000_000;
  setup_pipeline();
  model.ports[0].sid_null_enable = 1;
  write_port_controls();
  for (int s = 0; s < 4; s++) begin
    sid_mac_key(0, macs[s], 12'd100, key);
    void'(mac_table.insert(key, 70 + s, 32));
    model.set_sid_mac(0, macs[s], 12'd100, 70 + s);
  end
  write_sid_table(mac_table);
  for (int s = 0; s < 4; s++) set_static_stream(70 + s, 9'(1) << (2 + s));
  set_filter(70, 500, 0);
  set_filter(71, 300, 1);
  set_filter(72, 1000, 0, 1, 3'd6);
  record_free_cells();

  // Lengths with FCS, so the limit L is crossed between L + 4 and L + 5
  lengths[0] = '{100, 504, 505, 1000, 200, 505, 64, 1522};
  lengths[1] = '{200, 304, 305, 100, 64, 304};
  lengths[2] = '{900, 1004, 1005, 64};
  lengths[3] = '{1500, 64};
  for (int i = 0; i < 8; i++) begin
    for (int s = 0; s < 4; s++) begin
      if (i < lengths[s].size())
        send(0, build_frame(macs[s], station(0, marker), lengths[s][i], 100, 3'd1, 16'h8100, marker
             ));
      marker++;
    end
  end
  wait_sent_and_received();
  repeat (200) @(posedge clk_core);

  table_read(TableStreamFilter, 71, entry);
  if (!entry[2]) tb_error("filter of handle 71 not blocked after an oversize frame");
  table_read(TableStreamFilter, 70, entry);
  if (entry[2]) tb_error("filter of handle 70 blocked without block on oversize");

  // Unblocked by software, the stream passes again
  set_filter(71, 300, 1);
  send(0, build_frame(macs[1], station(0, 90), 200, 100, 0, 16'h8100, 90));
  send(0, build_frame(macs[1], station(0, 91), 304, 100, 0, 16'h8100, 91));
  wait_sent_and_received();
  repeat (200) @(posedge clk_core);

  for (int s = 0; s < 4; s++) begin
    int handle = 70 + s;
    check_stream_counter("CNT_STREAM_MATCH", CounterStreamMatch, handle, model_count(
                         model.stream_match, handle));
    check_stream_counter("CNT_STREAM_PASS", CounterStreamPass, handle, model_count(
                         model.stream_pass, handle));
    check_stream_counter("CNT_STREAM_SDU", CounterSdu, handle, model_count(model.stream_sdu, handle
                         ));
    check_stream_counter("CNT_STREAM_FILTER", CounterStreamFilter, handle, model_count(
                         model.stream_filtered, handle));
  end
  tb_note($sformatf(
          "pipe_sdu_sf: SDU drops %0d, %0d, %0d; filtered %0d",
          model_count(
              model.stream_sdu, 70
          ),
          model_count(
              model.stream_sdu, 71
          ),
          model_count(
              model.stream_sdu, 72
          ),
          model_count(
              model.stream_filtered, 71
          )
          ));
  check_end_counters();
endtask


// One initial block per test, so that each test body becomes its own
// coroutine and the generated C++ stays small enough to compile quickly
`BF_TEST(pipe_vlan)
`BF_TEST(pipe_stream_id)
`BF_TEST(pipe_stream_1024)
`BF_TEST(pipe_seqgen)
`BF_TEST(pipe_table_race)
`BF_TEST(pipe_sdu_sf)
