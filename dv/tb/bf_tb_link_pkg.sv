// Testbench links that carry egress frames back into bridge ports
`timescale 1ps / 1fs
package bf_tb_link_pkg;
  import bf_tb_pkg::*;
  import bf_ref_pkg::is_vlan_tpid;

  class bf_tb_link;
    int from_port;
    int to_port;
    bit cut = 0;
    int carried = 0;
    int duplicated = 0;
    int dropped = 0;

    // Held numbers
    int hold_first = -1;
    int hold_count = 0;
    int hold_behind = 0;
    bf_frame held[$];
    int released = 0;
  endclass

  // All links share one grid of slots with one frame per slot, so frames into
  // different ports end at least a slot apart and the bridge takes them in
  // the model's order. Holding back given R-TAG numbers makes a late arrival
  // certain, such as an old copy after the wrap.
  class bf_tb_link_fabric;
    real slot_ps = 400_000.0;
    int reorder_depth = 0;
    int duplicate_percent = 0;
    bit [15:0] rtag_ethertype = 16'hF1C1;
    bf_tb_link links[int];
    bit slot_used[longint];
    longint last_slot = 0;

    // The fabric draws from its own generator, because the simulator's
    // random stream also seeds the design's initial values and would move
    // with every change of the design
    longint unsigned draw_state = 64'h2545_F491_4F6C_DD1D;

    function automatic int unsigned draw(int unsigned limit);
      draw_state = draw_state * 64'd6364136223846793005 + 64'd1442695040888963407;
      return 32'(draw_state >> 33) % (limit + 1);
    endfunction

    function automatic void attach(int from_port, int to_port);
      bf_tb_link link = new;
      link.from_port = from_port;
      link.to_port = to_port;
      links[from_port] = link;
    endfunction

    function automatic bit carries(int port);
      return links.exists(port);
    endfunction

    function automatic void set_cut(int from_port, bit value);
      links[from_port].cut = value;
    endfunction

    // Frames numbered first to first + count - 1 wait until the link carries
    // a number at least behind past theirs
    function automatic void hold_numbers(int from_port, bit [15:0] first, int count, int behind);
      links[from_port].hold_first = int'(first);
      links[from_port].hold_count = count;
      links[from_port].hold_behind = behind;
    endfunction

    // R-TAG number behind the VLAN tags, or -1
    function automatic int rtag_number(bf_frame frame);
      int offset = 12;
      while (offset + 2 <= frame.data.size() && is_vlan_tpid(frame.ethertype_at(offset))) begin
        offset += 4;
      end
      if (offset + 6 > frame.data.size() || frame.ethertype_at(offset) != rtag_ethertype) return -1;
      return int'(frame.ethertype_at(offset + 4));
    endfunction

    // The distance is masked, not cast, because a size cast of a signed int
    // stays signed and would hold every number below the first
    function automatic bit held_number(bf_tb_link link, int number);
      if (number < 0 || link.hold_first < 0) return 0;
      return ((number - link.hold_first) & 'hFFFF) < link.hold_count;
    endfunction

    // A held frame takes the same draws as any other, so holding one changes
    // no other frame's delay.
    function automatic void carry(bf_frame seen);
      bf_tb_link link;
      longint first;
      longint offset;
      longint duplicate_offset = -1;
      longint slot;
      int number;
      if (!links.exists(seen.port)) return;
      link = links[seen.port];
      if (link.cut) begin
        link.dropped++;
        return;
      end
      first = longint'($ceil(seen.end_ps / slot_ps)) + 1;
      offset = longint'(draw(reorder_depth));
      link.carried++;
      if (duplicate_percent > 0 && draw(99) < duplicate_percent) begin
        duplicate_offset = longint'(draw(reorder_depth));
        link.duplicated++;
      end

      number = rtag_number(seen);
      if (held_number(link, number)) begin
        link.held.push_back(seen);
        if (duplicate_offset >= 0) link.held.push_back(seen);
        return;
      end
      slot = place(link, seen, first + offset);
      if (duplicate_offset >= 0) void'(place(link, seen, first + duplicate_offset));
      release_held(link, number, slot);
    endfunction

    function automatic void release_held(bf_tb_link link, int number, longint slot);
      bf_frame waiting[$];
      if (number < 0) return;
      foreach (link.held[i]) begin
        int behind = int'($signed(16'(number - rtag_number(link.held[i]))));
        if (behind >= link.hold_behind) begin
          slot = place(link, link.held[i], slot + 1);
          link.released++;
        end else begin
          waiting.push_back(link.held[i]);
        end
      end
      link.held = waiting;
    endfunction

    function automatic longint place(bf_tb_link link, bf_frame seen, longint slot);
      bf_frame frame = new;
      int at;
      while (slot_used.exists(slot)) slot++;
      slot_used[slot] = 1;
      if (slot > last_slot) last_slot = slot;
      frame.data = seen.data;
      frame.id = seen.id;
      frame.release_ps = real'(slot) * slot_ps;

      // The port model takes frames in queue order, so keep it sorted
      at = xgmii_send[link.to_port].size();
      while (at > 0 && xgmii_send[link.to_port][at-1].release_ps > frame.release_ps) at--;
      xgmii_send[link.to_port].insert(at, frame);
      return slot;
    endfunction

    function automatic string report();
      string text = "";
      foreach (links[p]) begin
        text = {
          text,
          $sformatf(
              "link %0d->%0d: %0d carried, %0d duplicated, %0d dropped, %0d held back%s; ",
              links[p].from_port,
              links[p].to_port,
              links[p].carried,
              links[p].duplicated,
              links[p].dropped,
              links[p].released,
              links[p].cut ? " (cut)" : ""
          )
        };
      end
      return text;
    endfunction
  endclass

endpackage
