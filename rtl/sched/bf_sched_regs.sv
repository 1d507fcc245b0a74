// Register window of the scheduler: per-port maps, list parameters, shaper
// slopes and counters, and the gate list access, which waits for the list
// RAM of the port's engine on reads.
module bf_sched_regs
  import bf_pkg::*;
  import bf_sched_pkg::*;
#(
    parameter int GCL_ENTRIES = GateListEntries
) (
    input  logic                                       clk,
    input  logic                                       rst,
           bf_reg_if.dev                               regs,
    output logic               [NumClasses*ClassW-1:0] class_map      [NumPorts],
    output sched_port_cfg_t                            port_cfg       [NumPorts],
    input  sched_port_status_t                         port_status    [NumPorts],
    output logic               [         NumPorts-1:0] arm,
    output list_write_t                                list_write,
    output logic               [         NumPorts-1:0] list_read,
    output logic                                       list_read_oper,
    output logic               [       ListIndexW-1:0] list_read_index,
    input  logic               [         NumPorts-1:0] list_read_done,
    input  list_entry_t                                list_read_entry[NumPorts],
    output logic                                       irq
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
  localparam logic [15:0] OffClassA = 16'h0800;
  localparam logic [15:0] OffClassB = 16'h0804;
  localparam logic [31:0] ClassAReset = 32'd125_000;
  localparam logic [31:0] ClassBReset = 32'd250_000;
  localparam logic [31:0] CycleReset = 32'd1_000_000;

  // Decode, registered ahead of the access so that the write check starts
  // from flops rather than from the request
  logic read_wait;
  logic read_word;
  logic access;
  logic request;
  logic [15:0] request_offset;
  logic request_we;
  logic [31:0] request_wdata;
  logic [3:0] request_wstrb;
  port_t port;
  logic [7:0] register;
  class_t reg_class;
  logic in_port_block;
  logic in_list;
  logic in_class_a;
  logic in_class_b;
  logic list_oper;
  logic [ListIndexW-1:0] list_index;
  logic list_word;
  logic [31:0] merged;
  logic [31:0] current;
  logic command;

  assign request = regs.req && !regs.ack && !read_wait && !access;
  assign request_offset = regs.addr[15:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      access <= 1'b0;
    end else begin
      access <= request;
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      request_we <= regs.we;
      request_wdata <= regs.wdata;
      request_wstrb <= regs.wstrb;
      in_list <= request_offset[15] && (32'(request_offset[10:3]) < GCL_ENTRIES);
      port <= request_offset[15] ? request_offset[14:12] : request_offset[10:8];
      in_port_block <= request_offset[15:11] == '0;
      in_class_a <= request_offset == OffClassA;
      in_class_b <= request_offset == OffClassB;
      register <= request_offset[7:0];
      reg_class <= request_offset[4:2];
      list_oper <= request_offset[11];
      list_index <= request_offset[10:3];
      list_word <= request_offset[2];
    end
  end

  // The control register reads status, so its bytes not strobed merge as 0
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = request_wstrb[b] ? request_wdata[8*b+:8] :
          (command ? 8'd0 : current[8*b+:8]);
    end
  end

  // Register state
  logic [NumPorts-1:0][31:0] change_errors;
  logic [NumPorts-1:0][NumClasses-1:0][31:0] overruns;
  logic [NumPorts-1:0][SlopeSumW-1:0] slope_sum;
  logic [31:0] class_a_interval;
  logic [31:0] class_b_interval;
  logic [NumPorts-1:0][31:0] high_capture;
  logic [NumPorts-1:0][9:0] staged_word;

  // Current value and write check of each register
  logic hit;
  logic writable;
  logic write_ok;
  logic capture;
  logic [31:0] capture_value;
  logic [SlopeSumW-1:0] new_sum;
  // Event bits of the status are counted below, not read here
  /* verilator lint_off UNUSEDSIGNAL */
  sched_port_status_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  sched_port_cfg_t cfg_now;

  assign status = port_status[port];
  assign cfg_now = port_cfg[port];
  assign new_sum = slope_sum[port] - SlopeSumW'(cfg_now.idle_slope[reg_class]) +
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
        current  = {22'd0, staged_word[port]};
        write_ok = !status.pending && merged[31:10] == '0 && merged[9:8] != 2'd3;
      end else begin
        write_ok = !status.pending && merged >= 32'(MinInterval);
      end
    end else if (in_port_block) begin
      hit = 1'b1;
      case (register)
        OffClassMap: begin
          current  = 32'(class_map[port]);
          writable = 1'b1;
          write_ok = merged[31:MapW] == '0;
        end
        OffControl: begin
          current = {28'd0, status.step_hold, status.running, status.time_valid, status.pending};
          command = 1'b1;
          writable = 1'b1;
          write_ok = merged[31:1] == '0 && (!merged[0] || (!status.pending &&
              cfg_now.admin_cycle >= 32'(MinCycleTime) && cfg_now.admin_length != '0 &&
              32'(cfg_now.admin_length) <= GCL_ENTRIES));
        end
        OffAdminBaseLow: begin
          current = cfg_now.admin_base[31:0];
          writable = 1'b1;
          write_ok = !status.pending;
          capture = 1'b1;
          capture_value = cfg_now.admin_base[63:32];
        end
        OffAdminBaseHigh: begin
          current  = cfg_now.admin_base[63:32];
          writable = 1'b1;
          write_ok = !status.pending;
        end
        OffAdminCycle: begin
          current  = cfg_now.admin_cycle;
          writable = 1'b1;
          write_ok = !status.pending && merged >= 32'(MinCycleTime);
        end
        OffAdminExtension: begin
          current  = cfg_now.admin_extension;
          writable = 1'b1;
          write_ok = !status.pending;
        end
        OffAdminLength: begin
          current  = 32'(cfg_now.admin_length);
          writable = 1'b1;
          write_ok = !status.pending && merged != '0 && merged <= 32'(GCL_ENTRIES);
        end
        OffOperBaseLow: begin
          current = status.oper_base[31:0];
          capture = 1'b1;
          capture_value = status.oper_base[63:32];
        end
        OffOperBaseHigh: current = high_capture[port];
        OffOperCycle: current = status.oper_cycle;
        OffOperExtension: current = status.oper_extension;
        OffOperLength: current = 32'(status.oper_length);
        OffChangeTimeLow: begin
          current = status.change_time[31:0];
          capture = 1'b1;
          capture_value = status.change_time[63:32];
        end
        OffChangeTimeHigh: current = high_capture[port];
        OffChangeErrors: current = change_errors[port];
        OffHoldAdvance: begin
          current  = 32'(cfg_now.hold_advance);
          writable = 1'b1;
          write_ok = merged[31:AdvanceW] == '0;
        end
        OffReleaseAdvance: begin
          current  = 32'(cfg_now.release_advance);
          writable = 1'b1;
          write_ok = merged[31:AdvanceW] == '0;
        end
        OffCqf: begin
          current  = {21'd0, cfg_now.cqf_b, 1'b0, cfg_now.cqf_a, 3'd0, cfg_now.cqf_enable};
          writable = 1'b1;
          write_ok = (merged & 32'hFFFF_F88E) == '0 && !(merged[0] && merged[6:4] == merged[10:8]);
        end
        OffGateStatus: begin
          current = {8'd0, status.entry_index, 7'd0, status.hold, status.gates};
        end
        default: begin
          if (register[7:5] == OffIdleSlope[7:5]) begin
            current  = 32'(cfg_now.idle_slope[reg_class]);
            writable = 1'b1;
            write_ok = merged[31:SlopeW] == '0 && new_sum <= SlopeSumW'(SlopeSumLimit);
          end else if (register[7:5] == OffOverrun[7:5]) begin
            current = overruns[port][reg_class];
          end else if (register[7:5] == OffCredit[7:5]) begin
            current = status.credit[reg_class];
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end else if (in_class_a) begin
      hit = 1'b1;
      current = class_a_interval;
      writable = 1'b1;
      write_ok = 1'b1;
    end else if (in_class_b) begin
      hit = 1'b1;
      current = class_b_interval;
      writable = 1'b1;
      write_ok = 1'b1;
    end
  end

  logic do_write;
  logic do_read;
  logic list_read_start;

  assign do_write = access && request_we && hit && writable && write_ok;
  assign do_read = access && !request_we && hit;
  assign list_read_start = do_read && in_list;

  // Configuration registers
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NumPorts; p++) begin
        class_map[p] <= identity_map();
        port_cfg[p] <= '0;
        port_cfg[p].admin_cycle <= CycleReset;
        port_cfg[p].admin_length <= ListLengthW'(1);
        slope_sum[p] <= '0;
      end
      class_a_interval <= ClassAReset;
      class_b_interval <= ClassBReset;
      staged_word <= '0;
    end else if (do_write) begin
      if (in_list) begin
        if (!list_word) begin
          staged_word[port] <= merged[9:0];
        end
      end else if (in_port_block) begin
        case (register)
          OffClassMap: class_map[port] <= merged[MapW-1:0];
          OffAdminBaseLow: port_cfg[port].admin_base[31:0] <= merged;
          OffAdminBaseHigh: port_cfg[port].admin_base[63:32] <= merged;
          OffAdminCycle: port_cfg[port].admin_cycle <= merged;
          OffAdminExtension: port_cfg[port].admin_extension <= merged;
          OffAdminLength: port_cfg[port].admin_length <= merged[ListLengthW-1:0];
          OffHoldAdvance: port_cfg[port].hold_advance <= merged[AdvanceW-1:0];
          OffReleaseAdvance: port_cfg[port].release_advance <= merged[AdvanceW-1:0];
          OffCqf: begin
            port_cfg[port].cqf_enable <= merged[0];
            port_cfg[port].cqf_a <= merged[6:4];
            port_cfg[port].cqf_b <= merged[10:8];
          end
          default: begin
            if (register[7:5] == OffIdleSlope[7:5]) begin
              port_cfg[port].idle_slope[reg_class] <= merged[SlopeW-1:0];
              slope_sum[port] <= new_sum;
            end
          end
        endcase
      end else if (in_class_a) begin
        class_a_interval <= merged;
      end else begin
        class_b_interval <= merged;
      end
    end
  end

  // Arm and list writes
  always_ff @(posedge clk) begin
    if (rst) begin
      arm <= '0;
      list_write.valid <= 1'b0;
    end else begin
      arm <= '0;
      list_write.valid <= 1'b0;
      if (do_write && in_port_block && register == OffControl && merged[0]) begin
        arm[port] <= 1'b1;
      end
      if (do_write && in_list && list_word) begin
        list_write.valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    list_write.port <= port;
    list_write.index <= list_index;
    list_write.states <= staged_word[port][NumClasses-1:0];
    list_write.operation <= staged_word[port][9:8];
    list_write.interval <= merged;
  end

  // Counters
  always_ff @(posedge clk) begin
    if (rst) begin
      change_errors <= '0;
      overruns <= '0;
      irq <= 1'b0;
    end else begin
      irq <= 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_status[p].change_error) begin
          change_errors[p] <= change_errors[p] + 1'b1;
          irq <= 1'b1;
        end
        for (int c = 0; c < NumClasses; c++) begin
          if (port_status[p].overrun[c]) begin
            overruns[p][c] <= overruns[p][c] + 1'b1;
          end
        end
      end
    end
  end

  // Answers. A list read holds the access until the engine's RAM answers.
  port_t read_port;
  logic [31:0] list_read_word;

  always_comb begin
    list_read_word = read_word ? list_read_entry[read_port].interval :
        {22'd0, list_read_entry[read_port].operation, list_read_entry[read_port].states};
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
      regs.rdata <= '0;
      read_wait <= 1'b0;
      list_read <= '0;
      high_capture <= '0;
    end else begin
      regs.ack <= 1'b0;
      if (read_wait) begin
        if (list_read_done[read_port]) begin
          list_read  <= '0;
          read_wait  <= 1'b0;
          regs.ack   <= 1'b1;
          regs.err   <= 1'b0;
          regs.rdata <= list_read_word;
        end
      end else if (list_read_start) begin
        read_wait <= 1'b1;
        list_read[port] <= 1'b1;
      end else if (access) begin
        regs.ack   <= 1'b1;
        regs.err   <= request_we ? !(hit && writable && write_ok) : !hit;
        regs.rdata <= do_read ? current : '0;
        if (do_read && capture) begin
          high_capture[port] <= capture_value;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_read_start) begin
      read_port <= port;
      read_word <= list_word;
      list_read_oper <= list_oper;
      list_read_index <= list_index;
    end
  end

endmodule
