// Change and restart times of the stream gates, one gate at a time. Each
// kind of job has its own remainder unit and a request bit per gate, taken
// lowest gate first. A change job also finds the extension bound and reads
// entry 0 of the administrative list. A phase step or time set drops every
// job and asks again for each running or pending gate.
module bf_psfp_gate_sequencer
  import bf_pkg::*;
#(
    parameter int GATES = 32,
    parameter int STATE_W = 37
) (
    input  logic                      clk,
    input  logic                      rst,
    input  logic  [       PhcNsW-1:0] phc_ahead_ns,
    input  logic                      step,
    input  logic                      step_now,
    input  logic                      arm,
    input  logic  [$clog2(GATES)-1:0] arm_gate,
    input  logic  [        GATES-1:0] pending,
    input  logic  [        GATES-1:0] running,
    // Parameters of the armed list (job_oper clear) or the list in force,
    // answered one cycle after the read
    output logic                      job_read,
    output logic  [$clog2(GATES)-1:0] job_gate,
    output logic                      job_oper,
    input  logic  [       PhcNsW-1:0] job_arm_time,
    input  logic  [       PhcNsW-1:0] job_base,
    input  logic  [             31:0] job_cycle,
    input  logic  [             31:0] job_extension,
    // Entry 0 of the administrative list, answered one cycle after the grant
    output logic                      list_request,
    output logic  [$clog2(GATES)-1:0] list_gate,
    input  logic                      list_grant,
    input  logic  [      STATE_W-1:0] list_states,
    input  logic  [             31:0] list_interval,
    // Change time found
    output logic                      change_done,
    output logic  [$clog2(GATES)-1:0] change_gate,
    output logic  [       PhcNsW-1:0] change_time,
    output logic  [       PhcNsW-1:0] extend_bound,
    output logic  [      STATE_W-1:0] change_states,
    output logic  [             31:0] change_interval,
    // Restart time found, held until taken
    output logic                      restart_valid,
    output logic  [$clog2(GATES)-1:0] restart_gate,
    output logic  [       PhcNsW-1:0] restart_time,
    input  logic                      restart_accept
);

  localparam int GateW = $clog2(GATES);
  localparam int TimeW = PhcNsW;

  function automatic logic [GateW-1:0] lowest(input logic [GATES-1:0] request);
    logic [GateW-1:0] index;
    index = '0;
    for (int g = GATES - 1; g >= 0; g--) begin
      if (request[g]) index = GateW'(g);
    end
    return index;
  endfunction

  logic [TimeW-1:0] step_time;

  always_ff @(posedge clk) begin
    if (step) begin
      step_time <= phc_ahead_ns;
    end
  end

  // The parameter row of a gate is written in the cycle after its arm, so
  // the gate is not picked in that cycle
  logic [GATES-1:0] fresh;

  always_ff @(posedge clk) begin
    if (rst) begin
      fresh <= '0;
    end else begin
      fresh <= '0;
      if (arm) begin
        fresh[arm_gate] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Change jobs
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    CHANGE_IDLE,
    CHANGE_FETCH,
    CHANGE_REMAINDER,
    CHANGE_BOUND,
    CHANGE_BOUND_HIGH,
    CHANGE_BOUND_PICK,
    CHANGE_READ,
    CHANGE_READ_WAIT
  } change_state_e;

  change_state_e change_state;
  logic [GATES-1:0] change_wanted;
  logic [GATES-1:0] change_ready;
  logic [GATES-1:0] change_from_step;
  logic [GateW-1:0] change_next;
  logic [GateW-1:0] change_gate_taken;
  logic job_from_step;
  logic change_read;
  logic extension_read;
  logic extension_asked;
  logic extension_due;
  logic [31:0] extension;
  logic restart_read;
  logic [GateW-1:0] restart_next;
  logic change_start;
  logic change_found;
  logic [TimeW-1:0] change_margin;
  logic [TimeW-1:0] change_result;
  logic bound_carry;
  logic bound_wrapped;
  logic [TimeW-1:0] bound;
  logic bound_high_greater;
  logic bound_high_equal;
  logic bound_low_ge;

  assign change_ready = change_wanted & ~fresh;
  assign change_next = lowest(change_ready);
  assign change_read = change_state == CHANGE_IDLE && change_ready != '0 && !step_now;
  assign extension_read = change_state == CHANGE_REMAINDER && !extension_asked;
  assign change_start = change_state == CHANGE_FETCH && !step_now;

  // One read port: the change job first, then the restart job
  always_comb begin
    job_read = change_read || extension_read || restart_read;
    if (change_read) begin
      job_gate = change_next;
      job_oper = 1'b0;
    end else if (extension_read) begin
      job_gate = change_gate_taken;
      job_oper = 1'b1;
    end else begin
      job_gate = restart_next;
      job_oper = 1'b1;
    end
  end

  // The extension of the list in force, zero before the first change
  always_ff @(posedge clk) begin
    if (rst) begin
      extension_asked <= 1'b0;
      extension_due <= 1'b0;
    end else begin
      extension_due <= extension_read;
      if (change_state != CHANGE_REMAINDER) begin
        extension_asked <= 1'b0;
      end else if (extension_read) begin
        extension_asked <= 1'b1;
      end
    end
    if (extension_due) begin
      extension <= running[change_gate_taken] ? job_extension : '0;
    end
  end

  bf_psfp_gate_remainder u_change_remainder (
      .clk        (clk),
      .rst        (rst),
      .abort      (step_now),
      .start      (change_start),
      .raw        (job_from_step ? step_time : job_arm_time),
      .base       (job_base),
      .cycle      (job_cycle),
      .done       (change_found),
      .margin_time(change_margin),
      .result     (change_result)
  );

  assign list_request = change_state == CHANGE_READ;
  assign list_gate = change_gate_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      change_state <= CHANGE_IDLE;
      change_wanted <= '0;
      change_from_step <= '0;
      change_gate_taken <= '0;
      change_done <= 1'b0;
    end else begin
      change_done <= 1'b0;
      if (step_now) begin
        change_state <= CHANGE_IDLE;
        change_wanted <= pending;
        change_from_step <= '1;
        if (arm) begin
          change_wanted[arm_gate] <= 1'b1;
        end
      end else begin
        case (change_state)
          CHANGE_IDLE: begin
            if (change_read) begin
              change_gate_taken <= change_next;
              job_from_step <= change_from_step[change_next];
              change_state <= CHANGE_FETCH;
            end
          end

          CHANGE_FETCH: begin
            change_wanted[change_gate_taken] <= 1'b0;
            change_state <= CHANGE_REMAINDER;
          end

          // The remainder takes far longer than the extension read
          CHANGE_REMAINDER: begin
            if (change_found) begin
              {bound_carry, bound[31:0]} <=
                  {1'b0, change_result[31:0]} - {1'b0, extension};
              change_state <= CHANGE_BOUND;
            end
          end

          CHANGE_BOUND: begin
            {bound_wrapped, bound[63:32]} <= {1'b0, change_result[63:32]} - 33'(bound_carry);
            change_state <= CHANGE_BOUND_HIGH;
          end

          CHANGE_BOUND_HIGH: begin
            bound_high_greater <= bound[63:32] > change_margin[63:32];
            bound_high_equal <= bound[63:32] == change_margin[63:32];
            bound_low_ge <= bound[31:0] >= change_margin[31:0];
            change_state <= CHANGE_BOUND_PICK;
          end

          // Earliest cycle end that is extended: max(C - extension, T0)
          CHANGE_BOUND_PICK: begin
            if (bound_wrapped || !(bound_high_greater || (bound_high_equal && bound_low_ge))) begin
              bound <= change_margin;
            end
            change_state <= CHANGE_READ;
          end

          CHANGE_READ: begin
            if (list_grant) begin
              change_state <= CHANGE_READ_WAIT;
            end
          end

          CHANGE_READ_WAIT: begin
            change_done  <= 1'b1;
            change_state <= CHANGE_IDLE;
          end

          default: change_state <= CHANGE_IDLE;
        endcase

        // An arm in the cycle that picks a job is kept for a later pick
        if (arm) begin
          change_wanted[arm_gate] <= 1'b1;
          change_from_step[arm_gate] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      change_gate <= '0;
      change_time <= '0;
      extend_bound <= '0;
      change_states <= '0;
      change_interval <= '0;
    end else if (change_state == CHANGE_READ_WAIT) begin
      change_gate <= change_gate_taken;
      change_time <= change_result;
      extend_bound <= bound;
      change_states <= list_states;
      change_interval <= list_interval;
    end
  end

  // ---------------------------------------------------------------------
  // Restart jobs
  // ---------------------------------------------------------------------

  logic [GATES-1:0] restart_wanted;
  logic restart_found;
  logic restart_start;
  logic restart_running;
  logic restart_reading;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TimeW-1:0] restart_margin;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TimeW-1:0] restart_result;

  // The remainder starts in the cycle after the parameter read
  assign restart_next = lowest(restart_wanted);
  assign restart_read = !step_now && !restart_reading && !restart_running && !restart_valid &&
      restart_wanted != '0 && !change_read && !extension_read;
  assign restart_start = restart_reading && !step_now;

  bf_psfp_gate_remainder u_restart_remainder (
      .clk        (clk),
      .rst        (rst),
      .abort      (step_now),
      .start      (restart_start),
      .raw        (step_time),
      .base       (job_base),
      .cycle      (job_cycle),
      .done       (restart_found),
      .margin_time(restart_margin),
      .result     (restart_result)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      restart_wanted <= '0;
      restart_reading <= 1'b0;
      restart_running <= 1'b0;
      restart_valid <= 1'b0;
      restart_gate <= '0;
    end else if (step_now) begin
      restart_wanted <= running;
      restart_reading <= 1'b0;
      restart_running <= 1'b0;
      restart_valid <= 1'b0;
    end else begin
      restart_reading <= restart_read;
      if (restart_read) begin
        restart_wanted[restart_next] <= 1'b0;
        restart_gate <= restart_next;
      end
      if (restart_start) begin
        restart_running <= 1'b1;
      end
      if (restart_found) begin
        restart_running <= 1'b0;
        restart_valid <= 1'b1;
      end else if (restart_accept) begin
        restart_valid <= 1'b0;
      end
    end
  end

  assign restart_time = restart_result;

endmodule
