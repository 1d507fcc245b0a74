// Register access of tb_top, from the Interface document, section Register map

// Global window
localparam bit [19:0] RegInitStatus = 20'h0_0010;
localparam bit [19:0] RegHostPvid = 20'h0_0014;
localparam bit [19:0] RegTableData = 20'h0_0100;
localparam bit [19:0] RegTableCmd = 20'h0_0140;
localparam bit [19:0] RegTableStatus = 20'h0_0144;
localparam bit [19:0] RegPortCtrl = 20'h0_1000;
localparam bit [19:0] RegPortMaxFrame = 20'h0_1004;
localparam bit [19:0] RegPortExpress = 20'h0_1008;
localparam bit [19:0] RegPortVlan = 20'h0_100C;
localparam int PortStride = 'h20;

// Unit windows
localparam bit [19:0] RegSchedClassMap = 20'h9_0000;
localparam bit [19:0] RegPcpRemap = 20'hA_0000;
localparam bit [19:0] RegQmPortUsed = 20'h8_0044;
localparam bit [19:0] RegQmEntriesUsed = 20'h8_0048;
localparam bit [19:0] RegQmSharedUsed = 20'h8_0904;
localparam bit [19:0] RegFreeCells = 20'h7_0000;
localparam bit [19:0] RegCellsInUse = 20'h7_0004;
localparam bit [19:0] RegCells = 20'h7_000C;
localparam bit [19:0] RegCounters = 20'hC_0000;
localparam bit [19:0] RegFdbLearned = 20'h4_0004;
localparam bit [19:0] RegFdbMoved = 20'h4_0008;

// Tables and counters
localparam int TableVlan = 4;
localparam int TableMac = 5;
localparam int MacBucketCount = 2048;
localparam int CounterRxFcsError = 2;
localparam int CounterRxTruncated = 6;
localparam int CounterDropAdmission = 13;
localparam int CounterDropTxReset = 14;

localparam int InitTimeoutCycles = 100_000;
localparam int TableTimeoutCycles = 2_000;

// Register accesses go to the second bridge of the pair tests while
// register_bridge is 1
int register_bridge = 0;

