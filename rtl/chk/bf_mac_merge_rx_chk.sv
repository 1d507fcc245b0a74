// Assertions for bf_mac_merge_rx
module bf_mac_merge_rx_chk
  import bf_mac_pkg::*;
(
    input logic         clk,
    input logic         rst,
    input logic         fifo_valid,
    input logic         fifo_ready,
    input logic         verify_seen,
    input logic         respond_seen,
    input logic         fragment_seen,
    input logic         assembly_ok,
    input logic         assembly_error,
    input logic         smd_error,
    input merge_event_t events_waiting,
    input logic         runt_event,
    input logic         write_req
);

  // The core side reads twice as fast as we write
  a_never_full :
  assert property (@(posedge clk) disable iff (rst) fifo_valid |-> fifo_ready)
  else $error("bf_mac_merge_rx: preemptable receive FIFO full");

  a_one_kind :
  assert property (@(posedge clk) disable iff (rst) !(verify_seen && respond_seen))
  else $error("bf_mac_merge_rx: verify and respond in one cycle");

  // Every result goes out in the cycle it appears, so none can be merged away
  a_results_written :
  assert property (@(posedge clk) disable iff (rst) events_waiting == '0)
  else $error("bf_mac_merge_rx: reassembly result waiting for a write");

  // A frame with no byte is reported in the cycle after its end, which
  // never has a word to write
  a_runt_written :
  assert property (@(posedge clk) disable iff (rst) runt_event |-> !write_req)
  else $error("bf_mac_merge_rx: runt report met a write");

  a_one_end :
  assert property (@(posedge clk) disable iff (rst) !(assembly_ok && assembly_error))
  else $error("bf_mac_merge_rx: frame both reassembled and discarded");

  c_fragment :
  cover property (@(posedge clk) disable iff (rst) fragment_seen);

  c_assembly_ok :
  cover property (@(posedge clk) disable iff (rst) assembly_ok);

  c_assembly_error :
  cover property (@(posedge clk) disable iff (rst) assembly_error);

  c_smd_error :
  cover property (@(posedge clk) disable iff (rst) smd_error);

  c_runt_event :
  cover property (@(posedge clk) disable iff (rst) runt_event);

endmodule
