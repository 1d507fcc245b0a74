// Crossing of a configuration word as a whole. The source copies its input
// into a holding register and flips a request toggle, the destination loads
// the holding register once the toggle has come through bf_sync and answers
// with its own toggle. A new value waits until the answer is back, and the
// latest input is sent again then, so a write is delayed but never lost.
module bf_sync_word #(
    parameter int               WIDTH       = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             src_clk,
    input  logic             src_rst,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst,
    output logic [WIDTH-1:0] dst_data
);

  localparam int Stages = 2;

  // Cycles that each side waits after its own reset before it sends or
  // loads. A reset of both sides clears the toggles on each side at its own
  // time, and the wait covers the round trip of the synchronizers for clock
  // periods up to three times apart, so a cleared toggle is never taken for
  // a fresh request or answer while the holding register moves.
  localparam int SettleCycles = 16;
  localparam int SettleWidth = $clog2(SettleCycles + 1);

  // Reset status of the other side. These synchronizers have no reset of
  // their own, because they must show a reset of the other side while their
  // own side is in reset too.
  logic src_rst_at_dst;
  logic dst_rst_at_src;

  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_dst_rst_sync (
      .clk(src_clk),
      .rst(1'b0),
      .d  (dst_rst),
      .q  (dst_rst_at_src)
  );

  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_src_rst_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (src_rst),
      .q  (src_rst_at_dst)
  );

  // Source side
  logic [WIDTH-1:0] crossing_word;
  logic request;
  logic answer;
  logic answer_at_src;
  logic [SettleWidth-1:0] src_settle;
  logic src_ready;
  logic send;

  // A reset of one side alone keeps the toggles and both copies, so the
  // handshake in flight completes afterwards and the destination never holds
  // a value other than one that was sent.
  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_answer_sync (
      .clk(src_clk),
      .rst(1'b0),
      .d  (answer),
      .q  (answer_at_src)
  );

  assign src_ready = src_settle == SettleWidth'(SettleCycles);
  assign send = !src_rst && src_ready && (request == answer_at_src) && (src_data != crossing_word);

  always_ff @(posedge src_clk) begin
    if (src_rst) begin
      src_settle <= '0;
    end else if (!src_ready) begin
      src_settle <= src_settle + 1'b1;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_rst && dst_rst_at_src) begin
      crossing_word <= RESET_VALUE;
      request       <= 1'b0;
    end else if (send) begin
      crossing_word <= src_data;
      request       <= ~request;
    end
  end

  // Destination side
  logic request_at_dst;
  logic [SettleWidth-1:0] dst_settle;
  logic dst_ready;

  bf_sync #(
      .WIDTH (1),
      .STAGES(Stages)
  ) u_request_sync (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (request),
      .q  (request_at_dst)
  );

  assign dst_ready = dst_settle == SettleWidth'(SettleCycles);

  always_ff @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_settle <= '0;
    end else if (!dst_ready) begin
      dst_settle <= dst_settle + 1'b1;
    end
  end

  // The holding register has been stable for at least the synchronizer
  // delay when the toggle arrives, and stays so until the answer is back,
  // so it is sampled here without a synchronizer.
  always_ff @(posedge dst_clk) begin
    if (dst_rst && src_rst_at_dst) begin
      dst_data <= RESET_VALUE;
      answer   <= 1'b0;
    end else if (!dst_rst && dst_ready && (request_at_dst != answer)) begin
      dst_data <= crossing_word;
      answer   <= request_at_dst;
    end
  end

endmodule
