// One counter bank with its read-modify-write pipeline.
// An operation reads the bank in its first cycle, adds the low half in the
// second and the high half in the third, where it also writes. The two
// operations ahead of it have not reached the RAM yet when it reads, so their
// results are forwarded, and back-to-back updates of one counter never lose a
// count.
module bf_csr_cnt_lane
  import bf_pkg::*;
  import bf_csr_pkg::*;
#(
    parameter int DEPTH = 1024
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        op_valid,
    input  cnt_op_e                     op_kind,
    input  logic                        op_report,
    input  logic    [$clog2(DEPTH)-1:0] op_addr,
    input  logic    [ CntAmountW-1:0] op_amount,
    output logic                        result_valid,
    output logic    [             63:0] result_value
);

  localparam int AddrW = $clog2(DEPTH);

  // Read stage
  logic                read_valid;
  cnt_op_e             read_kind;
  logic                read_report;
  logic    [AddrW-1:0] read_addr;
  logic    [CntAmountW-1:0] read_amount;
  logic    [     63:0] ram_rdata;

  // Low-half stage
  logic                low_valid;
  cnt_op_e             low_kind;
  logic                low_report;
  logic    [AddrW-1:0] low_addr;
  logic    [     31:0] low_old;
  logic    [     31:0] low_new;
  logic                low_carry;
  logic    [     31:0] low_old_high;
  logic                low_high_from_write;

  // Write stage
  logic                write_valid;
  logic    [AddrW-1:0] write_addr;
  logic    [     63:0] write_value;

  // Forwarding into the low-half stage
  logic    [     63:0] old_value;
  logic                forward_low;
  logic                forward_write;
  logic    [     32:0] low_sum;
  logic    [     31:0] high_old;
  logic    [     31:0] high_new;

  bf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(64)
  ) u_bank (
      .clk  (clk),
      .we   (low_valid),
      .waddr(low_addr),
      .wdata({high_new, low_new}),
      .re   (op_valid),
      .raddr(op_addr),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_kind   <= op_kind;
    read_report <= op_report;
    read_addr   <= op_addr;
    read_amount <= op_amount;
  end

  // Select the newest value
  assign forward_low   = low_valid && (low_addr == read_addr);
  assign forward_write = write_valid && (write_addr == read_addr);

  always_comb begin
    old_value = ram_rdata;
    if (forward_write) begin
      old_value = write_value;
    end
    if (forward_low) begin
      old_value[31:0] = low_new;
    end
  end

  always_comb begin
    low_sum = '0;
    unique case (read_kind)
      CNT_OP_ADD: low_sum = {1'b0, old_value[31:0]} + 33'(read_amount);
      CNT_OP_READ: low_sum = {1'b0, old_value[31:0]};
      default: low_sum = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      low_valid <= 1'b0;
    end else begin
      low_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    low_kind            <= read_kind;
    low_report          <= read_report;
    low_addr            <= read_addr;
    low_old             <= old_value[31:0];
    low_new             <= low_sum[31:0];
    low_carry           <= low_sum[32];
    low_old_high        <= old_value[63:32];
    low_high_from_write <= forward_low;
  end

  // High half
  // When the operation just ahead wrote the same counter, its high half was
  // not known at selection time and is taken from the write stage now.
  assign high_old = low_high_from_write ? write_value[63:32] : low_old_high;
  assign high_new = (low_kind == CNT_OP_CLEAR) ? '0 : high_old + {31'd0, low_carry};

  always_ff @(posedge clk) begin
    if (rst) begin
      write_valid  <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      write_valid  <= low_valid;
      result_valid <= low_valid && low_report;
    end
  end

  always_ff @(posedge clk) begin
    write_addr   <= low_addr;
    write_value  <= {high_new, low_new};
    result_value <= {high_old, low_old};
  end

endmodule
