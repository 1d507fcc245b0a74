// Stream identification keys, table entries and hash of bf_parse
package bf_parse_pkg;
  import bf_pkg::*;

  localparam int MacKeyBytes = 9;
  localparam int IpKeyBytes = 40;
  localparam int MacKeyBits = MacKeyBytes * 8;
  localparam int IpKeyBits = IpKeyBytes * 8;
  localparam int StashIndexW = 3;
  localparam int NumMgmtSrc = 3;

  typedef logic [31:0][IpKeyBits-1:0] hash_masks_t;

  typedef enum logic {
    SID_KEY_DMAC = 1'b0,
    SID_KEY_SMAC = 1'b1
  } sid_mac_kind_e;

  typedef struct packed {
    sid_mac_kind_e kind;
    mac_addr_t mac;
    vid_t vid;
  } sid_mac_key_t;

  typedef struct packed {
    ip_kind_e kind;
    logic [127:0] src;
    logic [127:0] dst;
    logic [7:0] proto;
    logic [15:0] sport;
    logic [15:0] dport;
    vid_t vid;
  } sid_ip_key_t;

  typedef struct packed {
    logic valid;
    stream_t handle;
    sid_mac_key_t key;
  } sid_mac_entry_t;

  typedef struct packed {
    logic valid;
    stream_t handle;
    sid_ip_key_t key;
  } sid_ip_entry_t;

  // Entry layouts in the table command data, reserved bits ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MgmtDataW-1:0] mac_entry_to_data(sid_mac_entry_t entry);
    logic [MgmtDataW-1:0] data;
    data = '0;
    data[47:0] = entry.key.mac;
    data[59:48] = entry.key.vid;
    data[60] = entry.key.kind;
    data[73:64] = entry.handle;
    data[95] = entry.valid;
    return data;
  endfunction

  function automatic sid_mac_entry_t data_to_mac_entry(logic [MgmtDataW-1:0] data);
    sid_mac_entry_t entry;
    entry.key.mac = data[47:0];
    entry.key.vid = data[59:48];
    entry.key.kind = sid_mac_kind_e'(data[60]);
    entry.handle = data[73:64];
    entry.valid = data[95];
    return entry;
  endfunction

  function automatic logic [MgmtDataW-1:0] ip_entry_to_data(sid_ip_entry_t entry);
    logic [MgmtDataW-1:0] data;
    data = '0;
    data[127:0] = entry.key.src;
    data[255:128] = entry.key.dst;
    data[271:256] = entry.key.dport;
    data[287:272] = entry.key.sport;
    data[295:288] = entry.key.proto;
    data[307:296] = entry.key.vid;
    data[309:308] = entry.key.kind;
    data[329:320] = entry.handle;
    data[351] = entry.valid;
    return data;
  endfunction

  function automatic sid_ip_entry_t data_to_ip_entry(logic [MgmtDataW-1:0] data);
    sid_ip_entry_t entry;
    entry.key.src = data[127:0];
    entry.key.dst = data[255:128];
    entry.key.dport = data[271:256];
    entry.key.sport = data[287:272];
    entry.key.proto = data[295:288];
    entry.key.vid = data[307:296];
    entry.key.kind = ip_kind_e'(data[309:308]);
    entry.handle = data[329:320];
    entry.valid = data[351];
    return entry;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CRC-32 as in Ethernet and zlib, over bytes in order from the top of the
  // vector
  function automatic logic [31:0] crc32_byte(logic [31:0] crc_in, logic [7:0] value);
    logic [31:0] crc;
    crc = crc_in ^ {24'h0, value};
    for (int k = 0; k < 8; k++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_bytes(logic [31:0] crc_in, logic [IpKeyBits-1:0] bytes,
                                              int count);
    logic [31:0] crc;
    crc = crc_in;
    for (int i = count - 1; i >= 0; i--) begin
      crc = crc32_byte(crc, bytes[i*8+:8]);
    end
    return crc;
  endfunction

  // The key hashes are the CRC-32 of the key bytes, which is affine in the
  // key bits. The byte loop runs only at elaboration, to find the key bits
  // that reach each hash bit. Each hash bit is then one XOR tree over its
  // mask, because the loop itself synthesizes into a chain of one step per
  // key bit, far too deep for one cycle.
  function automatic hash_masks_t crc32_masks(int count);
    hash_masks_t masks;
    logic [31:0] column;
    for (int i = 0; i < IpKeyBits; i++) begin
      column = i < count * 8 ? crc32_bytes(32'h0, IpKeyBits'(1) << i, count) : '0;
      for (int j = 0; j < 32; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam hash_masks_t MacHashMasks = crc32_masks(MacKeyBytes);
  localparam hash_masks_t IpHashMasks = crc32_masks(IpKeyBytes);
  localparam logic [31:0] MacHashBase = ~crc32_bytes(32'hFFFF_FFFF, '0, MacKeyBytes);
  localparam logic [31:0] IpHashBase = ~crc32_bytes(32'hFFFF_FFFF, '0, IpKeyBytes);

  function automatic logic [31:0] hash_of(logic [IpKeyBits-1:0] bytes, hash_masks_t masks,
                                          logic [31:0] base);
    logic [31:0] hash;
    for (int j = 0; j < 32; j++) begin
      hash[j] = base[j] ^ (^(bytes & masks[j]));
    end
    return hash;
  endfunction

  function automatic logic [31:0] mac_key_crc(sid_mac_key_t key);
    logic [MacKeyBits-1:0] bytes;
    bytes = {7'h0, key.kind, key.mac, 4'h0, key.vid};
    return hash_of(IpKeyBits'(bytes), MacHashMasks, MacHashBase);
  endfunction

  function automatic logic [31:0] ip_key_crc(sid_ip_key_t key);
    logic [IpKeyBits-1:0] bytes;
    bytes = {6'h0, key.kind, key.src, key.dst, key.proto, key.sport, key.dport, 4'h0, key.vid};
    return hash_of(bytes, IpHashMasks, IpHashBase);
  endfunction

endpackage
