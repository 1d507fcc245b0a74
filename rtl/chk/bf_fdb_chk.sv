// Assertions of the lookup stage
module bf_fdb_chk
  import bf_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic f0_valid,
    input logic f2_valid,
    input logic f3_valid,
    input logic f3_frame_lookup,
    input logic f2_mac_access,
    input logic f4_we,
    input logic f5_valid,
    input logic f5_event,
    input logic drop_valid,
    input logic init_busy,
    input logic f6_valid
);

  // Beats come at most every other cycle and leave six cycles later
  a_in_spacing :
  assert property (@(posedge clk) disable iff (rst) f0_valid |=> !f0_valid);

  a_latency :
  assert property (@(posedge clk) disable iff (rst) f0_valid |-> ##6 f6_valid);

  // The two bucket reads of a beat use adjacent cycles of their own
  a_read_slots :
  assert property (@(posedge clk) disable iff (rst) !(f2_valid && f2_mac_access && f3_valid &&
      f3_frame_lookup));

  // The stage's own counter events and the learn queue drops never meet
  a_one_event :
  assert property (@(posedge clk) disable iff (rst) !(f5_valid && f5_event && drop_valid));

  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (rst) init_busy |-> !f4_we);

endmodule

bind bf_fdb bf_fdb_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .f0_valid       (u_lookup.f0_valid),
    .f2_valid       (u_lookup.f2_valid),
    .f3_valid       (u_lookup.f3_valid),
    .f3_frame_lookup(u_lookup.f3_frame_lookup),
    .f2_mac_access  (u_lookup.f2_mac_access),
    .f4_we          (u_lookup.f4_we),
    .f5_valid       (u_lookup.f5_valid),
    .f5_event       (u_lookup.f5_event),
    .drop_valid     (drop_valid),
    .init_busy      (init_busy),
    .f6_valid       (f6_valid)
);
