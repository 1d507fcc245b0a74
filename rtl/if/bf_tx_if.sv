// Transmit stream of one egress context, edit to MAC
interface bf_tx_if;
  import bf_pkg::*;

  logic valid;
  logic ready;
  logic sop;
  logic eop;
  logic [63:0] data;
  logic [3:0] nbytes;
  logic stomp;
  logic ct;
  logic ts_request;
  logic [15:0] ts_tag;
  host_rec_t host_rec;
  logic active;
  // The edit holds part of a frame
  logic busy;

  modport src(output valid, sop, eop, data, nbytes, stomp, ct, ts_request, ts_tag, host_rec, busy,
              input ready, active);
  modport mac(input valid, sop, eop, data, nbytes, stomp, ct, ts_request, ts_tag, host_rec, busy,
              output ready, active);
endinterface
