// Stream identification stage of the ingress pipeline.
// Each granted beat gets three exact-match lookups (IP five-tuple, source MAC
// and destination MAC, each with the VID) in two two-way cuckoo tables and
// their register stashes. The MAC ways are read twice per beat, in adjacent
// cycles, and table writes from management beats land in the same stage as
// the first read, so every beat sees exactly the writes of earlier beats.
// The key build and the lookup are modules of their own, so that each can be
// laid out alone.
module bf_parse_sid
  import bf_pkg::*;
  import bf_parse_pkg::*;
#(
    parameter int SID_WAY_DEPTH = StreamIdWayDepth
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    in_valid,
    input  logic                    in_mgmt,
    input  hdr_t                    in_hdr,
    input  mgmt_t                   in_mgmt_beat,
    input  logic                    in_init_drop,
    input  port_cfg_t               port_cfg       [NumPorts],
    input  vid_t                    host_pvid,
    output logic                    tsmap_req_valid,
    output port_t                   tsmap_req_port,
    output cap_t                    tsmap_req_cap,
    input  logic                    tsmap_rsp_valid,
    input  logic      [ PhcNsW-1:0] tsmap_rsp_ts,
    input  logic      [        7:0] rx_delay,
    output logic                    out_valid,
    output beat_t                   out_beat,
    output logic                    cnt_valid,
    output logic      [        5:0] cnt_counter,
    output logic      [StreamW-1:0] cnt_index,
    output logic      [       15:0] cnt_amount,
    output logic                    init_busy
);

  logic                s2_valid;
  beat_t               s2_beat;
  logic                s2_lookup;
  logic                s2_ip_enable;
  logic                s2_smac_enable;
  logic                s2_null_enable;
  sid_mac_key_t        s2_key_dmac;
  sid_mac_key_t        s2_key_smac;
  sid_ip_key_t         s2_key_ip;
  logic         [31:0] s2_hash_dmac;
  logic         [31:0] s2_hash_smac;
  logic         [31:0] s2_hash_ip;

  bf_parse_sid_key u_key (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (in_valid),
      .in_mgmt        (in_mgmt),
      .in_hdr         (in_hdr),
      .in_mgmt_beat   (in_mgmt_beat),
      .in_init_drop   (in_init_drop),
      .port_cfg       (port_cfg),
      .host_pvid      (host_pvid),
      .rx_delay       (rx_delay),
      .tsmap_req_valid(tsmap_req_valid),
      .tsmap_req_port (tsmap_req_port),
      .tsmap_req_cap  (tsmap_req_cap),
      .s2_valid       (s2_valid),
      .s2_beat        (s2_beat),
      .s2_lookup      (s2_lookup),
      .s2_ip_enable   (s2_ip_enable),
      .s2_smac_enable (s2_smac_enable),
      .s2_null_enable (s2_null_enable),
      .s2_key_dmac    (s2_key_dmac),
      .s2_key_smac    (s2_key_smac),
      .s2_key_ip      (s2_key_ip),
      .s2_hash_dmac   (s2_hash_dmac),
      .s2_hash_smac   (s2_hash_smac),
      .s2_hash_ip     (s2_hash_ip)
  );

  bf_parse_sid_lookup #(
      .SID_WAY_DEPTH(SID_WAY_DEPTH)
  ) u_lookup (
      .clk            (clk),
      .rst            (rst),
      .s2_valid       (s2_valid),
      .s2_beat        (s2_beat),
      .s2_lookup      (s2_lookup),
      .s2_ip_enable   (s2_ip_enable),
      .s2_smac_enable (s2_smac_enable),
      .s2_null_enable (s2_null_enable),
      .s2_key_dmac    (s2_key_dmac),
      .s2_key_smac    (s2_key_smac),
      .s2_key_ip      (s2_key_ip),
      .s2_hash_dmac   (s2_hash_dmac),
      .s2_hash_smac   (s2_hash_smac),
      .s2_hash_ip     (s2_hash_ip),
      .tsmap_rsp_valid(tsmap_rsp_valid),
      .tsmap_rsp_ts   (tsmap_rsp_ts),
      .out_valid      (out_valid),
      .out_beat       (out_beat),
      .cnt_valid      (cnt_valid),
      .cnt_counter    (cnt_counter),
      .cnt_index      (cnt_index),
      .cnt_amount     (cnt_amount),
      .init_busy      (init_busy)
  );

endmodule
