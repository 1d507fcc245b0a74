// Buffer stage of the ingress pipeline. In its first cycle a frame beat looks
// for its head among the open frame records of its context. A hit means the
// frame has not ended, and the writer is told that it owes a release. A miss
// means the frame status is final, and it is read. The status RAM registers
// its output, so the second cycle only waits, and the third applies the
// bad-frame and maximum SDU rules to ended frames and builds the descriptor.
module bf_buf_stage
  import bf_pkg::*;
  import bf_buf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic  beat_valid,
    input beat_t beat,

    // Open frame records of every context
    input logic [FrameSlots-1:0] frame_valid[NumCtx],
    input cell_t frame_head[NumCtx][FrameSlots],

    // Frames ending in this cycle
    input logic [NumCtx-1:0] retire_valid,
    input logic [FrameSlotW-1:0] retire_slot[NumCtx],
    input status_t retire_status[NumCtx],

    // Claim of an open frame
    output logic claim_valid,
    output ctx_t claim_ctx,
    output logic [FrameSlotW-1:0] claim_slot,
    output logic claim_sdu_check,
    output len_t claim_max_sdu,
    output stream_t claim_sid,

    // Frame status
    output logic    status_re,
    output cell_t   status_raddr,
    input  status_t status_rdata,

    input logic [NumPorts-1:0] ct_enable,

    output logic  desc_valid,
    output desc_t desc,
    output logic  mgmt_valid,
    output beat_t mgmt_beat,

    output logic sdu_valid,
    output stream_t sdu_sid,
    output logic bad_frame,
    output ctx_t bad_frame_ctx,

    // Result of a frame that had ended before its header record got here
    output logic notice_valid,
    output eof_t notice
);

  logic frame_beat;
  logic [FrameSlots-1:0] hit_slot;
  logic hit;
  logic [FrameSlotW-1:0] hit_index;
  logic ending;
  logic open_now;

  // First cycle registers
  logic one_valid;
  logic one_mgmt;
  beat_t one_beat;
  logic one_open;
  logic one_bypass;
  status_t one_bypass_status;

  // Second cycle registers
  logic two_valid;
  logic two_mgmt;
  beat_t two_beat;
  logic two_open;
  logic two_bypass;
  logic [CellCountW-1:0] two_open_cells;
  // Length and result are all the stage needs from a status word
  /* verilator lint_off UNUSEDSIGNAL */
  status_t two_bypass_status;
  status_t two_status;
  /* verilator lint_on UNUSEDSIGNAL */

  len_t ended_len;
  logic ended_bad;
  logic ended_sdu;
  drop_e two_drop;
  // Fields consumed by earlier stages are not carried into the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t two_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  dest_t two_dest;
  logic [NumDest-1:0] two_ct;
  logic two_len_valid;
  len_t two_len;
  logic [CellCountW-1:0] two_cells;

  // Lookup
  assign frame_beat = beat_valid && !beat.mgmt_valid;
  always_comb begin
    hit_index = '0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      hit_slot[slot] = frame_valid[beat.frame.ctx][slot] &&
          frame_head[beat.frame.ctx][slot] == beat.frame.head;
      if (hit_slot[slot]) begin
        hit_index = FrameSlotW'(slot);
      end
    end
  end
  assign hit = hit_slot != '0;

  // A frame that ends in this very cycle counts as ended. Its status is written
  // at this edge, too late for the RAM read, so it is taken from the writer.
  assign ending = hit && retire_valid[beat.frame.ctx] && retire_slot[beat.frame.ctx] == hit_index;
  assign open_now = hit && !ending;

  assign claim_valid = frame_beat && open_now;
  assign claim_ctx = beat.frame.ctx;
  assign claim_slot = hit_index;
  assign claim_sdu_check = beat.frame.sdu_check && beat.frame.drop == DROP_NONE;
  assign claim_max_sdu = beat.frame.max_sdu;
  assign claim_sid = beat.frame.sid;

  assign status_re = frame_beat && !hit;
  assign status_raddr = beat.frame.head;

  always_ff @(posedge clk) begin
    if (rst) begin
      one_valid <= 1'b0;
      one_mgmt  <= 1'b0;
    end else begin
      one_valid <= frame_beat;
      one_mgmt  <= beat_valid && beat.mgmt_valid;
    end
  end

  always_ff @(posedge clk) begin
    one_beat <= beat;
    one_open <= open_now;
    one_bypass <= ending;
    one_bypass_status <= retire_status[beat.frame.ctx];
  end

  // Status read in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      two_valid <= 1'b0;
      two_mgmt  <= 1'b0;
    end else begin
      two_valid <= one_valid;
      two_mgmt  <= one_mgmt;
    end
  end

  always_ff @(posedge clk) begin
    two_beat <= one_beat;
    two_open <= one_open;
    two_bypass <= one_bypass;
    two_bypass_status <= one_bypass_status;
    two_open_cells <= one_beat.frame.len_valid ? cells_of(one_beat.frame.len) : '0;
  end

  // Rules for ended frames
  assign two_frame = two_beat.frame;
  assign two_status = two_bypass ? two_bypass_status : status_rdata;
  assign ended_len = two_status.len;
  assign ended_bad = !two_open && !two_status.good && two_frame.drop == DROP_NONE;
  assign ended_sdu = !two_open && two_status.good && two_frame.drop == DROP_NONE &&
      two_frame.sdu_check && ended_len > two_frame.max_sdu;

  always_comb begin
    two_drop = two_frame.drop;
    if (ended_bad) begin
      two_drop = DROP_BAD_FRAME;
    end else if (ended_sdu) begin
      two_drop = DROP_SDU;
    end
  end

  // Descriptor
  assign two_len_valid = two_open ? two_frame.len_valid : 1'b1;
  assign two_len = two_open ? two_frame.len : ended_len;
  assign two_cells = two_open ? two_open_cells : cells_of(ended_len);
  assign two_dest = two_drop == DROP_NONE ? two_frame.dest : '0;
  always_comb begin
    two_ct = '0;
    for (int port = 0; port < NumPorts; port++) begin
      two_ct[port] = two_dest[port] && two_open && two_frame.ct_candidate && ct_enable[port];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_valid <= 1'b0;
      mgmt_valid <= 1'b0;
      sdu_valid <= 1'b0;
      bad_frame <= 1'b0;
      notice_valid <= 1'b0;
    end else begin
      desc_valid <= two_valid;
      mgmt_valid <= two_mgmt;
      sdu_valid <= two_valid && ended_sdu;
      bad_frame <= two_valid && ended_bad;
      notice_valid <= two_valid && !two_open && !two_frame.at_eof;
    end
  end

  always_ff @(posedge clk) begin
    sdu_sid <= two_frame.sid;
    bad_frame_ctx <= two_frame.ctx;
    notice.ctx <= two_frame.ctx;
    notice.head <= two_frame.head;
    notice.good <= two_status.good;
    notice.len <= ended_len;
    notice.cells <= cells_of(ended_len);
  end

  always_ff @(posedge clk) begin
    mgmt_beat <= two_beat;
    desc.head <= two_frame.head;
    desc.ctx <= two_frame.ctx;
    desc.len_valid <= two_len_valid;
    desc.len <= two_len;
    desc.cells <= two_cells;
    desc.writer_ref <= two_open;
    desc.dest <= two_dest;
    desc.ct <= two_ct;
    desc.tclass <= two_frame.tclass;
    desc.prio <= two_frame.prio;
    desc.vid <= two_frame.vid;
    desc.untag <= two_frame.untag;
    desc.vlan_valid <= two_frame.vlan_valid;
    desc.pcp <= two_frame.pcp;
    desc.yellow <= two_frame.yellow;
    desc.l2_len <= two_frame.l2_len;
    desc.rtag_op <= two_frame.rtag_op;
    desc.seq <= two_frame.seq;
    desc.elig <= two_frame.elig;
    desc.ts_request <= two_frame.host.ts_request;
    desc.ts_tag <= two_frame.host.ts_tag;
    desc.rx_ts <= two_frame.rx_ts;
    desc.sid_valid <= two_frame.sid_valid;
    desc.sid <= two_frame.sid;
    desc.reason <= two_drop;
  end

endmodule
