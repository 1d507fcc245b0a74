// Ten-slot wheel of the cell RAM ports
module bf_buf_wheel
  import bf_pkg::*;
(
    input logic clk,
    input logic rst,
    output logic [3:0] slot,
    output logic [3:0] slot_next,
    output logic host_slot,
    output logic spare_slot
);

  assign slot_next = rst || slot == 4'(WheelSlots - 1) ? '0 : slot + 4'd1;

  always_ff @(posedge clk) begin
    slot <= slot_next;
  end

  assign host_slot  = slot == 4'(HostSlot);
  assign spare_slot = slot == 4'(SpareSlot);

endmodule
