// Receive capture to PHC mapping, fixed latency bf_pkg::TsMapLatency
interface bf_tsmap_if;
  import bf_pkg::*;

  logic req_valid;
  port_t req_port;
  cap_t req_cap;
  logic rsp_valid;
  logic [PhcNsW-1:0] rsp_ts;
  // RX_CAPTURE_DELAY, which also places the arrival tick of port frames
  logic [7:0] rx_delay;

  modport client(output req_valid, req_port, req_cap, input rsp_valid, rsp_ts, rx_delay);
  modport server(input req_valid, req_port, req_cap, output rsp_valid, rsp_ts, rx_delay);
endinterface
