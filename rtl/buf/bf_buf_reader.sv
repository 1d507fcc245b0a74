// Egress reader of one egress context. It takes a queue entry from bf_qm,
// follows its frame through the writer's records until the copy may start,
// then reads one cell per wheel revolution into its one-cell buffer and hands
// the words to bf_edit. A cell arrives READ_LATENCY cycles after its slot, so
// the next read is asked for while up to READ_LATENCY - 1 words still wait,
// and those move to a carry queue when the cell arrives. A copy that may never
// start (bad frame, transmit side inactive) is discarded, and every copy ends
// with one reference decrement.
module bf_buf_reader
  import bf_pkg::*;
  import bf_buf_pkg::*;
#(
    parameter int READ_LATENCY   = 4,
    parameter int STATUS_LATENCY = 2
) (
    input logic clk,
    input logic rst,

    // Hand-off from the queue manager
    input logic take,
    input entry_t take_entry,
    input host_entry_t take_host,
    input logic tx_active,
    input logic [2:0] ct_start_cells,
    output logic idle,

    // Writer state of every context
    input logic [FrameSlots-1:0] frame_valid[NumCtx],
    input cell_t frame_head[NumCtx][FrameSlots],
    input logic [NumCtx-1:0] progress_valid,
    input cell_t progress_head[NumCtx],
    input logic [CellCountW-1:0] progress_cells[NumCtx],
    input logic [NumCtx-1:0] done_valid,
    input cell_t done_head[NumCtx],
    input len_t done_len[NumCtx],
    input logic [NumCtx-1:0] done_good,

    // Frame status of ended frames
    output logic status_request,
    output cell_t status_addr,
    input logic status_grant,
    // Length and result are all a reader needs from the status word
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t status_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cell read in the wheel slot
    output logic read_request,
    output cell_t read_addr,
    input logic read_grant,
    input logic [CellWordW-1:0] read_word,

    // Word stream
    output logic eg_valid,
    output logic eg_sop,
    output logic eg_eop,
    output logic [63:0] eg_data,
    output logic [3:0] eg_nbytes,
    output eg_meta_t eg_meta,
    output host_rec_t eg_host_rec,
    output logic eg_stomp,
    input logic eg_ready,

    // Reference decrement
    output logic  dec_request,
    output cell_t dec_head,
    input  logic  dec_grant,

    // Copy accounting
    output logic copy_end,
    output logic copy_unknown_len,
    output len_t copy_len,
    output logic length_found,
    output len_t found_length,
    output logic tx_discard
);

  logic busy;
  // Queue fields for the scheduler (eligibility, entry length) and the host
  // entry's copy of the entry are not needed by the reader
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t copy;
  host_entry_t copy_host;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_t source;

  localparam int CarryWords = READ_LATENCY - 1;
  localparam int CarryCountW = $clog2(CarryWords + 1);

  if ((READ_LATENCY < 2) || (READ_LATENCY > WordsPerCell) || (STATUS_LATENCY < 2)) begin : g_bad_latency
    $error("bf_buf_reader: READ_LATENCY must be 2 to 8, STATUS_LATENCY at least 2");
  end

  logic complete;
  len_t frame_len;
  logic frame_good;
  logic [STATUS_LATENCY-1:0] status_pipe;
  logic status_wait;
  logic status_arrive;
  logic started;
  logic start_now;
  logic status_start;
  logic finished;
  logic dec_owed;
  logic [CellCountW-1:0] cell_index;
  cell_t next_addr;
  logic [READ_LATENCY-1:0] read_pipe;
  logic read_arrive;
  logic read_last;
  logic [CellCountW-1:0] total_cells;

  logic [CellBits-1:0] buffer;
  logic [WordCountW-1:0] buffer_words;
  logic [WordIndexW-1:0] buffer_index;
  logic buffer_last;
  logic [CarryCountW-1:0] carry_count;
  logic carry_valid;
  logic [63:0] carry_word[CarryWords];
  logic [CarryCountW-1:0] carry_fill;
  logic [CarryCountW-1:0] carry_next;
  logic bypass;
  logic [3:0] arrive_nbytes;
  logic [3:0] last_nbytes;
  logic sent_sop;

  logic record_hit;
  logic in_progress;
  logic done_hit;
  logic [CellCountW-1:0] written;
  logic can_read;
  logic read_is_last;
  len_t remaining;
  logic [WordCountW-1:0] load_words;
  logic word_out;

  // Where the frame stands
  always_comb begin
    record_hit = 1'b0;
    for (int slot = 0; slot < FrameSlots; slot++) begin
      if (frame_valid[source][slot] && frame_head[source][slot] == copy.head) begin
        record_hit = 1'b1;
      end
    end
  end
  assign in_progress = record_hit && progress_valid[source] && progress_head[source] == copy.head;
  assign done_hit = !record_hit && done_valid[source] && done_head[source] == copy.head;
  assign written = in_progress ? progress_cells[source] : '0;

  // Frame status read, one in flight
  assign status_wait = status_pipe != '0;
  assign status_arrive = status_pipe[STATUS_LATENCY-1];
  assign status_request = busy && !complete && !record_hit && !done_hit && !status_wait;
  assign status_addr = copy.head;

  assign total_cells = cells_of(frame_len);
  assign read_arrive = read_pipe[READ_LATENCY-1];
  // The first read may go in the cycle that meets the start rule, one
  // wheel cycle earlier than the registered start would allow. A status word
  // counts in its arrival cycle, straight from the RAM output register,
  // which wins back the cycle of that register. Cell 0 is then always
  // readable, and it is the last cell of a frame of up to 64 bytes.
  assign status_start = status_arrive && !complete && cell_index == '0;
  assign start_now = !started && !finished &&
      (complete ? frame_good : status_start ? status_rdata.good :
       copy.ct && written >= CellCountW'(ct_start_cells));
  assign can_read = busy && (started || start_now) && read_pipe == '0 && !read_last && !carry_valid &&
      buffer_words <= WordCountW'(CarryWords) &&
      (complete ? cell_index < total_cells : status_start || cell_index < written);
  assign read_request = can_read;
  assign read_addr = cell_index == '0 ? copy.head : next_addr;
  assign read_is_last = complete ? cell_index == total_cells - 1'b1 :
      status_start && status_rdata.len <= len_t'(CellBytes);

  assign remaining = frame_len - len_t'({cell_index - 1'b1, 6'd0});
  assign load_words = read_last ? WordCountW'((remaining + len_t'(7)) >> 3) :
      WordCountW'(WordsPerCell);
  assign arrive_nbytes = 4'(remaining - {load_words - 1'b1, 3'd0});

  // Words to bf_edit, carried words first. An arriving cell's first word
  // goes out in its arrival cycle when nothing else waits, which saves the
  // cycle of the buffer load on the cut-through path.
  assign carry_valid = carry_count != '0;
  assign bypass = read_arrive && !carry_valid && buffer_words == '0;
  assign eg_valid = carry_valid || buffer_words != '0 || bypass;
  always_comb begin
    if (carry_valid) begin
      eg_data = carry_word[carry_next];
    end else if (buffer_words != '0) begin
      eg_data = buffer[{buffer_index, 6'd0}+:64];
    end else begin
      eg_data = read_word[63:0];
    end
  end
  assign eg_sop = !sent_sop;
  assign eg_eop = bypass ? read_last && load_words == WordCountW'(1) :
      !carry_valid && buffer_last && buffer_words == WordCountW'(1);
  assign eg_nbytes = !eg_eop ? 4'd8 : bypass ? arrive_nbytes : last_nbytes;
  assign eg_stomp = eg_eop && !frame_good;
  assign word_out = eg_valid && eg_ready;

  always_comb begin
    eg_meta = '0;
    eg_meta.prio = copy.prio;
    eg_meta.vid = copy.vid;
    eg_meta.untag = copy.untag;
    eg_meta.vlan_valid = copy.vlan_valid;
    eg_meta.pcp = copy.pcp;
    eg_meta.yellow = copy.yellow;
    eg_meta.l2_len = copy.l2_len;
    eg_meta.rtag_op = copy.rtag_op;
    eg_meta.seq = copy.seq;
    eg_meta.ct = copy.ct;
    eg_meta.ts_request = copy.ts_request;
    eg_meta.ts_tag = copy.ts_tag;
    eg_host_rec = '0;
    eg_host_rec.rx_ts = copy_host.rx_ts;
    eg_host_rec.ctx = copy.ctx;
    eg_host_rec.sid_valid = copy_host.sid_valid;
    eg_host_rec.sid = copy_host.sid;
    eg_host_rec.reason = copy_host.reason;
    eg_host_rec.len = frame_len;
  end

  assign dec_request = busy && dec_owed;
  assign dec_head = copy.head;
  assign idle = !busy;
  assign copy_unknown_len = busy && !copy.len_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      complete <= 1'b0;
      status_pipe <= '0;
      started <= 1'b0;
      finished <= 1'b0;
      dec_owed <= 1'b0;
      read_pipe <= '0;
      read_last <= 1'b0;
      buffer_words <= '0;
      carry_count <= '0;
      sent_sop <= 1'b0;
      copy_end <= 1'b0;
      length_found <= 1'b0;
      tx_discard <= 1'b0;
    end else begin
      copy_end     <= 1'b0;
      length_found <= 1'b0;
      tx_discard   <= 1'b0;

      if (take && !busy) begin
        busy <= 1'b1;
        complete <= 1'b0;
        status_pipe <= '0;
        started <= 1'b0;
        read_pipe <= '0;
        read_last <= 1'b0;
        sent_sop <= 1'b0;
        cell_index <= '0;
        copy_len <= '0;
        frame_len <= take_entry.len;
        // A copy taken while the transmit side is down is dropped at once
        finished <= !tx_active;
        dec_owed <= !tx_active;
        tx_discard <= !tx_active;
        copy_end <= !tx_active && !take_entry.len_valid;
      end else if (busy) begin
        // Frame result
        if (!complete && done_hit) begin
          complete   <= 1'b1;
          frame_len  <= done_len[source];
          frame_good <= done_good[source];
        end
        status_pipe <= {status_pipe[STATUS_LATENCY-2:0], status_request && status_grant};
        if (status_arrive) begin
          complete   <= 1'b1;
          frame_len  <= status_rdata.len;
          frame_good <= status_rdata.good;
        end
        // The scheduler counted a copy without length as the maximum frame
        if (!complete && !copy.len_valid && (done_hit || status_arrive)) begin
          length_found <= 1'b1;
          found_length <= status_arrive ? status_rdata.len : done_len[source];
        end

        // Start rule
        if (!started && !finished) begin
          if (start_now) begin
            started <= 1'b1;
          end else if (complete) begin
            finished <= 1'b1;
            dec_owed <= 1'b1;
            copy_end <= !copy.len_valid;
          end
        end

        // Cell reads
        read_pipe <= {read_pipe[READ_LATENCY-2:0], read_request && read_grant};
        if (read_request && read_grant) begin
          read_last  <= read_is_last;
          cell_index <= cell_index + 1'b1;
          if (read_is_last) begin
            dec_owed <= 1'b1;
          end
        end

        // Words out
        if (word_out) begin
          sent_sop <= 1'b1;
          copy_len <= copy_len + len_t'(eg_nbytes);
          if (carry_valid) begin
            carry_count <= carry_count - 1'b1;
          end else begin
            buffer_words <= buffer_words - 1'b1;
            buffer_index <= buffer_index + 1'b1;
          end
          if (eg_eop) begin
            finished <= 1'b1;
            copy_end <= !copy.len_valid;
          end
        end

        // Cell arrival. Words of the cell before that have not left yet move
        // to the carry queue, because the read was asked for with up to
        // CarryWords of them waiting.
        if (read_arrive) begin
          buffer <= read_word[CellBits-1:0];
          next_addr <= read_word[CellWordW-1:CellBits];
          buffer_last <= read_last;
          last_nbytes <= arrive_nbytes;
          if (bypass && word_out) begin
            buffer_words <= load_words - 1'b1;
            buffer_index <= WordIndexW'(1);
          end else begin
            buffer_words <= load_words;
            buffer_index <= '0;
          end
          carry_count <= carry_fill;
          for (int index = 0; index < CarryWords; index++) begin
            carry_word[index] <= buffer[(WordsPerCell-CarryWords+index)*64+:64];
          end
        end

        if (dec_request && dec_grant) begin
          dec_owed <= 1'b0;
        end
        if (finished && !dec_owed && !(dec_request && dec_grant)) begin
          busy <= 1'b0;
        end
      end
    end
  end

  // Words still in the buffer when the next cell arrives. The carry queue is
  // empty then, because a read is only asked for with an empty queue. They
  // are always the top words of the buffer, because only a cell that is not
  // the last is followed by a read, and such a cell fills the buffer to its
  // top word. The queue therefore copies the top CarryWords words and starts
  // at the first of them that is still waiting.
  assign carry_fill = (word_out && buffer_words != '0) ? CarryCountW'(buffer_words - 1'b1) :
      CarryCountW'(buffer_words);
  assign carry_next = CarryCountW'(CarryWords) - carry_count;

  always_ff @(posedge clk) begin
    if (take && !busy) begin
      copy <= take_entry;
      copy_host <= take_host;
      source <= take_entry.ctx;
    end
  end

endmodule
