// Log of the last time commands, for mapping captures older than the ring.
// At every landing we record the tick before it, its PHC and the increment
// that led up to it, and the slots shift down by one. Slot 0 keeps the entry
// that fell out, so the mapping can tell when it needed that one.
module bf_time_log
  import bf_pkg::*;
#(
    parameter int SLOTS    = 5,
    parameter int INC_NS_W = 4
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
    input  tick_t                                                tick,
    input  logic  [           PhcNsW-1:0]                        phc_ns,
    input  logic  [         PhcFracW-1:0]                        phc_frac,
    input  logic                                                 landing,
    // Slots, oldest first
    output logic  [            SLOTS-1:0]                        slot_valid,
    output tick_t [            SLOTS-1:0]                        slot_tick,
    output logic  [            SLOTS-1:0][  PhcNsW+PhcFracW-1:0] slot_phc,
    output logic  [            SLOTS-1:0][INC_NS_W+PhcFracW-1:0] slot_inc,
    // The previous tick, its PHC and the increment that led up to it
    output logic  [  PhcNsW+PhcFracW-1:0]                        now_phc,
    output logic  [INC_NS_W+PhcFracW-1:0]                        now_inc
);

  localparam int PhcW = PhcNsW + PhcFracW;
  localparam int IncW = INC_NS_W + PhcFracW;
  localparam logic [IncW-1:0] IncReset = {INC_NS_W'(3), 32'h3333_3333};

  tick_t now_tick;
  logic [SLOTS-1:0] expire;

  // The PHC reads 0 in the first cycle after reset, so the tick before it
  // is -1 with a PHC of minus one increment.
  always_ff @(posedge clk) begin
    logic [IncW-1:0] difference;
    difference = IncW'({phc_ns, phc_frac}) - now_phc[IncW-1:0];
    if (rst) begin
      now_tick <= '1;
      now_phc  <= '0 - PhcW'(IncReset);
      now_inc  <= IncReset;
    end else begin
      now_tick <= tick;
      now_phc  <= {phc_ns, phc_frac};
      now_inc  <= difference;
    end
  end

  // An entry expires once its tick is 2^31 ticks old, before the modulo
  // tick difference of the mapping could read it as new again.
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      expire[k] = tick == {~slot_tick[k][TickW-1], slot_tick[k][TickW-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      slot_valid <= '0;
    end else if (landing) begin
      for (int k = 0; k < SLOTS - 1; k++) begin
        slot_valid[k] <= slot_valid[k+1] && !expire[k+1];
      end
      slot_valid[SLOTS-1] <= 1'b1;
    end else begin
      slot_valid <= slot_valid & ~expire;
    end
  end

  always_ff @(posedge clk) begin
    if (landing) begin
      for (int k = 0; k < SLOTS - 1; k++) begin
        slot_tick[k] <= slot_tick[k+1];
        slot_phc[k]  <= slot_phc[k+1];
        slot_inc[k]  <= slot_inc[k+1];
      end
      slot_tick[SLOTS-1] <= now_tick;
      slot_phc[SLOTS-1]  <= now_phc;
      slot_inc[SLOTS-1]  <= now_inc;
    end
  end

endmodule
