// Cuckoo lookup of stream identification, stages 2 to 8 of bf_parse_sid.
// The ways with the precedence and the counters (u_ways) and the register
// stashes of both tables (u_stash) are modules of their own, so that each can
// be laid out alone. Both see the keys of a beat in stage 2, and the stash
// hits join the way results in stage 3.
module bf_parse_sid_lookup
  import bf_pkg::*;
  import bf_parse_pkg::*;
#(
    parameter int SID_WAY_DEPTH = StreamIdWayDepth
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       s2_valid,
    input  beat_t                      s2_beat,
    input  logic                       s2_lookup,
    input  logic                       s2_ip_enable,
    input  logic                       s2_smac_enable,
    input  logic                       s2_null_enable,
    input  sid_mac_key_t               s2_key_dmac,
    input  sid_mac_key_t               s2_key_smac,
    input  sid_ip_key_t                s2_key_ip,
    input  logic         [       31:0] s2_hash_dmac,
    input  logic         [       31:0] s2_hash_smac,
    input  logic         [       31:0] s2_hash_ip,
    input  logic                       tsmap_rsp_valid,
    input  logic         [ PhcNsW-1:0] tsmap_rsp_ts,
    output logic                       out_valid,
    output beat_t                      out_beat,
    output logic                       cnt_valid,
    output logic         [        5:0] cnt_counter,
    output logic         [StreamW-1:0] cnt_index,
    output logic         [       15:0] cnt_amount,
    output logic                       init_busy
);

  logic stash_write;
  logic [MgmtDataW-1:0] stash_read_data;
  logic s3_stash_dmac_hit;
  logic s3_stash_smac_hit;
  logic s3_stash_ip_hit;
  stream_t s3_stash_dmac_handle;
  stream_t s3_stash_smac_handle;
  stream_t s3_stash_ip_handle;

  bf_parse_sid_ways #(
      .SID_WAY_DEPTH(SID_WAY_DEPTH)
  ) u_ways (
      .clk                 (clk),
      .rst                 (rst),
      .s2_valid            (s2_valid),
      .s2_beat             (s2_beat),
      .s2_lookup           (s2_lookup),
      .s2_ip_enable        (s2_ip_enable),
      .s2_smac_enable      (s2_smac_enable),
      .s2_null_enable      (s2_null_enable),
      .s2_key_dmac         (s2_key_dmac),
      .s2_key_smac         (s2_key_smac),
      .s2_key_ip           (s2_key_ip),
      .s2_hash_dmac        (s2_hash_dmac),
      .s2_hash_smac        (s2_hash_smac),
      .s2_hash_ip          (s2_hash_ip),
      .tsmap_rsp_valid     (tsmap_rsp_valid),
      .tsmap_rsp_ts        (tsmap_rsp_ts),
      .out_valid           (out_valid),
      .out_beat            (out_beat),
      .cnt_valid           (cnt_valid),
      .cnt_counter         (cnt_counter),
      .cnt_index           (cnt_index),
      .cnt_amount          (cnt_amount),
      .init_busy           (init_busy),
      .stash_write         (stash_write),
      .stash_read_data     (stash_read_data),
      .s3_stash_dmac_hit   (s3_stash_dmac_hit),
      .s3_stash_smac_hit   (s3_stash_smac_hit),
      .s3_stash_ip_hit     (s3_stash_ip_hit),
      .s3_stash_dmac_handle(s3_stash_dmac_handle),
      .s3_stash_smac_handle(s3_stash_smac_handle),
      .s3_stash_ip_handle  (s3_stash_ip_handle)
  );

  // The stash entry and its table come straight from the command index
  bf_parse_sid_stash u_stash (
      .clk           (clk),
      .rst           (rst),
      .s2_write      (stash_write),
      .s2_table_ip   (s2_beat.mgmt.index[StashIndexW]),
      .s2_entry      (s2_beat.mgmt.index[StashIndexW-1:0]),
      .s2_data       (s2_beat.mgmt.data),
      .s2_read_data  (stash_read_data),
      .s2_key_dmac   (s2_key_dmac),
      .s2_key_smac   (s2_key_smac),
      .s2_key_ip     (s2_key_ip),
      .s3_dmac_hit   (s3_stash_dmac_hit),
      .s3_smac_hit   (s3_stash_smac_hit),
      .s3_ip_hit     (s3_stash_ip_hit),
      .s3_dmac_handle(s3_stash_dmac_handle),
      .s3_smac_handle(s3_stash_smac_handle),
      .s3_ip_handle  (s3_stash_ip_handle)
  );

endmodule
