// Every stream policing layout block leaves reset with its outputs known
`timescale 1ns / 1ps
module tb_psfp_reset_outputs;
  import bf_pkg::*;

  localparam string TestName = "psfp_reset_outputs";
  localparam int ResetCycles = 16;
  localparam int CheckCycles = 256;

  // As in mac_reset_outputs, each block is built in eight copies that start
  // from their own random state, flops and RAM words alike. An output on
  // which the copies differ with the same inputs depends on state that reset
  // leaves alone, so it would be unknown in a gate-level run from X.
  localparam int Copies = 8;

  // Sizes of the reduced build that the layout blocks are cut from
  localparam int Gates = 2;
  localparam int Entries = 16;
  localparam int Meters = 64;
  localparam int StateW = 1 + 3 + 1 + 32;
  localparam int GateW = $clog2(Gates);
  localparam int LengthW = $clog2(Entries) + 1;
  localparam int MeterW = $clog2(Meters);

  `include "bf_unit_tb.svh"

  `BF_UNIT_CLOCK(clk, 3.2)
  `BF_UNIT_WATCHDOG(clk, 2 * ResetCycles + 2 * CheckCycles)

  // Reset and checks
  // Every input other than the clock and the reset stays 0, the reset is
  // released 0.4 ns after the 16th rising edge, and the outputs are compared
  // at every falling edge from then on for 256 cycles.
  logic rst = 1'b1;
  bit released = 1'b0;
  string unknown[$];
  int checks = 0;

  function automatic void note_unknown(input string name);
    foreach (unknown[i]) begin
      if (unknown[i] == name) return;
    end
    unknown.push_back(name);
    $display("%s differs between copies at %0.1f ns", name, $realtime);
  endfunction

  `define BF_AGREE(signal) \
  always @(negedge clk) begin \
    if (released) begin \
      for (int c = 1; c < Copies; c++) begin \
        if (signal[c] != signal[0]) note_unknown(`"signal`"); \
      end \
    end \
  end

  // Per-gate outputs, one unpacked entry per gate
  `define BF_AGREE_GATES(signal) \
  always @(negedge clk) begin \
    if (released) begin \
      for (int c = 1; c < Copies; c++) begin \
        for (int g = 0; g < Gates; g++) begin \
          if (signal[c][g] != signal[0][g]) note_unknown(`"signal`"); \
        end \
      end \
    end \
  end

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #0.4;
    rst = 1'b0;
    released = 1'b1;
  end

  always @(negedge clk) begin
    if (released) checks++;
  end

  // bf_psfp_gate_state
  logic state_step_now[Copies];
  logic [Gates-1:0] state_shown_next[Copies];
  logic [Gates-1:0] state_change_take[Copies];
  logic [Gates-1:0] state_flush[Copies];
  logic [Gates-1:0] state_pending[Copies];
  logic [Gates-1:0] state_running[Copies];
  logic [Gates-1:0] state_step_hold[Copies];
  logic [Gates-1:0] state_oper_bank[Copies];
  logic [PhcNsW-1:0] state_change_time[Copies][Gates];
  logic [31:0] state_change_interval[Copies][Gates];
  logic [31:0] state_oper_cycle[Copies][Gates];
  logic [LengthW-1:0] state_oper_length[Copies][Gates];
  logic [StateW-1:0] state_shown[Copies][Gates];
  tick_t state_entry_tick[Copies][Gates];
  logic [Gates-1:0] state_entry_start[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_state
    bf_psfp_gate_state #(
        .GATES  (Gates),
        .ENTRIES(Entries),
        .STATE_W(StateW)
    ) u_dut (
        .clk                  (clk),
        .rst                  (rst),
        .phc_ahead_ns         ('0),
        .step                 (1'b0),
        .tick                 ('0),
        .arm                  (1'b0),
        .arm_gate             ('0),
        .taken_load           (1'b0),
        .taken_gate           ('0),
        .taken_cycle          ('0),
        .taken_length         ('0),
        .change_done          (1'b0),
        .change_gate          ('0),
        .change_found         ('0),
        .change_bound         ('0),
        .change_found_states  ('0),
        .change_found_interval('0),
        .push                 (1'b0),
        .push_gate            ('0),
        .push_at              ('0),
        .push_states          ('0),
        .push_start           (1'b0),
        .step_now             (state_step_now[c]),
        .shown_next           (state_shown_next[c]),
        .change_take          (state_change_take[c]),
        .flush                (state_flush[c]),
        .pending              (state_pending[c]),
        .running              (state_running[c]),
        .step_hold            (state_step_hold[c]),
        .oper_bank            (state_oper_bank[c]),
        .change_time          (state_change_time[c]),
        .change_interval      (state_change_interval[c]),
        .oper_cycle           (state_oper_cycle[c]),
        .oper_length          (state_oper_length[c]),
        .shown                (state_shown[c]),
        .entry_tick           (state_entry_tick[c]),
        .entry_start          (state_entry_start[c])
    );
  end

  `BF_AGREE(state_step_now)
  `BF_AGREE(state_shown_next)
  `BF_AGREE(state_change_take)
  `BF_AGREE(state_flush)
  `BF_AGREE(state_pending)
  `BF_AGREE(state_running)
  `BF_AGREE(state_step_hold)
  `BF_AGREE(state_oper_bank)
  `BF_AGREE_GATES(state_change_time)
  `BF_AGREE_GATES(state_change_interval)
  `BF_AGREE_GATES(state_oper_cycle)
  `BF_AGREE_GATES(state_oper_length)
  `BF_AGREE_GATES(state_shown)
  `BF_AGREE_GATES(state_entry_tick)
  `BF_AGREE(state_entry_start)

  // bf_psfp_gate_sequencer
  logic sequencer_job_read[Copies];
  logic [GateW-1:0] sequencer_job_gate[Copies];
  logic sequencer_job_oper[Copies];
  logic sequencer_list_request[Copies];
  logic [GateW-1:0] sequencer_list_gate[Copies];
  logic sequencer_change_done[Copies];
  logic [GateW-1:0] sequencer_change_gate[Copies];
  logic [PhcNsW-1:0] sequencer_change_time[Copies];
  logic [PhcNsW-1:0] sequencer_extend_bound[Copies];
  logic [StateW-1:0] sequencer_change_states[Copies];
  logic [31:0] sequencer_change_interval[Copies];
  logic sequencer_restart_valid[Copies];
  logic [GateW-1:0] sequencer_restart_gate[Copies];
  logic [PhcNsW-1:0] sequencer_restart_time[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_sequencer
    bf_psfp_gate_sequencer #(
        .GATES  (Gates),
        .STATE_W(StateW)
    ) u_dut (
        .clk            (clk),
        .rst            (rst),
        .phc_ahead_ns   ('0),
        .step           (1'b0),
        .step_now       (1'b0),
        .arm            (1'b0),
        .arm_gate       ('0),
        .pending        ('0),
        .running        ('0),
        .job_read       (sequencer_job_read[c]),
        .job_gate       (sequencer_job_gate[c]),
        .job_oper       (sequencer_job_oper[c]),
        .job_arm_time   ('0),
        .job_base       ('0),
        .job_cycle      ('0),
        .job_extension  ('0),
        .list_request   (sequencer_list_request[c]),
        .list_gate      (sequencer_list_gate[c]),
        .list_grant     (1'b0),
        .list_states    ('0),
        .list_interval  ('0),
        .change_done    (sequencer_change_done[c]),
        .change_gate    (sequencer_change_gate[c]),
        .change_time    (sequencer_change_time[c]),
        .extend_bound   (sequencer_extend_bound[c]),
        .change_states  (sequencer_change_states[c]),
        .change_interval(sequencer_change_interval[c]),
        .restart_valid  (sequencer_restart_valid[c]),
        .restart_gate   (sequencer_restart_gate[c]),
        .restart_time   (sequencer_restart_time[c]),
        .restart_accept (1'b0)
    );
  end

  `BF_AGREE(sequencer_job_read)
  `BF_AGREE(sequencer_job_gate)
  `BF_AGREE(sequencer_job_oper)
  `BF_AGREE(sequencer_list_request)
  `BF_AGREE(sequencer_list_gate)
  `BF_AGREE(sequencer_change_done)
  `BF_AGREE(sequencer_change_gate)
  `BF_AGREE(sequencer_change_time)
  `BF_AGREE(sequencer_extend_bound)
  `BF_AGREE(sequencer_change_states)
  `BF_AGREE(sequencer_change_interval)
  `BF_AGREE(sequencer_restart_valid)
  `BF_AGREE(sequencer_restart_gate)
  `BF_AGREE(sequencer_restart_time)

  // bf_psfp_gate_planner
  localparam int ListAddressW = $clog2(2 * Gates * Entries);

  logic planner_restart_accept[Copies];
  logic planner_push[Copies];
  logic [GateW-1:0] planner_push_gate[Copies];
  logic [PhcNsW-1:0] planner_push_at[Copies];
  logic [StateW-1:0] planner_push_states[Copies];
  logic planner_push_start[Copies];
  logic [PhcNsW-1:0] planner_change_time[Gates];
  logic [31:0] planner_change_interval[Gates];
  logic [31:0] planner_oper_cycle[Gates];
  logic [LengthW-1:0] planner_oper_length[Gates];

  always_comb begin
    for (int g = 0; g < Gates; g++) begin
      planner_change_time[g] = '0;
      planner_change_interval[g] = '0;
      planner_oper_cycle[g] = '0;
      planner_oper_length[g] = '0;
    end
  end

  for (genvar c = 0; c < Copies; c++) begin : g_planner
    bf_psfp_gate_planner #(
        .GATES  (Gates),
        .ENTRIES(Entries),
        .STATE_W(StateW)
    ) u_dut (
        .clk               (clk),
        .rst               (rst),
        .shown_next        ('0),
        .change_take       ('0),
        .flush             ('0),
        .step_hold         ('0),
        .restart_valid     (1'b0),
        .restart_gate      ('0),
        .restart_time      ('0),
        .restart_accept    (planner_restart_accept[c]),
        .change_time       (planner_change_time),
        .change_interval   (planner_change_interval),
        .oper_cycle        (planner_oper_cycle),
        .oper_length       (planner_oper_length),
        .oper_bank         ('0),
        .list_write        (1'b0),
        .list_write_address(ListAddressW'(0)),
        .list_write_data   ('0),
        .push              (planner_push[c]),
        .push_gate         (planner_push_gate[c]),
        .push_at           (planner_push_at[c]),
        .push_states       (planner_push_states[c]),
        .push_start        (planner_push_start[c])
    );
  end

  `BF_AGREE(planner_restart_accept)
  `BF_AGREE(planner_push)
  `BF_AGREE(planner_push_gate)
  `BF_AGREE(planner_push_at)
  `BF_AGREE(planner_push_states)
  `BF_AGREE(planner_push_start)

  // bf_psfp_meter
  logic meter_result_valid[Copies];
  logic meter_result_yellow[Copies];
  logic meter_result_drop[Copies];
  logic [MgmtDataW-1:0] meter_result_data[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_meter
    bf_psfp_meter #(
        .METERS(Meters)
    ) u_dut (
        .clk          (clk),
        .rst          (rst),
        .tick         ('0),
        .sweep        (1'b0),
        .sweep_addr   ('0),
        .req_valid    (1'b0),
        .req_write    (1'b0),
        .req_read     (1'b0),
        .req_index    ('0),
        .req_len      ('0),
        .req_dei      (1'b0),
        .req_tick     ('0),
        .req_data     ('0),
        .result_valid (meter_result_valid[c]),
        .result_yellow(meter_result_yellow[c]),
        .result_drop  (meter_result_drop[c]),
        .result_data  (meter_result_data[c])
    );
  end

  `BF_AGREE(meter_result_valid)
  `BF_AGREE(meter_result_yellow)
  `BF_AGREE(meter_result_drop)
  `BF_AGREE(meter_result_data)

  // bf_psfp_gates
  logic gates_check_drop[Copies];
  logic gates_check_ipv_valid[Copies];
  logic [2:0] gates_check_ipv[Copies];
  logic gates_list_error[Copies];
  logic [MgmtDataW-1:0] gates_list_result[Copies];
  logic gates_reg_error[Copies];
  logic [31:0] gates_reg_answer[Copies];
  logic gates_irq[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_gates
    bf_psfp_gates #(
        .GATES  (Gates),
        .ENTRIES(Entries)
    ) u_dut (
        .clk            (clk),
        .rst            (rst),
        .phc_ns         ('0),
        .phc_ahead_ns   ('0),
        .step           (1'b0),
        .tick           ('0),
        .probe_tick     ('0),
        .check_valid    (1'b0),
        .check_gate     ('0),
        .check_len      ('0),
        .check_drop     (gates_check_drop[c]),
        .check_ipv_valid(gates_check_ipv_valid[c]),
        .check_ipv      (gates_check_ipv[c]),
        .list_valid     (1'b0),
        .list_write     (1'b0),
        .list_index     ('0),
        .list_data      ('0),
        .list_error     (gates_list_error[c]),
        .list_result    (gates_list_result[c]),
        .reg_valid      (1'b0),
        .reg_write      (1'b0),
        .reg_addr       ('0),
        .reg_wdata      ('0),
        .reg_wstrb      ('0),
        .reg_error      (gates_reg_error[c]),
        .reg_answer     (gates_reg_answer[c]),
        .irq            (gates_irq[c])
    );
  end

  `BF_AGREE(gates_check_drop)
  `BF_AGREE(gates_check_ipv_valid)
  `BF_AGREE(gates_check_ipv)
  `BF_AGREE(gates_list_error)
  `BF_AGREE(gates_list_result)
  `BF_AGREE(gates_reg_error)
  `BF_AGREE(gates_reg_answer)
  `BF_AGREE(gates_irq)

  // The extension bound of a gate is never reset and, with change_done
  // held at 0, never written. If the copies agree on it, they did not start
  // from their own random state and the test could not see an unreset bit.
  logic [PhcNsW-1:0] start_bound[Copies];

  for (genvar c = 0; c < Copies; c++) begin : g_start
    assign start_bound[c] = g_state[c].u_dut.bound[0];
  end

  initial begin
    bit apart;
    wait (released);
    apart = 1'b0;
    for (int c = 1; c < Copies; c++) begin
      if (start_bound[c] != start_bound[0]) apart = 1'b1;
    end
    if (!apart) fail("the copies start from the same state");
  end

  // Result
  initial begin
    wait (released);
    wait (checks > CheckCycles);
    if (unknown.size() != 0) begin
      fail($sformatf("%0d outputs not known after reset", unknown.size()));
    end
    pass();
  end

endmodule
