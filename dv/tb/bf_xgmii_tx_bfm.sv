// XGMII link partner that sends frames into one bridge receive port
`timescale 1ps / 1fs
module bf_xgmii_tx_bfm (
    input  int          port,
    input  int          index,
    input  logic        clk,
    output logic        rst,
    output logic [63:0] xgmii_d,
    output logic [ 7:0] xgmii_c
);
  import bf_tb_pkg::*;
  import bf_mm_pkg::*;

  // Lane stream, one {control, byte} per lane, always a whole number of
  // four-byte columns so that every start falls on lane 0 or lane 4
  bit [8:0] lanes[$];
  longint unsigned lanes_popped = 0;
  longint unsigned lanes_pushed = 0;

  typedef struct {
    longint unsigned position;
    bit is_start;
    bf_frame frame;
  } mark_t;
  mark_t marks[$];

  int deficit = 0;
  int reset_cycles = 0;
  bit release_with_start = 0;

  // Start and end events of the word driven at the last edge, stamped at
  // the next edge, where the bridge samples them
  mark_t pending[$];

  function automatic void push_lane(bit control, byte unsigned value);
    lanes.push_back({control, value});
    lanes_pushed++;
  endfunction

  function automatic void push_idle_column();
    repeat (4) push_lane(1, XgmiiIdle);
  endfunction

  // Appends preamble, frame and the gap after it. The gap keeps a deficit
  // idle count of 0 to 3, so the average gap is 12 bytes and the next start
  // lands on a column boundary.
  function automatic void push_frame(bf_frame frame);
    mark_t mark;

    repeat ((frame.idle_before + 3) / 4) push_idle_column();

    mark.position = lanes_pushed;
    mark.is_start = 1;
    mark.frame = frame;
    marks.push_back(mark);
    push_lane(1, XgmiiStart);
    repeat (6) push_lane(0, Preamble);
    push_lane(0, frame.sfd);
    foreach (frame.data[i]) begin
      if (i == frame.error_at) push_lane(1, XgmiiError);
      else push_lane(0, frame.data[i]);
    end

    mark.position = lanes_pushed;
    mark.is_start = 0;
    marks.push_back(mark);
    push_end(frame.data.size());
  endfunction

  // Terminate and gap behind a packet of data_bytes after its 8-byte
  // preamble
  function automatic void push_end(int data_bytes);
    int remainder = data_bytes % 4;
    int gap = 12;
    if (remainder != 0) begin
      if (deficit + remainder <= 3) begin
        gap = 12 - remainder;
        deficit += remainder;
      end else begin
        gap = 16 - remainder;
        deficit -= 4 - remainder;
      end
    end
    push_lane(1, XgmiiTerminate);
    repeat (gap - 1) push_lane(1, XgmiiIdle);
  endfunction

  // Merge sublayer transmit. A preemptable frame goes out byte by byte, so
  // that a cut can be decided at every byte from the express frames that
  // are ready and from hold.
  bf_frame preempt = null;
  int preempt_sent = 0;
  int fragment_bytes = 0;
  int cut_index = 0;
  bit in_fragment = 0;
  bit preempt_cut_allowed = 0;
  int frame_count = 0;
  int fragment_count = 0;
  int verify_tries = 0;
  real verify_due_ps = 0.0;

  function automatic int express_index(bit ready_only);
    foreach (xgmii_send[index][i]) begin
      if (xgmii_send[index][i].preemptable) continue;
      if (ready_only && xgmii_send[index][i].release_ps > $realtime) return -1;
      return i;
    end
    return -1;
  endfunction

  function automatic int preemptable_index();
    foreach (xgmii_send[index][i]) begin
      if (!xgmii_send[index][i].preemptable) continue;
      if (xgmii_send[index][i].release_ps > $realtime) return -1;
      return i;
    end
    return -1;
  endfunction

  function automatic void push_word32(bit [31:0] value);
    for (int k = 0; k < 4; k++) push_lane(0, value[8*k+:8]);
  endfunction

  function automatic void push_verify(byte unsigned smd);
    byte unsigned zeros[$];
    repeat (VerifyBytes) zeros.push_back(8'h00);
    push_lane(1, XgmiiStart);
    repeat (6) push_lane(0, Preamble);
    push_lane(0, smd);
    foreach (zeros[i]) push_lane(0, zeros[i]);
    push_word32(mcrc(zeros, VerifyBytes));
    push_end(VerifyBytes + 4);
  endfunction

  function automatic void start_preemptable(bf_frame frame);
    mark_t mark;
    preempt = frame;
    preempt_sent = 0;
    cut_index = 0;
    fragment_count = 0;
    preempt_cut_allowed = mm_active[index];
    repeat ((frame.idle_before + 3) / 4) push_idle_column();
    mark.position = lanes_pushed;
    mark.is_start = 1;
    mark.frame = frame;
    marks.push_back(mark);
    push_lane(1, XgmiiStart);
    repeat (6) push_lane(0, Preamble);
    if (preempt_cut_allowed) begin
      frame.sfd = smd_s(frame_count);
      push_lane(0, frame.sfd);
    end else begin
      frame.sfd = SmdE;
      push_lane(0, SmdE);
    end
    fragment_bytes = 0;
    in_fragment = 1;
  endfunction

  function automatic void continue_preemptable();
    push_lane(1, XgmiiStart);
    repeat (5) push_lane(0, Preamble);
    push_lane(0, smd_c(frame_count));
    push_lane(0, fragment_code(fragment_count));
    fragment_count++;
    fragment_bytes = 0;
    in_fragment = 1;
  endfunction

  // A cut needs a whole minimum fragment behind it and 60 frame bytes
  // ahead, unless the test asked for cuts at given byte counts
  function automatic bit cut_now();
    int payload = preempt.data.size() - 4;
    if (!preempt_cut_allowed) return 0;
    if (preempt.cut_after.size() != 0) begin
      if (cut_index < preempt.cut_after.size() && preempt.cut_after[cut_index] == preempt_sent) begin
        cut_index++;
        return 1;
      end
      return 0;
    end
    if (fragment_bytes + 4 < min_fragment(mm_add_frag_size[index])) return 0;
    if (payload - preempt_sent < FinalMinBytes - 4) return 0;
    return express_index(1) >= 0 || mm_hold[index];
  endfunction

  function automatic void fragment_step();
    int payload = preempt.data.size() - 4;
    mark_t mark;
    if (preempt_sent == payload) begin
      for (int k = 0; k < 4; k++) push_lane(0, preempt.data[payload+k]);
      mark.position = lanes_pushed;
      mark.is_start = 0;
      mark.frame = preempt;
      marks.push_back(mark);
      push_end(fragment_bytes + 4);
      if (fragment_count != 0) begin
        mm_fragments_sent[index]++;
        mm_frames_cut_sent[index]++;
      end
      preempt.fragments = fragment_count + 1;
      if (preempt_cut_allowed) frame_count = (frame_count + 1) % 4;
      preempt = null;
      in_fragment = 0;
      return;
    end
    if (cut_now()) begin
      push_word32(mcrc(preempt.data, preempt_sent));
      push_end(fragment_bytes + 4);
      mm_fragments_sent[index]++;
      in_fragment = 0;
      return;
    end
    if (preempt_sent == preempt.error_at) push_lane(1, XgmiiError);
    else push_lane(0, preempt.data[preempt_sent]);
    preempt_sent++;
    fragment_bytes++;
  endfunction

  // Own verification: up to three verify mPackets a verify time apart
  function automatic bit verify_due();
    if (mm_verify_request[index]) begin
      mm_verify_request[index] = 0;
      mm_verify_status[index] = 1;
      mm_active[index] = 0;
      verify_tries = 0;
      verify_due_ps = $realtime;
    end
    if (mm_verify_status[index] != 1) return 0;
    if (mm_respond_arrived[index] != 0) begin
      mm_respond_arrived[index] = 0;
      mm_verify_status[index] = 2;
      mm_active[index] = 1;
      return 0;
    end
    if ($realtime < verify_due_ps) return 0;
    if (verify_tries == MaxVerifyTries) begin
      mm_verify_status[index] = 3;
      return 0;
    end
    verify_tries++;
    verify_due_ps = $realtime + mm_verify_time_ps[index];
    return 1;
  endfunction

  // Order at an mPacket boundary: respond, verify, express, the rest of a
  // cut frame, a new preemptable frame
  function automatic void merge_refill();
    while (lanes.size() < 8) begin
      int position;
      if (in_fragment) begin
        fragment_step();
        continue;
      end
      if (mm_respond_owed[index] > 0) begin
        mm_respond_owed[index]--;
        push_verify(SmdR);
        mm_responds_sent[index]++;
        mm_responded[index] = 1;
        continue;
      end
      if (verify_due()) begin
        push_verify(SmdV);
        mm_verifies_sent[index]++;
        continue;
      end
      position = express_index(1);
      if (position >= 0) begin
        bf_frame frame = xgmii_send[index][position];
        xgmii_send[index].delete(position);
        frame.sfd = SmdE;
        push_frame(frame);
        xgmii_in_flight[index]++;
        continue;
      end
      if (preempt != null && !mm_hold[index]) begin
        continue_preemptable();
        continue;
      end
      position = preemptable_index();
      if (preempt == null && position >= 0 && !(mm_hold[index] && mm_active[index])) begin
        bf_frame frame = xgmii_send[index][position];
        xgmii_send[index].delete(position);
        start_preemptable(frame);
        xgmii_in_flight[index]++;
        continue;
      end
      push_idle_column();
    end
  endfunction

  function automatic bit only_idle_queued();
    foreach (lanes[i]) if (lanes[i] != {1'b1, XgmiiIdle}) return 0;
    return 1;
  endfunction

  initial begin
    rst = 1;
    xgmii_d = {8{XgmiiIdle}};
    xgmii_c = 8'hFF;
  end

  always @(posedge clk) begin
    logic [63:0] word_d;
    logic [7:0] word_c;
    bit starting_reset;

    // Stamp what the bridge samples at this edge
    foreach (pending[i]) begin
      if (pending[i].is_start) begin
        pending[i].frame.start_ps = $realtime + pending[i].frame.start_lane * ByteTimePs;
      end else begin
        pending[i].frame.end_ps = $realtime;
        pending[i].frame.port   = port;
        xgmii_sent[index].push_back(pending[i].frame);
        xgmii_sent_count[index]++;
        xgmii_in_flight[index]--;
      end
    end
    pending.delete();

    // Receive reset of the bridge port
    starting_reset = 0;
    if (reset_cycles == 0 && rx_reset_request[index] > 0) begin
      reset_cycles = rx_reset_request[index];
      release_with_start = rx_reset_start_after[index];
      rx_reset_request[index] = 0;
      rx_reset_start_ps[index] = $realtime;
      rx_reset_active[index] = 1;
      starting_reset = 1;
      rst <= 1;
    end else if (reset_cycles > 0) begin
      reset_cycles--;
      if (reset_cycles == 0) begin
        rst <= 0;
        rx_reset_end_ps[index] = $realtime;
        rx_reset_starts_ps[index].push_back(rx_reset_start_ps[index]);
        rx_reset_ends_ps[index].push_back($realtime);
        rx_reset_active[index] = 0;
        // The start character goes out with the edge that ends the reset,
        // so the bridge sees it in its first cycle out of reset
        if (release_with_start && xgmii_send[index].size() != 0 && only_idle_queued()) begin
          lanes.delete();
          lanes_pushed = lanes_popped;
          xgmii_send[index][0].release_ps = 0.0;
          xgmii_send[index][0].idle_before = 0;
        end
      end
    end

    // Refill
    if (mm_enable[index]) begin
      merge_refill();
      mm_tx_in_fragment[index] = in_fragment;
    end
    while (lanes.size() < 8) begin
      if (xgmii_send[index].size() != 0 && xgmii_send[index][0].release_ps <= $realtime &&
          !(release_with_start && reset_cycles > 0)) begin
        push_frame(xgmii_send[index].pop_front());
        xgmii_in_flight[index]++;
      end else begin
        push_idle_column();
      end
    end

    // Drive one word
    for (int k = 0; k < 8; k++) begin
      automatic bit [8:0] lane = lanes.pop_front();
      word_c[k] = lane[8];
      word_d[8*k+:8] = lane[7:0];
    end
    while (marks.size() != 0 && marks[0].position < lanes_popped + 8) begin
      automatic mark_t mark = marks.pop_front();
      if (mark.is_start) mark.frame.start_lane = int'(mark.position - lanes_popped);
      pending.push_back(mark);
    end
    lanes_popped += 8;
    xgmii_d <= word_d;
    xgmii_c <= word_c;
    if (starting_reset) release_with_start = rx_reset_start_after[index];
  end

endmodule
