// Stream gates of the stream policing stage.
// The 32 gates share one list RAM, one planner and one sequencer, and keep
// per gate only the entry shown, the next entry and the pending change. What
// every gate shows is written to a RAM at each tick, and a beat entering the
// stage reads the row of its capture tick. In the next cycle the gate check
// selects one gate and compares the octets left. A capture older than the
// RAM holds is judged by the last change of its gate and the view before it.
module bf_psfp_gates
  import bf_pkg::*;
#(
    parameter int GATES   = 32,
    parameter int ENTRIES = 16
) (
    input  logic                      clk,
    input  logic                      rst,
    // Time base
    input  logic  [       PhcNsW-1:0] phc_ns,
    input  logic  [       PhcNsW-1:0] phc_ahead_ns,
    input  logic                      step,
    input  tick_t                     tick,
    // Capture tick of the beat entering the stage, cycle 0
    input  tick_t                     probe_tick,
    // Gate check, cycle 1
    input  logic                      check_valid,
    input  logic  [$clog2(GATES)-1:0] check_gate,
    input  len_t                      check_len,
    output logic                      check_drop,
    output logic                      check_ipv_valid,
    output logic  [              2:0] check_ipv,
    // List access, cycle 1 to 6
    input  logic                      list_valid,
    input  logic                      list_write,
    input  logic  [   MgmtIndexW-1:0] list_index,
    // Only the entry fields of the table layout are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [    MgmtDataW-1:0] list_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      list_error,
    output logic  [    MgmtDataW-1:0] list_result,
    // Registers, one cycle
    input  logic                      reg_valid,
    input  logic                      reg_write,
    input  logic  [             15:0] reg_addr,
    input  logic  [             31:0] reg_wdata,
    input  logic  [              3:0] reg_wstrb,
    output logic                      reg_error,
    output logic  [             31:0] reg_answer,
    output logic                      irq
);

  localparam int GateW = $clog2(GATES);
  localparam int IndexW = $clog2(ENTRIES);
  localparam int OctetW = 32;
  // Entry states: open, IPV value, IPV valid, octet budget
  localparam int StateW = 1 + 3 + 1 + OctetW;
  localparam int ReadWait = 4;
  localparam int ListAddressW = $clog2(2 * GATES * ENTRIES);
  localparam logic [31:0] IntervalMin = 32'd160;
  // Views are kept for 1,024 ticks (3.28 us), which covers a frame of the
  // longest length stored before its check
  localparam int ViewTicks = 1024;
  localparam int ViewAddressW = $clog2(ViewTicks);
  localparam int LastTickW = 16;
  localparam logic [TickW-1:0] OldAge = TickW'(1) << (LastTickW - 2);

  typedef struct packed {
    logic [OctetW-1:0] octets;
    logic ipv_valid;
    logic [2:0] ipv;
    logic open;
  } state_t;

  // What a frame sees at a gate
  typedef struct packed {
    logic running;
    logic open;
    logic ipv_valid;
    logic [2:0] ipv;
  } view_t;

  // Registers of a gate
  typedef struct packed {
    logic enable;
    logic invalid_enable;
    logic octets_enable;
    logic admin_open;
  } control_t;

  control_t control[GATES];
  logic [GATES-1:0] invalid_latch;
  logic [GATES-1:0] octets_latch;
  logic [GATES-1:0] config_error;
  logic [31:0] drops[GATES];

  // Gate state outputs
  logic [GATES-1:0] pending;
  logic [GATES-1:0] running;
  logic [PhcNsW-1:0] change_time[GATES];
  logic [31:0] oper_cycle[GATES];
  logic [IndexW:0] oper_length[GATES];
  state_t shown[GATES];
  tick_t entry_tick[GATES];
  logic [GATES-1:0] entry_start;
  logic [StateW-1:0] shown_bits[GATES];

  // List command fields
  logic [GateW-1:0] list_gate;
  logic list_oper;
  logic [IndexW-1:0] list_entry;
  state_t list_states;

  assign list_gate = list_index[IndexW+1+:GateW];
  assign list_oper = list_index[IndexW];
  assign list_entry = list_index[IndexW-1:0];
  assign list_states = '{
          octets: list_data[64+:OctetW],
          ipv_valid: list_data[4],
          ipv: list_data[3:1],
          open: list_data[0]
      };

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      shown[g] = shown_bits[g];
    end
  end

  // Shared gate engine

  logic arm;
  logic [GateW-1:0] arm_gate;
  logic step_now;
  logic [GATES-1:0] shown_next;
  logic [GATES-1:0] change_take;
  logic [GATES-1:0] flush;
  logic [GATES-1:0] step_hold;
  logic [GATES-1:0] oper_bank;
  logic [31:0] change_interval[GATES];

  logic change_done;
  logic [GateW-1:0] change_gate;
  logic [PhcNsW-1:0] change_found;
  logic [PhcNsW-1:0] change_bound;
  logic [StateW-1:0] change_found_states;
  logic [31:0] change_found_interval;

  logic restart_valid;
  logic [GateW-1:0] restart_gate;
  logic [PhcNsW-1:0] restart_time;
  logic restart_accept;

  logic push;
  logic [GateW-1:0] push_gate;
  logic [PhcNsW-1:0] push_at;
  logic [StateW-1:0] push_states;
  logic push_start;

  logic list_write_ok;
  logic [ListAddressW-1:0] list_write_address;

  // Parameters
  logic [GATES-1:0] admin_ok;
  logic taken_load;
  logic [GateW-1:0] taken_gate;
  logic [31:0] taken_cycle;
  logic [IndexW:0] taken_length;
  logic job_read;
  logic [GateW-1:0] job_gate;
  logic job_oper;
  logic [PhcNsW-1:0] job_arm_time;
  logic [PhcNsW-1:0] job_base;
  logic [31:0] job_cycle;
  logic [31:0] job_extension;
  logic parameter_hit;
  logic [31:0] parameter_rdata;
  logic [GateW-1:0] reg_gate;
  logic [5:0] reg_offset;
  logic reg_in_range;

  bf_psfp_gate_parameters #(
      .GATES  (GATES),
      .ENTRIES(ENTRIES)
  ) u_parameters (
      .clk          (clk),
      .rst          (rst),
      .reg_valid    (reg_valid && reg_in_range),
      .reg_write    (reg_write),
      .reg_gate     (reg_gate),
      .reg_offset   (reg_offset),
      .reg_wdata    (reg_wdata),
      .reg_wstrb    (reg_wstrb),
      .admin_ok     (admin_ok),
      .arm          (arm),
      .phc_ns       (phc_ns),
      .oper_bank    (oper_bank),
      .running      (running),
      .taken_load   (taken_load),
      .taken_gate   (taken_gate),
      .taken_cycle  (taken_cycle),
      .taken_length (taken_length),
      .job_read     (job_read),
      .job_gate     (job_gate),
      .job_oper     (job_oper),
      .job_arm_time (job_arm_time),
      .job_base     (job_base),
      .job_cycle    (job_cycle),
      .job_extension(job_extension),
      .read_hit     (parameter_hit),
      .read_data    (parameter_rdata)
  );

  bf_psfp_gate_state #(
      .GATES  (GATES),
      .ENTRIES(ENTRIES),
      .STATE_W(StateW)
  ) u_state (
      .clk                  (clk),
      .rst                  (rst),
      .phc_ahead_ns         (phc_ahead_ns),
      .step                 (step),
      .tick                 (tick),
      .arm                  (arm),
      .arm_gate             (arm_gate),
      .taken_load           (taken_load),
      .taken_gate           (taken_gate),
      .taken_cycle          (taken_cycle),
      .taken_length         (taken_length),
      .change_done          (change_done),
      .change_gate          (change_gate),
      .change_found         (change_found),
      .change_bound         (change_bound),
      .change_found_states  (change_found_states),
      .change_found_interval(change_found_interval),
      .push                 (push),
      .push_gate            (push_gate),
      .push_at              (push_at),
      .push_states          (push_states),
      .push_start           (push_start),
      .step_now             (step_now),
      .shown_next           (shown_next),
      .change_take          (change_take),
      .flush                (flush),
      .pending              (pending),
      .running              (running),
      .step_hold            (step_hold),
      .oper_bank            (oper_bank),
      .change_time          (change_time),
      .change_interval      (change_interval),
      .oper_cycle           (oper_cycle),
      .oper_length          (oper_length),
      .shown                (shown_bits),
      .entry_tick           (entry_tick),
      .entry_start          (entry_start)
  );

  bf_psfp_gate_planner #(
      .GATES  (GATES),
      .ENTRIES(ENTRIES),
      .STATE_W(StateW)
  ) u_planner (
      .clk               (clk),
      .rst               (rst),
      .shown_next        (shown_next),
      .change_take       (change_take),
      .flush             (flush),
      .step_hold         (step_hold),
      .restart_valid     (restart_valid),
      .restart_gate      (restart_gate),
      .restart_time      (restart_time),
      .restart_accept    (restart_accept),
      .change_time       (change_time),
      .change_interval   (change_interval),
      .oper_cycle        (oper_cycle),
      .oper_length       (oper_length),
      .oper_bank         (oper_bank),
      .list_write        (list_write_ok),
      .list_write_address(list_write_address),
      .list_write_data   ({list_states, list_data[63:32]}),
      .push              (push),
      .push_gate         (push_gate),
      .push_at           (push_at),
      .push_states       (push_states),
      .push_start        (push_start)
  );

  // A second copy of the lists answers host reads and entry 0 of a change
  logic sequencer_list_request;
  logic [GateW-1:0] sequencer_list_gate;
  logic sequencer_list_grant;
  logic list_copy_read;
  logic [ListAddressW-1:0] list_copy_address;
  logic [StateW+31:0] list_copy_data;
  state_t list_copy_states;

  assign list_copy_states = list_copy_data[StateW+31:32];

  bf_psfp_gate_sequencer #(
      .GATES  (GATES),
      .STATE_W(StateW)
  ) u_sequencer (
      .clk            (clk),
      .rst            (rst),
      .phc_ahead_ns   (phc_ahead_ns),
      .step           (step),
      .step_now       (step_now),
      .arm            (arm),
      .arm_gate       (arm_gate),
      .pending        (pending),
      .running        (running),
      .job_read       (job_read),
      .job_gate       (job_gate),
      .job_oper       (job_oper),
      .job_arm_time   (job_arm_time),
      .job_base       (job_base),
      .job_cycle      (job_cycle),
      .job_extension  (job_extension),
      .list_request   (sequencer_list_request),
      .list_gate      (sequencer_list_gate),
      .list_grant     (sequencer_list_grant),
      .list_states    (list_copy_data[StateW+31:32]),
      .list_interval  (list_copy_data[31:0]),
      .change_done    (change_done),
      .change_gate    (change_gate),
      .change_time    (change_found),
      .extend_bound   (change_bound),
      .change_states  (change_found_states),
      .change_interval(change_found_interval),
      .restart_valid  (restart_valid),
      .restart_gate   (restart_gate),
      .restart_time   (restart_time),
      .restart_accept (restart_accept)
  );

  bf_ram_1r1w #(
      .DEPTH(2 * GATES * ENTRIES),
      .WIDTH(StateW + 32)
  ) u_list_copy (
      .clk  (clk),
      .we   (list_write_ok),
      .waddr(list_write_address),
      .wdata({list_states, list_data[63:32]}),
      .re   (list_copy_read),
      .raddr(list_copy_address),
      .rdata(list_copy_data)
  );

  // Octets left in the entry in force

  logic [OctetW-1:0] octets_left[GATES];
  logic [GATES-1:0] octets_unlimited;
  logic take_octets;
  logic [GateW-1:0] take_gate;
  logic [OctetW-1:0] take_rest;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GATES; g++) begin
        octets_left[g] <= '0;
      end
      octets_unlimited <= '1;
    end else begin
      for (int g = 0; g < GATES; g++) begin
        // Every entry start begins a pass, also the restart of a one-entry list
        if (entry_start[g]) begin
          octets_left[g]      <= shown[g].octets;
          octets_unlimited[g] <= shown[g].octets == '0;
        end else if (take_octets && take_gate == GateW'(g)) begin
          octets_left[g] <= take_rest;
        end
      end
    end
  end

  // Views by tick

  // The view of every gate is written each cycle at its tick, so a frame
  // checked within ViewTicks of its capture reads exactly what it met.
  view_t [GATES-1:0] view_now;
  view_t [GATES-1:0] view_before;
  view_t [GATES-1:0] views1;
  logic [GATES-1:0] running_shown;
  logic [GATES-1:0] change_taken;
  logic [ViewAddressW:0] written;
  logic [GATES-1:0] view_change;

  // The engine raises running and clears pending one cycle before it shows
  // the states of a change
  always_ff @(posedge clk) begin
    if (rst) begin
      running_shown <= '0;
      change_taken  <= '0;
      view_before   <= '0;
      written       <= '0;
    end else begin
      running_shown <= running;
      change_taken  <= change_take;
      view_before   <= view_now;
      if (written != (ViewAddressW + 1)'(ViewTicks)) begin
        written <= written + 1'b1;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      view_now[g] = '{
          running: running_shown[g],
          open: shown[g].open,
          ipv_valid: shown[g].ipv_valid,
          ipv: shown[g].ipv_valid ? shown[g].ipv : 3'd0
      };
      view_change[g] = view_now[g] != view_before[g];
    end
  end

  bf_ram_1r1w #(
      .DEPTH(ViewTicks),
      .WIDTH(GATES * $bits(view_t))
  ) u_views (
      .clk  (clk),
      .we   (1'b1),
      .waddr(tick[ViewAddressW-1:0]),
      .wdata(view_now),
      .re   (1'b1),
      .raddr(probe_tick[ViewAddressW-1:0]),
      .rdata(views1)
  );

  // Last change of each gate

  // Beyond the window a frame sees the newest change if that is at or before
  // its capture, else the view before it. The ticks are cut to 16 bits,
  // which is safe because the age sweep marks a change older than 2^14 ticks
  // as old, and an old change counts as before every frame.
  logic [LastTickW-1:0] last_tick[GATES];
  logic [GATES-1:0] last_old;
  view_t [GATES-1:0] last_before;
  logic [GateW-1:0] age_gate;

  always_ff @(posedge clk) begin
    if (rst) begin
      age_gate <= '0;
      last_old <= '1;
      last_before <= '0;
      for (int g = 0; g < GATES; g++) begin
        last_tick[g] <= '0;
      end
    end else begin
      age_gate <= (age_gate == GateW'(GATES - 1)) ? '0 : age_gate + 1'b1;
      if (tick[LastTickW-1:0] - last_tick[age_gate] >= LastTickW'(OldAge)) begin
        last_old[age_gate] <= 1'b1;
      end
      for (int g = 0; g < GATES; g++) begin
        if (view_change[g]) begin
          last_tick[g]   <= tick[LastTickW-1:0];
          last_old[g]    <= 1'b0;
          last_before[g] <= view_before[g];
        end
      end
    end
  end

  // Cycle 0: where the capture tick lies

  // A capture in the present cycle takes the view being written
  view_t [GATES-1:0] fallback1;
  logic in_window1;
  logic [GATES-1:0] in_entry1;
  control_t control1[GATES];
  tick_t probe_age;
  logic probe_recent;

  assign probe_age = tick - probe_tick;
  assign probe_recent = probe_age < OldAge;

  always_ff @(posedge clk) begin
    in_window1 <= probe_age != '0 && probe_age < tick_t'(ViewTicks) &&
        probe_age <= tick_t'(written);
    for (int g = 0; g < GATES; g++) begin
      logic [LastTickW-1:0] distance;
      tick_t since_entry;
      distance = probe_tick[LastTickW-1:0] - last_tick[g];
      if (probe_age == '0) begin
        fallback1[g] <= view_now[g];
      end else if (last_old[g] || (probe_recent && !distance[LastTickW-1])) begin
        fallback1[g] <= view_before[g];
      end else begin
        fallback1[g] <= last_before[g];
      end
      since_entry = probe_tick - entry_tick[g];
      in_entry1[g] <= !since_entry[TickW-1];
      control1[g]  <= control[g];
    end
  end

  // Cycle 1: what a frame of this capture tick saw at every gate

  view_t [GATES-1:0] arrival1;
  logic [GATES-1:0] open1;
  logic [GATES-1:0] counts1;
  logic [GATES-1:0] ipv_valid1;
  logic [2:0] ipv1[GATES];

  assign arrival1 = in_window1 ? views1 : fallback1;

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      if (!control1[g].enable) begin
        open1[g]      = 1'b1;
        ipv_valid1[g] = 1'b0;
        counts1[g]    = 1'b0;
      end else if (!arrival1[g].running) begin
        open1[g]      = control1[g].admin_open;
        ipv_valid1[g] = 1'b0;
        counts1[g]    = 1'b0;
      end else begin
        open1[g]      = arrival1[g].open;
        ipv_valid1[g] = arrival1[g].ipv_valid;
        counts1[g]    = in_entry1[g];
      end
      ipv1[g] = arrival1[g].ipv;
    end
  end

  // Cycle 1: the check

  logic latched;
  logic octets_short;
  logic closed;
  logic octets_borrow;
  logic [OctetW-1:0] octets_rest;

  // One subtraction gives both the compare and what a passing frame leaves
  assign {octets_borrow, octets_rest} = {1'b0, octets_left[check_gate]} - {1'b0, OctetW'(check_len)};

  always_comb begin
    latched = control[check_gate].enable && (invalid_latch[check_gate] || octets_latch[check_gate]);
    closed = !open1[check_gate];
    octets_short = counts1[check_gate] && !octets_unlimited[check_gate] && octets_borrow;
    check_drop = latched || closed || octets_short;
    check_ipv_valid = ipv_valid1[check_gate];
    check_ipv = ipv1[check_gate];
  end

  assign take_octets = check_valid && !check_drop && counts1[check_gate];
  assign take_gate   = check_gate;
  assign take_rest   = octets_rest;

  // List commands

  // A read waits at most for the one entry read of the sequencer, and its
  // result waits for the fixed stage of the answer
  logic reading;
  logic [GateW-1:0] reading_gate;
  logic reading_oper;
  logic [IndexW-1:0] reading_entry;
  logic host_read_grant;
  logic host_read_done;
  logic list_refused;
  logic [ReadWait:0] answer_due;
  logic [ReadWait:0] answer_error;

  assign list_refused = list_valid && (list_index >= MgmtIndexW'(2 * GATES * ENTRIES) ||
      (list_write && (list_oper || pending[list_gate] || list_data[63:32] < IntervalMin)));
  assign list_write_ok = list_valid && list_write && !list_refused;
  assign list_write_address = {list_gate, !oper_bank[list_gate], list_entry};

  // The host goes before the sequencer
  always_comb begin
    host_read_grant = reading && !host_read_done;
    sequencer_list_grant = sequencer_list_request && !host_read_grant;
    list_copy_read = host_read_grant || sequencer_list_request;
    if (host_read_grant) begin
      list_copy_address = {
        reading_gate, reading_oper ? oper_bank[reading_gate] : !oper_bank[reading_gate], reading_entry
      };
    end else begin
      list_copy_address = {sequencer_list_gate, !oper_bank[sequencer_list_gate], IndexW'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reading <= 1'b0;
      reading_gate <= '0;
      reading_oper <= 1'b0;
      reading_entry <= '0;
      host_read_done <= 1'b0;
      answer_due <= '0;
      answer_error <= '0;
    end else begin
      answer_due   <= {answer_due[ReadWait-1:0], list_valid};
      answer_error <= {answer_error[ReadWait-1:0], list_refused};
      host_read_done <= host_read_grant;
      if (list_valid && !list_write && !list_refused) begin
        reading <= 1'b1;
        reading_gate <= list_gate;
        reading_oper <= list_oper;
        reading_entry <= list_entry;
      end else if (host_read_done) begin
        reading <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      list_result <= '0;
    end else if (host_read_done) begin
      list_result             <= '0;
      list_result[0]          <= list_copy_states.open;
      list_result[3:1]        <= list_copy_states.ipv;
      list_result[4]          <= list_copy_states.ipv_valid;
      list_result[63:32]      <= list_copy_data[31:0];
      list_result[64+:OctetW] <= list_copy_states.octets;
    end
  end

  // Answer in cycle 6. A read that is still waiting then is refused, which
  // the bound checker flags because it should never happen.
  assign list_error = answer_error[ReadWait] || (answer_due[ReadWait] && reading);

  // Registers, latches and drop counts

  logic arm_request;
  logic arm_ok;

  assign reg_gate = reg_addr[6+:GateW];
  assign reg_offset = reg_addr[5:0];
  assign reg_in_range = reg_addr[15:12] == 4'h1 && reg_addr[11:6] < 6'(GATES) &&
      reg_offset <= 6'h34 && reg_offset[1:0] == 2'b00;
  assign arm_request  = reg_valid && reg_write && reg_in_range && reg_offset == 6'h00 &&
      reg_wstrb[3] && reg_wdata[31];
  assign arm_ok       = !pending[reg_gate] && admin_ok[reg_gate];
  assign arm          = arm_request && arm_ok;
  assign arm_gate     = reg_gate;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int g = 0; g < GATES; g++) begin
        control[g] <= '0;
        drops[g]   <= '0;
      end
      invalid_latch <= '0;
      octets_latch  <= '0;
      config_error  <= '0;
    end else begin
      // Gate check results
      if (check_valid && check_drop) begin
        drops[check_gate] <= drops[check_gate] + 1'b1;
      end
      if (check_valid && closed && control[check_gate].invalid_enable) begin
        invalid_latch[check_gate] <= 1'b1;
      end
      if (check_valid && octets_short && !closed && !latched && control[check_gate].octets_enable) begin
        octets_latch[check_gate] <= 1'b1;
      end
      if (arm_request && !arm_ok) begin
        config_error[reg_gate] <= 1'b1;
      end

      // Register writes, after the check so that a clear wins
      if (reg_valid && reg_write && reg_in_range) begin
        unique case (reg_offset)
          // Only the strobed bytes change
          6'h00: begin
            if (reg_wstrb[0]) begin
              control[reg_gate].enable <= reg_wdata[0];
              control[reg_gate].invalid_enable <= reg_wdata[1];
              control[reg_gate].octets_enable <= reg_wdata[2];
            end
            if (reg_wstrb[1]) control[reg_gate].admin_open <= reg_wdata[8];
          end
          6'h04: begin
            if (reg_wstrb[0] && reg_wdata[1]) invalid_latch[reg_gate] <= 1'b0;
            if (reg_wstrb[0] && reg_wdata[2]) octets_latch[reg_gate] <= 1'b0;
            if (reg_wstrb[0] && reg_wdata[4]) config_error[reg_gate] <= 1'b0;
          end
          6'h1C:   if (reg_wstrb != '0) drops[reg_gate] <= '0;
          default: ;
        endcase
      end
    end
  end

  // Read data and refusals. Only the registers marked RW or W1C take writes.
  // The parameter RAMs answer the base times, cycle times, extension and
  // administrative length.
  logic [31:0] reg_rdata;

  assign reg_answer = parameter_hit ? parameter_rdata : reg_rdata;

  always_ff @(posedge clk) begin
    reg_error <= !reg_in_range || (reg_write && reg_offset >= 6'h20);
    reg_rdata <= '0;
    if (reg_in_range && !reg_write) begin
      unique case (reg_offset)
        6'h00: begin
          reg_rdata[0] <= control[reg_gate].enable;
          reg_rdata[1] <= control[reg_gate].invalid_enable;
          reg_rdata[2] <= control[reg_gate].octets_enable;
          reg_rdata[8] <= control[reg_gate].admin_open;
        end
        6'h04: begin
          reg_rdata[0] <= !control[reg_gate].enable ||
              (running_shown[reg_gate] ? shown[reg_gate].open : control[reg_gate].admin_open);
          reg_rdata[1] <= invalid_latch[reg_gate];
          reg_rdata[2] <= octets_latch[reg_gate];
          reg_rdata[3] <= pending[reg_gate] || change_taken[reg_gate];
          reg_rdata[4] <= config_error[reg_gate];
        end
        6'h1C:   reg_rdata <= drops[reg_gate];
        6'h2C:   reg_rdata <= 32'(oper_length[reg_gate]);
        6'h30:   reg_rdata <= change_time[reg_gate][31:0];
        6'h34:   reg_rdata <= change_time[reg_gate][63:32];
        default: ;
      endcase
    end
  end

  assign irq = |(invalid_latch | octets_latch | config_error);

endmodule