task automatic reg_write(bit [19:0] address, bit [31:0] data);
  bit [1:0] response;
  if (register_bridge == 1) u_pair_axil.write(address, data, response);
  else u_axil.write(address, data, response);
  if (response != 2'b00) begin
    tb_error($sformatf("write of %08h to %05h answered %0d", data, address, response));
  end
endtask

task automatic reg_read(bit [19:0] address, output bit [31:0] data);
  bit [1:0] response;
  if (register_bridge == 1) u_pair_axil.read(address, data, response);
  else u_axil.read(address, data, response);
  if (response != 2'b00) tb_error($sformatf("read of %05h answered %0d", address, response));
endtask

task automatic wait_init_done();
  bit [31:0] status;
  for (int polls = 0; polls < InitTimeoutCycles / 16; polls++) begin
    reg_read(RegInitStatus, status);
    if (!status[0]) begin
      init_done_ps = $realtime;
      return;
    end
    repeat (16) @(posedge clk_core);
  end
  tb_error("INIT_STATUS still busy after the initialization time-out");
endtask

// One table command through the shadow data registers
task automatic table_write(int table_id, int index, bit [383:0] entry);
  bit [31:0] status;
  for (int k = 0; k < 12; k++) reg_write(RegTableData + 20'(4 * k), entry[32*k+:32]);
  reg_write(RegTableCmd, {1'b1, 6'd0, 1'b1, 3'd0, 5'(table_id), 16'(index)});
  for (int polls = 0; polls < TableTimeoutCycles; polls++) begin
    reg_read(RegTableStatus, status);
    if (!status[0]) break;
  end
  if (status[0]) tb_error($sformatf("table %0d write of index %0d stays busy", table_id, index));
  else if (status[2] || !status[1]) begin
    tb_error($sformatf(
             "table %0d write of index %0d ended with status %0h", table_id, index, status[2:0]));
  end
endtask

// Bucket of (FID, MAC): CRC-32 over the FID as two bytes and the MAC bytes
function automatic int mac_bucket(int fid, bit [47:0] mac);
  byte unsigned key[$];
  key.push_back(8'(fid >> 8));
  key.push_back(8'(fid));
  for (int k = 0; k < 6; k++) key.push_back(mac[47-8*k-:8]);
  return int'(crc32(key, 8) % MacBucketCount);
endfunction

// Writes the model's configuration into the bridge
task automatic program_bridge();
  program_bridge_with(model);
endtask

task automatic program_bridge_with(bf_ref_model settings);
  for (int p = 0; p < NumPorts; p++) begin
    bf_ref_port port = settings.ports[p];
    reg_write(RegPortCtrl + 20'(PortStride * p), {
              25'd0, 2'(port.add_frag_size), port.verify_enable, port.preempt_enable,
              port.ct_enable, port.tx_enable, port.rx_enable});
    if (port.express_classes != 8'hFF) begin
      reg_write(RegPortExpress + 20'(PortStride * p), 32'(port.express_classes));
    end
    reg_write(RegPortMaxFrame + 20'(PortStride * p), 32'(port.max_frame_len));
    reg_write(RegPortVlan + 20'(PortStride * p), {13'd0, port.default_pcp, 4'd0, port.pvid});
    reg_write(RegSchedClassMap + 20'('h100 * p), pack_priority_map(port.class_of_prio));
    reg_write(RegPcpRemap + 20'(4 * p), pack_priority_map(port.pcp_remap));
  end
  reg_write(RegHostPvid, 32'(settings.ports[HostPort].pvid));

  foreach (settings.vlans[vid]) begin
    bf_ref_vlan vlan = settings.vlans[vid];
    bit [383:0] entry = 0;
    entry[8:0] = vlan.members;
    entry[16:9] = vlan.untagged;
    entry[28:17] = vlan.fid;
    entry[29] = vlan.learn;
    entry[31] = vlan.valid;
    table_write(TableVlan, vid, entry);
  end

  foreach (settings.mac_table[key]) begin
    bf_ref_mac_entry mac_entry = settings.mac_table[key];
    bit [383:0] entry = 0;
    int destination = -1;
    if (!mac_entry.is_static) continue;
    for (int e = 0; e < NumDest; e++) begin
      if (mac_entry.ports == (9'd1 << e)) destination = e;
    end
    if (destination < 0) begin
      tb_error("static entries with several ports need a multicast set");
      continue;
    end
    entry[47:0] = key[47:0];
    entry[59:48] = key[59:48];
    entry[73:64] = 10'(destination);
    entry[94] = 1;
    entry[95] = 1;
    // Way 3, because learning fills a bucket from way 0
    table_write(TableMac, 4 * mac_bucket(int'(key[59:48]), key[47:0]) + 3, entry);
  end
endtask

function automatic bit [31:0] pack_priority_map(bit [2:0] map[8]);
  bit [31:0] value = 0;
  for (int k = 0; k < 8; k++) value[3*k+:3] = map[k];
  return value;
endfunction

// 64-bit counter: the low word read captures the high word
task automatic read_counter(int code, int index, output longint unsigned value);
  bit [19:0] address = RegCounters + 20'('h100 * index + 8 * code);
  bit [31:0] low;
  bit [31:0] high;
  reg_read(address, low);
  reg_read(address + 20'd4, high);
  value = {high, low};
endtask

// Free cells after initialization, the reference for the end of a test
bit [31:0] initial_free_cells = 0;

task automatic record_free_cells();
  bit [31:0] cells;
  reg_read(RegFreeCells, initial_free_cells);
  reg_read(RegCells, cells);
  if (initial_free_cells != cells) begin
    tb_error($sformatf(
             "FREE_CELLS is %0d of %0d cells after initialization", initial_free_cells, cells));
  end
endtask

// Traffic must stop cleanly: every cell is free again and every charge and
// queue entry is returned
task automatic end_of_traffic_checks();
  bit [31:0] value;
  reg_read(RegFreeCells, value);
  if (value != initial_free_cells) begin
    tb_error($sformatf(
             "FREE_CELLS is %0d after traffic, %0d after initialization", value, initial_free_cells
             ));
  end
  reg_read(RegCellsInUse, value);
  if (value != 0) tb_error($sformatf("CELLS_IN_USE is %0d after traffic", value));
  for (int d = 0; d < NumDest; d++) begin
    reg_read(RegQmPortUsed + 20'('h100 * d), value);
    if (value != 0) begin
      tb_error($sformatf("QM_PORT_USED of destination %0d is %0d after traffic", d, value));
    end
    reg_read(RegQmEntriesUsed + 20'('h100 * d), value);
    if (value != 0) begin
      tb_error($sformatf("QM_ENTRIES_USED of destination %0d is %0d after traffic", d, value));
    end
  end
  reg_read(RegQmSharedUsed, value);
  if (value != 0) tb_error($sformatf("QM_SHARED_USED is %0d after traffic", value));
endtask

// Learning as the model saw it, once the bridge has settled
task automatic check_learned();
  bit [31:0] learned;
  bit [31:0] moved;
  reg_read(RegFdbLearned, learned);
  reg_read(RegFdbMoved, moved);
  if (learned != 32'(model.learn_inserts)) begin
    tb_error($sformatf(
             "FDB_LEARNED is %0d, the model learned %0d addresses", learned, model.learn_inserts));
  end
  if (moved != 32'(model.learn_moves)) begin
    tb_error($sformatf("FDB_MOVED is %0d, the model moved %0d addresses", moved, model.learn_moves
             ));
  end
endtask

// Every nonzero per-port counter, for the log
task automatic dump_counters();
  longint unsigned value;
  for (int index = 0; index <= NumPorts; index++) begin
    for (int code = 0; code <= 22; code++) begin
      read_counter(code, index, value);
      if (value != 0) tb_note($sformatf("counter %0d of port %0d: %0d", code, index, value));
    end
  end
endtask
