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
    longint unsigned bucket_drops = 0;
    longint unsigned value;
    bit [31:0] learned;
    drain();
    for (int p = 0; p < NumPorts; p++) begin
      read_counter(16, p, value);
      drops += value;
    end
    reg_read(RegFdbLearned, learned);
    for (int p = 0; p < NumPorts; p++) bucket_drops += model.learn_drops[p];
    if (longint'(learned) + drops != longint'(model.learn_inserts) + bucket_drops)
      tb_error($sformatf("%0d addresses learnt and %0d learn drops, the model saw %0d new addresses",
                         learned, drops, longint'(model.learn_inserts) + bucket_drops));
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

// Table write racing the lookups of its own entry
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


// Error paths under traffic

localparam bit [19:0] RegHighWater = 20'h7_0008;
localparam bit [19:0] RegQmPortMax = 20'h8_0040;
localparam bit [19:0] RegQmSharedSize = 20'h8_0900;
localparam int ThresholdLimit = 'hFFFF;
localparam int CounterGoodFrames = 0;
localparam int CounterGoodBytes = 1;
localparam int CounterTxStomped = 10;
localparam int CounterLearnDrop = 16;
localparam int CounterDropNoCell = 18;
localparam int CellBytes = 64;

// Cells that the receive contexts may hold for their next frames. They
// count as free, but another context cannot take them.
localparam int PreallocatedCells = 2 * 17;

function automatic int cells_of(int length_with_fcs);
  return (length_with_fcs - 4 + CellBytes - 1) / CellBytes;
endfunction

task automatic raise_thresholds(int destination);
  for (int c = 0; c < NumClasses; c++) begin
    reg_write(qm_address(RegQmClassMax, destination, c), ThresholdLimit);
  end
  reg_write(qm_address(RegQmPortMax, destination), ThresholdLimit);
endtask

// Buffer out of cells
// Port 0 frames take 23 cells, so its cells run out inside a frame unless
// the other contexts hold exactly 4 or 27 of them.
localparam int NoCellFillPorts = 4;
localparam int NoCellFillFrames = 325;
localparam int NoCellLastFrames = 72;
localparam int NoCellFrameLength = 1518;
localparam int NoCellLastLength = 1476;

task automatic test_err_no_cell();
  int fill_ports[NoCellFillPorts] = '{1, 2, 6, 7};
  int held_ports[2] = '{3, 4};
  bf_gate_list closed = new;
  bf_gate_list open = new;
  longint change_at;
  bit [47:0] group = 48'h0100_5E00_0C05;
  int frame_cells = cells_of(NoCellFrameLength);
  int last_cells = cells_of(NoCellLastLength);
  int held_cells;
  int left_cells;
  int fit_low;
  int fit_high;
  int first_sent;
  int first_result;
  int complete = 0;
  int port5_stomped = 0;
  int held_stomped = 0;
  int held_sent = 0;
  int order_breaks = 0;
  bit [31:0] cells;
  bit [31:0] in_use;
  bit [31:0] high_water;
  bit [31:0] entries;
  longint unsigned truncated;
  longint unsigned no_cell;
  longint unsigned rx_frames;
  longint unsigned tx_reset_drops = 0;
  watchdog_cycles = 3_000_000;
  sched_setup(1, 8'b0010_0001);
  reg_read(RegCells, cells);
  write_multicast_mac(1, group, 5, 9'h030);
  raise_thresholds(3);
  raise_thresholds(4);
  raise_thresholds(5);
  reg_write(RegQmSharedSize, ThresholdLimit);

  closed.add(8'hFE, 1000);
  closed.cycle_time = 1000;
  foreach (held_ports[k]) begin
    closed.base_time = u_gate_monitor.phc_now + 5000;
    sched_change(held_ports[k], closed, change_at);
    sched_wait_change(held_ports[k], change_at);
  end

  // Fill to a known level
  foreach (fill_ports[k]) begin
    for (int i = 0; i < NoCellFillFrames; i++) begin
      send(fill_ports[k], build_frame(station(held_ports[i%2]), station(fill_ports[k]),
                                      NoCellFrameLength, -1, 0, 16'h8100, i));
    end
  end
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (2000) @(posedge clk_core);
  held_cells = NoCellFillPorts * NoCellFillFrames * frame_cells;
  reg_read(RegCellsInUse, in_use);
  tb_note($sformatf("err_no_cell: %0d frames of %0d cells held, CELLS_IN_USE %0d of %0d",
                    NoCellFillPorts * NoCellFillFrames, frame_cells, in_use, cells));
  check_count("CELLS_IN_USE with the fill held at ports 3 and 4", int'(in_use), held_cells);

  // Port 0 runs into the end of the buffer. Its copies are judged below.
  left_cells = int'(cells) - held_cells;
  fit_low = (left_cells - PreallocatedCells) / last_cells;
  fit_high = left_cells / last_cells;
  first_sent = sent_log[0].size();
  first_result = scoreboard.results.size();
  optional_start_ps = $realtime;
  optional_end_ps = 1.0e15;
  for (int i = 0; i < NoCellLastFrames; i++) begin
    send(0, build_frame(group, station(0), NoCellLastLength, -1, 0, 16'h8100, 1000 + i));
  end
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (4000) @(posedge clk_core);
  optional_end_ps = $realtime;
  reg_read(RegCellsInUse, in_use);
  reg_read(RegHighWater, high_water);
  read_counter(CounterRxTruncated, 0, truncated);
  read_counter(CounterDropNoCell, 0, no_cell);
  read_counter(CounterGoodFrames, 0, rx_frames);
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    bf_match found = scoreboard.results[i];
    if (found.copy.ingress != 0 || found.seen.port != 5) continue;
    if (found.stomped) port5_stomped++;
  end
  for (int i = first_sent; i < sent_log[0].size(); i++) begin
    bit whole = 0;
    for (int r = first_result; r < scoreboard.results.size(); r++) begin
      bf_match found = scoreboard.results[r];
      if (found.copy.ingress == 0 && found.seen.port == 5 && !found.stomped &&
          found.copy.ingress_start_ps == sent_log[0][i].start_ps)
        whole = 1;
    end
    if (whole && complete != i - first_sent) order_breaks++;
    complete += whole;
  end
  tb_note($sformatf(
          "err_no_cell: %0d cells left for port 0 (%0d to %0d frames fit), %0d whole, %0d truncated, %0d without a cell, %0d stomped on port 5, CELLS_IN_USE %0d, HIGH_WATER %0d",
          left_cells, fit_low, fit_high, complete, truncated, no_cell, port5_stomped, in_use,
          high_water));
  if (complete < fit_low || complete > fit_high) begin
    tb_error($sformatf("%0d frames of port 0 passed whole, the free cells allow %0d to %0d",
                       complete, fit_low, fit_high));
  end
  check_count("whole frames of port 0 that came after a dropped one", order_breaks, 0);
  check_count("truncated frames of port 0", int'(truncated), 1);
  check_count("frames of port 0 dropped for no cell", int'(no_cell),
              NoCellLastFrames - complete - int'(truncated));
  check_count("stomped cut-through copies on port 5", port5_stomped, int'(truncated));
  if (in_use + PreallocatedCells < cells || in_use > cells) begin
    tb_error($sformatf("CELLS_IN_USE is %0d with the buffer exhausted, %0d cells", in_use, cells));
  end
  if (high_water != in_use) begin
    tb_error($sformatf("HIGH_WATER is %0d and CELLS_IN_USE %0d while nothing leaves", high_water,
                       in_use));
  end

  // Open the gates under transmit resets, which discard part of the
  // backlog at dequeue. The rest leaves after the resets.
  fork
    reset_tx(3, 8000);
    reset_tx(4, 8000);
  join_none
  while (!tx_reset_active[3] || !tx_reset_active[4]) @(posedge clk_core);
  open.add(8'hFF, 1000);
  open.cycle_time = 1000;
  foreach (held_ports[k]) begin
    open.base_time = u_gate_monitor.phc_now + 5000;
    sched_change(held_ports[k], open, change_at);
    sched_wait_change(held_ports[k], change_at);
  end
  while (tx_reset_active[3] || tx_reset_active[4]) @(posedge clk_core);
  wait_egress_quiet(5_000_000.0);
  foreach (held_ports[k]) begin
    longint unsigned drops;
    reg_read(qm_address(RegQmEntriesUsed, held_ports[k]), entries);
    check_count($sformatf("QM_ENTRIES_USED of port %0d after the transmit reset", held_ports[k]),
                int'(entries), 0);
    read_counter(CounterDropTxReset, held_ports[k], drops);
    tx_reset_drops += drops;
  end
  for (int i = first_result; i < scoreboard.results.size(); i++) begin
    if (scoreboard.results[i].seen.port != 3 && scoreboard.results[i].seen.port != 4) continue;
    held_sent++;
    if (scoreboard.results[i].stomped) held_stomped++;
  end
  check_count("stomped copies on ports 3 and 4, which start only after their frame ended",
              held_stomped, 0);
  tb_note($sformatf("err_no_cell: CNT_DROP_TX_RESET of ports 3 and 4 adds up to %0d, %0d copies left them after the resets",
                    tx_reset_drops, held_sent));
  if (tx_reset_drops + held_sent < NoCellFillPorts * NoCellFillFrames + complete ||
      tx_reset_drops + held_sent > NoCellFillPorts * NoCellFillFrames + complete + truncated) begin
    tb_error($sformatf("CNT_DROP_TX_RESET of ports 3 and 4 adds up to %0d and %0d copies left after the resets, for %0d held copies and %0d truncated",
                       tx_reset_drops, held_sent, NoCellFillPorts * NoCellFillFrames + complete,
                       truncated));
  end
  if (rx_frames < NoCellLastFrames + 1 - truncated || rx_frames > NoCellLastFrames + 1) begin
    tb_error($sformatf("CNT_RX_FRAMES of port 0 is %0d for %0d frames, %0d truncated", rx_frames,
                       NoCellLastFrames + 1, truncated));
  end
  counter_not_predicted(CounterGoodFrames, 0,
                        "the test bounds it: a frame truncated for want of a cell may count");
  counter_not_predicted(CounterGoodBytes, 0, "it follows CNT_RX_FRAMES of port 0");
  counter_not_predicted(CounterRxTruncated, 0, "the test compares it with the cells left");
  counter_not_predicted(CounterDropNoCell, 0, "the test compares it with the cells left");
  counter_not_predicted(CounterDropTxReset, 3, "the test compares it with the held copies");
  counter_not_predicted(CounterDropTxReset, 4, "the test compares it with the held copies");
  check_end_counters();
endtask


// Full MAC bucket
localparam int BucketAddresses = 6;
localparam int BucketSpacingCycles = 600;

task automatic bucket_frame(int port, bit [47:0] destination, bit [47:0] source, int marker);
  send(port, build_frame(destination, source, 64, -1, 0, 16'h8100, marker));
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (BucketSpacingCycles) @(posedge clk_core);
endtask

task automatic test_err_learn_bucket_full();
  bit [47:0] addresses[$];
  int found[int];
  int bucket = -1;
  int marker = 0;
  watchdog_cycles = 600_000;
  setup_basic();
  learn_stations();

  // Addresses of one bucket, searched with the bucket hash
  for (int i = 0; bucket < 0; i++) begin
    bit [47:0] mac = {8'h02, 8'hE7, 16'h0, 16'(i)};
    int b = mac_bucket(1, mac);
    found[b] = found.exists(b) ? found[b] + 1 : 1;
    if (found[b] == BucketAddresses) bucket = b;
  end
  for (int i = 0; addresses.size() < BucketAddresses; i++) begin
    bit [47:0] mac = {8'h02, 8'hE7, 16'h0, 16'(i)};
    if (mac_bucket(1, mac) == bucket) addresses.push_back(mac);
  end
  foreach (addresses[k]) begin
    if (model.bucket_fill({12'd1, addresses[k]}) != 0) begin
      tb_error("a station already sits in the chosen bucket");
    end
  end
  tb_note($sformatf("err_learn_bucket_full: bucket %0d", bucket));

  // Static entry for port 3, then learning fills the other three ways
  write_multicast_mac(1, addresses[0], 6, 9'h008);
  for (int k = 1; k <= 3; k++) bucket_frame(1, station(6), addresses[k], marker++);
  bucket_frame(1, station(6), addresses[4], marker++);
  bucket_frame(2, station(6), addresses[5], marker++);
  bucket_frame(1, station(6), addresses[4], marker++);
  bucket_frame(2, station(6), addresses[1], marker++);
  check_count("model learn drops of port 1", model.learn_drops[1], 2);
  check_count("model learn drops of port 2", model.learn_drops[2], 1);
  expect_counter("full bucket", CounterLearnDrop, 1, 2);
  expect_counter("full bucket", CounterLearnDrop, 2, 1);
  check_learned();

  // Frames to every address of the bucket: learnt ones go to their port,
  // the static one to port 3, refused ones flood
  foreach (addresses[k]) bucket_frame(6, addresses[k], station(6), marker++);
  wait_sent_and_received();
  check_end_counters();
endtask


// PORT_MAX_FRAME changed under traffic
localparam int CrossingWrites = 16;
localparam int CrossingFrameLength = 100;
localparam int CrossingLongLimit = 1522;
localparam int CrossingShortLimit = 64;
localparam int CrossingWriteCycles = 16;
localparam int CrossingBeforeCycles = 4;
localparam int CrossingRxResetCycles = 32;
localparam int CrossingCoreResetCycles = 24;

typedef struct {
  real issue_ps;
  real response_ps;
  int  limit;
} limit_write_t;

limit_write_t limit_writes[$];

task automatic write_max_frame(int limit);
  limit_write_t entry;
  entry.issue_ps = $realtime;
  entry.limit = limit;
  reg_write(RegPortMaxFrame, 32'(limit));
  entry.response_ps = $realtime;
  limit_writes.push_back(entry);
endtask

// Limits that a frame starting at start_ps may see: the last write that
// must have reached it and every later write that may have
function automatic void limits_at(real start_ps, int first_limit, ref int limits[$]);
  int definite = first_limit;
  int maybe[$];
  foreach (limit_writes[w]) begin
    if (start_ps >= limit_writes[w].response_ps + CrossingWriteCycles * XgmiiPeriodPs) begin
      definite = limit_writes[w].limit;
      maybe.delete();
    end else if (start_ps > limit_writes[w].issue_ps - CrossingBeforeCycles * XgmiiPeriodPs) begin
      maybe.push_back(limit_writes[w].limit);
    end
  end
  limits = maybe;
  limits.push_back(definite);
endfunction

function automatic bit delivered_whole(int ingress, real start_ps);
  foreach (scoreboard.results[i]) begin
    if (scoreboard.results[i].copy.ingress == ingress && !scoreboard.results[i].stomped &&
        scoreboard.results[i].copy.ingress_start_ps == start_ps)
      return 1;
  end
  return 0;
endfunction

task automatic crossing_traffic(int frames, ref int marker);
  for (int i = 0; i < frames; i++) begin
    send(0, build_frame(station(1), station(0), CrossingFrameLength, -1, 0, 16'h8100, marker++));
  end
endtask

// Judges the frames of port 0 from first_sent on, and gives the number
// that had to pass, had to be dropped and could go either way
function automatic void judge_crossing(string part, int first_sent, int last_sent, int first_limit,
                                       output int must_pass, output int must_drop,
                                       output int either, output int wrong);
  must_pass = 0;
  must_drop = 0;
  either = 0;
  wrong = 0;
  for (int i = first_sent; i < last_sent; i++) begin
    int limits[$];
    int passes = 0;
    bit whole;
    limits_at(sent_log[0][i].start_ps, first_limit, limits);
    foreach (limits[k]) passes += CrossingFrameLength <= limits[k];
    whole = delivered_whole(0, sent_log[0][i].start_ps);
    if (passes == limits.size()) begin
      must_pass++;
      if (!whole) begin
        wrong++;
        tb_error($sformatf("%s: frame from %.1f ns had to pass with limit %0d and was dropped",
                           part, sent_log[0][i].start_ps / 1000.0, limits[0]));
      end
    end else if (passes == 0) begin
      must_drop++;
      if (whole) begin
        wrong++;
        tb_error($sformatf("%s: frame from %.1f ns had to be dropped as oversize and passed", part,
                           sent_log[0][i].start_ps / 1000.0));
      end
    end else begin
      either++;
    end
  end
endfunction

// Latest start that still showed the old limit and earliest that showed
// the new one, in receive cycles from each write response
function automatic void measure_crossing(int first_sent, int last_sent, output real latest_old,
                                         output real earliest_new);
  latest_old = -1.0e9;
  earliest_new = 1.0e9;
  for (int w = 1; w < limit_writes.size(); w++) begin
    bit new_passes = CrossingFrameLength <= limit_writes[w].limit;
    if ((CrossingFrameLength <= limit_writes[w-1].limit) == new_passes) continue;
    for (int i = first_sent; i < last_sent; i++) begin
      real start_ps = sent_log[0][i].start_ps;
      real offset = (start_ps - limit_writes[w].response_ps) / XgmiiPeriodPs;
      bit passed;
      if (start_ps < limit_writes[w-1].response_ps + CrossingWriteCycles * XgmiiPeriodPs) continue;
      if (w + 1 < limit_writes.size() && start_ps > limit_writes[w+1].issue_ps) continue;
      passed = delivered_whole(0, start_ps);
      if (passed != new_passes && offset > latest_old) latest_old = offset;
      if (passed == new_passes && offset < earliest_new) earliest_new = offset;
    end
  end
endfunction

task automatic test_err_max_frame_crossing();
  int marker = 0;
  int first_sent;
  int last_sent;
  int must_pass;
  int must_drop;
  int either;
  int wrong;
  int after_reset_frames = 0;
  int window_frames = 0;
  real latest_old;
  real earliest_new;
  real reset_end_ps;
  longint unsigned oversize_before;
  longint unsigned oversize_after;
  longint unsigned good_before;
  longint unsigned good_after;
  watchdog_cycles = 1_500_000;
  setup_basic();
  learn_stations();
  limit_writes.delete();
  optional_start_ps = $realtime;
  optional_end_ps = 1.0e15;
  model.ports[0].max_frame_len = 2000;
  read_counter(CounterRxOversize, 0, oversize_before);
  read_counter(CounterGoodFrames, 0, good_before);

  // Writes under traffic
  first_sent = sent_log[0].size();
  crossing_traffic(420, marker);
  repeat (300) @(posedge clk_core);
  for (int w = 0; w < CrossingWrites; w++) begin
    repeat ($urandom_range(300, 700)) @(posedge clk_core);
    write_max_frame(w % 2 == 0 ? CrossingShortLimit : CrossingLongLimit);
  end
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (3000) @(posedge clk_core);
  last_sent = sent_log[0].size();
  judge_crossing("writes under traffic", first_sent, last_sent, CrossingLongLimit, must_pass,
                 must_drop, either, wrong);
  measure_crossing(first_sent, last_sent, latest_old, earliest_new);
  read_counter(CounterRxOversize, 0, oversize_after);
  read_counter(CounterGoodFrames, 0, good_after);
  tb_note($sformatf(
          "err_max_frame_crossing: %0d writes, %0d frames had to pass, %0d had to be dropped, %0d either way; old limit seen up to %.1f receive cycles after a write response, new limit from %.1f (bounds: 4 before the write, 16 after)",
          CrossingWrites, must_pass, must_drop, either, latest_old, earliest_new));
  if (oversize_after - oversize_before < must_drop ||
      oversize_after - oversize_before > must_drop + either) begin
    tb_error($sformatf("CNT_RX_OVERSIZE of port 0 rose by %0d, the limits give %0d to %0d",
                       oversize_after - oversize_before, must_drop, must_drop + either));
  end
  check_count("frames of port 0 counted good or oversize",
              int'(oversize_after - oversize_before + good_after - good_before),
              last_sent - first_sent);

  // A write during a receive reset. The response must come inside the
  // reset for the case to hold.
  first_sent = sent_log[0].size();
  crossing_traffic(120, marker);
  repeat (1500) @(posedge clk_core);
  fork
    reset_rx(0, 300);
  join_none
  while (!rx_reset_active[0]) @(posedge clk_core);
  repeat (20) @(posedge clk_core);
  write_max_frame(CrossingShortLimit);
  if (!rx_reset_active[0]) tb_error("the write response came after the receive reset");
  while (rx_reset_active[0]) @(posedge clk_core);
  reset_end_ps = rx_reset_end_ps[0];
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (3000) @(posedge clk_core);
  last_sent = sent_log[0].size();
  for (int i = first_sent; i < last_sent; i++) begin
    real start_ps = sent_log[0][i].start_ps;
    if (start_ps < reset_end_ps + CrossingRxResetCycles * XgmiiPeriodPs) continue;
    after_reset_frames++;
    if (delivered_whole(0, start_ps)) begin
      tb_error($sformatf("frame from %.1f ns, %.1f receive cycles after the receive reset, passed the limit written during the reset",
                         start_ps / 1000.0, (start_ps - reset_end_ps) / XgmiiPeriodPs));
    end
  end
  tb_note($sformatf("err_max_frame_crossing: %0d frames started 32 receive cycles or more after the receive reset",
                    after_reset_frames));
  if (after_reset_frames == 0) tb_error("no frame came after the receive reset");

  // Core reset with the short limit in place. Counters restart, so any
  // oversize count comes from frames near the reset.
  first_sent = sent_log[0].size();
  crossing_traffic(150, marker);
  repeat (2000) @(posedge clk_core);
  reset_core(8);
  wait_init_done();
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (3000) @(posedge clk_core);
  last_sent = sent_log[0].size();
  for (int i = first_sent; i < last_sent; i++) begin
    real start_ps = sent_log[0][i].start_ps;
    if (sent_log[0][i].end_ps >= core_reset_start_ps &&
        start_ps < core_reset_end_ps + CrossingCoreResetCycles * XgmiiPeriodPs)
      window_frames++;
  end
  read_counter(CounterRxOversize, 0, oversize_after);
  tb_note($sformatf("err_max_frame_crossing: CNT_RX_OVERSIZE of port 0 is %0d after the core reset, %0d frames ran into the 24-cycle window",
                    oversize_after, window_frames));
  if (oversize_after > window_frames) begin
    tb_error($sformatf("CNT_RX_OVERSIZE of port 0 is %0d after the core reset, only %0d frames started before the reset value was due",
                       oversize_after, window_frames));
  end
  optional_end_ps = $realtime;
  check_end_counters();
endtask


// Counter bank of port 0 under its worst burst
localparam bit [19:0] RegInterruptStatus = 20'h0_0020;
localparam int BurstFrames = 900;
localparam int BurstClassMax = 40;
localparam int IrqCounterLost = 8;

task automatic test_err_counter_burst();
  bf_frame templates[$];
  bit [31:0] status;
  bit [31:0] previous[4];
  int reads = 0;
  int backwards = 0;
  bit reading = 1;
  longint unsigned admission_drops;
  int codes[4] = '{CounterGoodFrames, CounterGoodBytes, CounterTxFrames, CounterDropAdmission};
  watchdog_cycles = 2_000_000;
  setup_basic();
  learn_stations();
  load_frames("len64.pcap", templates);
  reg_write(qm_address(RegQmClassMax, 0), BurstClassMax);

  optional_start_ps = $realtime;
  optional_end_ps = 1.0e15;
  for (int i = 0; i < BurstFrames; i++) begin
    bf_frame frame;
    case (i % 3)
      0: frame = build_frame(station(1), station(0), 64, 200, 0, 16'h8100, i);
      1: frame = build_frame(station(0), station(0, 1), 64, -1, 0, 16'h8100, i);
      default: frame = build_frame(station(1), station(0), 64, -1, 0, 16'h8100, i);
    endcase
    send(0, frame);
    send(2, frame_from(templates[i%templates.size()], station(0), station(2)));
    send(3, frame_from(templates[i%templates.size()], station(0), station(3)));
  end

  // Low words of the bank, read while the burst runs, never go back
  foreach (previous[k]) previous[k] = 0;
  while (!send_queues_empty()) begin
    foreach (codes[k]) begin
      bit [31:0] value;
      reg_read(RegCounters + 20'(8 * codes[k]), value);
      if (value < previous[k]) backwards++;
      previous[k] = value;
      reads++;
    end
  end
  wait_sent_and_received();
  wait_egress_quiet(5_000_000.0);
  optional_end_ps = $realtime;
  scoreboard.finish();
  reg_read(RegInterruptStatus, status);
  read_counter(CounterDropAdmission, 0, admission_drops);
  tb_note($sformatf("err_counter_burst: %0d bank reads during the burst, %0d copies to port 0 delivered, %0d refused, counter %0d, IRQ_STATUS %03h",
                    reads, scoreboard.matched[0], scoreboard.missing_allowed[0], admission_drops,
                    status));
  check_count("counter reads that went back", backwards, 0);
  if (status[IrqCounterLost]) tb_error("IRQ_STATUS bit 8: a counter event was lost");
  if (scoreboard.missing_allowed[0] == 0) tb_error("admission refused nothing at port 0");
  check_count("CNT_DROP_ADMISSION of port 0", int'(admission_drops), scoreboard.missing_allowed[0]);
  counter_not_predicted(CounterDropAdmission, 0, "the test compares it with the copies the scoreboard found missing");
  check_end_counters();
endtask


// Cut-through underrun
localparam bit [19:0] RegCtStartCells = 20'h7_0010;
localparam int CounterTxUnderrun = 9;
localparam int UnderrunStep = 13;

task automatic underrun_pass(const ref bf_frame templates[$], input int start_cells,
                             output int sent, output int underruns, output int first_result);
  reg_write(RegCtStartCells, 32'(start_cells));
  first_result = scoreboard.results.size();
  sent = 0;
  for (int i = 0; i < templates.size(); i += UnderrunStep) begin
    int count_before = scoreboard.results.size();
    send(1, frame_from(templates[i], station(4), station(1)));
    sent++;
    for (int wait_cycles = 0; wait_cycles < 10000; wait_cycles++) begin
      if (scoreboard.results.size() != count_before) break;
      @(posedge clk_core);
    end
    repeat (40) @(posedge clk_core);
  end
  wait_sent_and_received();
  underruns = 0;
  for (int r = first_result; r < scoreboard.results.size(); r++) begin
    if (scoreboard.results[r].seen.port == 4 && scoreboard.results[r].seen.xgmii_error) underruns++;
  end
endtask

task automatic test_err_tx_underrun();
  bf_frame templates[$];
  int sent;
  int underruns;
  int first_result;
  longint unsigned counted;
  longint unsigned frames_before;
  longint unsigned frames_after;
  watchdog_cycles = 2_000_000;
  setup_basic(1, 8'b0001_0010);
  learn_stations();
  load_frames("lengths.pcap", templates);

  // Three cells ahead: every copy whole
  underrun_pass(templates, 3, sent, underruns, first_result);
  check_count("copies of port 1 sent whole with CT_START_CELLS at 3", delivered_from(1, 4, first_result), sent);
  check_count("underruns with CT_START_CELLS at 3", underruns, 0);
  expect_counter("CT_START_CELLS at 3", CounterTxUnderrun, 4, 0);

  // One cell ahead: whole, or ended by an underrun and counted
  read_counter(CounterTxFrames, 4, frames_before);
  optional_start_ps = $realtime;
  optional_end_ps = 1.0e15;
  underrun_pass(templates, 1, sent, underruns, first_result);
  optional_end_ps = $realtime;
  scoreboard.finish();
  read_counter(CounterTxUnderrun, 4, counted);
  read_counter(CounterTxFrames, 4, frames_after);
  tb_note($sformatf("err_tx_underrun: CT_START_CELLS 1, %0d frames, %0d copies ended by an underrun, CNT_TX_UNDERRUN %0d",
                    sent, underruns, counted));
  check_count("copies of port 1 seen with CT_START_CELLS at 1", delivered_from(1, 4, first_result), sent);
  check_count("CNT_TX_UNDERRUN of port 4", int'(counted), underruns);
  check_count("CNT_TX_FRAMES of port 4 over the pass", int'(frames_after - frames_before), sent - underruns);
  if (underruns != 0) begin
    counter_not_predicted(CounterTxFrames, 4, "underrun copies are left out of it, the test compares it over the pass");
    counter_not_predicted(CounterTxBytes, 4, "underrun copies are left out of it, and their length is not predicted");
    counter_not_predicted(CounterTxUnderrun, 4, "the test compares it with the copies seen ending in an error character");
    counter_not_predicted(CounterTxStomped, 4, "an underrun copy is stomped, the test counts those itself");
  end
  check_end_counters();
endtask


// One initial block per test, so that each test body becomes its own
// coroutine and the generated C++ stays small enough to compile quickly

// Aging next to learning at short intervals. At FDB_AGE_INTERVAL 2 (a pass
// of 4,096 cycles) station S2 on port 2 and its peer on port 5 send to each
// other every half pass, so neither may age out. Then a new source address
// on port 3 is learnt at intervals 4, 3, 2 and 1, and a frame from the peer
// must find it. Learning must land within AgeLearnCycles of a frame's end:
// a request waits behind at most the 16 of its queue, each of which gets a
// management beat at least once in 16 beats of two cycles, and aging may
// take every other one (16 x 32 x 2 = 1,024 cycles).
localparam bit [19:0] RegFdbAgeInterval = 20'h4_0000;
localparam int AgeStation = 2;
localparam int AgePeer = 5;
localparam int AgeNewPort = 3;
localparam int AgeRefreshInterval = 2;
localparam int AgeHalfPasses = 12;
localparam int AgeLearnCycles = 1_100;
localparam int AgeDeliveryCycles = 350;
localparam int AgeFrameLength = 64;

task automatic age_interval_write(int interval);
  reg_write(RegFdbAgeInterval, 32'(interval));
  model.set_age_interval(interval, $realtime);
endtask

task automatic wait_until_ps(real at_ps);
  while ($realtime < at_ps) @(posedge clk_core);
endtask

// Sends one frame and checks after a while that it left on one port only
task automatic age_unicast(string what, int ingress, bit [47:0] destination, bit [47:0] source,
                           int egress, ref int marker);
  int counts_before[NumPorts];
  foreach (counts_before[p]) counts_before[p] = xgmii_received_count[p];
  send(ingress, build_frame(destination, source, AgeFrameLength, -1, 0, 16'h8100, marker++));
  while (!send_queues_empty()) @(posedge clk_core);
  repeat (AgeDeliveryCycles) @(posedge clk_core);
  for (int p = 0; p < NumPorts; p++) begin
    int copies = xgmii_received_count[p] - counts_before[p];
    if (copies != (p == egress)) begin
      tb_error($sformatf("%s at %.1f ns: %0d copies on port %0d, a known unicast leaves port %0d alone",
                         what, $realtime / 1000.0, copies, p, egress));
    end
  end
endtask

task automatic test_pipe_age_learn();
  int intervals[4] = '{4, 3, 2, 1};
  int marker = 1;
  int aged_low;
  int aged_high;
  real half_pass_ps = real'(AgeRefreshInterval) * real'(MacBucketCount) * CorePeriodPs / 2.0;
  real start_ps;
  watchdog_cycles = 600_000;
  setup_basic();
  learn_stations();

  // Refresh every half pass
  age_interval_write(AgeRefreshInterval);
  start_ps = $realtime;
  for (int k = 0; k < AgeHalfPasses; k++) begin
    wait_until_ps(start_ps + k * half_pass_ps);
    age_unicast($sformatf("half pass %0d: frame from S2 to its peer", k), AgeStation, station(AgePeer),
                station(AgeStation), AgePeer, marker);
    wait_until_ps(start_ps + k * half_pass_ps + AgeLearnCycles * CorePeriodPs);
    age_unicast($sformatf("half pass %0d: frame to S2", k), AgePeer, station(AgeStation),
                station(AgePeer), AgeStation, marker);
  end

  // A new address at each interval
  foreach (intervals[i]) begin
    bit [47:0] address = station(AgeNewPort, 100 + intervals[i]);
    real learnt_ps;
    age_interval_write(intervals[i]);
    send(AgeNewPort, build_frame(48'hFFFF_FFFF_FFFF, address, AgeFrameLength, -1, 0, 16'h8100, marker++));
    wait_sent_logged();
    learnt_ps = sent_log[AgeNewPort][$].end_ps;
    wait_until_ps(learnt_ps + AgeLearnCycles * CorePeriodPs);
    age_unicast($sformatf("FDB_AGE_INTERVAL %0d: frame to the new address", intervals[i]), AgePeer,
                address, station(AgePeer), AgeNewPort, marker);
  end
  wait_sent_and_received();

  // Every dynamic entry ages out once traffic stops
  for (int waited = 0; waited < 100; waited++) begin
    model.aged_range($realtime, aged_low, aged_high);
    if (aged_low == aged_high && aged_low == model.learn_inserts) break;
    repeat (1000) @(posedge clk_core);
  end
  tb_note($sformatf("pipe_age_learn: %0d addresses learnt, %0d aged out for certain, %0d at most",
                    model.learn_inserts, aged_low, aged_high));
  check_count("stimulus: lookups and learns next to an undecided aging visit", model.aging_ambiguous, 0);
  if (aged_low != model.learn_inserts) tb_error("stimulus: not every learnt address has aged out for certain");
  check_end_counters();
endtask

`BF_TEST(pipe_vlan)
`BF_TEST(pipe_stream_id)
`BF_TEST(pipe_stream_1024)
`BF_TEST(pipe_seqgen)
`BF_TEST(pipe_table_race)
`BF_TEST(pipe_sdu_sf)
`BF_TEST(err_no_cell)
`BF_TEST(err_learn_bucket_full)
`BF_TEST(err_max_frame_crossing)
`BF_TEST(err_counter_burst)
`BF_TEST(err_tx_underrun)
`BF_TEST(pipe_age_learn)
