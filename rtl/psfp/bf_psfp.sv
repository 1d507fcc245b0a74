// Stream policing stage of the ingress pipeline.
// A frame beat reads the filter of its stream handle, is dropped when the
// filter is blocked or the known length exceeds the maximum SDU, and is then
// colored by its flow meter, which may drop it or mark it yellow. A passing
// frame leaves with its priority override, its ATS scheduler and, when its
// length is not known yet, the maximum SDU for the buffer stage to check.
// Late SDU events from the buffer stage use the cycles between beats, and
// every change to a filter is forwarded to the following operations until it
// reaches the RAM.
module bf_psfp
  import bf_pkg::*;
#(
    parameter int STREAMS = StreamsMax,
    parameter int STREAM_GATES = 32
) (
    input  logic           clk,
    input  logic           rst,
           bf_beat_if.dst  beat_in,
           bf_beat_if.src  beat_out,
           bf_event_if.dst sdu_viol,
           bf_time_if.dst  time_base,
           bf_cfg_if.dst   cfg,
           bf_reg_if.dev   regs,
           bf_cnt_if.src   cnt,
           bf_cnt_if.src   cnt_color,
    output logic           irq_gate,
    output logic           init_busy
);

  localparam int AddrW = $clog2(STREAMS);
  localparam int ViolQueueDepth = 4;
  localparam int DelayStages = 3;
  localparam int StreamGateW = $clog2(STREAM_GATES);
  localparam int StreamGateEntries = 16;
  localparam logic [15:0] RegStatus = 16'h0000;

  typedef struct packed {
    logic valid;
    logic block_oversize;
    logic blocked;
    logic prio_override;
    logic [2:0] prio;
    len_t max_sdu;
    logic meter_enable;
    logic [9:0] meter;
    logic ats_enable;
    logic [9:0] ats;
    logic gate_enable;
    logic [4:0] gate;
  } filter_t;

  typedef enum logic [2:0] {
    OP_PASS,
    OP_FRAME,
    OP_READ,
    OP_WRITE,
    OP_ERROR,
    OP_VIOL,
    OP_METER,
    OP_SGATE
  } op_e;

  // Filter layout in the management data words
  // Bits outside the fields are ignored on write and read as zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic filter_t filter_from_data(logic [MgmtDataW-1:0] data);
    filter_t entry;
    entry.valid          = data[0];
    entry.block_oversize = data[1];
    entry.blocked        = data[2];
    entry.prio_override  = data[3];
    entry.prio           = data[6:4];
    entry.max_sdu        = data[16+:LenW];
    entry.meter          = data[32+:10];
    entry.meter_enable   = data[47];
    entry.ats            = data[48+:10];
    entry.ats_enable     = data[63];
    entry.gate           = data[64+:5];
    entry.gate_enable    = data[79];
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [MgmtDataW-1:0] filter_to_data(filter_t entry);
    logic [MgmtDataW-1:0] data;
    data           = '0;
    data[0]        = entry.valid;
    data[1]        = entry.block_oversize;
    data[2]        = entry.blocked;
    data[3]        = entry.prio_override;
    data[6:4]      = entry.prio;
    data[16+:LenW] = entry.max_sdu;
    data[32+:10]   = entry.meter;
    data[47]       = entry.meter_enable;
    data[48+:10]   = entry.ats;
    data[63]       = entry.ats_enable;
    data[64+:5]    = entry.gate;
    data[79]       = entry.gate_enable;
    return data;
  endfunction

  // Sweep
  logic [AddrW-1:0] sweep_addr;

  // Late SDU events
  // There is at most one event per frame, and a queued one is taken in the
  // next cycle without a beat, so four entries are ample. Only the bound
  // checker looks at the queue's ready, to assert that it never overflows.
  /* verilator lint_off UNUSEDSIGNAL */
  logic viol_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic viol_valid;
  logic viol_take;
  stream_t viol_index;

  // Issue
  op_e issue_op;
  logic [AddrW-1:0] issue_addr;
  logic issue_in_range;

  // Lookup stage
  logic lookup_valid;
  op_e lookup_op;
  logic [AddrW-1:0] lookup_addr;
  beat_t lookup_beat;
  stream_t lookup_viol_index;
  logic lookup_table_ok;
  filter_t ram_rdata;
  filter_t entry;

  // Decide
  beat_t decided_beat;
  filter_t decided_entry;
  logic decided_write;
  logic decided_count;
  cnt_e decided_counter;
  stream_t decided_index;
  logic meter_request;
  len_t meter_len;
  logic gate_drop;
  logic gate_ipv_valid;
  logic [2:0] gate_ipv;

  // Write stage
  logic write_beat_valid;
  logic write_enable;
  logic [AddrW-1:0] write_addr;
  filter_t write_entry;
  beat_t write_beat;
  logic write_count;
  cnt_e write_counter;
  stream_t write_index;

  // Hold stage
  logic hold_beat_valid;
  logic hold_enable;
  logic [AddrW-1:0] hold_addr;
  filter_t hold_entry;
  beat_t hold_beat;

  // Initialization sweep
  always_ff @(posedge clk) begin
    if (rst) begin
      init_busy  <= 1'b1;
      sweep_addr <= '0;
    end else if (init_busy) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == AddrW'(STREAMS - 1)) begin
        init_busy <= 1'b0;
      end
    end
  end

  // Late SDU queue
  /* verilator lint_off PINCONNECTEMPTY */
  bf_fifo #(
      .WIDTH(StreamW),
      .DEPTH(ViolQueueDepth)
  ) u_viol_queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(sdu_viol.valid),
      .wr_ready(viol_ready),
      .wr_data (sdu_viol.index),
      .rd_valid(viol_valid),
      .rd_ready(viol_take),
      .rd_data (viol_index),
      .level   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign viol_take = viol_valid && !beat_in.valid;

  // Issue
  always_comb begin
    issue_op       = OP_PASS;
    issue_addr     = AddrW'(beat_in.beat.frame.sid);
    issue_in_range = (MgmtIndexW'(beat_in.beat.frame.sid) < MgmtIndexW'(STREAMS));
    if (beat_in.valid && beat_in.beat.mgmt_valid) begin
      issue_addr     = AddrW'(beat_in.beat.mgmt.index);
      issue_in_range = (beat_in.beat.mgmt.index < MgmtIndexW'(STREAMS));
      if (beat_in.beat.mgmt.table_id == TBL_METER) begin
        if (init_busy || !issue_in_range ||
            !(beat_in.beat.mgmt.op inside {MGMT_READ, MGMT_WRITE})) begin
          issue_op = OP_ERROR;
        end else begin
          issue_op = OP_METER;
        end
      end else if (beat_in.beat.mgmt.table_id == TBL_SGATE_LIST) begin
        if (beat_in.beat.mgmt.op inside {MGMT_READ, MGMT_WRITE}) begin
          issue_op = OP_SGATE;
        end else begin
          issue_op = OP_ERROR;
        end
      end else if (beat_in.beat.mgmt.table_id == TBL_FILTER) begin
        if (init_busy || !issue_in_range) begin
          issue_op = OP_ERROR;
        end else if (beat_in.beat.mgmt.op == MGMT_WRITE) begin
          issue_op = OP_WRITE;
        end else if (beat_in.beat.mgmt.op == MGMT_READ) begin
          issue_op = OP_READ;
        end else begin
          issue_op = OP_ERROR;
        end
      end
    end else if (beat_in.valid) begin
      if (!init_busy && beat_in.beat.frame.sid_valid && issue_in_range &&
          (beat_in.beat.frame.drop == DROP_NONE) &&
          !(beat_in.beat.frame.at_eof && !beat_in.beat.frame.good)) begin
        issue_op = OP_FRAME;
      end
    end else if (viol_take) begin
      issue_op       = OP_VIOL;
      issue_addr     = AddrW'(viol_index);
      issue_in_range = (MgmtIndexW'(viol_index) < MgmtIndexW'(STREAMS)) && !init_busy;
    end
  end

  bf_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH($bits(filter_t))
  ) u_filter (
      .clk  (clk),
      .we   (init_busy || write_enable),
      .waddr(init_busy ? sweep_addr : write_addr),
      .wdata(init_busy ? '0 : write_entry),
      .re   (beat_in.valid || viol_take),
      .raddr(issue_addr),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= beat_in.valid || viol_take;
    end
  end

  always_ff @(posedge clk) begin
    lookup_op         <= issue_op;
    lookup_table_ok   <= issue_in_range;
    lookup_addr       <= issue_addr;
    lookup_beat       <= beat_in.beat;
    lookup_viol_index <= viol_index;
  end

  // Newest filter contents
  always_comb begin
    entry = ram_rdata;
    if (hold_enable && (hold_addr == lookup_addr)) begin
      entry = hold_entry;
    end
    if (write_enable && (write_addr == lookup_addr)) begin
      entry = write_entry;
    end
  end

  // Decide
  always_comb begin
    decided_beat    = lookup_beat;
    decided_entry   = entry;
    decided_write   = 1'b0;
    decided_count   = 1'b0;
    decided_counter = CNT_STREAM_PASS;
    decided_index   = lookup_beat.frame.sid;
    meter_request   = 1'b0;
    unique case (lookup_op)
      OP_FRAME: begin
        if (entry.valid) begin
          decided_count = 1'b1;
          if (entry.blocked) begin
            decided_beat.frame.drop = DROP_FILTER;
            decided_beat.frame.dest = '0;
            decided_counter         = CNT_STREAM_FILTER;
          end else if (entry.gate_enable && gate_drop) begin
            decided_beat.frame.drop = DROP_GATE;
            decided_beat.frame.dest = '0;
            decided_counter         = CNT_STREAM_GATE;
          end else if (lookup_beat.frame.len_valid && (lookup_beat.frame.len > entry.max_sdu)) begin
            decided_beat.frame.drop = DROP_SDU;
            decided_beat.frame.dest = '0;
            decided_counter         = CNT_STREAM_SDU;
            if (entry.block_oversize) begin
              decided_entry.blocked = 1'b1;
              decided_write         = 1'b1;
            end
          end else begin
            if (!lookup_beat.frame.len_valid) begin
              decided_beat.frame.sdu_check = 1'b1;
              decided_beat.frame.max_sdu   = entry.max_sdu;
            end
            if (entry.prio_override) begin
              decided_beat.frame.prio = entry.prio;
            end
            if (entry.gate_enable && gate_ipv_valid) begin
              decided_beat.frame.ipv_valid = 1'b1;
              decided_beat.frame.ipv       = gate_ipv;
            end
            decided_beat.frame.ats_valid = entry.ats_enable;
            decided_beat.frame.ats       = entry.ats;
            meter_request                = entry.meter_enable;
          end
        end
      end
      OP_VIOL: begin
        decided_count   = 1'b1;
        decided_counter = CNT_STREAM_SDU;
        decided_index   = lookup_viol_index;
        if (lookup_table_ok && entry.valid && entry.block_oversize && !entry.blocked) begin
          decided_entry.blocked = 1'b1;
          decided_write         = 1'b1;
        end
      end
      OP_READ: begin
        decided_beat.mgmt.data = filter_to_data(entry);
        decided_beat.mgmt.done = 1'b1;
      end
      OP_WRITE: begin
        decided_entry          = filter_from_data(lookup_beat.mgmt.data);
        decided_write          = 1'b1;
        decided_beat.mgmt.done = 1'b1;
      end
      OP_METER: meter_request = 1'b1;
      OP_ERROR: decided_beat.mgmt.error = 1'b1;
      default:  ;
    endcase
  end

  // Stream gates, checked in cycle 1
  logic gate_list_error;
  logic [MgmtDataW-1:0] gate_list_result;
  logic gate_reg_error;
  logic [31:0] gate_reg_rdata;
  logic gate_reg_window;

  bf_psfp_gates #(
      .GATES  (STREAM_GATES),
      .ENTRIES(StreamGateEntries)
  ) u_gates (
      .clk(clk),
      .rst(rst),
      .phc_ns(time_base.phc_ns),
      .phc_ahead_ns(time_base.phc_ahead_ns),
      .step(time_base.step),
      .tick(time_base.tick),
      .probe_tick(beat_in.beat.frame.cap.tick),
      .check_valid    (lookup_valid && lookup_op == OP_FRAME && entry.valid && !entry.blocked &&
                       entry.gate_enable),
      .check_gate(entry.gate[StreamGateW-1:0]),
      .check_len(meter_len),
      .check_drop(gate_drop),
      .check_ipv_valid(gate_ipv_valid),
      .check_ipv(gate_ipv),
      .list_valid(lookup_valid && lookup_op == OP_SGATE),
      .list_write(lookup_beat.mgmt.op == MGMT_WRITE),
      .list_index(lookup_beat.mgmt.index),
      .list_data(lookup_beat.mgmt.data),
      .list_error(gate_list_error),
      .list_result(gate_list_result),
      .reg_valid(regs.req && !regs.ack && regs.addr[15:12] == 4'h1),
      .reg_write(regs.we),
      .reg_addr(regs.addr[15:0]),
      .reg_wdata(regs.wdata),
      .reg_wstrb(regs.wstrb),
      .reg_error(gate_reg_error),
      .reg_answer(gate_reg_rdata),
      .irq(irq_gate)
  );

  // Meter request, cycle 1
  logic meter_read;
  logic meter_write;
  logic [AddrW-1:0] meter_index;
  tick_t meter_tick;

  always_comb begin
    meter_read  = lookup_op == OP_METER && lookup_beat.mgmt.op == MGMT_READ;
    meter_write = lookup_op == OP_METER && lookup_beat.mgmt.op == MGMT_WRITE;
    meter_index = (lookup_op == OP_METER) ? lookup_addr : AddrW'(entry.meter);
    meter_len   = lookup_beat.frame.len_valid ? lookup_beat.frame.len : entry.max_sdu;
    meter_tick  = (lookup_op == OP_METER) ? time_base.tick : lookup_beat.frame.cap.tick;
  end

  logic meter_valid;
  logic meter_yellow;
  logic meter_drop;
  logic [MgmtDataW-1:0] meter_data;

  bf_psfp_meter #(
      .METERS(STREAMS)
  ) u_meter (
      .clk          (clk),
      .rst          (rst),
      .tick         (time_base.tick),
      .sweep        (init_busy),
      .sweep_addr   (sweep_addr),
      .req_valid    (lookup_valid && meter_request),
      .req_write    (meter_write),
      .req_read     (meter_read),
      .req_index    (meter_index),
      .req_len      (meter_len),
      .req_dei      (lookup_beat.frame.dei),
      .req_tick     (meter_tick),
      .req_data     (lookup_beat.mgmt.data),
      .result_valid (meter_valid),
      .result_yellow(meter_yellow),
      .result_drop  (meter_drop),
      .result_data  (meter_data)
  );

  // Write stage
  always_ff @(posedge clk) begin
    if (rst) begin
      write_beat_valid <= 1'b0;
      write_enable     <= 1'b0;
      write_count      <= 1'b0;
    end else begin
      write_beat_valid <= lookup_valid && (lookup_op != OP_VIOL);
      write_enable     <= lookup_valid && decided_write;
      write_count      <= lookup_valid && decided_count;
    end
  end

  always_ff @(posedge clk) begin
    write_addr    <= lookup_addr;
    write_entry   <= decided_entry;
    write_beat    <= decided_beat;
    write_counter <= decided_counter;
    write_index   <= decided_index;
  end

  // Hold stage
  logic hold_count;
  cnt_e hold_counter;
  stream_t hold_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      hold_beat_valid <= 1'b0;
      hold_enable     <= 1'b0;
      hold_count      <= 1'b0;
    end else begin
      hold_beat_valid <= write_beat_valid;
      hold_enable     <= write_enable;
      hold_count      <= write_count;
    end
  end

  always_ff @(posedge clk) begin
    hold_addr    <= write_addr;
    hold_entry   <= write_entry;
    hold_beat    <= write_beat;
    hold_counter <= write_counter;
    hold_index   <= write_index;
  end

  // Delay to the meter result, cycles 4 to 6
  logic [DelayStages-1:0] delay_valid;
  logic [DelayStages-1:0] delay_count;
  beat_t delay_beat[DelayStages];
  cnt_e delay_counter[DelayStages];
  stream_t delay_index[DelayStages];

  always_ff @(posedge clk) begin
    if (rst) begin
      delay_valid <= '0;
      delay_count <= '0;
    end else begin
      delay_valid <= {delay_valid[DelayStages-2:0], hold_beat_valid};
      delay_count <= {delay_count[DelayStages-2:0], hold_count};
    end
  end

  always_ff @(posedge clk) begin
    delay_beat[0]    <= hold_beat;
    delay_counter[0] <= hold_counter;
    delay_index[0]   <= hold_index;
    for (int k = 1; k < DelayStages; k++) begin
      delay_beat[k]    <= delay_beat[k-1];
      delay_counter[k] <= delay_counter[k-1];
      delay_index[k]   <= delay_index[k-1];
    end
  end

  // Meter result, cycle 6
  beat_t final_beat;
  cnt_e  final_counter;
  logic  final_yellow;

  always_comb begin
    final_beat    = delay_beat[DelayStages-1];
    final_counter = delay_counter[DelayStages-1];
    final_yellow  = 1'b0;
    if (final_beat.mgmt_valid && final_beat.mgmt.table_id == TBL_SGATE_LIST &&
        !final_beat.mgmt.error) begin
      if (gate_list_error) begin
        final_beat.mgmt.error = 1'b1;
      end else begin
        final_beat.mgmt.done = 1'b1;
        if (final_beat.mgmt.op == MGMT_READ) begin
          final_beat.mgmt.data = gate_list_result;
        end
      end
    end else if (meter_valid && final_beat.mgmt_valid) begin
      if (final_beat.mgmt.op == MGMT_READ) begin
        final_beat.mgmt.data = meter_data;
      end
      final_beat.mgmt.done = 1'b1;
    end else if (meter_valid) begin
      if (meter_drop) begin
        final_beat.frame.drop = DROP_METER;
        final_beat.frame.dest = '0;
        final_counter         = CNT_STREAM_METER;
      end else if (meter_yellow) begin
        final_beat.frame.yellow = 1'b1;
        final_yellow            = 1'b1;
      end
    end
  end

  // Output
  always_ff @(posedge clk) begin
    if (rst) begin
      beat_out.valid  <= 1'b0;
      cnt.valid       <= 1'b0;
      cnt_color.valid <= 1'b0;
    end else begin
      beat_out.valid  <= delay_valid[DelayStages-1];
      cnt.valid       <= delay_count[DelayStages-1];
      cnt_color.valid <= final_yellow;
    end
  end

  always_ff @(posedge clk) begin
    beat_out.beat     <= final_beat;
    cnt.counter       <= final_counter;
    cnt.index         <= delay_index[DelayStages-1];
    cnt.amount        <= 16'd1;
    cnt_color.counter <= CNT_STREAM_YELLOW;
    cnt_color.index   <= delay_index[DelayStages-1];
    cnt_color.amount  <= 16'd1;
  end

  // Registers
  always_ff @(posedge clk) begin
    if (rst) begin
      regs.ack <= 1'b0;
    end else begin
      regs.ack <= regs.req && !regs.ack;
    end
  end

  logic status_error;
  logic [31:0] status_rdata;

  always_ff @(posedge clk) begin
    gate_reg_window <= regs.addr[15:12] == 4'h1;
    status_error    <= regs.we || (regs.addr[15:0] != RegStatus);
    status_rdata    <= (!regs.we && (regs.addr[15:0] == RegStatus)) ? {31'd0, init_busy} : '0;
  end

  assign regs.err   = gate_reg_window ? gate_reg_error : status_error;
  assign regs.rdata = gate_reg_window ? gate_reg_rdata : status_rdata;

endmodule
