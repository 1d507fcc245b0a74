// 802.3br merge sublayer of the XGMII link partners
`timescale 1ps / 1fs
package bf_mm_pkg;
  import bf_tb_pkg::*;

  // SMD and fragment count codes, IEEE 802.3 clause 99
  localparam byte unsigned SmdE = 8'hD5;
  localparam byte unsigned SmdV = 8'h07;
  localparam byte unsigned SmdR = 8'h19;
  localparam int VerifyBytes = 60;
  localparam int FinalMinBytes = 64;
  localparam int MaxVerifyTries = 3;

  function automatic byte unsigned smd_s(int frame_count);
    case (frame_count & 3)
      0: return 8'hE6;
      1: return 8'h4C;
      2: return 8'h7F;
      default: return 8'hB3;
    endcase
  endfunction

  function automatic byte unsigned smd_c(int frame_count);
    case (frame_count & 3)
      0: return 8'h61;
      1: return 8'h52;
      2: return 8'h9E;
      default: return 8'h2A;
    endcase
  endfunction

  // The fragment count byte reuses the four SMD-S codes
  function automatic byte unsigned fragment_code(int fragment_count);
    return smd_s(fragment_count);
  endfunction

  function automatic int smd_s_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (smd_s(n) == code) return n;
    return -1;
  endfunction

  function automatic int smd_c_index(byte unsigned code);
    for (int n = 0; n < 4; n++) if (smd_c(n) == code) return n;
    return -1;
  endfunction

  // The mCRC is the CRC of the bytes so far XORed with 0x0000FFFF, taking
  // x31 as the top bit. With the first FCS byte in bits 7:0, as crc32()
  // returns it, that inverts the last two bytes on the wire.
  function automatic bit [31:0] mcrc(const ref byte unsigned data[$], input int count);
    return crc32(data, count) ^ 32'hFFFF_0000;
  endfunction

  function automatic bit [31:0] tail_word(const ref byte unsigned data[$]);
    int n = data.size();
    return {data[n-1], data[n-2], data[n-3], data[n-4]};
  endfunction

  // Shortest non-final fragment on the wire, mCRC included
  function automatic int min_fragment(int add_frag_size);
    return 64 * (1 + add_frag_size);
  endfunction

  typedef enum {
    MP_EXPRESS,
    MP_VERIFY,
    MP_RESPOND,
    MP_START,
    MP_CONTINUE
  } mpacket_e;

  // One mPacket seen by a partner. The length counts the bytes behind the
  // SMD (and fragment count), CRC included.
  typedef struct {
    mpacket_e kind;
    int frame_count;
    int fragment_count;
    int length;
    bit final_fragment;
    real start_ps;
    real end_ps;
    int frame;
  } mpacket_t;

  // Partner controls, per link index
  bit mm_enable[NumLinks];
  bit mm_active[NumLinks];
  bit mm_hold[NumLinks];
  bit mm_respond_enable[NumLinks] = '{default: 1};
  int mm_ignore_verifies[NumLinks];
  int mm_add_frag_size[NumLinks];
  int mm_peer_add_frag_size[NumLinks];
  bit mm_expect_verified[NumLinks];
  bit mm_link[NumLinks];
  bit mm_verify_request[NumLinks];
  real mm_verify_time_ps[NumLinks] = '{default: 10_000_000.0};
  // 0 off, 1 verifying, 2 succeeded, 3 failed, as PORT_STATUS shows it
  int mm_verify_status[NumLinks];

  // State a test can wait for: a preemptable frame open at the receiving
  // partner, a fragment on the wire in either direction
  bit mm_rx_open[NumLinks];
  bit mm_rx_in_fragment[NumLinks];
  bit mm_tx_in_fragment[NumLinks];

  // Between the receive and transmit halves of a partner
  int mm_respond_owed[NumLinks];
  bit mm_responded[NumLinks];
  int mm_respond_arrived[NumLinks];

  // Tallies and cover points
  int mm_verifies_seen[NumLinks];
  int mm_verifies_ignored[NumLinks];
  int mm_responds_seen[NumLinks];
  int mm_verifies_sent[NumLinks];
  int mm_responds_sent[NumLinks];
  int mm_fragments_sent[NumLinks];
  int mm_frames_cut_sent[NumLinks];
  int mm_receive_errors[NumLinks];
  int mm_abandoned[NumLinks];
  int mm_express_inside[NumLinks];
  int mm_fragment_wraps[NumLinks];
  int mm_frame_count_seen[NumLinks][4];
  int mm_short_fragments[NumLinks];
  int mm_smallest_fragment[NumLinks] = '{default: 1 << 30};
  int mm_smallest_final[NumLinks] = '{default: 1 << 30};
  mpacket_t mm_seen[NumLinks][$];
  bf_frame mm_link_received[NumLinks][$];

  function automatic void mm_clear(int link);
    mm_enable[link] = 0;
    mm_active[link] = 0;
    mm_hold[link] = 0;
    mm_respond_enable[link] = 1;
    mm_ignore_verifies[link] = 0;
    mm_add_frag_size[link] = 0;
    mm_peer_add_frag_size[link] = 0;
    mm_expect_verified[link] = 0;
    mm_link[link] = 0;
    mm_verify_request[link] = 0;
    mm_verify_time_ps[link] = 10_000_000.0;
    mm_verify_status[link] = 0;
    mm_respond_owed[link] = 0;
    mm_responded[link] = 0;
    mm_respond_arrived[link] = 0;
    mm_verifies_seen[link] = 0;
    mm_verifies_ignored[link] = 0;
    mm_responds_seen[link] = 0;
    mm_verifies_sent[link] = 0;
    mm_responds_sent[link] = 0;
    mm_fragments_sent[link] = 0;
    mm_frames_cut_sent[link] = 0;
    mm_receive_errors[link] = 0;
    mm_abandoned[link] = 0;
    mm_express_inside[link] = 0;
    mm_fragment_wraps[link] = 0;
    foreach (mm_frame_count_seen[link][n]) mm_frame_count_seen[link][n] = 0;
    mm_short_fragments[link] = 0;
    mm_smallest_fragment[link] = 1 << 30;
    mm_smallest_final[link] = 1 << 30;
    mm_seen[link].delete();
    mm_link_received[link].delete();
  endfunction

  function automatic string mpacket_text(mpacket_t packet);
    string names[mpacket_e] = '{
        MP_EXPRESS: "SMD-E",
        MP_VERIFY: "SMD-V",
        MP_RESPOND: "SMD-R",
        MP_START: "SMD-S",
        MP_CONTINUE: "SMD-C"
    };
    return $sformatf(
        "%s%0d frag %0d len %0d%s at %.1f ns",
        names[packet.kind],
        packet.frame_count,
        packet.fragment_count,
        packet.length,
        packet.final_fragment ? " final" : "",
        packet.start_ps / 1000.0
    );
  endfunction

  localparam int CrcBytes = 4;

  // Preemptable frames of a link, rebuilt from the partner's mPackets
  class bf_wire_frame;
    real start_ps[$];
    real end_ps[$];
    int offset[$];
    int bytes[$];
    int frame_bytes = 0;
    bit complete = 0;
  endclass

  function automatic void wire_frames(int link, ref bf_wire_frame frames[$]);
    bf_wire_frame open[4];
    frames.delete();
    foreach (mm_seen[link][i]) begin
      mpacket_t packet = mm_seen[link][i];
      bf_wire_frame frame;
      if (packet.kind == MP_START) begin
        frame = new;
        open[packet.frame_count] = frame;
        frames.push_back(frame);
      end else if (packet.kind == MP_CONTINUE) begin
        frame = open[packet.frame_count];
        if (frame == null) continue;
      end else begin
        continue;
      end
      frame.offset.push_back(frame.frame_bytes);
      frame.start_ps.push_back(packet.start_ps);
      frame.end_ps.push_back(packet.end_ps);
      frame.bytes.push_back(packet.length - CrcBytes);
      frame.frame_bytes += packet.length - CrcBytes;
      if (packet.final_fragment) begin
        frame.complete = 1;
        open[packet.frame_count] = null;
      end
    end
  endfunction

endpackage
