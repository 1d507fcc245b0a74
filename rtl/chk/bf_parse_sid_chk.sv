// Assertions of the stream identification stage
module bf_parse_sid_chk
  import bf_pkg::*;
(
    input logic  clk,
    input logic  rst,
    input logic  in_valid,
    input logic  s2_valid,
    input logic  s3_valid,
    input logic  s5_valid,
    // Only the management flag of the beat is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input beat_t s5_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  tsmap_req_valid,
    input logic  tsmap_rsp_valid,
    input logic  out_valid,
    input logic  init_busy,
    input logic  s2_write
);

  // The two reads of a beat never meet the reads of the next
  a_read_slots :
  assert property (@(posedge clk) disable iff (rst) !(s2_valid && s3_valid));

  a_in_spacing :
  assert property (@(posedge clk) disable iff (rst) in_valid |=> !in_valid);

  // The receive time arrives with the frame beat in stage 5
  a_tsmap_aligned :
  assert property (@(posedge clk) disable iff (rst)
      tsmap_rsp_valid == (s5_valid && !s5_beat.mgmt_valid));

  a_tsmap_latency :
  assert property (@(posedge clk) disable iff (rst)
      tsmap_req_valid |-> ##TsMapLatency tsmap_rsp_valid);

  // Fixed latency of eight cycles
  a_latency :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> ##8 out_valid);

  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !s2_write);

endmodule

bind bf_parse_sid bf_parse_sid_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .in_valid       (in_valid),
    .s2_valid       (s2_valid),
    .s3_valid       (u_lookup.u_ways.s3_valid),
    .s5_valid       (u_lookup.u_ways.s5_valid),
    .s5_beat        (u_lookup.u_ways.s5_beat),
    .tsmap_req_valid(tsmap_req_valid),
    .tsmap_rsp_valid(tsmap_rsp_valid),
    .out_valid      (out_valid),
    .init_busy      (init_busy),
    .s2_write       (u_lookup.u_ways.s2_write)
);
