// Assertions for bf_csr_counters
module bf_csr_counters_chk
  import bf_pkg::*;
  import bf_csr_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic                 event_lost,
    input logic [NumCntSrc-1:0] event_valid,
    input cnt_event_t [NumCntSrc-1:0] event_data,
    input logic [NumCntSrc-1:0] event_legal,
    input logic [NumCntSrc-1:0] event_merged,
    input logic [NumCntSrc-1:0] queue_valid,
    input logic [NumCntSrc-1:0] queue_pop,
    input logic                 host_valid,
    input logic                 host_held
);

  // A testbench that overloads the counters on purpose sets this to watch
  // the flag itself.
  bit overload_expected = 1'b0;

  // No event lost
  a_no_event_lost :
  assert property (@(posedge clk) disable iff (rst || overload_expected) !event_lost)
  else $error("bf_csr_counters: counter event lost");

  // In the bridge every forwarding code comes from its owner, which the
  // derivation of the unit document needs. Unit tests that send any code
  // from any source clear this.
  bit owners_only = 1'b1;

  for (genvar s = 0; s < NumCntSrc; s++) begin : g_source
    a_forwarding_owned :
    assert property (@(posedge clk) disable iff (rst || !owners_only)
        event_valid[s] && event_legal[s] && cnt_is_port(event_data[s].counter) &&
        !cnt_is_wire(event_data[s].counter) |-> event_merged[s])
    else $error("bf_csr_counters: source %0d sent forwarding code %0d that it does not own", s,
                event_data[s].counter);
  end

  // Queue handshake
  a_pop_only_valid :
  assert property (@(posedge clk) disable iff (rst) (queue_pop & ~queue_valid) == '0)
  else $error("bf_csr_counters: empty queue popped");

  // One host operation at a time
  a_host_single :
  assert property (@(posedge clk) disable iff (rst) !(host_valid && host_held))
  else $error("bf_csr_counters: host operation while one is held");

endmodule
