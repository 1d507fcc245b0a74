// Header edit of one egress context. Every edit is a splice near the front
// of the frame, so two realigners in a row do the work: the first inserts or
// removes the VLAN tag at byte 12, the second inserts or removes the R-TAG
// behind the tag as sent and pads short frames. A kept tag has its PCP, DEI
// and VID rewritten in place on the way into the first realigner.
module bf_edit_ctx
  import bf_pkg::*;
  import bf_edit_pkg::*;
#(
    parameter bit PASS_THROUGH = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst,
    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic                            in_sop,
    input  logic                            in_eop,
    input  logic      [          63:0]      in_data,
    input  logic      [           3:0]      in_nbytes,
    // The received PCP is not needed, the remap table gives the new one
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_meta_t                        in_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  host_rec_t                       in_host_rec,
    input  logic                            in_stomp,
    input  logic      [NumClasses-1:0][2:0] remap,
    input  logic      [          15:0]      rtag_ethertype,
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic                            out_sop,
    output logic                            out_eop,
    output logic      [          63:0]      out_data,
    output logic      [           3:0]      out_nbytes,
    output logic                            out_stomp,
    output logic                            out_ct,
    output logic                            out_ts_request,
    output logic      [          15:0]      out_ts_tag,
    output host_rec_t                       out_host_rec
);

  localparam int VlanBytes = 4;
  localparam int RtagBytes = 6;
  localparam logic [5:0] VlanAt = 6'd12;

  typedef struct packed {
    logic ct;
    logic ts_request;
    logic [15:0] ts_tag;
    host_rec_t host_rec;
  } frame_side_t;

  typedef struct packed {
    edit_splice_e rtag_splice;
    logic [5:0] rtag_at;
    seq_t seq;
    frame_side_t frame;
  } vlan_side_t;

  // Edit plan of the sop word
  logic tag_in;
  logic tag_out;
  logic [2:0] pcp;
  logic [15:0] tci;
  edit_splice_e vlan_splice;
  edit_splice_e rtag_splice;
  logic [5:0] strip_at;
  logic [5:0] rtag_at;
  logic strip_ok;
  vlan_side_t vlan_side;

  assign tag_in = !PASS_THROUGH && in_meta.vlan_valid;
  assign tag_out = !PASS_THROUGH && !in_meta.untag;
  assign pcp = remap[in_meta.prio];
  assign tci = {pcp, in_meta.yellow, in_meta.vid};

  // l2_len is the offset of the L3 header, so a received R-TAG ends two bytes
  // before it, in front of the final EtherType. An R-TAG placed in front of
  // the end of a received VLAN tag is not stripped.
  assign strip_at = in_meta.l2_len - 6'd8;
  assign strip_ok = in_meta.l2_len >= (tag_in ? 6'd24 : 6'd20);

  always_comb begin
    vlan_splice = SPLICE_NONE;
    if (tag_out && !tag_in) begin
      vlan_splice = SPLICE_INSERT;
    end else if (tag_in && !tag_out) begin
      vlan_splice = SPLICE_REMOVE;
    end

    rtag_splice = SPLICE_NONE;
    rtag_at     = tag_out ? 6'd16 : 6'd12;
    if (!PASS_THROUGH && in_meta.rtag_op == RTAG_INSERT) begin
      rtag_splice = SPLICE_INSERT;
    end else if (!PASS_THROUGH && in_meta.rtag_op == RTAG_STRIP && strip_ok) begin
      rtag_splice = SPLICE_REMOVE;
      case (vlan_splice)
        SPLICE_INSERT: rtag_at = strip_at + 6'd4;
        SPLICE_REMOVE: rtag_at = strip_at - 6'd4;
        default:       rtag_at = strip_at;
      endcase
    end
  end

  assign vlan_side = '{
          rtag_splice: rtag_splice,
          rtag_at: rtag_at,
          seq: in_meta.seq,
          frame: '{
              ct: in_meta.ct,
              ts_request: in_meta.ts_request,
              ts_tag: in_meta.ts_tag,
              host_rec: in_host_rec
          }
      };

  // Kept tag rewritten in place
  logic [1:0] word_seen;
  logic rewrite;
  logic [15:0] rewrite_tci;
  logic [63:0] rewritten;

  always_ff @(posedge clk) begin
    if (rst) begin
      word_seen   <= '0;
      rewrite     <= 1'b0;
      rewrite_tci <= '0;
    end else if (in_valid && in_ready) begin
      if (in_sop) begin
        word_seen   <= 2'd1;
        rewrite     <= tag_in && tag_out;
        rewrite_tci <= tci;
      end else if (word_seen != 2'd2) begin
        word_seen <= word_seen + 1'b1;
      end
    end
  end

  // Bytes 14 and 15 are lanes 6 and 7 of the second word. The received DEI
  // stays set, and a yellow frame sets it.
  always_comb begin
    rewritten = in_data;
    if (!in_sop && word_seen == 2'd1 && rewrite) begin
      rewritten[55:48] = {rewrite_tci[15:13], rewrite_tci[12] | in_data[52], rewrite_tci[11:8]};
      rewritten[63:56] = rewrite_tci[7:0];
    end
  end

  // VLAN tag
  logic mid_valid;
  logic mid_ready;
  logic mid_sop;
  logic mid_eop;
  logic [63:0] mid_data;
  logic [3:0] mid_nbytes;
  logic mid_stomp;
  vlan_side_t mid_side;

  bf_edit_align #(
      .INSERT_BYTES(VlanBytes),
      .REMOVE_BYTES(VlanBytes),
      .SIDE_W      ($bits(vlan_side_t)),
      .PAD         (1'b0)
  ) u_vlan (
      .clk         (clk),
      .rst         (rst),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_sop      (in_sop),
      .in_eop      (in_eop),
      .in_data     (rewritten),
      .in_nbytes   (in_nbytes),
      .in_stomp    (in_stomp),
      .in_splice   (vlan_splice),
      .in_splice_at(VlanAt),
      .in_insert   ({tci[7:0], tci[15:8], 8'h00, 8'h81}),
      .in_side     (vlan_side),
      .out_valid   (mid_valid),
      .out_ready   (mid_ready),
      .out_sop     (mid_sop),
      .out_eop     (mid_eop),
      .out_data    (mid_data),
      .out_nbytes  (mid_nbytes),
      .out_stomp   (mid_stomp),
      .out_side    (mid_side)
  );

  // R-TAG and padding
  frame_side_t out_side;

  bf_edit_align #(
      .INSERT_BYTES(RtagBytes),
      .REMOVE_BYTES(RtagBytes),
      .SIDE_W      ($bits(frame_side_t)),
      .PAD         (!PASS_THROUGH)
  ) u_rtag (
      .clk(clk),
      .rst(rst),
      .in_valid(mid_valid),
      .in_ready(mid_ready),
      .in_sop(mid_sop),
      .in_eop(mid_eop),
      .in_data(mid_data),
      .in_nbytes(mid_nbytes),
      .in_stomp(mid_stomp),
      .in_splice(mid_side.rtag_splice),
      .in_splice_at(mid_side.rtag_at),
      .in_insert({
        mid_side.seq[7:0],
        mid_side.seq[15:8],
        8'h00,
        8'h00,
        rtag_ethertype[7:0],
        rtag_ethertype[15:8]
      }),
      .in_side(mid_side.frame),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_sop(out_sop),
      .out_eop(out_eop),
      .out_data(out_data),
      .out_nbytes(out_nbytes),
      .out_stomp(out_stomp),
      .out_side(out_side)
  );

  assign out_ct         = out_side.ct;
  assign out_ts_request = out_side.ts_request;
  assign out_ts_tag     = out_side.ts_tag;
  assign out_host_rec   = out_side.host_rec;

endmodule
