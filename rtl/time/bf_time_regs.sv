// Register window of the time unit
module bf_time_regs
  import bf_pkg::*;
#(
    parameter int INC_NS_W = 4,
    parameter int LEVEL_W  = 3
) (
    input  logic                                     clk,
    input  logic                                     rst,
           bf_reg_if.dev                             regs,
    // PHC
    input  logic         [  PhcNsW-1:0]              phc_ns,
    input  logic         [PhcFracW-1:0]              phc_frac,
    input  logic                                     busy,
    output logic                                     inc_write,
    output logic         [INC_NS_W-1:0]              inc_ns,
    output logic         [PhcFracW-1:0]              inc_frac,
    output logic                                     step_write,
    output logic         [  PhcNsW-1:0]              step_delta,
    output logic                                     set_write,
    output logic         [  PhcNsW-1:0]              set_ns,
    output logic         [PhcFracW-1:0]              set_frac,
    // Capture mapping
    output logic         [         7:0]              rx_delay,
    output logic         [         7:0]              tx_delay,
    output logic         [NumPorts-1:0][       31:0] rx_latency,
    output logic         [NumPorts-1:0][       31:0] tx_latency,
    input  logic                                     rx_clamped,
    input  logic                                     tx_clamped,
    input  logic         [NumPorts-1:0][LEVEL_W-1:0] txts_level,
    input  logic         [NumPorts-1:0]              txts_drop,
    // PPS
    output logic                                     pps_enable,
    output logic         [        31:0]              pps_width,
    output logic         [        31:0]              pps_period,
    output logic                                     pps_target_write,
    output logic         [  PhcNsW-1:0]              pps_target_value,
    input  logic         [  PhcNsW-1:0]              pps_target,
    input  logic                                     pps_rise,
    output logic                                     irq
);

  // Offsets
  localparam logic [15:0] OffPhcLow = 16'h0000;
  localparam logic [15:0] OffPhcHigh = 16'h0004;
  localparam logic [15:0] OffSnapshot = 16'h0008;
  localparam logic [15:0] OffSnapLow = 16'h0010;
  localparam logic [15:0] OffSnapHigh = 16'h0014;
  localparam logic [15:0] OffSnapFrac = 16'h0018;
  localparam logic [15:0] OffIncFrac = 16'h0020;
  localparam logic [15:0] OffIncNs = 16'h0024;
  localparam logic [15:0] OffStepLow = 16'h0028;
  localparam logic [15:0] OffStepHigh = 16'h002C;
  localparam logic [15:0] OffSetFrac = 16'h0030;
  localparam logic [15:0] OffSetLow = 16'h0034;
  localparam logic [15:0] OffSetHigh = 16'h0038;
  localparam logic [15:0] OffRxDelay = 16'h0040;
  localparam logic [15:0] OffTxDelay = 16'h0044;
  localparam logic [15:0] OffRxClamped = 16'h0048;
  localparam logic [15:0] OffTxClamped = 16'h004C;
  localparam logic [15:0] OffPpsControl = 16'h0060;
  localparam logic [15:0] OffPpsWidth = 16'h0064;
  localparam logic [15:0] OffPpsPeriod = 16'h0068;
  localparam logic [15:0] OffPpsTargetLow = 16'h0070;
  localparam logic [15:0] OffPpsTargetHigh = 16'h0074;
  localparam logic [15:0] OffIrqStatus = 16'h0080;
  localparam logic [15:0] OffIrqMask = 16'h0084;
  localparam logic [15:0] OffLatencyBase = 16'h0100;
  localparam logic [15:0] OffTxtsBase = 16'h0140;

  // Reset values
  localparam logic [PhcFracW-1:0] IncFracReset = 32'h3333_3333;
  localparam logic [INC_NS_W-1:0] IncNsReset = INC_NS_W'(3);
  localparam logic [7:0] RxDelayReset = 8'd18;
  localparam logic [7:0] TxDelayReset = 8'd34;
  localparam int IrqBits = 3;

  logic access;
  logic [15:0] offset;
  logic latency_hit;
  logic latency_tx;
  port_t latency_port;
  logic [4:0] txts_index;
  logic txts_hit;
  logic txts_drops_read;
  port_t txts_port;
  logic hit;
  logic read_only;
  logic write_ok;
  logic [31:0] current;
  logic [31:0] merged;
  logic [31:0] strobe_mask;

  // Staged halves and held high words
  logic [31:0] step_low;
  logic [31:0] set_low;
  logic [31:0] pps_target_low;
  logic [15:0] hold_offset;
  logic [31:0] hold_value;

  // Snapshot and status
  logic [PhcNsW-1:0] snap_ns;
  logic [PhcFracW-1:0] snap_frac;
  logic [31:0] rx_clamped_count;
  logic [31:0] tx_clamped_count;
  logic [NumPorts-1:0][31:0] txts_drop_count;
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_mask;

  // A command takes one more cycle to reach the PHC pipeline and raise busy
  assign access = regs.req && !regs.ack && !busy && !inc_write && !step_write && !set_write;
  assign offset = regs.addr[15:0];
  assign latency_hit = (offset[15:8] == OffLatencyBase[15:8]) &&
      (offset[7:3] < 5'(NumPorts)) && (offset[1:0] == 2'b00);
  assign latency_tx = offset[2];
  assign latency_port = offset[3+:PortW];

  // Per-port two-step level and drop count pairs
  assign txts_index = offset[7:3] - OffTxtsBase[7:3];
  assign txts_hit = (offset[15:8] == OffTxtsBase[15:8]) && (offset[7:3] >= OffTxtsBase[7:3]) &&
      (txts_index < 5'(NumPorts)) && (offset[1:0] == 2'b00);
  assign txts_drops_read = offset[2];
  assign txts_port = txts_index[PortW-1:0];

  // Read value and decode
  always_comb begin
    hit = 1'b1;
    read_only = 1'b0;
    current = '0;
    if (latency_hit) begin
      current = latency_tx ? tx_latency[latency_port] : rx_latency[latency_port];
    end else if (txts_hit) begin
      current   = txts_drops_read ? txts_drop_count[txts_port] : 32'(txts_level[txts_port]);
      read_only = 1'b1;
    end else begin
      unique case (offset)
        OffPhcLow: begin
          current   = phc_ns[31:0];
          read_only = 1'b1;
        end
        OffPhcHigh: begin
          current   = (hold_offset == OffPhcHigh) ? hold_value : phc_ns[63:32];
          read_only = 1'b1;
        end
        OffSnapshot: current = '0;
        OffSnapLow: begin
          current   = snap_ns[31:0];
          read_only = 1'b1;
        end
        OffSnapHigh: begin
          current   = snap_ns[63:32];
          read_only = 1'b1;
        end
        OffSnapFrac: begin
          current   = snap_frac;
          read_only = 1'b1;
        end
        OffIncFrac: current = inc_frac;
        OffIncNs: current = 32'(inc_ns);
        OffStepLow: current = step_low;
        OffStepHigh: current = step_delta[63:32];
        OffSetFrac: current = set_frac;
        OffSetLow: current = set_low;
        OffSetHigh: current = set_ns[63:32];
        OffRxDelay: current = 32'(rx_delay);
        OffTxDelay: current = 32'(tx_delay);
        OffRxClamped: begin
          current   = rx_clamped_count;
          read_only = 1'b1;
        end
        OffTxClamped: begin
          current   = tx_clamped_count;
          read_only = 1'b1;
        end
        OffPpsControl: current = 32'(pps_enable);
        OffPpsWidth: current = pps_width;
        OffPpsPeriod: current = pps_period;
        OffPpsTargetLow: current = pps_target[31:0];
        OffPpsTargetHigh:
        current = (hold_offset == OffPpsTargetHigh) ? hold_value : pps_target[63:32];
        OffIrqStatus: current = 32'(irq_status);
        OffIrqMask: current = 32'(irq_mask);
        default: hit = 1'b0;
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  assign merged = (regs.wdata & strobe_mask) | (current & ~strobe_mask);

  // Range checks
  always_comb begin
    write_ok = hit && !read_only;
    unique case (offset)
      OffIncNs: write_ok = merged[31:INC_NS_W] == '0;
      OffRxDelay, OffTxDelay: write_ok = merged[31:8] == '0;
      OffPpsControl: write_ok = merged[31:1] == '0;
      OffIrqMask: write_ok = merged[31:IrqBits] == '0;
      default: ;
    endcase
  end

  // Writes
  always_ff @(posedge clk) begin
    if (rst) begin
      inc_frac         <= IncFracReset;
      inc_ns           <= IncNsReset;
      step_low         <= '0;
      step_delta       <= '0;
      set_low          <= '0;
      set_frac         <= '0;
      set_ns           <= '0;
      rx_delay         <= RxDelayReset;
      tx_delay         <= TxDelayReset;
      rx_latency       <= '0;
      tx_latency       <= '0;
      pps_enable       <= 1'b0;
      pps_width        <= '0;
      pps_period       <= '0;
      pps_target_low   <= '0;
      pps_target_value <= '0;
      irq_mask         <= '0;
      inc_write        <= 1'b0;
      step_write       <= 1'b0;
      set_write        <= 1'b0;
      pps_target_write <= 1'b0;
    end else begin
      inc_write        <= 1'b0;
      step_write       <= 1'b0;
      set_write        <= 1'b0;
      pps_target_write <= 1'b0;
      if (access && regs.we && write_ok && regs.wstrb != '0) begin
        if (latency_hit) begin
          if (latency_tx) begin
            tx_latency[latency_port] <= merged;
          end else begin
            rx_latency[latency_port] <= merged;
          end
        end
        unique case (offset)
          OffIncFrac: inc_frac <= merged;
          OffIncNs: begin
            inc_ns    <= INC_NS_W'(merged);
            inc_write <= 1'b1;
          end
          OffStepLow: step_low <= merged;
          OffStepHigh: begin
            step_delta <= {merged, step_low};
            step_write <= 1'b1;
          end
          OffSetFrac: set_frac <= merged;
          OffSetLow: set_low <= merged;
          OffSetHigh: begin
            set_ns    <= {merged, set_low};
            set_write <= 1'b1;
          end
          OffRxDelay: rx_delay <= merged[7:0];
          OffTxDelay: tx_delay <= merged[7:0];
          OffPpsControl: pps_enable <= merged[0];
          OffPpsWidth: pps_width <= merged;
          OffPpsPeriod: pps_period <= merged;
          OffPpsTargetLow: pps_target_low <= merged;
          OffPpsTargetHigh: begin
            pps_target_value <= {merged, pps_target_low};
            pps_target_write <= 1'b1;
          end
          OffIrqMask: irq_mask <= merged[IrqBits-1:0];
          default: ;
        endcase
      end
    end
  end

  // Snapshot of the cycle of the write
  always_ff @(posedge clk) begin
    if (rst) begin
      snap_ns   <= '0;
      snap_frac <= '0;
    end else if (access && regs.we && (offset == OffSnapshot) && merged[0]) begin
      snap_ns   <= phc_ns;
      snap_frac <= phc_frac;
    end
  end

  // High halves held by a read of the low word
  always_ff @(posedge clk) begin
    if (rst) begin
      hold_offset <= '1;
      hold_value  <= '0;
    end else if (access && !regs.we) begin
      if (offset == OffPhcLow) begin
        hold_offset <= OffPhcHigh;
        hold_value  <= phc_ns[63:32];
      end else if (offset == OffPpsTargetLow) begin
        hold_offset <= OffPpsTargetHigh;
        hold_value  <= pps_target[63:32];
      end
    end
  end

  // Counters and interrupt causes
  always_ff @(posedge clk) begin
    if (rst) begin
      rx_clamped_count <= '0;
      tx_clamped_count <= '0;
      txts_drop_count  <= '0;
      irq_status       <= '0;
    end else begin
      rx_clamped_count <= rx_clamped_count + 32'(rx_clamped);
      tx_clamped_count <= tx_clamped_count + 32'(tx_clamped);
      for (int p = 0; p < NumPorts; p++) begin
        txts_drop_count[p] <= txts_drop_count[p] + 32'(txts_drop[p]);
      end
      if (access && regs.we && (offset == OffIrqStatus)) begin
        irq_status <= irq_status & ~(regs.wdata[IrqBits-1:0] & strobe_mask[IrqBits-1:0]);
      end
      if (|txts_drop) begin
        irq_status[0] <= 1'b1;
      end
      if (pps_rise) begin
        irq_status[1] <= 1'b1;
      end
      if (rx_clamped || tx_clamped) begin
        irq_status[2] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_mask);
    end
  end

  // Response
  always_ff @(posedge clk) begin
    if (rst) begin
      regs.ack   <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack <= access;
      if (access) begin
        regs.err   <= regs.we ? !write_ok : !hit;
        regs.rdata <= (!regs.we && hit) ? current : '0;
      end
    end
  end

endmodule
