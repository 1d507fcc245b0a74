// Register stashes of the MAC and IP tables of stream identification.
// Each table keeps eight entries that management beats write and read in
// stage 2. The three keys of every beat are compared with all entries in the
// same stage, and the hits and handles are registered for stage 3.
module bf_parse_sid_stash
  import bf_pkg::*;
  import bf_parse_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           s2_write,
    input  logic                           s2_table_ip,
    input  logic         [StashIndexW-1:0] s2_entry,
    // Reserved bits of the entry layouts are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [  MgmtDataW-1:0] s2_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  MgmtDataW-1:0] s2_read_data,
    input  sid_mac_key_t                   s2_key_dmac,
    input  sid_mac_key_t                   s2_key_smac,
    input  sid_ip_key_t                    s2_key_ip,
    output logic                           s3_dmac_hit,
    output logic                           s3_smac_hit,
    output logic                           s3_ip_hit,
    output stream_t                        s3_dmac_handle,
    output stream_t                        s3_smac_handle,
    output stream_t                        s3_ip_handle
);

  // Entries
  sid_mac_entry_t mac_stash[StreamIdStash];
  sid_ip_entry_t  ip_stash [StreamIdStash];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < StreamIdStash; i++) begin
        mac_stash[i].valid <= 1'b0;
        ip_stash[i].valid  <= 1'b0;
      end
    end else if (s2_write) begin
      if (s2_table_ip) begin
        ip_stash[s2_entry] <= data_to_ip_entry(s2_data);
      end else begin
        mac_stash[s2_entry] <= data_to_mac_entry(s2_data);
      end
    end
  end

  // Management read
  always_comb begin
    if (s2_table_ip) begin
      s2_read_data = ip_entry_to_data(ip_stash[s2_entry]);
    end else begin
      s2_read_data = mac_entry_to_data(mac_stash[s2_entry]);
    end
  end

  // The entries are searched from the highest down, so the lowest matching
  // entry wins, as in the documented precedence.
  logic dmac_hit;
  logic smac_hit;
  logic ip_hit;
  stream_t dmac_handle;
  stream_t smac_handle;
  stream_t ip_handle;

  always_comb begin
    dmac_hit = 1'b0;
    smac_hit = 1'b0;
    ip_hit = 1'b0;
    dmac_handle = '0;
    smac_handle = '0;
    ip_handle = '0;
    for (int i = StreamIdStash - 1; i >= 0; i--) begin
      if (mac_stash[i].valid && mac_stash[i].key == s2_key_dmac) begin
        dmac_hit = 1'b1;
        dmac_handle = mac_stash[i].handle;
      end
      if (mac_stash[i].valid && mac_stash[i].key == s2_key_smac) begin
        smac_hit = 1'b1;
        smac_handle = mac_stash[i].handle;
      end
      if (ip_stash[i].valid && ip_stash[i].key == s2_key_ip) begin
        ip_hit = 1'b1;
        ip_handle = ip_stash[i].handle;
      end
    end
  end

  // Stage 3
  always_ff @(posedge clk) begin
    s3_dmac_hit <= dmac_hit;
    s3_smac_hit <= smac_hit;
    s3_ip_hit <= ip_hit;
    s3_dmac_handle <= dmac_handle;
    s3_smac_handle <= smac_handle;
    s3_ip_handle <= ip_handle;
  end

endmodule
