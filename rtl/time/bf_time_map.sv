// Capture to PHC mapping. A capture up to 1,020 ticks old reads the PHC of
// its own tick back from a ring written every cycle, and an older one is
// extrapolated exactly from the first logged command after it, or from the
// previous tick. Four cycles after the request we answer with that PHC plus
// the quarter-tick interpolation and the port latency, rounded to whole
// nanoseconds.
module bf_time_map
  import bf_pkg::*;
#(
    parameter int HISTORY  = 1024,
    parameter int INC_NS_W = 4,
    parameter int SLOTS    = 5
) (
    input  logic                                                 clk,
    input  logic                                                 rst,
    // Time base
    input  tick_t                                                tick,
    input  logic  [           PhcNsW-1:0]                        phc_ns,
    // Only the upper half of the fraction is kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [         PhcFracW-1:0]                        phc_frac,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [         INC_NS_W-1:0]                        inc_ns,
    input  logic  [         PhcFracW-1:0]                        inc_frac,
    // Command log
    input  logic                                                 landing,
    input  logic  [            SLOTS-1:0]                        slot_valid,
    input  tick_t [            SLOTS-1:0]                        slot_tick,
    input  logic  [            SLOTS-1:0][  PhcNsW+PhcFracW-1:0] slot_phc,
    input  logic  [            SLOTS-1:0][INC_NS_W+PhcFracW-1:0] slot_inc,
    input  logic  [  PhcNsW+PhcFracW-1:0]                        now_phc,
    input  logic  [INC_NS_W+PhcFracW-1:0]                        now_inc,
    // Configuration
    input  logic  [                  7:0]                        delay,
    input  logic  [         NumPorts-1:0][                 31:0] latency,
    // Request and result
    input  logic                                                 req_valid,
    input  port_t                                                req_port,
    input  cap_t                                                 req_cap,
    output logic                                                 rsp_valid,
    output logic  [           PhcNsW-1:0]                        rsp_ts,
    output logic                                                 rsp_clamped
);

  localparam int AddrW = $clog2(HISTORY);
  localparam int StoredFracW = 16;
  localparam int EntryW = PhcNsW + StoredFracW;
  localparam int PhcW = PhcNsW + PhcFracW;
  localparam int IncW = INC_NS_W + PhcFracW;
  localparam int SpanW = TickW - 1;
  // Ages up to this many ticks are read back safely. The margin keeps an
  // entry from being overwritten between the check and the RAM read.
  localparam int MaxAge = HISTORY - 4;
  localparam int StepW = INC_NS_W + PhcFracW + 1;
  localparam int HalfW = TickW / 2;

  typedef logic [PhcW-1:0] wide_t;

  // Tick sum in two halves, the upper one formed for both carries out of the
  // lower one
  typedef struct packed {
    logic [HalfW-1:0] high_carry;
    logic [HalfW-1:0] high;
    logic carry;
    logic [HalfW-1:0] low;
  } split_t;

  // Each carry in enters as the low bit of a one-bit wider add, so that
  // synthesis cannot share the two upper adders into one with an
  // incrementer behind it.
  function automatic split_t add_split(input tick_t a, input tick_t b, input logic carry_in);
    // Bit 0 of a sum only passes the carry in
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HalfW+1:0] low;
    logic [HalfW:0] high_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    split_t result;
    low = {1'b0, a[HalfW-1:0], 1'b1} + {1'b0, b[HalfW-1:0], carry_in};
    high_carry = {a[TickW-1:HalfW], 1'b1} + {b[TickW-1:HalfW], 1'b1};
    result.high_carry = high_carry[HalfW:1];
    result.high = a[TickW-1:HalfW] + b[TickW-1:HalfW];
    result.carry = low[HalfW+1];
    result.low = low[HalfW:1];
    return result;
  endfunction

  function automatic tick_t join_split(input split_t sum);
    return {sum.carry ? sum.high_carry : sum.high, sum.low};
  endfunction

  // Carry-save adder, the carries already moved up by one
  function automatic void compress(input wide_t a, input wide_t b, input wide_t c,
                                   output wide_t sum, output wide_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic [31:0] one_less_delay;
  tick_t tick_less_delay;
  tick_t prev_less_delay;
  tick_t neg_delay;
  logic half_wrapped;

  // Quarter steps of the increment, k * increment / 4, and the same plus one
  // increment for a start in lane 4
  logic [PhcFracW-1:0] three_low;
  logic three_low_carry;
  logic [INC_NS_W+1:0] three_high;
  logic [StepW+1:0] three_steps;
  logic [StepW-1:0] quarter_step[8];

  // Stage 1
  logic s1_valid;
  logic [AddrW-1:0] s1_addr;
  logic [CapFracW:0] s1_frac;
  logic [31:0] s1_latency;
  logic s1_young;
  logic s1_newer;
  logic s1_before_reset;
  logic [SLOTS-1:0] s1_slot_valid;
  split_t [SLOTS-1:0] s1_span;
  split_t s1_now_span;
  logic s1_shift;
  wide_t s1_now_phc;
  logic [IncW-1:0] s1_now_inc;

  // Stage 2
  logic s2_valid;
  logic s2_ring;
  logic [PhcFracW-1:0] s2_adjust_frac;
  logic [32:0] s2_adjust_ns;
  logic s2_clamped;
  wide_t s2_anchor;
  logic [31:0] s2_product_00;
  logic [31:0] s2_product_01;
  logic [30:0] s2_product_10;
  logic [30:0] s2_product_11;
  logic [INC_NS_W+15:0] s2_product_02;
  logic [INC_NS_W+14:0] s2_product_12;

  // Stage 3
  logic s3_valid;
  logic [31:0] s3_mid;
  logic [31:0] s3_high;
  logic s3_low_carry;
  logic s3_mid_carry;
  logic s3_clamped;

  logic [EntryW-1:0] entry;

  // Ring of PHC values, one entry per tick
  bf_ram_1r1w #(
      .DEPTH(HISTORY),
      .WIDTH(EntryW)
  ) u_history (
      .clk  (clk),
      .we   (1'b1),
      .waddr(tick[AddrW-1:0]),
      .wdata({phc_ns, phc_frac[PhcFracW-1-:StoredFracW]}),
      .re   (s1_valid),
      .raddr(s1_addr),
      .rdata(entry)
  );

  // Until the tick passes 2^31 a position with its top bit set lies before
  // the reset
  always_ff @(posedge clk) begin
    if (rst) begin
      half_wrapped <= 1'b0;
    end else if (tick[TickW-1]) begin
      half_wrapped <= 1'b1;
    end
  end

  // The delay is static configuration, so these sums may lag a write by two
  // cycles.
  always_ff @(posedge clk) begin
    if (rst) begin
      one_less_delay  <= 32'd1 - 32'(delay[7:CapFracW]);
      neg_delay       <= 32'd0 - 32'(delay[7:CapFracW]);
      tick_less_delay <= 32'd0 - 32'(delay[7:CapFracW]);
      prev_less_delay <= 32'hFFFF_FFFF - 32'(delay[7:CapFracW]);
    end else begin
      one_less_delay  <= 32'd1 - 32'(delay[7:CapFracW]);
      neg_delay       <= 32'd0 - 32'(delay[7:CapFracW]);
      tick_less_delay <= tick + one_less_delay;
      prev_less_delay <= tick + neg_delay;
    end
  end

  // Quarter steps follow an increment write two cycles late. Three quarters
  // are added in two halves to keep the carry chain short.
  always_ff @(posedge clk) begin
    {three_low_carry, three_low} <= {1'b0, inc_frac} + {1'b0, inc_frac[PhcFracW-2:0], 1'b0};
    three_high <= (INC_NS_W + 2)'(inc_ns) + (INC_NS_W + 2)'({inc_ns, inc_frac[PhcFracW-1]});
    three_steps <= (StepW + 2)'({three_high + (INC_NS_W + 2)'(three_low_carry), three_low});
  end

  always_ff @(posedge clk) begin
    quarter_step[0] <= '0;
    quarter_step[1] <= StepW'({inc_ns, inc_frac} >> 2);
    quarter_step[2] <= StepW'({inc_ns, inc_frac} >> 1);
    quarter_step[3] <= StepW'(three_steps >> 2);
    for (int k = 0; k < 4; k++) begin
      quarter_step[k+4] <= quarter_step[k] + StepW'({inc_ns, inc_frac});
    end
  end

  // Stage 1: position, age, ticks from the position to every anchor
  //
  // An anchor tick minus the position is the age less the anchor's own
  // age. Both ages are below 2^31, so the sign bit of the difference tells
  // whether the anchor lies after the capture. The request arrives late in
  // the cycle, so every difference with it is a split add, and the spans
  // leave the choice of their upper halves to stage 2.
  always_ff @(posedge clk) begin
    logic [CapFracW:0] frac_sum;
    logic [AddrW-1:0] position;
    tick_t position_tick;
    tick_t age;
    tick_t sum;
    tick_t carry;
    logic young;
    frac_sum = (CapFracW + 1)'(req_cap.frac) + (CapFracW + 1)'(delay[CapFracW-1:0]);
    position = req_cap.tick[AddrW-1:0] + AddrW'(delay[7:CapFracW]) + AddrW'(frac_sum[CapFracW]);
    position_tick = req_cap.tick + 32'(delay[7:CapFracW]) + 32'(frac_sum[CapFracW]);
    // The quarter-tick carry enters the subtraction as its carry-in
    age = join_split(add_split(tick_less_delay, ~req_cap.tick, !frac_sum[CapFracW]));
    young = (age[TickW-1:AddrW] == '0) && (age[AddrW-1:0] <= AddrW'(MaxAge));
    if (rst) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= req_valid;
    end
    s1_frac <= {req_cap.lane4, frac_sum[CapFracW-1:0]};
    s1_latency <= latency[req_port];
    s1_newer <= age[TickW-1];
    s1_before_reset <= !half_wrapped && position_tick[TickW-1];
    s1_young <= young;
    s1_addr <= young ? position : tick[AddrW-1:0];
    for (int k = 0; k < SLOTS; k++) begin
      sum = slot_tick[k] ^ neg_delay ^ ~req_cap.tick;
      carry = ((slot_tick[k] & neg_delay) | (slot_tick[k] & ~req_cap.tick) |
               (neg_delay & ~req_cap.tick)) << 1;
      s1_span[k] <= add_split(sum, carry, !frac_sum[CapFracW]);
    end
    s1_slot_valid <= slot_valid;
    s1_now_span <= add_split(prev_less_delay, ~req_cap.tick, !frac_sum[CapFracW]);
    s1_shift <= landing;
    s1_now_phc <= now_phc;
    s1_now_inc <= now_inc;
  end

  // Stage 2: anchor, partial products of its span and increment, and the
  // adjustment (latency, interpolation and half a nanosecond for rounding)
  //
  // The oldest slot after the capture is the anchor. The slots shifted down
  // by one if a command landed in the previous cycle.
  always_ff @(posedge clk) begin
    logic [StepW-1:0] interpolation;
    logic ring;
    logic found;
    logic [SLOTS-1:0] after;
    logic [SLOTS-1:0][SpanW-1:0] spans;
    tick_t slot_span;
    logic [SpanW-1:0] span;
    logic [IncW-1:0] increment;
    wide_t anchor;
    interpolation = quarter_step[s1_frac];
    ring = s1_young || s1_newer || s1_before_reset;
    for (int k = 0; k < SLOTS; k++) begin
      slot_span = join_split(s1_span[k]);
      after[k]  = s1_slot_valid[k] && !slot_span[TickW-1];
      spans[k]  = slot_span[SpanW-1:0];
    end
    found = 1'b0;
    span = SpanW'(join_split(s1_now_span));
    increment = s1_now_inc;
    anchor = s1_now_phc;
    for (int k = 1; k < SLOTS; k++) begin
      if (after[k] && !found) begin
        found = 1'b1;
        span = spans[k];
        increment = slot_inc[k-int'(s1_shift)];
        anchor = slot_phc[k-int'(s1_shift)];
      end
    end
    if (ring) begin
      span = '0;
    end
    if (rst) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
    s2_ring <= ring;
    s2_clamped <= s1_valid && (s1_newer || s1_before_reset || (!ring && after[0]));
    s2_anchor <= anchor;
    s2_product_00 <= span[15:0] * increment[15:0];
    s2_product_01 <= span[15:0] * increment[31:16];
    s2_product_10 <= span[SpanW-1:16] * increment[15:0];
    s2_product_11 <= span[SpanW-1:16] * increment[31:16];
    s2_product_02 <= span[15:0] * increment[IncW-1:32];
    s2_product_12 <= span[SpanW-1:16] * increment[IncW-1:32];
    s2_adjust_frac <= {~interpolation[PhcFracW-1], interpolation[PhcFracW-2:0]};
    s2_adjust_ns <= {s1_latency[31], s1_latency} + 33'(interpolation[StepW-1:PhcFracW]) +
        33'(interpolation[PhcFracW-1]);
  end

  // Stage 3: anchor plus adjustment less the product, in carry-save form,
  // then added in three 32-bit lanes
  //
  // The product is negated as the complement of its two carry-save halves
  // plus two. The anchor enters the last compression, since the ring entry
  // arrives late in the cycle.
  always_ff @(posedge clk) begin
    wide_t anchor;
    wide_t adjust;
    wide_t sum_a;
    wide_t carry_a;
    wide_t sum_b;
    wide_t carry_b;
    wide_t sum_c;
    wide_t carry_c;
    wide_t sum_d;
    wide_t carry_d;
    wide_t sum_e;
    wide_t carry_e;
    wide_t sum_f;
    wide_t carry_f;
    // Only the carry of the fraction lane is kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [32:0] low;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [32:0] mid;
    anchor = s2_ring ? {entry, {(PhcFracW - StoredFracW) {1'b0}}} : s2_anchor;
    adjust = {{31{s2_adjust_ns[32]}}, s2_adjust_ns, s2_adjust_frac};
    compress(PhcW'(s2_product_00), PhcW'(s2_product_01) << 16, PhcW'(s2_product_10) << 16, sum_a,
             carry_a);
    compress(PhcW'(s2_product_11) << 32, PhcW'(s2_product_02) << 32, PhcW'(s2_product_12) << 48,
             sum_b, carry_b);
    compress(sum_a, carry_a, sum_b, sum_c, carry_c);
    compress(sum_c, carry_c, carry_b, sum_d, carry_d);
    compress(~sum_d, ~carry_d, PhcW'(2), sum_e, carry_e);
    compress(sum_e, carry_e, adjust, sum_f, carry_f);
    compress(sum_f, carry_f, anchor, sum_a, carry_a);
    low = {1'b0, sum_a[31:0]} + {1'b0, carry_a[31:0]};
    mid = {1'b0, sum_a[63:32]} + {1'b0, carry_a[63:32]};
    if (rst) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_low_carry <= low[32];
    s3_mid_carry <= mid[32];
    s3_mid <= mid[31:0];
    s3_high <= sum_a[95:64] + carry_a[95:64];
    s3_clamped <= s2_clamped;
  end

  // Stage 4: carries into the result
  always_ff @(posedge clk) begin
    logic high_carry;
    high_carry = s3_mid_carry || (s3_low_carry && (&s3_mid));
    if (rst) begin
      rsp_valid   <= 1'b0;
      rsp_clamped <= 1'b0;
    end else begin
      rsp_valid   <= s3_valid;
      rsp_clamped <= s3_valid && s3_clamped;
    end
    rsp_ts <= {s3_high + 32'(high_carry), s3_low_carry ? s3_mid + 32'd1 : s3_mid};
  end

endmodule
