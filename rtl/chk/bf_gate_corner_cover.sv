// Corner cases of the gate list engine, as counted cover points
module bf_gate_corner_cover #(
    parameter int GATES = 8,
    parameter int HORIZON_W = 20,
    parameter int PHC_W = 64
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 running,
    input logic                 pending,
    input logic                 change_take,
    input logic                 change_left_valid,
    input logic [HORIZON_W-1:0] change_left,
    input logic                 next_known,
    input logic [HORIZON_W-1:0] next_left,
    input logic [    GATES-1:0] next_closes,
    input logic [    GATES-1:0] gates,
    input logic [    PHC_W-1:0] phc_ahead_ns
);

  // A maximum frame with preamble and gap at 10 Gb/s takes about 1,234 ns
  localparam logic [HORIZON_W-1:0] GuardBandNs = HORIZON_W'(1240);

  // List change inside a guard band
  logic in_guard_band;
  logic in_guard_band_last;

  assign in_guard_band = running && pending && change_left_valid && next_known &&
      |(gates & next_closes) && change_left < next_left && next_left - change_left < GuardBandNs;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_guard_band_last <= 1'b0;
    end else begin
      in_guard_band_last <= in_guard_band;
    end
  end

  c_change_in_guard_band :
  cover property (@(posedge clk) disable iff (rst) change_take && in_guard_band_last);

  // Backward step while a list runs
  logic [PHC_W-1:0] phc_last;
  logic phc_last_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      phc_last_valid <= 1'b0;
    end else begin
      phc_last_valid <= 1'b1;
    end
    phc_last <= phc_ahead_ns;
  end

  c_backward_step_while_running :
  cover property (@(posedge clk) disable iff (rst)
                  phc_last_valid && running && phc_ahead_ns < phc_last);

endmodule

bind bf_gate_executor bf_gate_corner_cover #(
    .GATES    (GATES),
    .HORIZON_W(bf_pkg::GateHorizonW),
    .PHC_W    (bf_pkg::PhcNsW)
) u_corner_cover (
    .clk              (clk),
    .rst              (rst),
    .running          (running),
    .pending          (pending),
    .change_take      (change_take),
    .change_left_valid(change_left_valid),
    .change_left      (change_left),
    .next_known       (next_known),
    .next_left        (next_left),
    .next_closes      (next_closes),
    .gates            (gates),
    .phc_ahead_ns     (phc_ahead_ns)
);
