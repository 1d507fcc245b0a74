// Gate control list engine: one list of gate states that change at PHC times.
// The planner walks the operational list and queues the next three changes,
// and the executor shows each one in the first cycle at or after its time.
// The sequencer finds the change time of an armed configuration change and
// the restart time after a phase step. Both lists share one RAM as two banks.
module bf_gate_engine
  import bf_pkg::*;
#(
    parameter int ENTRIES = GateListEntries,
    parameter int GATES = NumClasses,
    parameter logic [GATES-1:0] IDLE_STATES = '1
) (
    input  logic                        clk,
    input  logic                        rst,
    // Time base
    input  logic  [         PhcNsW-1:0] phc_ns,
    input  logic  [         PhcNsW-1:0] phc_ahead_ns,
    input  logic                        step,
    input  tick_t                       tick,
    // Administrative parameters, sampled at arm
    input  logic  [         PhcNsW-1:0] admin_base,
    input  logic  [               31:0] admin_cycle,
    input  logic  [               31:0] admin_extension,
    input  logic  [  $clog2(ENTRIES):0] admin_length,
    input  logic  [               15:0] hold_advance,
    input  logic  [               15:0] release_advance,
    input  logic                        arm,
    // List access
    input  logic                        list_write,
    input  logic  [$clog2(ENTRIES)-1:0] list_write_index,
    input  logic  [          GATES-1:0] list_write_states,
    input  logic  [                1:0] list_write_operation,
    input  logic  [               31:0] list_write_interval,
    input  logic                        list_read,
    input  logic                        list_read_oper,
    input  logic  [$clog2(ENTRIES)-1:0] list_read_index,
    output logic                        list_read_done,
    output logic  [          GATES-1:0] list_read_states,
    output logic  [                1:0] list_read_operation,
    output logic  [               31:0] list_read_interval,
    // Status
    output logic                        pending,
    output logic                        time_valid,
    output logic                        running,
    output logic                        step_hold,
    output logic  [         PhcNsW-1:0] change_time,
    output logic  [         PhcNsW-1:0] oper_base,
    output logic  [               31:0] oper_cycle,
    output logic  [               31:0] oper_extension,
    output logic  [  $clog2(ENTRIES):0] oper_length,
    output logic                        change_error,
    output logic  [$clog2(ENTRIES)-1:0] entry_index,
    // Gates in the cycle of phc_ns
    output logic  [          GATES-1:0] gates,
    output logic                        hold,
    output logic  [          GATES-1:0] prev_gates,
    output tick_t                       change_tick,
    output tick_t                       entry_tick,
    output logic  [   GateHorizonW-1:0] horizon             [GATES]
);

  localparam int IndexW = $clog2(ENTRIES);
  localparam int LengthW = IndexW + 1;
  localparam int TimeW = PhcNsW;
  localparam int EntryW = GATES + 2 + 32;

  typedef struct packed {
    logic [GATES-1:0] states;
    logic [1:0] operation;
    logic [31:0] interval;
  } list_entry_t;

  // Sequencer results
  logic sequencer_read;
  logic [TimeW-1:0] admin_base_taken;
  logic [31:0] admin_cycle_taken;
  logic [31:0] admin_extension_taken;
  logic [LengthW-1:0] admin_length_taken;
  logic [GATES-1:0] change_states;
  logic [1:0] change_operation;
  logic [31:0] change_interval;
  logic [TimeW-1:0] extend_bound;
  logic restart_ready;
  logic [TimeW-1:0] restart_time;

  // Planner to executor
  logic planner_read;
  logic [IndexW-1:0] planner_read_index;
  logic push;
  logic [TimeW-1:0] push_at;
  logic [TimeW-1:0] push_hold_at;
  logic [GATES-1:0] push_states;
  logic [1:0] push_operation;
  logic [IndexW-1:0] push_index;
  logic push_boundary;

  // Executor events
  logic [1:0] queue_count_after;
  logic flush;
  logic change_take;
  logic step_now;
  logic oper_bank;

  // ---------------------------------------------------------------------
  // List RAM, two banks
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    READER_NONE      = 2'd0,
    READER_PLANNER   = 2'd1,
    READER_SEQUENCER = 2'd2,
    READER_HOST      = 2'd3
  } reader_e;

  logic ram_read;
  logic [IndexW:0] ram_read_address;
  logic [EntryW-1:0] ram_read_data;
  list_entry_t ram_entry;
  reader_e read_owner;
  logic host_read_busy;

  bf_ram_1r1w #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(EntryW)
  ) u_list (
      .clk  (clk),
      .we   (list_write),
      .waddr({!oper_bank, list_write_index}),
      .wdata({list_write_states, list_write_operation, list_write_interval}),
      .re   (ram_read),
      .raddr(ram_read_address),
      .rdata(ram_read_data)
  );

  assign ram_entry = ram_read_data;

  // Planner first, then the sequencer, then the host
  always_comb begin
    ram_read = 1'b1;
    ram_read_address = {oper_bank, planner_read_index};
    if (planner_read) begin
      ram_read_address = {oper_bank, planner_read_index};
    end else if (sequencer_read) begin
      ram_read_address = {!oper_bank, IndexW'(0)};
    end else if (list_read && !host_read_busy) begin
      ram_read_address = {list_read_oper ? oper_bank : !oper_bank, list_read_index};
    end else begin
      ram_read = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      read_owner <= READER_NONE;
      host_read_busy <= 1'b0;
    end else begin
      if (planner_read) begin
        read_owner <= READER_PLANNER;
      end else if (sequencer_read) begin
        read_owner <= READER_SEQUENCER;
      end else if (list_read && !host_read_busy) begin
        read_owner <= READER_HOST;
      end else begin
        read_owner <= READER_NONE;
      end
      // The request stays high in the cycle of its done pulse
      host_read_busy <= list_read && !host_read_busy && !planner_read && !sequencer_read;
    end
  end

  assign list_read_done = read_owner == READER_HOST;
  assign list_read_states = ram_entry.states;
  assign list_read_operation = ram_entry.operation;
  assign list_read_interval = ram_entry.interval;

  // ---------------------------------------------------------------------
  // Sequencer, planner and executor
  // ---------------------------------------------------------------------

  bf_gate_sequencer #(
      .ENTRIES(ENTRIES),
      .GATES  (GATES)
  ) u_sequencer (
      .clk                  (clk),
      .rst                  (rst),
      .phc_ns               (phc_ns),
      .phc_ahead_ns         (phc_ahead_ns),
      .step                 (step),
      .step_now             (step_now),
      .admin_base           (admin_base),
      .admin_cycle          (admin_cycle),
      .admin_extension      (admin_extension),
      .admin_length         (admin_length),
      .arm                  (arm),
      .pending              (pending),
      .running              (running),
      .oper_base            (oper_base),
      .oper_cycle           (oper_cycle),
      .oper_extension       (oper_extension),
      .planner_read         (planner_read),
      .read_answer          (read_owner == READER_SEQUENCER),
      .read_states          (ram_entry.states),
      .read_operation       (ram_entry.operation),
      .read_interval        (ram_entry.interval),
      .sequencer_read       (sequencer_read),
      .admin_base_taken     (admin_base_taken),
      .admin_cycle_taken    (admin_cycle_taken),
      .admin_extension_taken(admin_extension_taken),
      .admin_length_taken   (admin_length_taken),
      .time_valid           (time_valid),
      .change_time          (change_time),
      .change_states        (change_states),
      .change_operation     (change_operation),
      .change_interval      (change_interval),
      .extend_bound         (extend_bound),
      .restart_ready        (restart_ready),
      .restart_time         (restart_time)
  );

  bf_gate_planner #(
      .ENTRIES(ENTRIES),
      .GATES  (GATES)
  ) u_planner (
      .clk               (clk),
      .rst               (rst),
      .hold_advance      (hold_advance),
      .release_advance   (release_advance),
      .flush             (flush),
      .change_take       (change_take),
      .change_time       (change_time),
      .change_interval   (change_interval),
      .admin_cycle_taken (admin_cycle_taken),
      .admin_length_taken(admin_length_taken),
      .restart_ready     (restart_ready),
      .restart_time      (restart_time),
      .oper_cycle        (oper_cycle),
      .oper_length       (oper_length),
      .queue_count_after (queue_count_after),
      .read_states       (ram_entry.states),
      .read_operation    (ram_entry.operation),
      .read_interval     (ram_entry.interval),
      .planner_read      (planner_read),
      .planner_read_index(planner_read_index),
      .push              (push),
      .push_at           (push_at),
      .push_hold_at      (push_hold_at),
      .push_states       (push_states),
      .push_operation    (push_operation),
      .push_index        (push_index),
      .push_boundary     (push_boundary)
  );

  bf_gate_executor #(
      .ENTRIES    (ENTRIES),
      .GATES      (GATES),
      .IDLE_STATES(IDLE_STATES)
  ) u_executor (
      .clk                  (clk),
      .rst                  (rst),
      .phc_ahead_ns         (phc_ahead_ns),
      .step                 (step),
      .tick                 (tick),
      .arm                  (arm),
      .time_valid           (time_valid),
      .change_time          (change_time),
      .change_states        (change_states),
      .change_operation     (change_operation),
      .extend_bound         (extend_bound),
      .admin_base_taken     (admin_base_taken),
      .admin_cycle_taken    (admin_cycle_taken),
      .admin_extension_taken(admin_extension_taken),
      .admin_length_taken   (admin_length_taken),
      .push                 (push),
      .push_at              (push_at),
      .push_hold_at         (push_hold_at),
      .push_states          (push_states),
      .push_operation       (push_operation),
      .push_index           (push_index),
      .push_boundary        (push_boundary),
      .queue_count_after    (queue_count_after),
      .flush                (flush),
      .change_take          (change_take),
      .step_now             (step_now),
      .oper_bank            (oper_bank),
      .pending              (pending),
      .running              (running),
      .step_hold            (step_hold),
      .oper_base            (oper_base),
      .oper_cycle           (oper_cycle),
      .oper_extension       (oper_extension),
      .oper_length          (oper_length),
      .change_error         (change_error),
      .entry_index          (entry_index),
      .gates                (gates),
      .hold                 (hold),
      .prev_gates           (prev_gates),
      .change_tick          (change_tick),
      .entry_tick           (entry_tick),
      .horizon              (horizon)
  );

endmodule
