// Pulse crossing between unrelated clocks. Each source pulse flips a toggle,
// the toggle crosses through bf_sync, and every change seen on the
// destination side gives one destination pulse.
module bf_sync_pulse (
    input  logic src_clk,
    input  logic src_rst,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst,
    output logic dst_pulse
);

  localparam int Stages = 2;

  // A destination reset reaches the source toggle through a synchronizer and
  // the cleared toggle comes back through another, so the destination waits
  // out both crossings and the toggle flop before it compares again
  localparam int SettleCycles = 2 * Stages + 4;
  localparam int SettleWidth = $clog2(SettleCycles + 1);

  logic                   src_toggle;
  logic                   dst_rst_at_src;
  logic                   dst_toggle;
  logic                   dst_toggle_last;
  logic [SettleWidth-1:0] dst_settle;

  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_reset_sync (
      .clk(src_clk),
      .rst(1'b0),
      .d  (dst_rst),
      .q  (dst_rst_at_src)
  );

  // Source toggle
  // Only a reset of both sides clears the toggle. A change of the toggle
  // during a reset of the source alone would reach the destination as a
  // pulse that was never sent.
  always_ff @(posedge src_clk) begin
    if (src_rst && dst_rst_at_src) begin
      src_toggle <= 1'b0;
    end else if (src_pulse && !src_rst) begin
      src_toggle <= ~src_toggle;
    end
  end

  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_toggle_sync (
      .clk(dst_clk),
      .rst(dst_rst),
      .d  (src_toggle),
      .q  (dst_toggle)
  );

  // Change detect
  // After a destination reset the synchronizer restarts from zero and the
  // toggle may still be cleared from the source side, so we only follow the
  // level until it has settled. Pulses sent in that window are lost.
  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_toggle_last <= 1'b0;
      dst_settle      <= '0;
      dst_pulse       <= 1'b0;
    end else begin
      dst_toggle_last <= dst_toggle;
      if (dst_settle != SettleWidth'(SettleCycles)) begin
        dst_settle <= dst_settle + 1'b1;
      end
      dst_pulse <= (dst_settle == SettleWidth'(SettleCycles)) && (dst_toggle != dst_toggle_last);
    end
  end

endmodule
