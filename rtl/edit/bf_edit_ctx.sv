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
    input  eg_meta_t                        in_meta,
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
    output host_rec_t                       out_host_rec,
    output logic                            busy,
    output logic                            report_valid,
    output logic      [ EditCodes-1:0]      report
);

  // Input skid buffer. The realigners pass out_ready and the splice decision
  // to their input ready within the cycle, so in_ready must come from a
  // register here, at the edge of the context.
  typedef struct packed {
    logic sop;
    logic eop;
    logic [63:0] data;
    logic [3:0] nbytes;
    eg_meta_t meta;
    host_rec_t host_rec;
    logic stomp;
  } in_word_t;

  in_word_t in_word;
  // The received PCP is not needed, the remap table gives the new one
  /* verilator lint_off UNUSEDSIGNAL */
  in_word_t word;
  eg_meta_t word_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic word_valid;
  logic word_ready;
  logic word_sop;
  logic word_eop;
  logic [63:0] word_data;
  logic [3:0] word_nbytes;
  host_rec_t word_host_rec;
  logic word_stomp;

  assign in_word = '{
          sop: in_sop,
          eop: in_eop,
          data: in_data,
          nbytes: in_nbytes,
          meta: in_meta,
          host_rec: in_host_rec,
          stomp: in_stomp
      };

  bf_skid #(
      .WIDTH($bits(in_word_t))
  ) u_skid (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_word),
      .out_valid(word_valid),
      .out_ready(word_ready),
      .out_data (word)
  );

  assign word_sop      = word.sop;
  assign word_eop      = word.eop;
  assign word_data     = word.data;
  assign word_nbytes   = word.nbytes;
  assign word_meta     = word.meta;
  assign word_host_rec = word.host_rec;
  assign word_stomp    = word.stomp;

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

  assign tag_in = !PASS_THROUGH && word_meta.vlan_valid;
  assign tag_out = !PASS_THROUGH && !word_meta.untag;
  assign pcp = remap[word_meta.prio];
  assign tci = {pcp, word_meta.yellow, word_meta.vid};

  // l2_len is the offset of the L3 header, so a received R-TAG ends two bytes
  // before it, in front of the final EtherType. An R-TAG placed in front of
  // the end of a received VLAN tag is not stripped.
  assign strip_at = word_meta.l2_len - 6'd8;
  assign strip_ok = word_meta.l2_len >= (tag_in ? 6'd24 : 6'd20);

  always_comb begin
    vlan_splice = SPLICE_NONE;
    if (tag_out && !tag_in) begin
      vlan_splice = SPLICE_INSERT;
    end else if (tag_in && !tag_out) begin
      vlan_splice = SPLICE_REMOVE;
    end

    rtag_splice = SPLICE_NONE;
    rtag_at     = tag_out ? 6'd16 : 6'd12;
    if (!PASS_THROUGH && word_meta.rtag_op == RTAG_INSERT) begin
      rtag_splice = SPLICE_INSERT;
    end else if (!PASS_THROUGH && word_meta.rtag_op == RTAG_STRIP && strip_ok) begin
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
          seq: word_meta.seq,
          frame: '{
              ct: word_meta.ct,
              ts_request: word_meta.ts_request,
              ts_tag: word_meta.ts_tag,
              host_rec: word_host_rec
          }
      };

  // Edit report at sop
  always_ff @(posedge clk) begin
    if (rst) begin
      report_valid <= 1'b0;
    end else begin
      report_valid <= !PASS_THROUGH && word_valid && word_ready && word_sop;
    end
  end

  always_ff @(posedge clk) begin
    report[EditTagInsert]  <= vlan_splice == SPLICE_INSERT;
    report[EditTagStrip]   <= vlan_splice == SPLICE_REMOVE;
    report[EditRtagInsert] <= word_meta.rtag_op == RTAG_INSERT;
    report[EditRtagStrip]  <= word_meta.rtag_op == RTAG_STRIP && strip_ok;
    report[EditTagRewrite] <= tag_in && tag_out;
  end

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
    end else if (word_valid && word_ready) begin
      if (word_sop) begin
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
    rewritten = word_data;
    if (!word_sop && word_seen == 2'd1 && rewrite) begin
      rewritten[55:48] = {rewrite_tci[15:13], rewrite_tci[12] | word_data[52], rewrite_tci[11:8]};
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
      .in_valid    (word_valid),
      .in_ready    (word_ready),
      .in_sop      (word_sop),
      .in_eop      (word_eop),
      .in_data     (rewritten),
      .in_nbytes   (word_nbytes),
      .in_stomp    (word_stomp),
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

  // Frames inside, from the sop taken in to the eop handed on. The scheduler
  // counts a context idle only when no frame is left here either.
  logic [1:0] frames_inside;

  always_ff @(posedge clk) begin
    if (rst) begin
      frames_inside <= '0;
    end else begin
      frames_inside <= frames_inside + 2'(in_valid && in_ready && in_sop) -
          2'(out_valid && out_ready && out_eop);
    end
  end

  assign busy = frames_inside != '0;

endmodule
