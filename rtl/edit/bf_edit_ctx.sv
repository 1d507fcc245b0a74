// Header edit of one egress context. Each input word is turned into a chunk
// of up to 18 bytes (tag bytes dropped, VLAN tag and R-TAG bytes inserted,
// PCP rewritten) and registered. The next stage appends the chunk to a byte
// buffer, which emits one eight-byte word per cycle. Frames shorter than the
// minimum after the edit are padded with zeros when the buffer drains.
module bf_edit_ctx
  import bf_pkg::*;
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

  localparam int BufBytes = 32;
  localparam int ChunkBytes = 18;
  localparam int CountW = $clog2(BufBytes + 1);
  localparam int ChunkW = $clog2(ChunkBytes + 1);
  localparam int WordIndexW = 3;
  localparam int PadBytes = MinFrameLen - 4;
  localparam logic [WordIndexW-1:0] LastEditWord = WordIndexW'(7);
  localparam logic [CountW-1:0] AcceptLimit = CountW'(BufBytes - ChunkBytes);

  // Frame state
  logic [BufBytes-1:0][7:0] buffer;
  logic [CountW-1:0] count;
  logic [WordIndexW-1:0] word_index;
  logic draining;
  logic stomp_held;
  logic sop_pending;
  logic [LenW-1:0] emitted;

  // Chunk register
  logic chunk_valid;
  logic [ChunkBytes-1:0][7:0] chunk_bytes;
  logic [ChunkW-1:0] chunk_count;
  logic chunk_sop;
  logic chunk_eop;
  logic chunk_stomp;
  logic chunk_ct;
  logic chunk_ts_request;
  logic [15:0] chunk_ts_tag;
  host_rec_t chunk_host_rec;

  // Edit plan, fixed at sop
  logic tag_in;
  logic tag_out;
  logic rtag_insert;
  logic rtag_strip;
  logic [5:0] strip_at;
  logic [2:0] pcp;
  logic yellow;
  vid_t vid;
  logic [15:0] seq;
  logic ct_held;
  logic ts_request_held;
  logic [15:0] ts_tag_held;
  host_rec_t host_rec_held;
  logic accept;
  logic take;

  // Plan of the word in hand, from the sop word or the registers
  logic plan_tag_in;
  logic plan_tag_out;
  logic plan_insert;
  logic plan_strip;
  logic [5:0] plan_strip_at;
  logic [2:0] plan_pcp;
  logic plan_yellow;
  vid_t plan_vid;
  logic [15:0] plan_seq;

  // l2_len is the offset of the L3 header, so a received R-TAG ends two bytes
  // before it, in front of the final EtherType.
  always_comb begin
    if (in_sop) begin
      plan_tag_in   = !PASS_THROUGH && in_meta.vlan_valid;
      plan_tag_out  = !PASS_THROUGH && !in_meta.untag;
      plan_insert   = !PASS_THROUGH && (in_meta.rtag_op == RTAG_INSERT);
      plan_strip    = !PASS_THROUGH && (in_meta.rtag_op == RTAG_STRIP) && (in_meta.l2_len >= 6'd20);
      plan_strip_at = in_meta.l2_len - 6'd8;
      plan_pcp      = remap[in_meta.prio];
      plan_yellow   = !PASS_THROUGH && in_meta.yellow;
      plan_vid      = in_meta.vid;
      plan_seq      = in_meta.seq;
    end else begin
      plan_tag_in   = tag_in;
      plan_tag_out  = tag_out;
      plan_insert   = rtag_insert;
      plan_strip    = rtag_strip;
      plan_strip_at = strip_at;
      plan_pcp      = pcp;
      plan_yellow   = yellow;
      plan_vid      = vid;
      plan_seq      = seq;
    end
    if (PASS_THROUGH) begin
      plan_tag_out = plan_tag_in;
    end
  end

  // Chunk of the input word
  // Each kept byte and each inserted byte gets its slot in the chunk from a
  // count of the kept bytes ahead of it, and every slot then selects its one
  // source. A running chunk length through the bytes would chain eighteen
  // adders and muxes.
  logic [ChunkBytes-1:0][7:0] chunk;
  logic [ChunkW-1:0] chunk_len;

  always_comb begin
    logic [9:0][7:0] insert_bytes;
    logic [3:0] insert_len;
    logic [5:0] insert_at;
    logic [WordIndexW-1:0] index;
    logic editing;
    logic [7:0] keep;
    logic [7:0] insert_here;
    logic [7:0][7:0] value;
    logic [7:0][3:0] kept_before;
    logic [7:0][ChunkW-1:0] slot;
    logic [3:0] kept_total;
    logic [3:0] insert_base;
    logic inserted;

    insert_bytes = '0;
    insert_len   = '0;
    if (plan_tag_out && !plan_tag_in) begin
      insert_bytes[0] = 8'h81;
      insert_bytes[1] = 8'h00;
      insert_bytes[2] = {plan_pcp, plan_yellow, plan_vid[11:8]};
      insert_bytes[3] = plan_vid[7:0];
      insert_len      = 4'd4;
    end
    if (plan_insert) begin
      insert_bytes[insert_len+0] = rtag_ethertype[15:8];
      insert_bytes[insert_len+1] = rtag_ethertype[7:0];
      insert_bytes[insert_len+2] = 8'h00;
      insert_bytes[insert_len+3] = 8'h00;
      insert_bytes[insert_len+4] = plan_seq[15:8];
      insert_bytes[insert_len+5] = plan_seq[7:0];
      insert_len                 = insert_len + 4'd6;
    end
    insert_at = plan_tag_in ? 6'd16 : 6'd12;
    index     = in_sop ? '0 : word_index;
    // Edits stop after byte 63, where the index saturates
    editing   = index != LastEditWord;

    // Bytes kept, bytes rewritten and the insertion point
    for (int b = 0; b < 8; b++) begin
      logic [5:0] position;
      logic present;
      logic drop;
      position = {index, 3'(b)};
      present = 4'(b) < in_nbytes || !in_eop;
      value[b] = in_data[8*b+:8];
      drop = (plan_tag_in && !plan_tag_out && position >= 6'd12 && position < 6'd16) ||
          (plan_strip && position >= plan_strip_at && position < plan_strip_at + 6'd6);
      insert_here[b] = present && editing && position == insert_at;
      keep[b] = present && !(editing && drop);
      // A kept tag carries the classified VID, which differs from the
      // received one only for a priority-tagged frame
      if (editing && plan_tag_in && plan_tag_out && position == 6'd14) begin
        value[b][7:5] = plan_pcp;
        value[b][4]   = value[b][4] || plan_yellow;
        value[b][3:0] = plan_vid[11:8];
      end
      if (editing && plan_tag_in && plan_tag_out && position == 6'd15) begin
        value[b] = plan_vid[7:0];
      end
    end

    // Slots
    kept_total  = '0;
    insert_base = '0;
    inserted    = 1'b0;
    for (int b = 0; b < 8; b++) begin
      kept_before[b] = kept_total;
      kept_total = kept_total + 4'(keep[b]);
      if (insert_here[b]) begin
        insert_base = kept_before[b];
      end
      inserted = inserted || insert_here[b];
      slot[b]  = ChunkW'(kept_before[b]) + (inserted ? ChunkW'(insert_len) : '0);
    end
    chunk_len = ChunkW'(kept_total) + (inserted ? ChunkW'(insert_len) : '0);

    // Each slot takes its source
    for (int j = 0; j < ChunkBytes; j++) begin
      chunk[j] = '0;
      for (int b = 0; b < 8; b++) begin
        if (keep[b] && slot[b] == ChunkW'(j)) begin
          chunk[j] = chunk[j] | value[b];
        end
      end
      for (int x = 0; x < 10; x++) begin
        if (inserted && 4'(x) < insert_len && ChunkW'(insert_base) + ChunkW'(x) == ChunkW'(j)) begin
          chunk[j] = chunk[j] | insert_bytes[x];
        end
      end
    end
  end

  // Emission from the buffer
  logic out_free;
  logic [LenW-1:0] pad_left;
  logic [CountW-1:0] flush_count;
  logic emit;
  logic emit_last;
  logic [CountW-1:0] kept;

  assign out_free = !out_valid || out_ready;
  assign pad_left = (!PASS_THROUGH && emitted < LenW'(PadBytes)) ? LenW'(PadBytes) - emitted : '0;

  // While draining, the bytes past count are zero, so they serve as padding.
  // Padding is constant zero in the pass-through instance.
  /* verilator lint_off UNSIGNED */
  always_comb begin
    flush_count = count;
    if (draining && pad_left > LenW'(count)) begin
      flush_count = (pad_left > LenW'(8)) ? CountW'(8) : CountW'(pad_left);
    end
    // A frame whose bytes were all removed still closes with one byte
    if (draining && flush_count == '0) begin
      flush_count = CountW'(1);
    end
    emit      = out_free && (count >= CountW'(8) || (draining && flush_count != '0));
    emit_last = emit && draining && flush_count <= CountW'(8) && pad_left <= LenW'(8);
    kept      = (emit && count >= CountW'(8)) ? count - CountW'(8) : (emit ? '0 : count);
  end
  /* verilator lint_on UNSIGNED */

  // Chunk placed behind the kept bytes, by one shift instead of a write per byte
  logic [ChunkBytes-1:0] chunk_mask;
  logic [BufBytes-1:0] placed_mask;
  logic [BufBytes-1:0][7:0] placed;

  always_comb begin
    for (int x = 0; x < ChunkBytes; x++) begin
      chunk_mask[x] = CountW'(x) < CountW'(chunk_count);
    end
  end

  assign placed_mask = BufBytes'((BufBytes + ChunkBytes)'(chunk_mask) << kept);
  assign placed = (8 * BufBytes)'((8 * (BufBytes + ChunkBytes))'(chunk_bytes) << {kept, 3'b000});

  assign take     = chunk_valid && !draining && (kept <= AcceptLimit);
  assign in_ready = !rst && (!chunk_valid || take);
  assign accept   = in_valid && in_ready;

  // Chunk stage
  always_ff @(posedge clk) begin
    if (rst) begin
      chunk_valid      <= 1'b0;
      chunk_bytes      <= '0;
      chunk_count      <= '0;
      chunk_sop        <= 1'b0;
      chunk_eop        <= 1'b0;
      chunk_stomp      <= 1'b0;
      chunk_ct         <= 1'b0;
      chunk_ts_request <= 1'b0;
      chunk_ts_tag     <= '0;
      chunk_host_rec   <= '0;
      word_index       <= '0;
      tag_in           <= 1'b0;
      tag_out          <= 1'b0;
      rtag_insert      <= 1'b0;
      rtag_strip       <= 1'b0;
      strip_at         <= '0;
      pcp              <= '0;
      yellow           <= 1'b0;
      vid              <= '0;
      seq              <= '0;
    end else begin
      if (take) begin
        chunk_valid <= 1'b0;
      end
      if (accept) begin
        chunk_valid      <= 1'b1;
        chunk_bytes      <= chunk;
        chunk_count      <= chunk_len;
        chunk_sop        <= in_sop;
        chunk_eop        <= in_eop;
        chunk_stomp      <= in_eop && in_stomp;
        chunk_ct         <= in_meta.ct;
        chunk_ts_request <= in_meta.ts_request;
        chunk_ts_tag     <= in_meta.ts_tag;
        chunk_host_rec   <= in_host_rec;
        if (in_sop) begin
          tag_in      <= plan_tag_in;
          tag_out     <= plan_tag_out;
          rtag_insert <= plan_insert;
          rtag_strip  <= plan_strip;
          strip_at    <= plan_strip_at;
          pcp         <= plan_pcp;
          yellow      <= plan_yellow;
          vid         <= plan_vid;
          seq         <= plan_seq;
          word_index  <= WordIndexW'(1);
        end else if (word_index != LastEditWord) begin
          word_index <= word_index + 1'b1;
        end
      end
    end
  end

  // Buffer stage
  always_ff @(posedge clk) begin
    if (rst) begin
      buffer          <= '0;
      count           <= '0;
      draining        <= 1'b0;
      stomp_held      <= 1'b0;
      sop_pending     <= 1'b0;
      emitted         <= '0;
      ct_held         <= 1'b0;
      ts_request_held <= 1'b0;
      ts_tag_held     <= '0;
      host_rec_held   <= '0;
      out_valid       <= 1'b0;
      out_sop         <= 1'b0;
      out_eop         <= 1'b0;
      out_data        <= '0;
      out_nbytes      <= '0;
      out_stomp       <= 1'b0;
      out_ct          <= 1'b0;
      out_ts_request  <= 1'b0;
      out_ts_tag      <= '0;
      out_host_rec    <= '0;
    end else begin
      logic [BufBytes-1:0][7:0] next_buffer;

      // Output word
      if (out_ready) begin
        out_valid <= 1'b0;
      end
      if (emit) begin
        out_valid      <= 1'b1;
        out_sop        <= sop_pending;
        out_eop        <= emit_last;
        out_data       <= buffer[7:0];
        out_nbytes     <= emit_last ? 4'(flush_count) : 4'd8;
        out_stomp      <= emit_last && stomp_held;
        out_ct         <= ct_held;
        out_ts_request <= ts_request_held;
        out_ts_tag     <= ts_tag_held;
        out_host_rec   <= host_rec_held;
        sop_pending    <= 1'b0;
        emitted        <= emitted + LenW'(emit_last ? flush_count : CountW'(8));
        if (emit_last) begin
          draining <= 1'b0;
        end
      end

      // Buffer shift and append
      next_buffer = buffer;
      if (emit) begin
        next_buffer = {64'd0, buffer[BufBytes-1:8]};
        if (emit_last) begin
          next_buffer = '0;
        end
      end
      if (take) begin
        for (int x = 0; x < BufBytes; x++) begin
          if (placed_mask[x]) begin
            next_buffer[x] = placed[x];
          end
        end
      end
      buffer <= next_buffer;
      count  <= emit_last ? '0 : kept + (take ? CountW'(chunk_count) : '0);

      // Frame bookkeeping
      if (take) begin
        if (chunk_sop) begin
          ct_held         <= chunk_ct;
          ts_request_held <= chunk_ts_request;
          ts_tag_held     <= chunk_ts_tag;
          host_rec_held   <= chunk_host_rec;
          sop_pending     <= 1'b1;
          emitted         <= '0;
        end
        if (chunk_eop) begin
          draining   <= 1'b1;
          stomp_held <= chunk_stomp;
        end
      end
    end
  end

endmodule
