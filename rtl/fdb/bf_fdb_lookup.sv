// Lookup and table access pipeline of bf_fdb, stages 0 to 6. A frame beat
// reads its VLAN and static stream entries, then the MAC bucket of its
// destination and of its source in two adjacent cycles, and leaves six cycles
// later with its destination set, priority and learn decision. Management
// beats read and write the tables in the same stages, and learn, aging and
// table commands rewrite a whole bucket two cycles after reading it.
module bf_fdb_lookup
  import bf_pkg::*;
  import bf_fdb_pkg::*;
#(
    parameter int MAC_BUCKETS = MacBuckets,
    parameter int VLANS = VlansMax,
    parameter int STREAMS = StreamsMax
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    in_valid,
    input  beat_t                   in_beat,
    input  vid_t                    host_pvid,
    input  port_cfg_t               port_cfg         [NumPorts],
    output logic                    out_valid,
    output beat_t                   out_beat,
    output logic      [        3:0] out_ingress_index,
    output logic                    learned,
    output logic                    moved,
    output logic      [        2:0] aged,
    output logic                    event_valid,
    output logic      [        5:0] event_counter,
    output logic      [StreamW-1:0] event_index,
    output logic                    init_busy
);

  localparam int BucketW = $clog2(MAC_BUCKETS);
  localparam int VlanW = $clog2(VLANS);
  localparam int StaticW = $clog2(STREAMS);
  localparam int SweepW = $clog2(VlansMax) + 1;
  localparam int BucketBits = $bits(mac_bucket_t);
  localparam int WayW = $clog2(MacWays);

  // Initialization sweep over the deepest table
  localparam int SweepDepth = (VLANS > MAC_BUCKETS ? VLANS : MAC_BUCKETS) >
      (STREAMS > McastSets ? STREAMS : McastSets) ?
      (VLANS > MAC_BUCKETS ? VLANS : MAC_BUCKETS) : (STREAMS > McastSets ? STREAMS : McastSets);

  logic [SweepW-1:0] sweep_index;
  logic sweep_vlan;
  logic sweep_mac;
  logic sweep_static;
  logic sweep_mcast;

  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_index <= '0;
      init_busy   <= 1'b1;
    end else if (init_busy) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == SweepW'(SweepDepth - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  assign sweep_vlan = init_busy && sweep_index < SweepW'(VLANS);
  assign sweep_mac = init_busy && sweep_index < SweepW'(MAC_BUCKETS);
  assign sweep_static = init_busy && sweep_index < SweepW'(STREAMS);
  assign sweep_mcast = init_busy && sweep_index < SweepW'(McastSets);

  // Stage 0, beat at the input
  logic  f0_valid;
  beat_t f0_beat;
  // Each stage reads only some fields of the wide beat, command, entry and
  // hash words
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_t f0_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  f0_host;
  port_t f0_port;
  vid_t  f0_vid;
  logic  f0_own;
  logic  f0_ok;
  logic  f0_vlan_write;
  logic  f0_static_write;

  assign f0_valid = in_valid;
  assign f0_beat  = in_beat;
  assign f0_cmd   = f0_beat.mgmt;

  always_comb begin
    f0_host = f0_beat.frame.ctx == ctx_t'(HostCtx);
    f0_port = f0_beat.frame.ctx[PortW:1];
    if (f0_beat.frame.vlan_valid && f0_beat.frame.vid != '0) begin
      f0_vid = f0_beat.frame.vid;
    end else if (f0_host) begin
      f0_vid = host_pvid;
    end else begin
      f0_vid = port_cfg[f0_port].pvid;
    end

    f0_own = 1'b1;
    f0_ok  = 1'b0;
    unique case (f0_cmd.table_id)
      TBL_VLAN: begin
        f0_ok = {1'b0, f0_cmd.index} < 17'(VLANS) &&
            (f0_cmd.op == MGMT_READ || f0_cmd.op == MGMT_WRITE);
      end
      TBL_STATIC: begin
        f0_ok = {1'b0, f0_cmd.index} < 17'(STREAMS) &&
            (f0_cmd.op == MGMT_READ || f0_cmd.op == MGMT_WRITE);
      end
      TBL_MCAST: begin
        f0_ok = {1'b0, f0_cmd.index} < 17'(McastSets) &&
            (f0_cmd.op == MGMT_READ || f0_cmd.op == MGMT_WRITE);
      end
      TBL_MAC: begin
        f0_ok = {1'b0, f0_cmd.index[MgmtIndexW-1:WayW]} < 15'(MAC_BUCKETS) &&
            (f0_cmd.op == MGMT_READ || f0_cmd.op == MGMT_WRITE);
      end
      TBL_LEARN: f0_ok = f0_cmd.op == MGMT_LEARN;
      TBL_AGE: begin
        f0_ok = {1'b0, f0_cmd.index} < 17'(MAC_BUCKETS) && f0_cmd.op == MGMT_SCAN;
      end
      default:   f0_own = 1'b0;
    endcase
    f0_own = f0_own && f0_valid && f0_beat.mgmt_valid;
    f0_ok = f0_ok && f0_own && !init_busy;
    f0_vlan_write = f0_ok && f0_cmd.table_id == TBL_VLAN && f0_cmd.op == MGMT_WRITE;
    f0_static_write = f0_ok && f0_cmd.table_id == TBL_STATIC && f0_cmd.op == MGMT_WRITE;
  end

  // VLAN and static stream tables
  vlan_entry_t   vlan_rdata;
  static_entry_t static_rdata;

  bf_ram_1r1w #(
      .DEPTH(VLANS),
      .WIDTH($bits(vlan_entry_t))
  ) u_vlan (
      .clk  (clk),
      .we   (sweep_vlan || f0_vlan_write),
      .waddr(init_busy ? VlanW'(sweep_index) : VlanW'(f0_cmd.index)),
      .wdata(init_busy ? '0 : data_to_vlan(f0_cmd.data)),
      .re   (f0_valid),
      .raddr(f0_beat.mgmt_valid ? VlanW'(f0_cmd.index) : VlanW'(f0_vid)),
      .rdata(vlan_rdata)
  );

  bf_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH($bits(static_entry_t))
  ) u_static (
      .clk  (clk),
      .we   (sweep_static || f0_static_write),
      .waddr(init_busy ? StaticW'(sweep_index) : StaticW'(f0_cmd.index)),
      .wdata(init_busy ? '0 : static_entry_t'({f0_cmd.data[15:14], 4'h0, f0_cmd.data[9:0]})),
      .re   (f0_valid),
      .raddr(f0_beat.mgmt_valid ? StaticW'(f0_cmd.index) : StaticW'(f0_beat.frame.sid)),
      .rdata(static_rdata)
  );

  // Stage 1
  logic  f1_valid;
  beat_t f1_beat;
  vid_t  f1_vid;
  logic  f1_ok;
  logic  f1_init;
  logic  f1_host;
  port_t f1_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= f0_valid;
    end
  end

  always_ff @(posedge clk) begin
    f1_beat <= f0_beat;
    if (f0_own) begin
      f1_beat.mgmt.done  <= f0_ok;
      f1_beat.mgmt.error <= !f0_ok;
    end
    f1_vid  <= f0_vid;
    f1_ok   <= f0_ok;
    f1_init <= init_busy;
    f1_host <= f0_host;
    f1_port <= f0_port;
  end

  // Ingress check and bucket hashes
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t f1_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_t f1_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  dest_t f1_ingress;
  logic f1_fresh;
  logic f1_direct;
  logic f1_vlan_pass;
  /* verilator lint_off UNUSEDSIGNAL */
  learn_req_t f1_learn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FidW-1:0] f1_key_fid;
  mac_addr_t f1_key_mac;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] f1_hash_dst;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] f1_hash_src;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BucketW-1:0] f1_bucket_dst;
  beat_t f1_next;

  always_comb begin
    f1_frame = f1_beat.frame;
    f1_cmd = f1_beat.mgmt;
    f1_ingress = f1_host ? dest_t'(1 << HostDest) : dest_t'(1 << f1_port);
    f1_fresh = !f1_beat.mgmt_valid && f1_frame.drop == DROP_NONE;
    f1_direct = f1_host && f1_frame.host.direct;
    f1_vlan_pass = vlan_rdata.valid && (vlan_rdata.member & f1_ingress) != '0;
    f1_learn = data_to_learn(f1_cmd.data);

    f1_key_fid = f1_beat.mgmt_valid ? f1_learn.fid : vlan_rdata.fid;
    f1_key_mac = f1_beat.mgmt_valid ? f1_learn.mac : f1_frame.dmac;
    f1_hash_dst = bucket_crc(f1_key_fid, f1_key_mac);
    f1_hash_src = bucket_crc(vlan_rdata.fid, f1_frame.smac);
    if (f1_beat.mgmt_valid && f1_cmd.table_id == TBL_MAC) begin
      f1_bucket_dst = BucketW'(f1_cmd.index >> WayW);
    end else if (f1_beat.mgmt_valid && f1_cmd.table_id == TBL_AGE) begin
      f1_bucket_dst = BucketW'(f1_cmd.index);
    end else begin
      f1_bucket_dst = f1_hash_dst[BucketW-1:0];
    end

    f1_next = f1_beat;
    if (f1_ok && f1_cmd.op == MGMT_READ && f1_cmd.table_id == TBL_VLAN) begin
      f1_next.mgmt.data = vlan_to_data(vlan_rdata);
    end
    if (f1_ok && f1_cmd.op == MGMT_READ && f1_cmd.table_id == TBL_STATIC) begin
      f1_next.mgmt.data = MgmtDataW'(static_rdata);
    end
  end

  // Stage 2
  logic f2_valid;
  beat_t f2_beat;
  vid_t f2_vid;
  logic f2_ok;
  logic f2_init;
  logic f2_host;
  dest_t f2_ingress;
  logic f2_fresh;
  logic f2_direct;
  logic f2_vlan_pass;
  vlan_entry_t f2_vlan;
  static_entry_t f2_static;
  logic [BucketW-1:0] f2_bucket_dst;
  logic [BucketW-1:0] f2_bucket_src;
  logic f2_mac_access;

  always_ff @(posedge clk) begin
    if (rst) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  always_ff @(posedge clk) begin
    f2_beat <= f1_next;
    f2_vid <= f1_vid;
    f2_ok <= f1_ok;
    f2_init <= f1_init;
    f2_host <= f1_host;
    f2_ingress <= f1_ingress;
    f2_fresh <= f1_fresh;
    f2_direct <= f1_direct;
    f2_vlan_pass <= f1_vlan_pass;
    f2_vlan <= vlan_rdata;
    f2_static <= static_rdata;
    f2_bucket_dst <= f1_bucket_dst;
    f2_bucket_src <= f1_hash_src[BucketW-1:0];
    f2_mac_access <= f1_beat.mgmt_valid ? f1_ok && (f1_cmd.table_id == TBL_MAC ||
        f1_cmd.table_id == TBL_LEARN || f1_cmd.table_id == TBL_AGE) :
        f1_fresh && !f1_direct && !f1_init;
  end

  // MAC bucket RAM, destination or command read now, source read next cycle
  logic f3_valid;
  logic f3_frame_lookup;
  logic [BucketW-1:0] f3_bucket_src;
  logic mac_re;
  logic [BucketW-1:0] mac_raddr;
  logic mac_we;
  logic [BucketW-1:0] mac_waddr;
  mac_bucket_t mac_wdata;
  mac_bucket_t mac_rdata;
  logic f4_we;
  logic [BucketW-1:0] f4_waddr;
  mac_bucket_t f4_wdata;
  logic bypass_valid;
  mac_bucket_t bypass_data;
  mac_bucket_t bucket_read;

  always_comb begin
    mac_re = (f2_valid && f2_mac_access) || (f3_valid && f3_frame_lookup);
    mac_raddr = f3_valid ? f3_bucket_src : f2_bucket_dst;
    mac_we = sweep_mac || f4_we;
    mac_waddr = init_busy ? BucketW'(sweep_index) : f4_waddr;
    mac_wdata = init_busy ? '0 : f4_wdata;
  end

  bf_ram_1r1w #(
      .DEPTH(MAC_BUCKETS),
      .WIDTH(BucketBits)
  ) u_mac (
      .clk  (clk),
      .we   (mac_we),
      .waddr(mac_waddr),
      .wdata(mac_wdata),
      .re   (mac_re),
      .raddr(mac_raddr),
      .rdata(mac_rdata)
  );

  // The RAM returns the old word when a bucket is read in the cycle it is
  // written, which happens when a lookup follows a learn at the minimum beat
  // spacing, so we return the written word instead.
  always_ff @(posedge clk) begin
    if (rst) begin
      bypass_valid <= 1'b0;
    end else begin
      bypass_valid <= mac_we && mac_re && mac_waddr == mac_raddr;
    end
  end

  always_ff @(posedge clk) begin
    bypass_data <= mac_wdata;
  end

  assign bucket_read = bypass_valid ? bypass_data : mac_rdata;

  // Stage 3
  beat_t f3_beat;
  vid_t f3_vid;
  logic f3_ok;
  logic f3_init;
  logic f3_host;
  dest_t f3_ingress;
  logic f3_fresh;
  logic f3_direct;
  logic f3_vlan_pass;
  vlan_entry_t f3_vlan;
  static_entry_t f3_static;
  logic [BucketW-1:0] f3_bucket_dst;

  always_ff @(posedge clk) begin
    if (rst) begin
      f3_valid <= 1'b0;
    end else begin
      f3_valid <= f2_valid;
    end
  end

  always_ff @(posedge clk) begin
    f3_beat <= f2_beat;
    f3_vid <= f2_vid;
    f3_ok <= f2_ok;
    f3_init <= f2_init;
    f3_host <= f2_host;
    f3_ingress <= f2_ingress;
    f3_fresh <= f2_fresh;
    f3_direct <= f2_direct;
    f3_vlan_pass <= f2_vlan_pass;
    f3_vlan <= f2_vlan;
    f3_static <= f2_static;
    f3_bucket_dst <= f2_bucket_dst;
    f3_bucket_src <= f2_bucket_src;
    f3_frame_lookup <= !f2_beat.mgmt_valid && f2_mac_access;
  end

  // Destination match
  logic f3_dst_hit;
  mac_entry_t f3_dst_entry;

  always_comb begin
    f3_dst_hit   = 1'b0;
    f3_dst_entry = '0;
    for (int w = MacWays - 1; w >= 0; w--) begin
      if (bucket_read[w].valid && bucket_read[w].fid == f3_vlan.fid &&
          bucket_read[w].mac == f3_beat.frame.dmac) begin
        f3_dst_hit   = 1'b1;
        f3_dst_entry = bucket_read[w];
      end
    end
  end

  // Bucket rewrite of learn, aging and table commands
  mac_bucket_t f3_bucket_new;
  logic f3_write;
  logic f3_read;
  logic [MgmtDataW-1:0] f3_read_data;
  logic f3_learned;
  logic f3_moved;
  logic f3_full;
  logic [2:0] f3_aged;
  beat_t f3_next;

  bf_fdb_bucket u_bucket (
      .enable    (f3_valid && f3_beat.mgmt_valid && f3_ok),
      .cmd       (f3_beat.mgmt),
      .bucket    (bucket_read),
      .bucket_new(f3_bucket_new),
      .write     (f3_write),
      .read      (f3_read),
      .read_data (f3_read_data),
      .learned   (f3_learned),
      .moved     (f3_moved),
      .full      (f3_full),
      .aged      (f3_aged)
  );

  always_comb begin
    f3_next = f3_beat;
    if (f3_read) begin
      f3_next.mgmt.data = f3_read_data;
    end
  end

  // Stage 4
  logic f4_valid;
  beat_t f4_beat;
  vid_t f4_vid;
  logic f4_ok;
  logic f4_init;
  logic f4_host;
  dest_t f4_ingress;
  logic f4_fresh;
  logic f4_direct;
  logic f4_vlan_pass;
  vlan_entry_t f4_vlan;
  static_entry_t f4_static;
  logic f4_dst_hit;
  mac_entry_t f4_dst_entry;
  logic f4_learned;
  logic f4_moved;
  logic f4_full;
  logic [2:0] f4_aged;

  always_ff @(posedge clk) begin
    if (rst) begin
      f4_valid <= 1'b0;
      f4_we <= 1'b0;
    end else begin
      f4_valid <= f3_valid;
      f4_we <= f3_write;
    end
  end

  always_ff @(posedge clk) begin
    f4_beat <= f3_next;
    f4_vid <= f3_vid;
    f4_ok <= f3_ok;
    f4_init <= f3_init;
    f4_host <= f3_host;
    f4_ingress <= f3_ingress;
    f4_fresh <= f3_fresh;
    f4_direct <= f3_direct;
    f4_vlan_pass <= f3_vlan_pass;
    f4_vlan <= f3_vlan;
    f4_static <= f3_static;
    f4_dst_hit <= f3_frame_lookup && f3_dst_hit;
    f4_dst_entry <= f3_dst_entry;
    f4_waddr <= f3_bucket_dst;
    f4_wdata <= f3_bucket_new;
    f4_learned <= f3_learned;
    f4_moved <= f3_moved;
    f4_full <= f3_full;
    f4_aged <= f3_aged;
  end

  // Source match
  logic f4_src_hit;
  mac_entry_t f4_src_entry;

  always_comb begin
    f4_src_hit   = 1'b0;
    f4_src_entry = '0;
    for (int w = MacWays - 1; w >= 0; w--) begin
      if (bucket_read[w].valid && bucket_read[w].fid == f4_vlan.fid &&
          bucket_read[w].mac == f4_beat.frame.smac) begin
        f4_src_hit   = 1'b1;
        f4_src_entry = bucket_read[w];
      end
    end
  end

  // Multicast sets
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_t f4_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic f4_static_valid;
  logic f4_mcast_write;
  logic [McastW-1:0] f4_mcast_index;
  dest_t mcast_rdata;

  always_comb begin
    f4_cmd = f4_beat.mgmt;
    f4_static_valid = f4_beat.frame.sid_valid && f4_static.valid;
    if (f4_beat.mgmt_valid) begin
      f4_mcast_index = McastW'(f4_cmd.index);
    end else if (f4_static_valid) begin
      f4_mcast_index = f4_static.value;
    end else begin
      f4_mcast_index = f4_dst_entry.dest;
    end
    f4_mcast_write = f4_valid && f4_beat.mgmt_valid && f4_ok && f4_cmd.table_id == TBL_MCAST &&
        f4_cmd.op == MGMT_WRITE;
  end

  bf_ram_1r1w #(
      .DEPTH(McastSets),
      .WIDTH(NumDest)
  ) u_mcast (
      .clk  (clk),
      .we   (sweep_mcast || f4_mcast_write),
      .waddr(init_busy ? McastW'(sweep_index) : McastW'(f4_cmd.index)),
      .wdata(init_busy ? '0 : f4_cmd.data[NumDest-1:0]),
      .re   (f4_valid),
      .raddr(f4_mcast_index),
      .rdata(mcast_rdata)
  );

  // Stage 5
  logic f5_valid;
  beat_t f5_beat;
  vid_t f5_vid;
  logic f5_ok;
  logic f5_init;
  logic f5_host;
  dest_t f5_ingress;
  logic f5_fresh;
  logic f5_direct;
  logic f5_vlan_pass;
  vlan_entry_t f5_vlan;
  static_entry_t f5_static;
  logic f5_static_valid;
  logic f5_dst_hit;
  mac_entry_t f5_dst_entry;
  logic f5_src_hit;
  mac_entry_t f5_src_entry;
  logic f5_full;

  always_ff @(posedge clk) begin
    if (rst) begin
      f5_valid <= 1'b0;
    end else begin
      f5_valid <= f4_valid;
    end
  end

  always_ff @(posedge clk) begin
    f5_beat <= f4_beat;
    f5_vid <= f4_vid;
    f5_ok <= f4_ok;
    f5_init <= f4_init;
    f5_host <= f4_host;
    f5_ingress <= f4_ingress;
    f5_fresh <= f4_fresh;
    f5_direct <= f4_direct;
    f5_vlan_pass <= f4_vlan_pass;
    f5_vlan <= f4_vlan;
    f5_static <= f4_static;
    f5_static_valid <= f4_static_valid;
    f5_dst_hit <= f4_dst_hit;
    f5_dst_entry <= f4_dst_entry;
    f5_src_hit <= f4_src_hit;
    f5_src_entry <= f4_src_entry;
    f5_full <= f4_full;
  end

  // Destination set, drops and learn decision
  beat_t f5_next;
  logic f5_event;
  logic [5:0] f5_event_counter;
  logic [StreamW-1:0] f5_event_index;
  logic [3:0] f5_ingress_index;

  bf_fdb_decide u_decide (
      .beat         (f5_beat),
      .ok           (f5_ok),
      .fresh        (f5_fresh),
      .init         (f5_init),
      .direct       (f5_direct),
      .host         (f5_host),
      .ingress      (f5_ingress),
      .vid          (f5_vid),
      .default_pcp  (port_cfg[f5_beat.frame.ctx[PortW:1]].default_pcp),
      .vlan_pass    (f5_vlan_pass),
      .vlan         (f5_vlan),
      .static_entry (f5_static),
      .static_valid (f5_static_valid),
      .dst_hit      (f5_dst_hit),
      .dst_entry    (f5_dst_entry),
      .src_entry    (f5_src_entry),
      .src_hit      (f5_src_hit),
      .full         (f5_full),
      .mcast_set    (mcast_rdata),
      .next         (f5_next),
      .ingress_index(f5_ingress_index),
      .event_valid  (f5_event),
      .event_counter(f5_event_counter),
      .event_index  (f5_event_index)
  );

  // Stage 6, the output
  logic f6_valid;
  beat_t f6_beat;
  logic [3:0] f6_ingress_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      f6_valid <= 1'b0;
    end else begin
      f6_valid <= f5_valid;
    end
  end

  always_ff @(posedge clk) begin
    f6_beat <= f5_next;
    f6_ingress_index <= f5_ingress_index;
  end

  assign out_valid = f6_valid;
  assign out_beat = f6_beat;
  assign out_ingress_index = f6_ingress_index;

  // Statistics and counter events
  assign learned = f4_valid && f4_learned;
  assign moved = f4_valid && f4_moved;
  assign aged = f4_valid ? f4_aged : 3'd0;
  assign event_valid = f5_valid && f5_event;
  assign event_counter = f5_event_counter;
  assign event_index = f5_event_index;

endmodule
