// Assertions for the command log of the time unit
module bf_time_log_chk
  import bf_pkg::*;
#(
    parameter int SLOTS    = 5,
    parameter int INC_NS_W = 4
) (
    input logic                         clk,
    input logic                         rst,
    input logic [           PhcNsW-1:0] phc_ns,
    input logic [         PhcFracW-1:0] phc_frac,
    input logic                         landing,
    input logic [  PhcNsW+PhcFracW-1:0] now_phc,
    input logic [INC_NS_W+PhcFracW-1:0] now_inc,
    input logic [            SLOTS-1:0] slot_valid
);

  localparam int IncW = INC_NS_W + PhcFracW;

  logic [IncW-1:0] advance;

  assign advance = IncW'({phc_ns, phc_frac} - now_phc);

  a_previous_phc :
  assert property (@(posedge clk) disable iff (rst) ##1 now_phc == $past({phc_ns, phc_frac}))
  else $error("bf_time_log: previous PHC lost");

  // Between landings the PHC advances evenly, so a marker that missed the
  // cycle of a step or an increment change shows here
  a_even_between_landings :
  assert property (@(posedge clk) disable iff (rst) ##2 (!landing && !$past(
      landing
  )) |-> advance == now_inc)
  else $error("bf_time_log: PHC advance changed outside a landing");

  // A slot records the increment of the cycle before its landing, which must
  // not be a landing itself
  a_landings_apart :
  assert property (@(posedge clk) disable iff (rst) landing |=> !landing)
  else $error("bf_time_log: landings in adjacent cycles");

  // Slots expire oldest first, so the valid ones are the newest
  for (genvar k = 0; k + 1 < SLOTS; k++) begin : g_order
    a_valid_order :
    assert property (@(posedge clk) disable iff (rst) slot_valid[k] |-> slot_valid[k+1])
    else $error("bf_time_log: slot %0d valid below an empty one", k);
  end

endmodule
