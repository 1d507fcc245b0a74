// Register window of the scheduler. We register and decode each request,
// and the register bank of the addressed port checks and carries it out in
// the next cycle. The answer is picked from that bank, except for the class
// intervals held here and for gate list reads, which wait for the list RAM
// of the port's engine.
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

  // Offsets outside the port blocks
  localparam logic [15:0] OffClassA = 16'h0800;
  localparam logic [15:0] OffClassB = 16'h0804;
  localparam logic [31:0] ClassAReset = 32'd125_000;
  localparam logic [31:0] ClassBReset = 32'd250_000;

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

  // Port blocks and gate list words, one register bank per port
  logic [NumPorts-1:0] port_access;
  logic [NumPorts-1:0][9:0] staged_word;
  logic [NumPorts-1:0] port_hit;
  logic [NumPorts-1:0] port_writable;
  logic [NumPorts-1:0] port_write_ok;
  logic [NumPorts-1:0][31:0] port_current;
  logic [NumPorts-1:0][31:0] port_merged;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign port_access[p] = access && port == port_t'(p);

    bf_sched_regs_port #(
        .GCL_ENTRIES(GCL_ENTRIES)
    ) u_port (
        .clk          (clk),
        .rst          (rst),
        .access       (port_access[p]),
        .request_we   (request_we),
        .request_wdata(request_wdata),
        .request_wstrb(request_wstrb),
        .in_list      (in_list),
        .in_port_block(in_port_block),
        .register     (register),
        .reg_class    (reg_class),
        .list_oper    (list_oper),
        .list_word    (list_word),
        .status       (port_status[p]),
        .class_map    (class_map[p]),
        .cfg          (port_cfg[p]),
        .arm          (arm[p]),
        .staged_word  (staged_word[p]),
        .hit          (port_hit[p]),
        .writable     (port_writable[p]),
        .write_ok     (port_write_ok[p]),
        .current      (port_current[p]),
        .merged       (port_merged[p])
    );
  end

  // SR class measurement intervals
  logic [31:0] class_a_interval;
  logic [31:0] class_b_interval;

  // Read and check of the addressed register
  logic hit;
  logic writable;
  logic write_ok;
  logic [31:0] current;
  logic [31:0] merged;

  always_comb begin
    hit = 1'b0;
    writable = 1'b0;
    write_ok = 1'b0;
    current = '0;
    if (in_list || in_port_block) begin
      hit = port_hit[port];
      writable = port_writable[port];
      write_ok = port_write_ok[port];
      current = port_current[port];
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

  always_comb begin
    if (in_list || in_port_block) begin
      merged = port_merged[port];
    end else begin
      for (int b = 0; b < 4; b++) begin
        merged[8*b+:8] = request_wstrb[b] ? request_wdata[8*b+:8] : current[8*b+:8];
      end
    end
  end

  logic do_write;
  logic do_read;
  logic list_read_start;

  assign do_write = access && request_we && hit && writable && write_ok;
  assign do_read = access && !request_we && hit;
  assign list_read_start = do_read && in_list;

  always_ff @(posedge clk) begin
    if (rst) begin
      class_a_interval <= ClassAReset;
      class_b_interval <= ClassBReset;
    end else if (do_write && in_class_a) begin
      class_a_interval <= merged;
    end else if (do_write && in_class_b) begin
      class_b_interval <= merged;
    end
  end

  // List writes
  always_ff @(posedge clk) begin
    if (rst) begin
      list_write.valid <= 1'b0;
    end else begin
      list_write.valid <= do_write && in_list && list_word;
    end
  end

  always_ff @(posedge clk) begin
    list_write.port <= port;
    list_write.index <= list_index;
    list_write.states <= staged_word[port][NumClasses-1:0];
    list_write.operation <= staged_word[port][9:8];
    list_write.interval <= merged;
  end

  // A change error of any port raises the interrupt
  always_ff @(posedge clk) begin
    if (rst) begin
      irq <= 1'b0;
    end else begin
      irq <= 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        if (port_status[p].change_error) begin
          irq <= 1'b1;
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
      regs.ack   <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
      read_wait  <= 1'b0;
      list_read  <= '0;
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
