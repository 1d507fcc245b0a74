// Register bank of one scheduler port. Only the addressed bank sees access,
// and it checks and carries out the decoded request against its own state
// and status. The current value, merged word and check result go back to
// bf_sched_regs in the same cycle, so the window keeps its latency.
module bf_sched_regs_port
  import bf_pkg::*;
  import bf_sched_pkg::*;
#(
    parameter int GCL_ENTRIES = GateListEntries
) (
    input  logic                                       clk,
    input  logic                                       rst,
    input  logic                                       access,
    input  logic                                       request_we,
    input  logic               [                 31:0] request_wdata,
    input  logic               [                  3:0] request_wstrb,
    input  logic                                       in_list,
    input  logic                                       in_port_block,
    input  logic               [                  7:0] register,
    input  class_t                                     reg_class,
    input  logic                                       list_oper,
    input  logic                                       list_word,
    input  sched_port_status_t                         status,
    output logic               [NumClasses*ClassW-1:0] class_map,
    output sched_port_cfg_t                            cfg,
    output logic                                       arm,
    output logic               [                  9:0] staged_word,
    output logic                                       hit,
    output logic                                       writable,
    output logic                                       write_ok,
    output logic               [                 31:0] current,
    output logic               [                 31:0] merged
);

  localparam int MapW = NumClasses * ClassW;

  // Identity map, class k for internal priority k
  function automatic logic [MapW-1:0] identity_map();
    logic [MapW-1:0] map;
    for (int k = 0; k < NumClasses; k++) begin
      map[ClassW*k+:ClassW] = class_t'(k);
    end
    return map;
  endfunction

  // Offsets in a port block
  localparam logic [7:0] OffClassMap = 8'h00;
  localparam logic [7:0] OffControl = 8'h04;
  localparam logic [7:0] OffAdminBaseLow = 8'h08;
  localparam logic [7:0] OffAdminBaseHigh = 8'h0C;
  localparam logic [7:0] OffAdminCycle = 8'h10;
  localparam logic [7:0] OffAdminExtension = 8'h14;
  localparam logic [7:0] OffAdminLength = 8'h18;
  localparam logic [7:0] OffOperBaseLow = 8'h20;
  localparam logic [7:0] OffOperBaseHigh = 8'h24;
  localparam logic [7:0] OffOperCycle = 8'h28;
  localparam logic [7:0] OffOperExtension = 8'h2C;
  localparam logic [7:0] OffOperLength = 8'h30;
  localparam logic [7:0] OffChangeTimeLow = 8'h34;
  localparam logic [7:0] OffChangeTimeHigh = 8'h38;
  localparam logic [7:0] OffChangeErrors = 8'h3C;
  localparam logic [7:0] OffHoldAdvance = 8'h40;
  localparam logic [7:0] OffReleaseAdvance = 8'h44;
  localparam logic [7:0] OffCqf = 8'h48;
  localparam logic [7:0] OffGateStatus = 8'h4C;
  localparam logic [7:0] OffIdleSlope = 8'h60;
  localparam logic [7:0] OffOverrun = 8'h80;
  localparam logic [7:0] OffCredit = 8'hA0;
  localparam logic [31:0] CycleReset = 32'd1_000_000;

  // Register state
  logic [31:0] change_errors;
  logic [NumClasses-1:0][31:0] overruns;
  logic [SlopeSumW-1:0] slope_sum;
  logic [31:0] high_capture;

  // The control register reads status, so its bytes not strobed merge as 0
  logic command;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = request_wstrb[b] ? request_wdata[8*b+:8] :
          (command ? 8'd0 : current[8*b+:8]);
    end
  end

  // Current value and write check
  logic capture;
  logic [31:0] capture_value;
  logic [SlopeSumW-1:0] new_sum;

  assign new_sum = slope_sum - SlopeSumW'(cfg.idle_slope[reg_class]) +
      SlopeSumW'(merged[SlopeW-1:0]);

  always_comb begin
    hit = 1'b0;
    writable = 1'b0;
    command = 1'b0;
    write_ok = 1'b0;
    capture = 1'b0;
    capture_value = '0;
    current = '0;
    if (in_list) begin
      hit = 1'b1;
      writable = !list_oper;
      if (!list_word) begin
        current = {22'd0, staged_word};
        write_ok = !status.pending && request_wstrb == 4'hF && merged[31:10] == '0 &&
            merged[9:8] != 2'd3;
      end else begin
        write_ok = !status.pending && request_wstrb == 4'hF && merged >= 32'(MinInterval);
      end
    end else if (in_port_block) begin
      hit = 1'b1;
      case (register)
        OffClassMap: begin
          current  = 32'(class_map);
          writable = 1'b1;
          write_ok = merged[31:MapW] == '0;
        end
        OffControl: begin
          current = {28'd0, status.step_hold, status.running, status.time_valid, status.pending};
          command = 1'b1;
          writable = 1'b1;
          write_ok = merged[31:1] == '0 && (!merged[0] || (!status.pending &&
              cfg.admin_cycle >= 32'(MinCycleTime) && cfg.admin_length != '0 &&
              32'(cfg.admin_length) <= GCL_ENTRIES));
        end
        OffAdminBaseLow: begin
          current = cfg.admin_base[31:0];
          writable = 1'b1;
          write_ok = !status.pending;
          capture = 1'b1;
          capture_value = cfg.admin_base[63:32];
        end
        OffAdminBaseHigh: begin
          current  = cfg.admin_base[63:32];
          writable = 1'b1;
          write_ok = !status.pending;
        end
        OffAdminCycle: begin
          current  = cfg.admin_cycle;
          writable = 1'b1;
          write_ok = !status.pending && merged >= 32'(MinCycleTime);
        end
        OffAdminExtension: begin
          current  = cfg.admin_extension;
          writable = 1'b1;
          write_ok = !status.pending;
        end
        OffAdminLength: begin
          current  = 32'(cfg.admin_length);
          writable = 1'b1;
          write_ok = !status.pending && merged != '0 && merged <= 32'(GCL_ENTRIES);
        end
        OffOperBaseLow: begin
          current = status.oper_base[31:0];
          capture = 1'b1;
          capture_value = status.oper_base[63:32];
        end
        OffOperBaseHigh: current = high_capture;
        OffOperCycle: current = status.oper_cycle;
        OffOperExtension: current = status.oper_extension;
        OffOperLength: current = 32'(status.oper_length);
        OffChangeTimeLow: begin
          current = status.change_time[31:0];
          capture = 1'b1;
          capture_value = status.change_time[63:32];
        end
        OffChangeTimeHigh: current = high_capture;
        OffChangeErrors: current = change_errors;
        OffHoldAdvance: begin
          current  = 32'(cfg.hold_advance);
          writable = 1'b1;
          write_ok = merged[31:AdvanceW] == '0;
        end
        OffReleaseAdvance: begin
          current  = 32'(cfg.release_advance);
          writable = 1'b1;
          write_ok = merged[31:AdvanceW] == '0;
        end
        OffCqf: begin
          current  = {21'd0, cfg.cqf_b, 1'b0, cfg.cqf_a, 3'd0, cfg.cqf_enable};
          writable = 1'b1;
          write_ok = (merged & 32'hFFFF_F88E) == '0 && !(merged[0] && merged[6:4] == merged[10:8]);
        end
        OffGateStatus: begin
          current = {8'd0, status.entry_index, 7'd0, status.hold, status.gates};
        end
        default: begin
          if (register[7:5] == OffIdleSlope[7:5]) begin
            current  = 32'(cfg.idle_slope[reg_class]);
            writable = 1'b1;
            write_ok = merged[31:SlopeW] == '0 && new_sum <= SlopeSumW'(SlopeSumLimit);
          end else if (register[7:5] == OffOverrun[7:5]) begin
            current = overruns[reg_class];
          end else if (register[7:5] == OffCredit[7:5]) begin
            current = status.credit[reg_class];
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end
  end

  logic do_write;
  logic do_read;

  assign do_write = access && request_we && hit && writable && write_ok;
  assign do_read  = access && !request_we && hit;

  // Configuration registers
  always_ff @(posedge clk) begin
    if (rst) begin
      class_map <= identity_map();
      cfg <= '0;
      cfg.admin_cycle <= CycleReset;
      cfg.admin_length <= ListLengthW'(1);
      slope_sum <= '0;
      staged_word <= '0;
    end else if (do_write) begin
      if (in_list) begin
        if (!list_word) begin
          staged_word <= merged[9:0];
        end
      end else begin
        case (register)
          OffClassMap: class_map <= merged[MapW-1:0];
          OffAdminBaseLow: cfg.admin_base[31:0] <= merged;
          OffAdminBaseHigh: cfg.admin_base[63:32] <= merged;
          OffAdminCycle: cfg.admin_cycle <= merged;
          OffAdminExtension: cfg.admin_extension <= merged;
          OffAdminLength: cfg.admin_length <= merged[ListLengthW-1:0];
          OffHoldAdvance: cfg.hold_advance <= merged[AdvanceW-1:0];
          OffReleaseAdvance: cfg.release_advance <= merged[AdvanceW-1:0];
          OffCqf: begin
            cfg.cqf_enable <= merged[0];
            cfg.cqf_a <= merged[6:4];
            cfg.cqf_b <= merged[10:8];
          end
          default: begin
            if (register[7:5] == OffIdleSlope[7:5]) begin
              cfg.idle_slope[reg_class] <= merged[SlopeW-1:0];
              slope_sum <= new_sum;
            end
          end
        endcase
      end
    end
  end

  // Arm, one cycle with the acknowledge
  always_ff @(posedge clk) begin
    if (rst) begin
      arm <= 1'b0;
    end else begin
      arm <= do_write && in_port_block && register == OffControl && merged[0];
    end
  end

  // Upper word of a 64-bit read, kept for the read of the high register
  always_ff @(posedge clk) begin
    if (rst) begin
      high_capture <= '0;
    end else if (do_read && capture) begin
      high_capture <= capture_value;
    end
  end

  // Counters
  always_ff @(posedge clk) begin
    if (rst) begin
      change_errors <= '0;
      overruns <= '0;
    end else begin
      if (status.change_error) begin
        change_errors <= change_errors + 1'b1;
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (status.overrun[c]) begin
          overruns[c] <= overruns[c] + 1'b1;
        end
      end
    end
  end

endmodule
