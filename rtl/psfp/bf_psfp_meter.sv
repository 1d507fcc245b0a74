// Two-rate three-color flow meters of the stream policing stage.
// Each request reads its meter, refills both buckets for the ticks since the
// meter's last frame, colors the frame and writes the meter back six cycles
// later. Requests of one meter may follow each other two cycles apart, so
// every write is forwarded to the requests behind it until the RAM holds it.
// Idle meters are refreshed in spare cycles so that the 32-bit last tick
// never wraps past a frame.
module bf_psfp_meter
  import bf_pkg::*;
#(
    parameter int METERS = StreamsMax
) (
    input  logic                       clk,
    input  logic                       rst,
    input  tick_t                      tick,
    input  logic                       sweep,
    input  logic  [$clog2(METERS)-1:0] sweep_addr,
    // Request, pipeline cycle 1
    input  logic                       req_valid,
    input  logic                       req_write,
    input  logic                       req_read,
    input  logic  [$clog2(METERS)-1:0] req_index,
    input  len_t                       req_len,
    input  logic                       req_dei,
    input  tick_t                      req_tick,
    input  logic  [     MgmtDataW-1:0] req_data,
    // Result, pipeline cycle 6
    output logic                       result_valid,
    output logic                       result_yellow,
    output logic                       result_drop,
    output logic  [     MgmtDataW-1:0] result_data
);

  localparam int AddrW = $clog2(METERS);
  localparam int RateW = 18;
  localparam int BurstW = 15;
  localparam int FracW = 14;
  localparam int BucketW = BurstW + FracW;
  localparam int DtW = 29;
  localparam int HalfW = 14;
  localparam int ScanPeriodW = 8;
  // A write is in the RAM for reads issued seven cycles after it was issued.
  // Cycle 2 forwards from distance 2 to 6 and stage X completes the buckets
  // of distance 2 to 4, so two history entries past the write are enough.
  localparam int HistoryDepth = 2;
  localparam tick_t DtLimit = tick_t'(1) << 28;
  localparam tick_t RefreshAge = tick_t'(1) << 29;

  typedef logic [BucketW-1:0] bucket_t;
  typedef logic signed [31:0] sum_t;

  typedef struct packed {
    logic [RateW-1:0] cir;
    logic [BurstW-1:0] cbs;
    logic [RateW-1:0] eir;
    logic [BurstW-1:0] ebs;
    logic coupling;
    logic color_aware;
    logic drop_yellow;
    logic red_enable;
    logic all_red;
    bucket_t committed;
    bucket_t excess;
    tick_t last;
  } meter_t;

  typedef enum logic [1:0] {
    KIND_FRAME,
    KIND_READ,
    KIND_WRITE,
    KIND_SCAN
  } kind_e;

  // Operation as it travels down the pipeline
  typedef struct packed {
    kind_e kind;
    logic [AddrW-1:0] index;
    len_t len;
    logic dei;
    tick_t tick;
  } op_t;

  // Table layout in the management data words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic meter_t meter_from_data(logic [MgmtDataW-1:0] data);
    meter_t meter;
    meter             = '0;
    meter.cir         = data[0+:RateW];
    meter.cbs         = data[32+:BurstW];
    meter.eir         = data[64+:RateW];
    meter.ebs         = data[96+:BurstW];
    meter.coupling    = data[128];
    meter.color_aware = data[129];
    meter.drop_yellow = data[130];
    meter.red_enable  = data[131];
    meter.all_red     = data[132];
    return meter;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [MgmtDataW-1:0] meter_to_data(meter_t meter);
    logic [MgmtDataW-1:0] data;
    data               = '0;
    data[0+:RateW]     = meter.cir;
    data[32+:BurstW]   = meter.cbs;
    data[64+:RateW]    = meter.eir;
    data[96+:BurstW]   = meter.ebs;
    data[128]          = meter.coupling;
    data[129]          = meter.color_aware;
    data[130]          = meter.drop_yellow;
    data[131]          = meter.red_enable;
    data[132]          = meter.all_red;
    data[160+:BucketW] = meter.committed;
    data[192+:BucketW] = meter.excess;
    data[224+:TickW]   = meter.last;
    return data;
  endfunction

  function automatic bucket_t burst_units(logic [BurstW-1:0] burst);
    return {burst, FracW'(0)};
  endfunction

  // Stage registers, named by pipeline cycle
  logic valid1, valid2, valid3, valid4, valid5;
  op_t op1, op2, op3, op4;
  // The last stage needs only the kind and the DEI bit
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddrW-1:0] index6;
  logic write1, write2, write3, write4, write5, write6;
  meter_t ram_rdata;
  meter_t meter2, meter3, meter4, meter5, meter6;

  // Result history after the write, for forwarding
  logic [HistoryDepth-1:0] history_valid;
  logic [AddrW-1:0] history_index[HistoryDepth];
  meter_t history_meter[HistoryDepth];

  // Refresh
  logic [ScanPeriodW-1:0] scan_timer;
  logic scan_due;
  logic [AddrW-1:0] scan_addr;
  logic scan_issue;
  logic issue_valid;
  op_t issue_op;

  always_ff @(posedge clk) begin
    if (rst) begin
      scan_timer <= '0;
      scan_due   <= 1'b0;
      scan_addr  <= '0;
    end else if (!sweep) begin
      scan_timer <= scan_timer + 1'b1;
      if (scan_timer == '1) begin
        scan_due <= 1'b1;
      end
      if (scan_issue) begin
        scan_due  <= 1'b0;
        scan_addr <= scan_addr + 1'b1;
        if (scan_addr == AddrW'(METERS - 1)) begin
          scan_addr <= '0;
        end
      end
    end
  end

  assign scan_issue = scan_due && !req_valid && !sweep;

  always_comb begin
    issue_valid    = req_valid || scan_issue;
    issue_op.index = req_valid ? req_index : scan_addr;
    issue_op.len   = req_len;
    issue_op.dei   = req_dei;
    issue_op.tick  = req_valid ? req_tick : tick;
    if (!req_valid) begin
      issue_op.kind = KIND_SCAN;
    end else if (req_write) begin
      issue_op.kind = KIND_WRITE;
    end else if (req_read) begin
      issue_op.kind = KIND_READ;
    end else begin
      issue_op.kind = KIND_FRAME;
    end
  end

  // Meter RAM
  logic we;
  logic [AddrW-1:0] waddr;
  meter_t wdata;

  bf_ram_1r1w #(
      .DEPTH(METERS),
      .WIDTH($bits(meter_t))
  ) u_meters (
      .clk  (clk),
      .we   (sweep || we),
      .waddr(sweep ? sweep_addr : waddr),
      .wdata(sweep ? '0 : wdata),
      .re   (issue_valid),
      .raddr(issue_op.index),
      .rdata(ram_rdata)
  );

  // Pipeline valid bits
  always_ff @(posedge clk) begin
    if (rst) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
      valid4 <= 1'b0;
      valid5 <= 1'b0;
      write2 <= 1'b0;
      write3 <= 1'b0;
      write4 <= 1'b0;
      write5 <= 1'b0;
      write6 <= 1'b0;
    end else begin
      valid1 <= issue_valid;
      valid2 <= valid1;
      valid3 <= valid2;
      valid4 <= valid3;
      valid5 <= valid4;
      write2 <= write1;
      write3 <= write2;
      write4 <= write3;
      write5 <= write4;
      write6 <= write5;
    end
  end

  // Data of the stage registers
  logic [MgmtDataW-1:0] data1;

  always_ff @(posedge clk) begin
    op1 <= issue_op;
    data1 <= req_data;
    op2 <= op1;
    op3 <= op2;
    op4 <= op3;
    op5 <= op4;
    index6 <= op5.index;
  end

  // Cycle 2: newest configuration and last tick, elapsed ticks

  meter_t meter1;
  tick_t elapsed1;
  logic [DtW-1:0] dt1;

  // Writes ahead that the RAM word does not hold yet, newest last. Stages 3
  // to 5 carry a resolved configuration and last tick but old buckets, which
  // stage X replaces. Only a refresh can be one cycle ahead, and a frame
  // behind it needs nothing from it.
  always_comb begin
    meter1 = ram_rdata;
    for (int k = HistoryDepth - 1; k >= 0; k--) begin
      if (history_valid[k] && history_index[k] == op1.index) begin
        meter1 = history_meter[k];
      end
    end
    if (write6 && index6 == op1.index) begin
      meter1 = meter6;
    end
    if (write5 && op5.index == op1.index) begin
      meter1 = meter5;
    end
    if (write4 && op4.index == op1.index) begin
      meter1 = meter4;
    end
    if (write3 && op3.index == op1.index) begin
      meter1 = meter3;
    end

    elapsed1 = op1.tick - meter1.last;
    if (elapsed1[TickW-1]) begin
      dt1 = '0;
    end else if (elapsed1 >= DtLimit) begin
      dt1 = DtW'(DtLimit);
    end else begin
      dt1 = DtW'(elapsed1);
    end

    write1 = 1'b0;
    unique case (op1.kind)
      KIND_FRAME: begin
        write1 = 1'b1;
        if (!elapsed1[TickW-1]) begin
          meter1.last = op1.tick;
        end
      end
      KIND_WRITE: begin
        write1 = 1'b1;
        meter1 = meter_from_data(data1);
        meter1.committed = burst_units(meter1.cbs);
        meter1.excess = burst_units(meter1.ebs);
        meter1.last = op1.tick;
      end
      // A refresh sees the last tick of any write ahead of it, which is
      // recent, so it never overwrites a newer entry with an old one
      KIND_SCAN: begin
        write1 = (tick - meter1.last) >= RefreshAge;
        meter1.last = tick - RefreshAge;
      end
      default: ;
    endcase
    write1 = write1 && valid1;
  end

  // Cycle 3: refill products

  logic [DtW-1:0] dt2;
  logic [RateW+DtW-HalfW-1:0] committed_high3;
  logic [RateW+HalfW-1:0] committed_low3;
  logic [RateW+DtW-HalfW-1:0] excess_high3;
  logic [RateW+HalfW-1:0] excess_low3;
  logic fits_committed3;
  logic fits_excess3;
  logic [BucketW:0] limit_committed3;
  bucket_t committed_less3;
  bucket_t excess_less3;

  always_ff @(posedge clk) begin
    meter2 <= meter1;
    dt2    <= dt1;
  end

  always_ff @(posedge clk) begin
    meter3 <= meter2;
    committed_high3 <= (RateW + DtW - HalfW)'(meter2.cir * dt2[DtW-1:HalfW]);
    committed_low3 <= (RateW + HalfW)'(meter2.cir * dt2[HalfW-1:0]);
    excess_high3 <= (RateW + DtW - HalfW)'(meter2.eir * dt2[DtW-1:HalfW]);
    excess_low3 <= (RateW + HalfW)'(meter2.eir * dt2[HalfW-1:0]);
    fits_committed3 <= ({4'd0, op2.len} <= meter2.cbs);
    fits_excess3 <= ({4'd0, op2.len} <= meter2.ebs);
    limit_committed3 <= (BucketW + 1)'(burst_units(
        meter2.cbs
    )) + (BucketW + 1)'(burst_units(
        meter2.ebs
    ));
    committed_less3 <= burst_units(meter2.cbs - BurstW'(op2.len));
    excess_less3 <= burst_units(meter2.ebs - BurstW'(op2.len));
  end

  // Cycle 4: refill amounts, limited to what can fill the buckets

  logic [31:0] committed_sum3;
  logic [31:0] excess_sum3;
  logic committed_huge3;
  logic excess_huge3;
  logic [BucketW:0] refill_committed4;
  bucket_t refill_excess4;
  logic fits_committed4;
  logic fits_excess4;
  bucket_t committed_less4;
  bucket_t excess_less4;

  always_comb begin
    committed_huge3 = (committed_high3[RateW+DtW-HalfW-1:17] != '0) || committed_low3[31];
    excess_huge3 = (excess_high3[RateW+DtW-HalfW-1:17] != '0) || excess_low3[31];
    committed_sum3 = {1'b0, committed_high3[16:0], HalfW'(0)} + {1'b0, committed_low3[30:0]};
    excess_sum3 = {1'b0, excess_high3[16:0], HalfW'(0)} + {1'b0, excess_low3[30:0]};
  end

  always_ff @(posedge clk) begin
    meter4          <= meter3;
    fits_committed4 <= fits_committed3;
    fits_excess4    <= fits_excess3;
    committed_less4 <= committed_less3;
    excess_less4    <= excess_less3;
    if (committed_huge3 || committed_sum3 > 32'(limit_committed3)) begin
      refill_committed4 <= limit_committed3;
    end else begin
      refill_committed4 <= (BucketW + 1)'(committed_sum3);
    end
    if (excess_huge3 || excess_sum3 > 32'(burst_units(meter3.ebs))) begin
      refill_excess4 <= burst_units(meter3.ebs);
    end else begin
      refill_excess4 <= BucketW'(excess_sum3);
    end
  end

  // Cycle 5, stage X: every bucket sum the decision can need

  bucket_t committed_base;
  bucket_t excess_base;
  logic all_red_base;
  sum_t len_units;
  sum_t committed_units;
  sum_t excess_units;
  sum_t refill_c;
  sum_t refill_e;
  sum_t committed_refilled;
  sum_t excess_refilled;

  // Buckets of the newest write ahead, which is at least two cycles old
  always_comb begin
    committed_base = meter4.committed;
    excess_base    = meter4.excess;
    all_red_base   = meter4.all_red;
    for (int k = HistoryDepth - 1; k >= 0; k--) begin
      if (history_valid[k] && history_index[k] == op4.index) begin
        committed_base = history_meter[k].committed;
        excess_base    = history_meter[k].excess;
        all_red_base   = history_meter[k].all_red;
      end
    end
    if (write6 && index6 == op4.index) begin
      committed_base = meter6.committed;
      excess_base    = meter6.excess;
      all_red_base   = meter6.all_red;
    end
  end

  // Each sum is at most C + 3E, below 2^31 with 29-bit buckets
  always_comb begin
    len_units          = sum_t'({op4.len, FracW'(0)});
    committed_units    = sum_t'(burst_units(meter4.cbs));
    excess_units       = sum_t'(burst_units(meter4.ebs));
    refill_c           = sum_t'(refill_committed4);
    refill_e           = sum_t'(refill_excess4);
    committed_refilled = sum_t'(committed_base) + refill_c;
    excess_refilled    = sum_t'(excess_base) + refill_e;
  end

  // Only the signs and the low bucket bits of the sums are kept. Where a
  // sum is selected as a bucket it is known to lie between 0 and the limit.
  bucket_t committed_sum5;
  logic committed_overflow5;
  logic committed_fits5;
  bucket_t committed_after5;
  bucket_t excess_sum5;
  bucket_t excess_coupled5;
  logic excess_fits5;
  logic excess_coupled_fits5;
  bucket_t excess_after5;
  bucket_t excess_coupled_after5;
  logic excess_full5;
  logic excess_coupled_full5;
  logic fits_committed5;
  logic fits_excess5;
  bucket_t committed_less5;
  bucket_t excess_less5;
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t committed_over;
  sum_t committed_after;
  sum_t excess_coupled;
  sum_t excess_after;
  sum_t excess_coupled_after;
  sum_t excess_over;
  sum_t excess_coupled_over;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    committed_over       = committed_refilled - committed_units;
    committed_after      = committed_refilled - len_units;
    excess_coupled       = excess_refilled + committed_refilled - committed_units;
    excess_after         = excess_refilled - len_units;
    excess_coupled_after = excess_refilled + committed_refilled - committed_units - len_units;
    excess_over          = excess_refilled - excess_units;
    excess_coupled_over  = excess_refilled + committed_refilled - committed_units - excess_units;
  end

  // The meter of cycle 6 leaves on result_data, so it is reset and held
  // between operations. It comes from a RAM word that has no reset.
  always_ff @(posedge clk) begin
    if (rst) begin
      meter5 <= '0;
    end else if (valid4) begin
      meter5 <= meter4;
      if (op4.kind != KIND_WRITE) begin
        meter5.all_red <= all_red_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    fits_committed5       <= fits_committed4;
    fits_excess5          <= fits_excess4;
    committed_less5       <= committed_less4;
    excess_less5          <= excess_less4;
    committed_sum5        <= bucket_t'(committed_refilled);
    committed_overflow5   <= !committed_over[31];
    committed_fits5       <= !committed_after[31];
    committed_after5      <= bucket_t'(committed_after);
    excess_sum5           <= bucket_t'(excess_refilled);
    excess_coupled5       <= bucket_t'(excess_coupled);
    excess_fits5          <= !excess_after[31];
    excess_coupled_fits5  <= !excess_coupled_after[31];
    excess_after5         <= bucket_t'(excess_after);
    excess_coupled_after5 <= bucket_t'(excess_coupled_after);
    excess_full5          <= !excess_over[31];
    excess_coupled_full5  <= !excess_coupled_over[31];
  end

  // Cycle 6, stage Y: color and new buckets from signs and selects only

  logic coupled;
  logic excess_full;
  logic excess_fits;
  logic in_yellow;
  logic green;
  logic yellow;
  logic red;
  bucket_t committed_new;
  bucket_t excess_new;
  bucket_t excess_pick;
  bucket_t excess_pick_after;
  meter_t meter_y;

  always_comb begin
    coupled           = meter5.coupling && committed_overflow5;
    excess_pick       = coupled ? excess_coupled5 : excess_sum5;
    excess_pick_after = coupled ? excess_coupled_after5 : excess_after5;
    excess_full       = coupled ? excess_coupled_full5 : excess_full5;
    excess_fits       = coupled ? excess_coupled_fits5 : excess_fits5;
    in_yellow         = meter5.color_aware && op5.dei;

    green             = !meter5.all_red && !in_yellow && fits_committed5 && committed_fits5;
    yellow            = !meter5.all_red && !green && (excess_full ? fits_excess5 : excess_fits);
    red               = !green && !yellow;

    if (green) begin
      committed_new = committed_overflow5 ? committed_less5 : committed_after5;
    end else begin
      committed_new = committed_overflow5 ? burst_units(meter5.cbs) : committed_sum5;
    end
    if (yellow) begin
      excess_new = excess_full ? excess_less5 : excess_pick_after;
    end else begin
      excess_new = excess_full ? burst_units(meter5.ebs) : excess_pick;
    end

    meter_y = meter5;
    if (op5.kind == KIND_FRAME) begin
      meter_y.committed = committed_new;
      meter_y.excess    = excess_new;
      meter_y.all_red   = meter5.all_red || (red && meter5.red_enable);
    end
  end

  // Buckets that a read returns follow the same forwarding as a frame's
  bucket_t committed_read5;
  bucket_t excess_read5;

  always_ff @(posedge clk) begin
    if (rst) begin
      committed_read5 <= '0;
      excess_read5    <= '0;
    end else if (valid4) begin
      committed_read5 <= committed_base;
      excess_read5    <= excess_base;
    end
  end

  always_comb begin
    meter_t shown;
    shown           = meter5;
    shown.committed = committed_read5;
    shown.excess    = excess_read5;
    result_valid    = valid5 && (op5.kind != KIND_SCAN);
    result_yellow   = op5.kind == KIND_FRAME && yellow;
    result_drop     = op5.kind == KIND_FRAME && (red || (yellow && meter5.drop_yellow));
    result_data     = meter_to_data(shown);
  end

  // Cycle 7: write and history

  always_ff @(posedge clk) begin
    meter6 <= meter_y;
  end

  assign we    = write6;
  assign waddr = index6;
  assign wdata = meter6;

  always_ff @(posedge clk) begin
    if (rst) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[HistoryDepth-2:0], write6};
    end
  end

  always_ff @(posedge clk) begin
    history_index[0] <= index6;
    history_meter[0] <= meter6;
    for (int k = 1; k < HistoryDepth; k++) begin
      history_index[k] <= history_index[k-1];
      history_meter[k] <= history_meter[k-1];
    end
  end

endmodule
