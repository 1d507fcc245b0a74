// Testbench links that carry egress frames back into bridge ports
`timescale 1ps / 1fs
package bf_tb_link_pkg;
  import bf_tb_pkg::*;

  class bf_tb_link;
    int from_port;
    int to_port;
    bit cut = 0;
    int carried = 0;
    int duplicated = 0;
    int dropped = 0;
  endclass

  // Every link of a fabric puts its frames on one shared grid of slots, one
  // frame per slot over all links. Frames into different bridge ports
  // therefore never end closer than a slot apart, and the bridge takes them
  // in the same order as the reference model does. A frame waits a random
  // number of slots up to the reorder depth, and a duplicate waits its own
  // random number, so frames overtake each other by a bounded amount.
  class bf_tb_link_fabric;
    real slot_ps = 400_000.0;
    int reorder_depth = 0;
    int duplicate_percent = 0;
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

    // Called with every frame seen leaving a bridge port
    function automatic void carry(bf_frame seen);
      bf_tb_link link;
      longint first;
      if (!links.exists(seen.port)) return;
      link = links[seen.port];
      if (link.cut) begin
        link.dropped++;
        return;
      end
      first = longint'($ceil(seen.end_ps / slot_ps)) + 1;
      place(link, seen, first + longint'(draw(reorder_depth)));
      link.carried++;
      if (duplicate_percent > 0 && draw(99) < duplicate_percent) begin
        place(link, seen, first + longint'(draw(reorder_depth)));
        link.duplicated++;
      end
    endfunction

    function automatic void place(bf_tb_link link, bf_frame seen, longint slot);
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
    endfunction

    function automatic string report();
      string text = "";
      foreach (links[p]) begin
        text = {
          text,
          $sformatf(
              "link %0d->%0d: %0d carried, %0d duplicated, %0d dropped%s; ",
              links[p].from_port,
              links[p].to_port,
              links[p].carried,
              links[p].duplicated,
              links[p].dropped,
              links[p].cut ? " (cut)" : ""
          )
        };
      end
      return text;
    endfunction
  endclass

endpackage
