// Ways of the cuckoo lookup of stream identification, with the management
// decode, the initialization sweep, stages 3 to 8, the precedence and the
// counters. The register stashes are searched in bf_parse_sid_stash beside
// this module, which returns their stage 3 hits and takes their write strobe.
module bf_parse_sid_ways
  import bf_pkg::*;
  import bf_parse_pkg::*;
#(
    parameter int SID_WAY_DEPTH = StreamIdWayDepth
) (
    input  logic                         clk,
    input  logic                         rst,
    input  logic                         s2_valid,
    input  beat_t                        s2_beat,
    input  logic                         s2_lookup,
    input  logic                         s2_ip_enable,
    input  logic                         s2_smac_enable,
    input  logic                         s2_null_enable,
    input  sid_mac_key_t                 s2_key_dmac,
    input  sid_mac_key_t                 s2_key_smac,
    input  sid_ip_key_t                  s2_key_ip,
    input  logic         [         31:0] s2_hash_dmac,
    input  logic         [         31:0] s2_hash_smac,
    input  logic         [         31:0] s2_hash_ip,
    input  logic                         tsmap_rsp_valid,
    input  logic         [   PhcNsW-1:0] tsmap_rsp_ts,
    output logic                         out_valid,
    output beat_t                        out_beat,
    output logic                         cnt_valid,
    output logic         [          5:0] cnt_counter,
    output logic         [  StreamW-1:0] cnt_index,
    output logic         [         15:0] cnt_amount,
    output logic                         init_busy,
    output logic                         stash_write,
    input  logic         [MgmtDataW-1:0] stash_read_data,
    input  logic                         s3_stash_dmac_hit,
    input  logic                         s3_stash_smac_hit,
    input  logic                         s3_stash_ip_hit,
    input  stream_t                      s3_stash_dmac_handle,
    input  stream_t                      s3_stash_smac_handle,
    input  stream_t                      s3_stash_ip_handle
);

  localparam int IndexW = $clog2(SID_WAY_DEPTH);
  localparam int Ways = 2;
  localparam int Stages = 8;
  localparam int MacEntryW = $bits(sid_mac_entry_t);
  localparam int IpEntryW = $bits(sid_ip_entry_t);
  localparam int WayBit = StreamIdWayW;
  localparam logic [IndexW-1:0] LastIndex = IndexW'(SID_WAY_DEPTH - 1);

  // The upper hash bits of a reduced table are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IndexW-1:0] way_index(logic [31:0] hash, int way);
    return (way == 0) ? hash[IndexW-1:0] : hash[16+:IndexW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Initialization sweep
  logic [IndexW-1:0] sweep_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_index <= '0;
      init_busy   <= 1'b1;
    end else if (init_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LastIndex) begin
        init_busy <= 1'b0;
      end
    end
  end
  // Management decode
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_t s2_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_tbl_mac;
  logic s2_tbl_ip;
  logic s2_tbl_stash;
  logic s2_own;
  logic s2_index_ok;
  logic s2_cmd_ok;
  logic s2_write;
  logic s2_read;
  logic s2_way;
  logic [IndexW-1:0] s2_entry;

  always_comb begin
    s2_cmd = s2_beat.mgmt;
    s2_tbl_mac = s2_cmd.table_id == TBL_SID_MAC;
    s2_tbl_ip = s2_cmd.table_id == TBL_SID_IP;
    s2_tbl_stash = s2_cmd.table_id == TBL_SID_STASH;
    s2_own = s2_valid && s2_beat.mgmt_valid && (s2_tbl_mac || s2_tbl_ip || s2_tbl_stash);
    s2_way = s2_cmd.index[WayBit];
    s2_entry = s2_cmd.index[IndexW-1:0];
    if (s2_tbl_stash) begin
      s2_index_ok = s2_cmd.index[MgmtIndexW-1:StashIndexW+1] == '0;
    end else begin
      s2_index_ok = s2_cmd.index[MgmtIndexW-1:WayBit+1] == '0 &&
          {1'b0, s2_cmd.index[WayBit-1:0]} < (WayBit + 1)'(SID_WAY_DEPTH);
    end
    s2_cmd_ok = s2_own && s2_index_ok && !init_busy &&
        (s2_cmd.op == MGMT_READ || s2_cmd.op == MGMT_WRITE);
    s2_write = s2_cmd_ok && s2_cmd.op == MGMT_WRITE;
    s2_read = s2_cmd_ok && s2_cmd.op == MGMT_READ;
  end

  // Way RAMs
  logic s3_valid;
  logic s3_lookup;
  logic [IndexW-1:0] s3_index_smac[Ways];
  logic mac_we[Ways];
  logic ip_we[Ways];
  logic [IndexW-1:0] mac_raddr[Ways];
  logic [IndexW-1:0] ip_raddr[Ways];
  logic [IndexW-1:0] write_index;
  sid_mac_entry_t mac_wdata;
  sid_ip_entry_t ip_wdata;
  sid_mac_entry_t mac_rdata[Ways];
  sid_ip_entry_t ip_rdata[Ways];

  always_comb begin
    write_index = init_busy ? sweep_index : s2_entry;
    mac_wdata = init_busy ? '0 : data_to_mac_entry(s2_cmd.data);
    ip_wdata = init_busy ? '0 : data_to_ip_entry(s2_cmd.data);
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    always_comb begin
      mac_we[w] = init_busy || (s2_write && s2_tbl_mac && s2_way == 1'(w));
      ip_we[w]  = init_busy || (s2_write && s2_tbl_ip && s2_way == 1'(w));
      if (s3_valid) begin
        mac_raddr[w] = s3_index_smac[w];
      end else if (s2_beat.mgmt_valid) begin
        mac_raddr[w] = s2_entry;
      end else begin
        mac_raddr[w] = way_index(s2_hash_dmac, w);
      end
      ip_raddr[w] = s2_beat.mgmt_valid ? s2_entry : way_index(s2_hash_ip, w);
    end

    bf_ram_1r1w #(
        .DEPTH(SID_WAY_DEPTH),
        .WIDTH(MacEntryW)
    ) u_mac_way (
        .clk  (clk),
        .we   (mac_we[w]),
        .waddr(write_index),
        .wdata(mac_wdata),
        .re   (s2_valid || (s3_valid && s3_lookup)),
        .raddr(mac_raddr[w]),
        .rdata(mac_rdata[w])
    );

    bf_ram_1r1w #(
        .DEPTH(SID_WAY_DEPTH),
        .WIDTH(IpEntryW)
    ) u_ip_way (
        .clk  (clk),
        .we   (ip_we[w]),
        .waddr(write_index),
        .wdata(ip_wdata),
        .re   (s2_valid),
        .raddr(ip_raddr[w]),
        .rdata(ip_rdata[w])
    );
  end

  // Stash write
  assign stash_write = s2_write && s2_tbl_stash;

  // Stage 3
  beat_t s3_beat;
  logic s3_ip_enable;
  logic s3_smac_enable;
  logic s3_null_enable;
  sid_mac_key_t s3_key_dmac;
  sid_mac_key_t s3_key_smac;
  sid_ip_key_t s3_key_ip;
  logic s3_read_way;
  logic s3_read_mac;
  logic s3_read_ip;

  always_ff @(posedge clk) begin
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_beat <= s2_beat;
    if (s2_own) begin
      s3_beat.mgmt.done  <= s2_cmd_ok;
      s3_beat.mgmt.error <= !s2_cmd_ok;
      if (s2_read && s2_tbl_stash) begin
        s3_beat.mgmt.data <= stash_read_data;
      end
    end
    s3_lookup <= s2_lookup && !init_busy;
    s3_ip_enable <= s2_ip_enable;
    s3_smac_enable <= s2_smac_enable;
    s3_null_enable <= s2_null_enable;
    s3_key_dmac <= s2_key_dmac;
    s3_key_smac <= s2_key_smac;
    s3_key_ip <= s2_key_ip;
    for (int w = 0; w < Ways; w++) begin
      s3_index_smac[w] <= way_index(s2_hash_smac, w);
    end
    s3_read_way <= s2_way;
    s3_read_mac <= s2_read && s2_tbl_mac;
    s3_read_ip  <= s2_read && s2_tbl_ip;
  end

  // Destination MAC and IP results, way 0 before way 1 before the stash
  logic s3_dmac_hit;
  logic s3_ip_hit;
  stream_t s3_dmac_handle;
  stream_t s3_ip_handle;

  always_comb begin
    s3_dmac_hit = s3_stash_dmac_hit;
    s3_dmac_handle = s3_stash_dmac_handle;
    s3_ip_hit = s3_stash_ip_hit;
    s3_ip_handle = s3_stash_ip_handle;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mac_rdata[w].valid && mac_rdata[w].key == s3_key_dmac) begin
        s3_dmac_hit = 1'b1;
        s3_dmac_handle = mac_rdata[w].handle;
      end
      if (ip_rdata[w].valid && ip_rdata[w].key == s3_key_ip) begin
        s3_ip_hit = 1'b1;
        s3_ip_handle = ip_rdata[w].handle;
      end
    end
  end

  // Stage 4
  logic s4_valid;
  beat_t s4_beat;
  logic s4_lookup;
  logic s4_ip_enable;
  logic s4_smac_enable;
  logic s4_null_enable;
  sid_mac_key_t s4_key_smac;
  logic s4_dmac_hit;
  logic s4_ip_hit;
  stream_t s4_dmac_handle;
  stream_t s4_ip_handle;
  logic s4_stash_smac_hit;
  stream_t s4_stash_smac_handle;

  always_ff @(posedge clk) begin
    if (rst) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_beat <= s3_beat;
    if (s3_read_mac) begin
      s4_beat.mgmt.data <= mac_entry_to_data(mac_rdata[s3_read_way]);
    end
    if (s3_read_ip) begin
      s4_beat.mgmt.data <= ip_entry_to_data(ip_rdata[s3_read_way]);
    end
    s4_lookup <= s3_lookup;
    s4_ip_enable <= s3_ip_enable;
    s4_smac_enable <= s3_smac_enable;
    s4_null_enable <= s3_null_enable;
    s4_key_smac <= s3_key_smac;
    s4_dmac_hit <= s3_dmac_hit;
    s4_ip_hit <= s3_ip_hit;
    s4_dmac_handle <= s3_dmac_handle;
    s4_ip_handle <= s3_ip_handle;
    s4_stash_smac_hit <= s3_stash_smac_hit;
    s4_stash_smac_handle <= s3_stash_smac_handle;
  end

  // Source MAC result
  logic s4_smac_hit;
  stream_t s4_smac_handle;

  always_comb begin
    s4_smac_hit = s4_stash_smac_hit;
    s4_smac_handle = s4_stash_smac_handle;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mac_rdata[w].valid && mac_rdata[w].key == s4_key_smac) begin
        s4_smac_hit = 1'b1;
        s4_smac_handle = mac_rdata[w].handle;
      end
    end
  end

  // Stage 5
  logic s5_valid;
  beat_t s5_beat;
  logic s5_lookup;
  logic s5_ip_hit;
  logic s5_smac_hit;
  logic s5_dmac_hit;
  stream_t s5_ip_handle;
  stream_t s5_smac_handle;
  stream_t s5_dmac_handle;

  always_ff @(posedge clk) begin
    if (rst) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_beat <= s4_beat;
    s5_lookup <= s4_lookup;
    s5_ip_hit <= s4_ip_enable && s4_ip_hit;
    s5_smac_hit <= s4_smac_enable && s4_smac_hit;
    s5_dmac_hit <= s4_null_enable && s4_dmac_hit;
    s5_ip_handle <= s4_ip_handle;
    s5_smac_handle <= s4_smac_handle;
    s5_dmac_handle <= s4_dmac_handle;
  end

  // Precedence and receive time
  beat_t s5_result;

  always_comb begin
    s5_result = s5_beat;
    if (!s5_beat.mgmt_valid) begin
      s5_result.frame.rx_ts = tsmap_rsp_valid ? tsmap_rsp_ts : '0;
      if (s5_lookup) begin
        s5_result.frame.sid_valid = s5_ip_hit || s5_smac_hit || s5_dmac_hit;
        if (s5_ip_hit) begin
          s5_result.frame.sid = s5_ip_handle;
        end else if (s5_smac_hit) begin
          s5_result.frame.sid = s5_smac_handle;
        end else if (s5_dmac_hit) begin
          s5_result.frame.sid = s5_dmac_handle;
        end
      end
    end
  end

  // Stages 6 to 8
  logic [Stages:6] tail_valid;
  beat_t tail_beat[Stages:6];

  always_ff @(posedge clk) begin
    if (rst) begin
      tail_valid <= '0;
    end else begin
      tail_valid <= {tail_valid[Stages-1:6], s5_valid};
    end
  end

  always_ff @(posedge clk) begin
    tail_beat[6] <= s5_result;
    for (int s = 7; s <= Stages; s++) begin
      tail_beat[s] <= tail_beat[s-1];
    end
  end

  assign out_valid = tail_valid[Stages];
  assign out_beat  = tail_beat[Stages];

  // Counters
  drop_e s6_drop;
  ctx_t s6_ctx;
  logic s6_sid_valid;
  stream_t s6_sid;

  assign s6_drop = tail_beat[6].frame.drop;
  assign s6_ctx = tail_beat[6].frame.ctx;
  assign s6_sid_valid = tail_beat[6].frame.sid_valid;
  assign s6_sid = tail_beat[6].frame.sid;

  always_ff @(posedge clk) begin
    if (rst) begin
      cnt_valid <= 1'b0;
    end else begin
      cnt_valid <= tail_valid[6] && !tail_beat[6].mgmt_valid &&
          (s6_sid_valid || s6_drop == DROP_INIT);
    end
  end

  always_ff @(posedge clk) begin
    cnt_amount <= 16'd1;
    if (s6_drop == DROP_INIT) begin
      cnt_counter <= CNT_DROP_INIT;
      cnt_index   <= (s6_ctx == ctx_t'(HostCtx)) ? StreamW'(HostDest) : StreamW'(s6_ctx[PortW:1]);
    end else begin
      cnt_counter <= CNT_STREAM_MATCH;
      cnt_index   <= s6_sid;
    end
  end

endmodule
