// Key build and hashes of stream identification, the first two stages of
// bf_parse_sid. A beat's three keys (destination MAC, source MAC and IP
// five-tuple, each with its VID) are formed from the header and the port's
// enables, and their CRC hashes are registered with them.
module bf_parse_sid_key
  import bf_pkg::*;
  import bf_parse_pkg::*;
(
    input  logic                clk,
    input  logic                rst,
    input  logic                in_valid,
    input  logic                in_mgmt,
    input  hdr_t                in_hdr,
    input  mgmt_t               in_mgmt_beat,
    input  logic                in_init_drop,
    input  port_cfg_t           port_cfg       [NumPorts],
    input  vid_t                host_pvid,
    input  logic         [ 7:0] rx_delay,
    output logic                tsmap_req_valid,
    output port_t               tsmap_req_port,
    output cap_t                tsmap_req_cap,
    output logic                s2_valid,
    output beat_t               s2_beat,
    output logic                s2_lookup,
    output logic                s2_ip_enable,
    output logic                s2_smac_enable,
    output logic                s2_null_enable,
    output sid_mac_key_t        s2_key_dmac,
    output sid_mac_key_t        s2_key_smac,
    output sid_ip_key_t         s2_key_ip,
    output logic         [31:0] s2_hash_dmac,
    output logic         [31:0] s2_hash_smac,
    output logic         [31:0] s2_hash_ip
);

  // Fields that stream identification uses up are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  // Header to frame fields
  function automatic frame_t to_frame(hdr_t hdr);
    frame_t frame;
    frame = '0;
    frame.ctx = hdr.ctx;
    frame.head = hdr.head;
    frame.at_eof = hdr.at_eof;
    frame.len_valid = hdr.len_valid;
    frame.len = hdr.len;
    frame.good = hdr.good;
    frame.ct_candidate = hdr.ct_candidate;
    frame.cap = hdr.cap;
    frame.host = hdr.host;
    frame.dmac = hdr.dmac;
    frame.smac = hdr.smac;
    frame.tag_count = hdr.tag_count;
    frame.vlan_valid = hdr.vlan_valid;
    frame.vid = hdr.vid;
    frame.pcp = hdr.pcp;
    frame.dei = hdr.dei;
    frame.rtag_valid = hdr.rtag_valid;
    frame.rtag_seq = hdr.rtag_seq;
    frame.l2_len = hdr.l2_len;
    frame.rtag_op = RTAG_KEEP;
    frame.drop = DROP_NONE;
    return frame;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1, grant registered
  logic  s1_valid;
  logic  s1_mgmt;
  hdr_t  s1_hdr;
  mgmt_t s1_mgmt_beat;
  logic  s1_init_drop;

  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_mgmt <= in_mgmt;
    s1_hdr <= in_hdr;
    s1_mgmt_beat <= in_mgmt_beat;
    s1_init_drop <= in_init_drop;
  end

  assign tsmap_req_valid = s1_valid && !s1_mgmt;
  assign tsmap_req_port  = s1_hdr.ctx[PortW:1];
  assign tsmap_req_cap   = s1_hdr.cap;

  // Arrival tick. The MAC samples the tick a few cycles before the receive
  // edge, so we move a port frame's capture by the capture delay, as the
  // timestamp mapping does. Host frames take their tick in the core domain.
  cap_t s1_arrival;

  always_comb begin
    logic [TickW+CapFracW-1:0] position;
    position   = {s1_hdr.cap.tick, s1_hdr.cap.frac} + (TickW + CapFracW)'(rx_delay);
    s1_arrival = s1_hdr.cap;
    if (s1_hdr.ctx != ctx_t'(HostCtx)) begin
      {s1_arrival.tick, s1_arrival.frac} = position;
    end
  end

  // Keys and hashes
  logic s1_host;
  port_t s1_port;
  vid_t s1_key_vid;
  logic s1_ip_enable;
  logic s1_smac_enable;
  logic s1_null_enable;
  sid_mac_key_t s1_key_dmac;
  sid_mac_key_t s1_key_smac;
  sid_ip_key_t s1_key_ip;
  beat_t s1_beat;

  always_comb begin
    s1_host = s1_hdr.ctx == ctx_t'(HostCtx);
    s1_port = s1_hdr.ctx[PortW:1];
    if (s1_hdr.vlan_valid && s1_hdr.vid != '0) begin
      s1_key_vid = s1_hdr.vid;
    end else if (s1_host) begin
      s1_key_vid = host_pvid;
    end else begin
      s1_key_vid = port_cfg[s1_port].pvid;
    end
    s1_ip_enable = s1_host || port_cfg[s1_port].sid_ip_enable;
    s1_smac_enable = s1_host || port_cfg[s1_port].sid_smac_enable;
    s1_null_enable = s1_host || port_cfg[s1_port].sid_null_enable;
    s1_key_dmac = '{kind: SID_KEY_DMAC, mac: s1_hdr.dmac, vid: s1_key_vid};
    s1_key_smac = '{kind: SID_KEY_SMAC, mac: s1_hdr.smac, vid: s1_key_vid};
    s1_key_ip = '{
        kind: s1_hdr.ip_kind,
        src: s1_hdr.ip_src,
        dst: s1_hdr.ip_dst,
        proto: s1_hdr.ip_proto,
        sport: s1_hdr.l4_src,
        dport: s1_hdr.l4_dst,
        vid: s1_key_vid
    };
    s1_beat = '0;
    s1_beat.mgmt_valid = s1_mgmt;
    if (s1_mgmt) begin
      s1_beat.mgmt = s1_mgmt_beat;
    end else begin
      s1_beat.frame = to_frame(s1_hdr);
      s1_beat.frame.cap = s1_arrival;
      if (s1_init_drop) begin
        s1_beat.frame.drop = DROP_INIT;
      end
    end
  end

  // Stage 2

  always_ff @(posedge clk) begin
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_beat <= s1_beat;
    s2_lookup <= !s1_mgmt && !s1_init_drop;
    s2_ip_enable <= s1_ip_enable && s1_hdr.ip_kind != IP_NONE;
    s2_smac_enable <= s1_smac_enable;
    s2_null_enable <= s1_null_enable;
    s2_key_dmac <= s1_key_dmac;
    s2_key_smac <= s1_key_smac;
    s2_key_ip <= s1_key_ip;
    s2_hash_dmac <= mac_key_crc(s1_key_dmac);
    s2_hash_smac <= mac_key_crc(s1_key_smac);
    s2_hash_ip <= ip_key_crc(s1_key_ip);
  end

endmodule
