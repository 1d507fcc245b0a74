// Base time, cycle time, extension and length of the stream gates, kept in
// RAMs instead of per-gate registers. The administrative values are one RAM
// row per gate, written by the host field by field through a read in the
// cycle of the request and the write of the field, merged with its strobes,
// in the next. An arm copies the row with the PHC of the arm into the
// parameter row of the list that is not in force, and a change in force only
// flips the bank bit of the gate. The parameter rows have one copy for the
// sequencer and one for host reads.
module bf_psfp_gate_parameters
  import bf_pkg::*;
#(
    parameter int GATES   = 32,
    parameter int ENTRIES = 16
) (
    input  logic                        clk,
    input  logic                        rst,
    // Register request of a gate window, one cycle
    input  logic                        reg_valid,
    input  logic                        reg_write,
    input  logic [   $clog2(GATES)-1:0] reg_gate,
    input  logic [                 5:0] reg_offset,
    input  logic [                31:0] reg_wdata,
    input  logic [                 3:0] reg_wstrb,
    // Length and cycle time of every administrative list within their limits
    output logic [           GATES-1:0] admin_ok,
    // Arm, in the cycle of the request
    input  logic                        arm,
    input  logic [       PhcNsW-1:0] phc_ns,
    input  logic [           GATES-1:0] oper_bank,
    input  logic [           GATES-1:0] running,
    // Cycle time and length of an armed list, one cycle after the arm
    output logic                        taken_load,
    output logic [   $clog2(GATES)-1:0] taken_gate,
    output logic [                31:0] taken_cycle,
    output logic [  $clog2(ENTRIES):0] taken_length,
    // Sequencer read, answered in the next cycle
    input  logic                        job_read,
    input  logic [   $clog2(GATES)-1:0] job_gate,
    input  logic                        job_oper,
    output logic [       PhcNsW-1:0] job_arm_time,
    output logic [       PhcNsW-1:0] job_base,
    output logic [                31:0] job_cycle,
    output logic [                31:0] job_extension,
    // Read data of the request in the cycle before, when it is kept here
    output logic                        read_hit,
    output logic [                31:0] read_data
);

  localparam int GateW = $clog2(GATES);
  localparam int LengthW = $clog2(ENTRIES) + 1;
  localparam int TimeW = PhcNsW;
  localparam logic [31:0] CycleMin = 32'd160;

  typedef struct packed {
    logic [TimeW-1:0]   base;
    logic [31:0]        cycle;
    logic [31:0]        extension;
    logic [LengthW-1:0] length;
  } admin_t;

  typedef struct packed {
    logic [TimeW-1:0] arm_time;
    logic [TimeW-1:0] base;
    logic [31:0]      cycle;
    logic [31:0]      extension;
  } job_row_t;

  typedef struct packed {
    logic [TimeW-1:0] base;
    logic [31:0]      cycle;
  } host_row_t;

  // Administrative fields: base low and high, cycle, extension, length
  localparam int Fields = 5;

  function automatic logic [Fields-1:0] field_of(input logic [5:0] offset);
    unique case (offset)
      6'h08:   return 5'b00001;
      6'h0C:   return 5'b00010;
      6'h10:   return 5'b00100;
      6'h14:   return 5'b01000;
      6'h18:   return 5'b10000;
      default: return 5'b00000;
    endcase
  endfunction

  // The RAM holds no reset value, so a field that was not written since
  // reset reads as zero
  logic [Fields-1:0] written[GATES];
  logic [GATES-1:0] admin_length_ok;
  logic [GATES-1:0] admin_cycle_ok;
  admin_t admin_read;
  admin_t admin_row;
  admin_t admin_merged;
  logic request;
  logic request_write;
  logic [GateW-1:0] request_gate;
  logic [5:0] request_offset;
  logic [31:0] request_wdata;
  logic [3:0] request_wstrb;
  logic [31:0] field_old;
  logic [31:0] field_new;
  logic request_arm;
  logic request_bank;
  logic request_running;
  logic [TimeW-1:0] request_phc;
  logic [Fields-1:0] request_written;
  logic [Fields-1:0] request_field;

  always_ff @(posedge clk) begin
    if (rst) begin
      request <= 1'b0;
      request_arm <= 1'b0;
      admin_length_ok <= '0;
      admin_cycle_ok <= '0;
      for (int g = 0; g < GATES; g++) begin
        written[g] <= '0;
      end
    end else begin
      request <= reg_valid;
      request_arm <= arm;
      if (reg_valid && reg_write) begin
        written[reg_gate] <= written[reg_gate] | field_of(reg_offset);
      end

      // Checked on the merged field, in time for the next request
      if (request && request_write && request_field[2]) begin
        admin_cycle_ok[request_gate] <= admin_merged.cycle >= CycleMin;
      end
      if (request && request_write && request_field[4]) begin
        admin_length_ok[request_gate] <= admin_merged.length != '0 &&
            admin_merged.length <= LengthW'(ENTRIES);
      end
    end
  end

  assign admin_ok = admin_length_ok & admin_cycle_ok;

  always_ff @(posedge clk) begin
    request_write <= reg_write;
    request_gate <= reg_gate;
    request_offset <= reg_offset;
    request_wdata <= reg_wdata;
    request_wstrb <= reg_wstrb;
    request_bank <= !oper_bank[reg_gate];
    request_running <= running[reg_gate];
    request_phc <= phc_ns;
    request_written <= written[reg_gate];
    request_field <= field_of(reg_offset);
  end

  bf_ram_1r1w #(
      .DEPTH(GATES),
      .WIDTH($bits(admin_t))
  ) u_admin (
      .clk  (clk),
      .we   (request && request_write && request_field != '0),
      .waddr(request_gate),
      .wdata(admin_merged),
      .re   (reg_valid),
      .raddr(reg_gate),
      .rdata(admin_read)
  );

  // Fields not written since reset read as zero
  always_comb begin
    admin_row = admin_read;
    if (!request_written[0]) admin_row.base[31:0] = '0;
    if (!request_written[1]) admin_row.base[63:32] = '0;
    if (!request_written[2]) admin_row.cycle = '0;
    if (!request_written[3]) admin_row.extension = '0;
    if (!request_written[4]) admin_row.length = '0;
  end

  // Partial writes keep the bytes not strobed
  always_comb begin
    unique case (request_offset)
      6'h08:   field_old = admin_row.base[31:0];
      6'h0C:   field_old = admin_row.base[63:32];
      6'h10:   field_old = admin_row.cycle;
      6'h14:   field_old = admin_row.extension;
      default: field_old = 32'(admin_row.length);
    endcase
    for (int b = 0; b < 4; b++) begin
      field_new[8*b+:8] = request_wstrb[b] ? request_wdata[8*b+:8] : field_old[8*b+:8];
    end
  end

  always_comb begin
    admin_merged = admin_row;
    if (request_field[0]) admin_merged.base[31:0] = field_new;
    if (request_field[1]) admin_merged.base[63:32] = field_new;
    if (request_field[2]) admin_merged.cycle = field_new;
    if (request_field[3]) admin_merged.extension = field_new;
    if (request_field[4]) admin_merged.length = field_new[LengthW-1:0];
  end

  // Arm: the row of the list not in force takes the administrative values
  assign taken_load   = request_arm;
  assign taken_gate   = request_gate;
  assign taken_cycle  = admin_row.cycle;
  assign taken_length = admin_row.length;

  job_row_t job_row;
  host_row_t host_row;

  bf_ram_1r1w #(
      .DEPTH(2 * GATES),
      .WIDTH($bits(job_row_t))
  ) u_job_rows (
      .clk  (clk),
      .we   (request_arm),
      .waddr({request_gate, request_bank}),
      .wdata(job_row_t'{
          arm_time: request_phc,
          base: admin_row.base,
          cycle: admin_row.cycle,
          extension: admin_row.extension
      }),
      .re   (job_read),
      .raddr({job_gate, job_oper ? oper_bank[job_gate] : !oper_bank[job_gate]}),
      .rdata(job_row)
  );

  assign job_arm_time  = job_row.arm_time;
  assign job_base      = job_row.base;
  assign job_cycle     = job_row.cycle;
  assign job_extension = job_row.extension;

  bf_ram_1r1w #(
      .DEPTH(2 * GATES),
      .WIDTH($bits(host_row_t))
  ) u_host_rows (
      .clk  (clk),
      .we   (request_arm),
      .waddr({request_gate, request_bank}),
      .wdata(host_row_t'{base: admin_row.base, cycle: admin_row.cycle}),
      .re   (reg_valid),
      .raddr({reg_gate, oper_bank[reg_gate]}),
      .rdata(host_row)
  );

  // Read data, zero for the operational values before the first change
  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (request_offset)
      6'h08: read_data = admin_row.base[31:0];
      6'h0C: read_data = admin_row.base[63:32];
      6'h10: read_data = admin_row.cycle;
      6'h14: read_data = admin_row.extension;
      6'h18: read_data = 32'(admin_row.length);
      6'h20: if (request_running) read_data = host_row.base[31:0];
      6'h24: if (request_running) read_data = host_row.base[63:32];
      6'h28: if (request_running) read_data = host_row.cycle;
      default: read_hit = 1'b0;
    endcase
  end

endmodule
