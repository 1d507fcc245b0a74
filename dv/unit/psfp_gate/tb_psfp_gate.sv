// Stream gates of bf_psfp against a model of the gate rules
module tb_psfp_gate;
  import bf_pkg::*;
  import bf_unit_beat_pkg::*;

  localparam int Streams = 64;
  localparam int Filters = 12;
  localparam int Used = 7;
  // Gate 7 runs 200 ns entries and gate 8 a 300 us open entry, each with a
  // stream of its own that random frames do not use
  localparam int ShortGate = 7;
  localparam int ShortStream = 12;
  localparam int LongGate = 8;
  localparam int LongStream = 13;
  localparam int AllGates = 9;
  localparam int AllFilters = 14;
  localparam longint Latency = 7;
  localparam longint WatchdogCycles = 800000;
  localparam longint Guard = 40;
  // Shortest admin cycle time that a change accepts
  localparam longint MinCycle = 160;

  logic clk = 1'b0;
  logic rst;

  always #1.6 clk = ~clk;

  `include "bf_psfp_tb.svh"

  // Gate model
  typedef struct {
    bit open;
    bit ipv_valid;
    int ipv;
    longint interval;
    longint octets;
  } entry_m;

  typedef struct {
    bit enable;
    bit invalid_enable;
    bit octets_enable;
    bit admin_open;
    bit armed;
    longint base;
    longint cycle;
    entry_m entries[$];
    bit invalid_latch;
    bit octets_latch;
    longint pass_id;
    longint octets_left;
    int drops;
  } gate_m;

  gate_m gates[AllGates];
  int filter_gate[AllFilters];
  bit filter_gate_enable[AllFilters];

  longint cycle;
  int errors;
  int checked;
  int stat_pass;
  int stat_closed;
  int stat_latched;
  int stat_octets;
  int stat_ipv;
  int stat_before;
  int stat_restart_pass;
  int stat_restart_octets;
  int stat_two_closed = 0;
  int stat_two_open = 0;
  int stat_short_drop = 0;
  int stat_short_pass = 0;
  int stat_long_pass = 0;
  int stat_short_oldest = 0;
  int stat_short_window = 0;
  int wide_checked = 0;
  longint wide_base;
  longint cycle_end;
  longint later_base[32];
  longint step_base[32];
  int oper_list[32];
  longint oper_base[32];
  int step_checked = 0;
  int stat_change_first = 0;
  int stat_restart_first = 0;

  // Shortest entry that every gate can run at once
  localparam longint WideEntry = 160;

  `include "bf_beat_tb.svh"

  int expected_count_code[$];
  int expected_count_index[$];

  function automatic void fail(string text);
    $display("FAIL psfp_gate: %s", text);
    errors++;
    $finish;
  endfunction

  // PHC of a tick: 3.2 ns per cycle
  function automatic longint phc_of(longint tick);
    return (tick * 16) / 5;
  endfunction

  assign time_base.tick = 32'(cycle);
  assign time_base.tick_gray = '0;
  assign time_base.phc_ns = 64'(phc_of(cycle) + shift_line[3]);
  assign time_base.phc_ahead_ns = 64'(phc_of(cycle + 4) + shift_ahead);
  assign time_base.phc_frac = '0;
  assign time_base.step = step_pulse;

  always @(posedge clk) cycle <= cycle + 1;

  // A phase step shows in the look-ahead PHC with the step pulse and in
  // phc_ns four cycles later
  longint shift_ahead = 0;
  longint shift_line[4] = '{0, 0, 0, 0};
  bit step_request = 1'b0;
  longint step_delta;
  logic step_pulse = 1'b0;

  always @(posedge clk) begin
    for (int k = 3; k > 0; k--) shift_line[k] <= shift_line[k-1];
    shift_line[0] <= shift_ahead;
    step_pulse <= 1'b0;
    if (step_request) begin
      shift_ahead <= shift_ahead + step_delta;
      step_pulse <= 1'b1;
      step_request = 1'b0;
    end
  end

  function automatic longint phc_now();
    return phc_of(cycle) + shift_line[3];
  endfunction

  // Time into the present cycle of a gate
  function automatic longint cycle_offset(int g);
    return (phc_of(cycle) - gates[g].base) % gates[g].cycle;
  endfunction

  // Entry in force at a PHC time, -1 before the list starts
  function automatic int entry_at(int g, longint t, output longint pass_id);
    longint offset;
    longint position;
    pass_id = -1;
    if (!gates[g].armed || t < gates[g].base) return -1;
    offset   = (t - gates[g].base) % gates[g].cycle;
    position = 0;
    for (int k = 0; k < gates[g].entries.size(); k++) begin
      if (offset < position + gates[g].entries[k].interval) begin
        pass_id = ((t - gates[g].base) / gates[g].cycle) * 16 + k;
        return k;
      end
      position += gates[g].entries[k].interval;
    end
    return -1;
  endfunction

  // Distance from t to the nearest change of a gate
  function automatic longint edge_distance(int g, longint t);
    longint offset;
    longint position;
    longint best;
    if (!gates[g].armed) return 1000000;
    best = (t > gates[g].base) ? t - gates[g].base : gates[g].base - t;
    if (t < gates[g].base) return best;
    offset   = (t - gates[g].base) % gates[g].cycle;
    position = 0;
    for (int k = 0; k <= gates[g].entries.size(); k++) begin
      longint d;
      d = (offset > position) ? offset - position : position - offset;
      if (d < best) best = d;
      if (k < gates[g].entries.size()) position += gates[g].entries[k].interval;
    end
    if (gates[g].cycle - offset < best) best = gates[g].cycle - offset;
    return best;
  endfunction

  function automatic void expect_count(cnt_e code, int index);
    expected_count_code.push_back(int'(code));
    expected_count_index.push_back(index);
  endfunction

  function automatic beat_t model_frame(beat_t beat, longint arrival_tick);
    beat_t want;
    int stream;
    int g;
    int k;
    longint pass_id;
    int len;
    bit drop;
    want = beat;
    stream = int'(beat.frame.sid);
    len = beat.frame.len_valid ? int'(beat.frame.len) : 1500;
    g = filter_gate[stream];
    drop = 1'b0;
    if (filter_gate_enable[stream] && gates[g].enable) begin
      k = entry_at(g, phc_of(arrival_tick), pass_id);
      if (gates[g].invalid_latch || gates[g].octets_latch) begin
        drop = 1'b1;
        stat_latched++;
      end else if (k < 0 ? !gates[g].admin_open : !gates[g].entries[k].open) begin
        drop = 1'b1;
        stat_closed++;
        if (gates[g].invalid_enable) gates[g].invalid_latch = 1'b1;
      end else if (k >= 0) begin
        if (pass_id != gates[g].pass_id) begin
          if (g == 6 && gates[g].pass_id >= 0) stat_restart_pass++;
          gates[g].pass_id    = pass_id;
          gates[g].octets_left = gates[g].entries[k].octets;
        end
        if (gates[g].entries[k].octets != 0 && len > gates[g].octets_left) begin
          drop = 1'b1;
          stat_octets++;
          if (g == 6) stat_restart_octets++;
          if (gates[g].octets_enable) gates[g].octets_latch = 1'b1;
        end else begin
          gates[g].octets_left -= len;
          if (gates[g].entries[k].ipv_valid) begin
            want.frame.ipv_valid = 1'b1;
            want.frame.ipv = 3'(gates[g].entries[k].ipv);
            stat_ipv++;
          end
        end
      end
    end
    if (drop) begin
      want.frame.drop = DROP_GATE;
      want.frame.dest = '0;
      expect_count(CNT_STREAM_GATE, stream);
      gates[g].drops++;
    end else begin
      if (!beat.frame.len_valid) begin
        want.frame.sdu_check = 1'b1;
        want.frame.max_sdu   = 11'd1500;
      end
      expect_count(CNT_STREAM_PASS, stream);
      stat_pass++;
    end
    return want;
  endfunction

  // Output checkers
  always @(negedge clk) begin
    if (!rst && beat_out.valid) begin
      beat_t want;
      take_expected(cycle, want);
      if (beat_out.beat !== want) begin
        fail($sformatf(
             "beat mismatch at cycle %0d: sid %0d drop %0d/%0d ipv %b%0d/%b%0d done %b/%b error %b/%b data %h/%h",
             cycle,
             want.frame.sid,
             beat_out.beat.frame.drop,
             want.frame.drop,
             beat_out.beat.frame.ipv_valid,
             beat_out.beat.frame.ipv,
             want.frame.ipv_valid,
             want.frame.ipv,
             beat_out.beat.mgmt.done,
             want.mgmt.done,
             beat_out.beat.mgmt.error,
             want.mgmt.error,
             beat_out.beat.mgmt.data[95:0],
             want.mgmt.data[95:0]
             ));
      end
      checked++;
    end
    if (!rst && cnt.valid) begin
      if (expected_count_code.size() == 0) fail("unexpected counter event");
      if (int'(cnt.counter) != expected_count_code[0] || int'(cnt.index) != expected_count_index[0])
        fail($sformatf(
             "counter event %0d index %0d, expected %0d index %0d",
             cnt.counter,
             cnt.index,
             expected_count_code[0],
             expected_count_index[0]
             ));
      void'(expected_count_code.pop_front());
      void'(expected_count_index.pop_front());
    end
    if (cycle > WatchdogCycles) fail("watchdog");
  end


  // Stimulus
  task automatic drive(logic valid, beat_t beat, beat_t want);
    @(negedge clk);
    beat_in.valid = valid;
    beat_in.beat  = valid ? beat : '0;
    if (valid) begin
      expect_beat(want, cycle + Latency);
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) drive(1'b0, '0, '0);
  endtask

  // Whole good frame of a directed case, captured at the given tick
  function automatic beat_t whole_frame(int stream, int dest, int len, longint arrival);
    beat_t beat;
    beat = '0;
    beat.frame.sid_valid = 1'b1;
    beat.frame.sid = stream_t'(stream);
    beat.frame.dest = dest_t'(dest);
    beat.frame.len_valid = 1'b1;
    beat.frame.at_eof = 1'b1;
    beat.frame.good = 1'b1;
    beat.frame.len = len_t'(len);
    beat.frame.cap.tick = 32'(arrival);
    return beat;
  endfunction

  task automatic reg_access(logic write, logic [15:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error,
                            input logic [3:0] strobe = 4'hF);
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = write;
    regs.addr  = {4'h5, offset};
    regs.wdata = wdata;
    regs.wstrb = strobe;
    @(negedge clk);
    while (!regs.ack) @(negedge clk);
    rdata = regs.rdata;
    error = regs.err;
    @(negedge clk);
    regs.req = 1'b0;
    @(negedge clk);
  endtask

  task automatic reg_write(logic [15:0] offset, logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, offset, wdata, rdata, error);
    if (error) fail($sformatf("write of 0x%04h refused", offset));
  endtask

  function automatic logic [15:0] gate_reg(int g, int offset);
    return 16'(32'h1000 + 32'h40 * g + offset);
  endfunction

  // Byte merge of a partial write
  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    return merged;
  endfunction

  task automatic strobe_write(int g, int offset, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b1, gate_reg(g, offset), data, rdata, error, strobe);
    if (error)
      fail($sformatf("gate %0d offset 0x%02h: write with strobes %h refused", g, offset, strobe));
  endtask

  task automatic expect_gate_reg(int g, int offset, logic [31:0] mask, logic [31:0] want,
                                 string what);
    logic [31:0] rdata;
    logic error;
    reg_access(1'b0, gate_reg(g, offset), '0, rdata, error);
    if (error || (rdata & mask) !== want)
      fail($sformatf("gate %0d %s: read 0x%08h, expected 0x%08h under mask 0x%08h", g, what,
                     rdata, want, mask));
  endtask

  // Partial writes to the registers of a disabled gate whose admin base,
  // cycle and extension were never written and whose length is 0. Every
  // expected value is the byte merge of what was written before.
  task automatic strobe_cases(int g);
    int offsets[5] = '{'h08, 'h0C, 'h10, 'h14, 'h18};
    logic [31:0] widths[5] = '{'1, '1, '1, '1, 32'h1F};
    logic [31:0] admin[5] = '{default: '0};
    logic [31:0] control;
    logic [31:0] data;
    logic [3:0] strobe;
    bit admin_ok;
    int k;

    // A field never written merges with zero
    strobe_write(g, 'h14, 32'hDEAD_BEEF, 4'h6);
    admin[3] = merge_bytes(admin[3], 32'hDEAD_BEEF, 4'h6);
    expect_gate_reg(g, 'h14, '1, admin[3], "extension after its first, partial write");

    // One byte of the cycle time, and the upper half of the base
    strobe_write(g, 'h10, 32'h0001_2345, 4'hF);
    admin[2] = 32'h0001_2345;
    strobe_write(g, 'h10, 32'hAABB_CC99, 4'h1);
    admin[2] = merge_bytes(admin[2], 32'hAABB_CC99, 4'h1);
    expect_gate_reg(g, 'h10, '1, admin[2], "cycle after a write of byte 0");
    strobe_write(g, 'h08, 32'h1122_3344, 4'hF);
    admin[0] = 32'h1122_3344;
    strobe_write(g, 'h08, 32'hFFEE_0000, 4'hC);
    admin[0] = merge_bytes(admin[0], 32'hFFEE_0000, 4'hC);
    expect_gate_reg(g, 'h08, '1, admin[0], "base low after a write of bytes 3 and 2");

    // Random fields, values and strobes, no strobe at all included
    for (int n = 0; n < 80; n++) begin
      k = $urandom_range(0, 4);
      data = $urandom;
      strobe = 4'($urandom_range(0, 15));
      strobe_write(g, offsets[k], data, strobe);
      admin[k] = merge_bytes(admin[k], data, strobe) & widths[k];
      expect_gate_reg(g, offsets[k], '1, admin[k],
                      $sformatf("offset 0x%02h after a write with strobes %h", offsets[k], strobe));
    end
    for (int f = 0; f < 5; f++)
      expect_gate_reg(g, offsets[f], '1, admin[f], $sformatf("offset 0x%02h at the end", offsets[f]));

    // The change checks see the merged cycle time: 384 with byte 1 cleared
    // is 128, below the minimum, although the word written is far above it
    strobe_write(g, 'h10, 32'h0000_0180, 4'hF);
    strobe_write(g, 'h18, 32'd4, 4'hF);
    strobe_write(g, 'h10, 32'hFFFF_0000, 4'h2);
    admin[2] = merge_bytes(32'h0000_0180, 32'hFFFF_0000, 4'h2);
    admin[4] = 32'd4;
    admin_ok = admin[2] >= 32'(MinCycle) && admin[4] >= 1 && admin[4] <= 16;
    if (admin_ok) fail("strobe case does not break the cycle time");
    strobe_write(g, 'h00, 32'h8000_0000, 4'hF);
    expect_gate_reg(g, 'h04, 32'h1E, 32'h10, "status after a change with a merged cycle of 128");
    strobe_write(g, 'h04, 32'h10, 4'hF);

    // And the merged length: 0 with byte 1 written keeps byte 0 at 0
    strobe_write(g, 'h10, 32'h0000_0180, 4'hF);
    strobe_write(g, 'h18, 32'd0, 4'hF);
    strobe_write(g, 'h18, 32'h0000_0004, 4'h2);
    admin[2] = 32'h0000_0180;
    admin[4] = merge_bytes(32'd0, 32'h0000_0004, 4'h2) & widths[4];
    admin_ok = admin[2] >= 32'(MinCycle) && admin[4] >= 1 && admin[4] <= 16;
    if (admin_ok) fail("strobe case does not break the length");
    strobe_write(g, 'h00, 32'h8000_0000, 4'hF);
    expect_gate_reg(g, 'h04, 32'h1E, 32'h10, "status after a change with a merged length of 0");
    strobe_write(g, 'h04, 32'h10, 4'hF);

    // Control: the enables in byte 0, the admin state in byte 1 and the
    // change command in byte 3
    strobe_write(g, 'h00, 32'h0000_0106, 4'hF);
    control = 32'h0000_0106;
    strobe_write(g, 'h00, 32'h8000_0001, 4'h1);
    control = merge_bytes(control, 32'h8000_0001, 4'h1) & 32'h0000_0107;
    expect_gate_reg(g, 'h00, '1, control, "control after a write of byte 0");
    expect_gate_reg(g, 'h04, 32'h1E, 32'h00, "status after a change bit that was not strobed");
    strobe_write(g, 'h00, 32'h8000_0000, 4'h8);
    expect_gate_reg(g, 'h00, '1, control, "control after a write of byte 3");
    expect_gate_reg(g, 'h04, 32'h1E, 32'h10, "status after a change in byte 3 alone");

    // The clear bits act only with byte 0 strobed
    strobe_write(g, 'h04, 32'h0000_0016, 4'hE);
    expect_gate_reg(g, 'h04, 32'h1E, 32'h10, "status after a clear without byte 0");
    strobe_write(g, 'h04, 32'hFFFF_FF10, 4'h1);
    expect_gate_reg(g, 'h04, 32'h1E, 32'h00, "status after a clear in byte 0");

    // Back to the disabled gate with length 0
    strobe_write(g, 'h00, 32'h0, 4'hF);
    strobe_write(g, 'h18, 32'h0, 4'hF);
    expect_gate_reg(g, 'h00, '1, 32'h0, "control at the end of the strobe cases");
    expect_gate_reg(g, 'h04, 32'h1F, 32'h1, "status at the end of the strobe cases");
  endtask

  function automatic logic [MgmtDataW-1:0] pack_entry(entry_m e);
    logic [MgmtDataW-1:0] data;
    data        = '0;
    data[0]     = e.open;
    data[3:1]   = 3'(e.ipv);
    data[4]     = e.ipv_valid;
    data[63:32] = 32'(e.interval);
    data[95:64] = 32'(e.octets);
    return data;
  endfunction

  // Table commands come one at a time, as from bf_csr
  task automatic send_mgmt(beat_t beat, beat_t want);
    drive(1'b1, beat, want);
    idle(Latency);
  endtask

  task automatic write_list(int g, int list, int k, entry_m e, bit refused);
    beat_t beat;
    beat_t want;
    beat = mgmt_request(TBL_SGATE_LIST, MGMT_WRITE, 32 * g + 16 * list + k, pack_entry(e));
    want = beat;
    if (refused) want.mgmt.error = 1'b1;
    else want.mgmt.done = 1'b1;
    send_mgmt(beat, want);
  endtask

  task automatic read_list(int g, int list, int k, entry_m e);
    beat_t beat;
    beat_t want;
    beat =
        mgmt_request(TBL_SGATE_LIST, MGMT_READ, 32 * g + 16 * list + k, MgmtDataW'({$urandom, $urandom}));
    want = beat;
    want.mgmt.done = 1'b1;
    want.mgmt.data = pack_entry(e);
    send_mgmt(beat, want);
  endtask

  task automatic write_filter(int s, bit gate_enable, int g, int max_sdu = 1500);
    logic [MgmtDataW-1:0] data;
    beat_t beat;
    beat_t want;
    data = '0;
    data[0] = 1'b1;
    data[26:16] = 11'(max_sdu);
    data[68:64] = 5'(g);
    data[79] = gate_enable;
    beat = mgmt_request(TBL_FILTER, MGMT_WRITE, s, data);
    want = beat;
    want.mgmt.done = 1'b1;
    send_mgmt(beat, want);
    filter_gate[s] = g;
    filter_gate_enable[s] = gate_enable;
  endtask

  task automatic configure(int g, bit invalid_enable, bit octets_enable, bit admin_open,
                           longint base, longint cycle_time);
    gates[g].enable         = 1'b1;
    gates[g].invalid_enable = invalid_enable;
    gates[g].octets_enable  = octets_enable;
    gates[g].admin_open     = admin_open;
    gates[g].base           = base;
    gates[g].cycle          = cycle_time;
    gates[g].pass_id        = -1;
    reg_write(gate_reg(g, 'h08), 32'(base));
    reg_write(gate_reg(g, 'h0C), 32'(base >> 32));
    reg_write(gate_reg(g, 'h10), 32'(cycle_time));
    reg_write(gate_reg(g, 'h14), 32'd0);
    reg_write(gate_reg(g, 'h18), 32'(gates[g].entries.size()));
    for (int k = 0; k < gates[g].entries.size(); k++)
      write_list(g, 0, k, gates[g].entries[k], 1'b0);
    reg_write(gate_reg(g, 'h00), {23'd0, admin_open, 5'd0, octets_enable, invalid_enable, 1'b1});
  endtask

  task automatic arm(int g);
    logic [31:0] control;
    control = {
      23'd0, gates[g].admin_open, 5'd0, gates[g].octets_enable, gates[g].invalid_enable, 1'b1
    };
    reg_write(gate_reg(g, 'h00), control | 32'h8000_0000);
    gates[g].armed = 1'b1;
  endtask

  function automatic entry_m entry(bit open, bit ipv_valid, int ipv, longint interval,
                                   longint octets);
    entry_m e;
    e.open = open;
    e.ipv_valid = ipv_valid;
    e.ipv = ipv;
    e.interval = interval;
    e.octets = octets;
    return e;
  endfunction

  // Entry k of gate g in the 32-gate run: every change moves the IPV
  function automatic entry_m wide_entry(int g, int k);
    return entry((g + k) % 2 == 1, 1'b1, (g + k) % 8, WideEntry, 0);
  endfunction

  // The lists that follow it: two 240 ns entries without IPV, then three
  // 160 ns entries with other IPVs
  function automatic entry_m later_entry(int g, int list, int k);
    if (list == 2) return entry((g + k) % 2 == 0, 1'b0, 0, 240, 0);
    return entry((g + k) % 2 == 0, 1'b1, (g + k + 5) % 8, WideEntry, 0);
  endfunction

  // Entry in force at t of a list with a 480 ns cycle that starts at base
  function automatic entry_m list_view(int g, int list, longint base, longint t);
    longint offset;
    offset = (t - base) % 480;
    if (list == 1) return wide_entry(g, int'(offset / WideEntry));
    if (list == 2) return later_entry(g, 2, int'(offset / 240));
    return later_entry(g, 3, int'(offset / WideEntry));
  endfunction

  // First cycle start of a list at or after t
  function automatic longint next_start(longint base, longint t);
    if (base >= t) return base;
    return base + ((t - base + 479) / 480) * 480;
  endfunction

  function automatic void check_view(int g, entry_m e, string what);
    if (dut.u_gates.shown[g].open !== e.open || dut.u_gates.shown[g].ipv_valid !== e.ipv_valid ||
        dut.u_gates.shown[g].ipv !== 3'(e.ipv))
      fail($sformatf("%s: gate %0d shows %b/%b/%0d at PHC %0d ns, expected %b/%b/%0d", what, g,
                     dut.u_gates.shown[g].open, dut.u_gates.shown[g].ipv_valid,
                     dut.u_gates.shown[g].ipv, phc_now(), e.open, e.ipv_valid, e.ipv));
  endfunction

  task automatic write_later(int g, int list, longint base, longint extension);
    int length;
    length = (list == 2) ? 2 : 3;
    reg_write(gate_reg(g, 'h08), 32'(base));
    reg_write(gate_reg(g, 'h0C), 32'(base >> 32));
    reg_write(gate_reg(g, 'h10), 32'd480);
    reg_write(gate_reg(g, 'h14), 32'(extension));
    reg_write(gate_reg(g, 'h18), 32'(length));
    for (int k = 0; k < length; k++) write_list(g, 0, k, later_entry(g, list, k), 1'b0);
  endtask

  // A frame whose arrival and check are clear of every gate change
  task automatic random_frame();
    beat_t beat;
    longint arrival;
    int stream;
    bit near;
    stream = $urandom_range(0, Filters - 1);
    arrival = cycle + 1 - $urandom_range(0, 5);
    near = 1'b0;
    for (int g = 0; g < Used; g++) begin
      if (edge_distance(g, phc_of(arrival)) < Guard || edge_distance(g, phc_of(cycle + 3)) < Guard)
        near = 1'b1;
    end
    if (near) begin
      idle(1);
      return;
    end
    beat = '0;
    beat.frame.sid_valid = 1'b1;
    beat.frame.sid = stream_t'(stream);
    beat.frame.dest = dest_t'($urandom_range(1, 511));
    beat.frame.prio = 3'($urandom);
    beat.frame.len_valid = $urandom_range(0, 3) != 0;
    beat.frame.at_eof = beat.frame.len_valid;
    beat.frame.good = 1'b1;
    beat.frame.len = len_t'($urandom_range(64, 1500));
    beat.frame.cap.tick = 32'(arrival);
    drive(1'b1, beat, model_frame(beat, arrival));
    idle($urandom_range(0, 3) == 0 ? $urandom_range(1, 60) : 1);
  endtask

  initial begin
    logic [31:0] rdata;
    logic error;
    longint short_wait[5] = '{25, 402, 431, 460, 618};
    longint long_wait[2] = '{800, 1500};
    cycle = 0;
    errors = 0;
    checked = 0;
    stat_pass = 0;
    stat_closed = 0;
    stat_latched = 0;
    stat_octets = 0;
    stat_ipv = 0;
    stat_before = 0;
    stat_restart_pass = 0;
    stat_restart_octets = 0;
    idle_inputs();
    for (int g = 0; g < AllGates; g++) begin
      gates[g].enable = 1'b0;
      gates[g].armed = 1'b0;
      gates[g].invalid_latch = 1'b0;
      gates[g].octets_latch = 1'b0;
      gates[g].drops = 0;
    end
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (init_busy) @(negedge clk);

    // Streams 0 to 11 on gates 0 to 6, stream 11 without its gate
    for (int s = 0; s < Filters; s++) write_filter(s, s != 11, s % Used);
    write_filter(ShortStream, 1'b1, ShortGate, 1514);
    write_filter(LongStream, 1'b1, LongGate);

    // Gate 0: IPV in its first entry and an octet budget in its third
    gates[0].entries = '{
        entry(1, 1, 5, 800, 0),
        entry(0, 0, 0, 600, 0),
        entry(1, 0, 0, 1000, 3000)
    };
    configure(0, 1'b0, 1'b0, 1'b1, phc_of(cycle) + 30000, 2400);
    // Gate 1: closed due to invalid receive
    gates[1].entries = '{entry(1, 1, 2, 1500, 0), entry(0, 0, 0, 500, 0)};
    configure(1, 1'b1, 1'b0, 1'b0, phc_of(cycle) + 30000, 2000);
    // Gate 2: closed due to octets exceeded
    gates[2].entries = '{entry(1, 0, 0, 2000, 2500), entry(0, 0, 0, 1000, 0)};
    configure(2, 1'b0, 1'b1, 1'b1, phc_of(cycle) + 30000, 3000);
    // Gate 3: octets exceeded without its latch
    gates[3].entries = '{entry(1, 1, 7, 900, 1600), entry(1, 0, 0, 700, 0), entry(0, 0, 0, 400, 0)};
    configure(3, 1'b0, 1'b0, 1'b0, phc_of(cycle) + 30000, 2000);
    // Gate 4 is enabled but never armed and stays closed, gate 5 stays disabled
    gates[4].entries = '{entry(1, 0, 0, 1000, 0)};
    configure(4, 1'b1, 1'b1, 1'b0, phc_of(cycle) + 30000, 1000);
    // Gate 6: one entry with a budget, so every cycle restarts the same entry
    // and no state changes between passes
    gates[6].entries = '{entry(1, 0, 0, 1200, 2000)};
    configure(6, 1'b0, 1'b0, 1'b1, phc_of(cycle) + 30000, 1200);

    // Gate 7: a change at every 200 ns entry, two of them with an IPV
    gates[ShortGate].entries = '{
        entry(1, 1, 2, 200, 0),
        entry(0, 0, 0, 200, 0),
        entry(1, 0, 0, 200, 0),
        entry(1, 1, 6, 200, 0),
        entry(0, 0, 0, 200, 0)
    };
    configure(ShortGate, 1'b0, 1'b0, 1'b0, phc_of(cycle) + 30000, 1000);
    // Gate 8: open for 300 us, then closed for 20 us
    gates[LongGate].entries = '{entry(1, 1, 4, 300000, 0), entry(0, 0, 0, 20000, 0)};
    configure(LongGate, 1'b0, 1'b0, 1'b0, phc_of(cycle) + 30000, 320000);

    // Frames before the lists start see the admin states
    for (int n = 0; n < 200; n++) random_frame();
    for (int g = 0; g < 4; g++) arm(g);
    arm(6);
    arm(ShortGate);
    arm(LongGate);
    write_list(0, 0, 0, gates[0].entries[0], 1'b1);
    write_list(0, 1, 0, gates[0].entries[0], 1'b1);
    write_list(5, 0, 0, entry(1, 0, 0, 63, 0), 1'b1);
    write_list(31, 1, 15, entry(1, 0, 0, 500, 0), 1'b1);
    begin
      beat_t beat;
      beat_t want;
      beat = mgmt_request(TBL_SGATE_LIST, MGMT_READ, 1024, '0);
      want = beat;
      want.mgmt.error = 1'b1;
      send_mgmt(beat, want);
    end

    // A refused change: length 0
    reg_write(gate_reg(5, 'h18), 32'd0);
    reg_write(gate_reg(5, 'h00), 32'h8000_0001);
    reg_access(1'b0, gate_reg(5, 'h04), '0, rdata, error);
    if (error || rdata[4] !== 1'b1 || !irq_gate) fail("configuration error not reported");
    reg_write(gate_reg(5, 'h04), 32'h10);
    reg_write(gate_reg(5, 'h00), 32'h0);

    // Partial writes to gate 5, which stays disabled
    strobe_cases(5);

    while (phc_of(cycle) < gates[0].base + 100) random_frame();

    // Operational lists read back
    for (int k = 0; k < 3; k++) read_list(0, 1, k, gates[0].entries[k]);
    read_list(4, 0, 0, gates[4].entries[0]);

    for (int n = 0; n < 20000; n++) begin
      random_frame();
      if (n % 2000 == 1999) begin
        // Clear the latches from time to time
        bit any_latch;
        idle(10);
        any_latch = 1'b0;
        for (int g = 0; g < Used; g++) any_latch |= gates[g].invalid_latch || gates[g].octets_latch;
        if (irq_gate !== any_latch) fail("irq_gate differs from the latches");
        for (int g = 0; g < Used; g++) begin
          reg_access(1'b0, gate_reg(g, 'h04), '0, rdata, error);
          if (error || rdata[1] !== gates[g].invalid_latch || rdata[2] !== gates[g].octets_latch)
            fail($sformatf("latches of gate %0d read %b%b", g, rdata[2], rdata[1]));
          reg_write(gate_reg(g, 'h04), 32'h6);
          gates[g].invalid_latch = 1'b0;
          gates[g].octets_latch  = 1'b0;
        end
        idle(2);
        if (irq_gate !== 1'b0) fail("irq_gate stays after the latches were cleared");
      end
    end

    // Frames captured up to 64 ns before a change of gate 3 and checked after
    // it are judged by the state at their capture
    for (int n = 0; n < 400; n++) begin
      beat_t  beat;
      longint arrival;
      longint offset;
      longint target;
      target = (n % 2 == 0) ? 1600 : 0;
      do begin
        idle(1);
        offset = (phc_of(cycle + 1) - gates[3].base) % gates[3].cycle;
      end while (!(offset >= target + 8 && offset < target + 12));
      arrival = cycle + 1 - 20 + (n % 3);
      beat = whole_frame(3, 1, 100, arrival);
      drive(1'b1, beat, model_frame(beat, arrival));
      if (n % 2 == 0) stat_before++;
    end

    // 1,518-byte frames at gate 7, checked 381 ticks (the frame on the wire
    // from its start character) plus a pipeline wait after their capture.
    // Each sweep steps the capture by two ticks over 625 frames, which meets
    // every phase of the 1,000 ns cycle once. The last wait is 1.98 us.
    foreach (short_wait[w]) begin
      longint first;
      first = cycle + 4;
      for (int n = 0; n < 625; n++) begin
        beat_t  beat;
        beat_t  want;
        longint arrival;
        arrival = first + 2 * n;
        while (cycle + 1 < arrival + short_wait[w]) idle(1);
        beat = whole_frame(ShortStream, 3, 1514, arrival);
        beat.frame.prio = 3'(n);
        want = model_frame(beat, arrival);
        if (want.frame.drop == DROP_GATE) stat_short_drop++;
        else stat_short_pass++;
        drive(1'b1, beat, want);
      end
    end
    $display("200 ns entries: %0d dropped, %0d passed", stat_short_drop, stat_short_pass);

    // A wait of 2.56 us passes 12 or more changes of gate 7 and stays within
    // the 1,024 ticks of views kept, so the frame is judged by its arrival.
    // A wait of 4.8 us lies beyond them, and such a frame is judged by the
    // view before the newest change at its lookup. Change j is at base +
    // 200j ns and shows in the first tick at or after.
    foreach (long_wait[w]) begin
      longint first;
      first = cycle + 4;
      for (int n = 0; n < 625; n++) begin
        beat_t  beat;
        beat_t  want;
        longint arrival;
        longint judged;
        longint newest;
        longint captured;
        arrival = first + 2 * n;
        while (cycle + 1 < arrival + long_wait[w]) idle(1);
        newest   = (phc_of(cycle) - gates[ShortGate].base) / 200;
        captured = (phc_of(arrival) - gates[ShortGate].base) / 200;
        judged   = arrival;
        if (long_wait[w] >= 1024 && captured < newest) begin
          judged = ((gates[ShortGate].base + 200 * (newest - 1)) * 5 + 15) / 16;
          stat_short_oldest++;
        end else if (captured < newest - 11) begin
          stat_short_window++;
        end
        beat = whole_frame(ShortStream, 3, 1514, arrival);
        want = model_frame(beat, judged);
        drive(1'b1, beat, want);
      end
    end
    $display("200 ns entries, long waits: %0d past 11 changes judged by arrival, %0d judged by the view before the last change",
             stat_short_window, stat_short_oldest);
    if (stat_short_window != 625 || stat_short_oldest != 625)
      fail("long waits not judged by arrival within the views kept and by the view before the last change beyond");
    if (stat_short_drop < 1200 || stat_short_pass < 1800) fail("200 ns entries not all seen");

    // Gate 8 has not changed for more than 2^16 ticks when these frames
    // arrive late in its open entry, so they pass only if the old change is
    // still taken as the state at their capture. Every other frame is
    // captured beyond the views kept, where the last change decides.
    idle(2);
    while (!(cycle_offset(LongGate) inside {[240000 : 250000]})) idle(1);
    for (int n = 0; n < 50; n++) begin
      beat_t  beat;
      beat_t  want;
      longint arrival;
      arrival = cycle + 1 - ((n % 2 == 0) ? $urandom_range(20, 600) : $urandom_range(1100, 1600));
      beat = whole_frame(LongStream, 4, 500, arrival);
      want = model_frame(beat, arrival);
      if (want.frame.drop == DROP_NONE) stat_long_pass++;
      drive(1'b1, beat, want);
      idle(200);
    end
    if (stat_long_pass != 50) fail($sformatf("long open entry: %0d of 50 passed", stat_long_pass));

    // Frames captured before two changes of gate 0 and checked after both
    // are judged by the state at their capture. Captured open in entry 0 and
    // checked in entry 2 they pass with the IPV of entry 0, and captured
    // closed in entry 1 and checked in the next entry 0 they are dropped.
    for (int n = 0; n < 200; n++) begin
      beat_t  beat;
      beat_t  want;
      longint arrival;
      longint offset;
      longint target;
      target = (n % 2 == 0) ? 1450 : 140;
      do begin
        idle(1);
        offset = (phc_of(cycle + 1) - gates[0].base) % gates[0].cycle;
      end while (!(offset >= target && offset < target + 20));
      if (n % 2 == 0) arrival = cycle + 1 - ((offset - 700) * 5) / 16;
      else arrival = cycle + 1 - ((gates[0].cycle - 1000 + offset) * 5) / 16;
      beat = whole_frame(7, 2, 200, arrival);
      want = model_frame(beat, arrival);
      if (want.frame.drop == DROP_GATE) stat_two_closed++;
      else stat_two_open++;
      drive(1'b1, beat, want);
    end
    $display("two changes before the check: %0d dropped, %0d passed", stat_two_closed,
             stat_two_open);
    if (stat_two_closed != 100 || stat_two_open != 100)
      fail("two changes before the check not judged by the state at capture");

    idle(20);
    for (int g = 0; g < AllGates; g++) begin
      reg_access(1'b0, gate_reg(g, 'h1C), '0, rdata, error);
      if (error || rdata != 32'(gates[g].drops))
        fail($sformatf("gate %0d counted %0d drops, expected %0d", g, rdata, gates[g].drops));
    end
    // A write with no byte strobed leaves a drop count, and one with any
    // byte strobed clears it
    begin
      int busiest;
      busiest = 0;
      for (int g = 1; g < AllGates; g++) if (gates[g].drops > gates[busiest].drops) busiest = g;
      if (gates[busiest].drops == 0) fail("no gate dropped a frame");
      reg_access(1'b1, gate_reg(busiest, 'h1C), 32'hFFFF_FFFF, rdata, error, 4'h0);
      if (error) fail("drop count write without strobes refused");
      expect_gate_reg(busiest, 'h1C, '1, 32'(gates[busiest].drops), "drops after a write without strobes");
      strobe_write(busiest, 'h1C, 32'h0000_0000, 4'h4);
      gates[busiest].drops = 0;
      expect_gate_reg(busiest, 'h1C, '1, 32'(gates[busiest].drops), "drops after a write of byte 2");
    end
    reg_write(gate_reg(0, 'h1C), 32'd0);
    reg_access(1'b0, gate_reg(0, 'h1C), '0, rdata, error);
    if (rdata != 0) fail("drop count not cleared");
    reg_access(1'b1, gate_reg(0, 'h20), 32'd0, rdata, error);
    if (!error) fail("write to a read-only gate register accepted");
    reg_access(1'b0, 16'h1000 + 16'h40 * 40, 32'd0, rdata, error);
    if (!error) fail("gate beyond 31 answered");

    if (expected_beat.size() != 0) fail("beats missing at the end");
    if (expected_count_code.size() != 0) fail("counter events missing at the end");

    // All 32 gates after a reset, with 160 ns entries and one base time, so
    // that every gate changes in the same cycle. Each cycle every gate's
    // state must be the entry of the model at the PHC of that cycle.
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (init_busy) @(negedge clk);
    write_list(9, 0, 0, entry(1, 0, 0, WideEntry - 1, 0), 1'b1);
    wide_base = phc_of(cycle) + 30000;
    for (int g = 0; g < 32; g++) begin
      reg_write(gate_reg(g, 'h08), 32'(wide_base));
      reg_write(gate_reg(g, 'h0C), 32'(wide_base >> 32));
      reg_write(gate_reg(g, 'h10), 32'(3 * WideEntry));
      reg_write(gate_reg(g, 'h14), (g % 2 == 1) ? 32'd200 : 32'd0);
      reg_write(gate_reg(g, 'h18), 32'd3);
      for (int k = 0; k < 3; k++) write_list(g, 0, k, wide_entry(g, k), 1'b0);
      reg_write(gate_reg(g, 'h00), 32'h1);
    end
    for (int g = 0; g < 32; g++) reg_write(gate_reg(g, 'h00), 32'h8000_0001);
    while (phc_of(cycle) < wide_base) @(negedge clk);
    while (phc_of(cycle) < wide_base + 20 * 3 * WideEntry) begin
      longint k;
      k = ((phc_of(cycle) - wide_base) % (3 * WideEntry)) / WideEntry;
      for (int g = 0; g < 32; g++) begin
        entry_m e;
        e = wide_entry(g, int'(k));
        if (dut.u_gates.shown[g].open !== e.open || dut.u_gates.shown[g].ipv_valid !== 1'b1 ||
            dut.u_gates.shown[g].ipv !== 3'(e.ipv))
          fail($sformatf("gate %0d shows %b/%0d at PHC %0d ns, entry %0d is %b/%0d", g,
                         dut.u_gates.shown[g].open, dut.u_gates.shown[g].ipv, phc_of(cycle), k,
                         e.open, e.ipv));
      end
      wide_checked++;
      @(negedge clk);
    end
    $display("32 gates of 160 ns entries: %0d cycles checked", wide_checked);

    // A change of every running list. Even gates change inside a cycle at
    // base + 200 ns, cutting entry 1 short. Odd gates change at base + 100 ns,
    // and as their running list has an extension of 200 ns, the cycle end
    // before the change is extended and entry 2 stays until the change.
    cycle_end = next_start(wide_base, phc_now() + 25000);
    for (int g = 0; g < 32; g++) begin
      later_base[g] = cycle_end + ((g % 2 == 0) ? 200 : 100);
      write_later(g, 2, later_base[g], (g % 2 == 0) ? 0 : 200);
    end

    // Change time of gate 0 readable within 1,536 cycles of its arm
    reg_write(gate_reg(0, 'h00), 32'h8000_0001);
    begin
      longint armed_at;
      armed_at = cycle;
      do reg_access(1'b0, gate_reg(0, 'h30), '0, rdata, error);
      while (rdata != 32'(later_base[0]) && cycle - armed_at < 3000);
      if (cycle - armed_at > 1536)
        fail($sformatf("change time read %0d cycles after the arm", cycle - armed_at));
      $display("change time of gate 0 read %0d cycles after its arm", cycle - armed_at);
    end
    for (int g = 1; g < 32; g++) reg_write(gate_reg(g, 'h00), 32'h8000_0001);
    while (phc_now() < cycle_end - 1000) @(negedge clk);
    while (phc_now() < cycle_end + 5000) begin
      for (int g = 0; g < 32; g++) begin
        if (phc_now() >= later_base[g]) check_view(g, list_view(g, 2, later_base[g], phc_now()), "list change");
        else if (g % 2 == 1 && phc_now() >= cycle_end) check_view(g, wide_entry(g, 2), "extended cycle");
        else check_view(g, list_view(g, 1, wide_base, phc_now()), "before the change");
      end
      @(negedge clk);
    end
    for (int g = 0; g < 32; g++) begin
      reg_access(1'b0, gate_reg(g, 'h04), '0, rdata, error);
      if (error || rdata[3] !== 1'b0) fail($sformatf("gate %0d still pending", g));
    end

    for (int g = 0; g < 32; g++) begin
      oper_list[g] = 2;
      oper_base[g] = later_base[g];
    end

    // A forward step while every fourth gate has a change pending whose base
    // lies 100 or 380 ns into the running cycle, then a backward step. Every
    // gate keeps the state of the cycle before the step until its restart R,
    // the first cycle start at or after T1. The pending change is found again
    // from T1, and the step is timed so that it lands 100 ns before R at some
    // gates and 100 ns after R at the others.
    for (int g = 0; g < 32; g += 4) begin
      step_base[g] = later_base[g] - 480 * 1000 + ((g % 8 == 0) ? 100 : 380);
      write_later(g, 3, step_base[g], 0);
      reg_write(gate_reg(g, 'h00), 32'h8000_0001);
    end
    idle(1000);
    for (int pass = 0; pass < 2; pass++) begin
      longint step_at;
      longint margin_at;
      entry_m held[32];
      longint restart[32];
      longint change[32];
      step_delta = (pass == 0) ? 123457 : -50001;
      // The pulse comes in the next cycle and phc_ns shows the step four
      // cycles later, which fixes T1 and its distance to R at gate 0
      forever begin
        longint distance;
        margin_at = phc_of(cycle + 5) + shift_ahead + step_delta + 8192;
        distance  = next_start(oper_base[0], margin_at) - margin_at;
        if (pass == 1 || (distance >= 140 && distance < 340)) break;
        @(negedge clk);
      end
      step_request = 1'b1;
      while (step_request) @(negedge clk);
      for (int n = 0; n < 4; n++) begin
        for (int g = 0; g < 32; g++) begin
          held[g] = list_view(g, oper_list[g], oper_base[g], phc_now());
          check_view(g, held[g], "before the step");
        end
        @(negedge clk);
      end
      step_at = phc_now();
      margin_at = step_at + 8192;
      for (int g = 0; g < 32; g++) begin
        restart[g] = next_start(oper_base[g], margin_at);
        change[g]  = (pass == 0 && g % 4 == 0) ? next_start(step_base[g], margin_at) : -1;
      end
      while (phc_now() < margin_at + 3000) begin
        for (int g = 0; g < 32; g++) begin
          if (change[g] >= 0 && phc_now() >= change[g])
            check_view(g, list_view(g, 3, step_base[g], phc_now()), "change after the step");
          else if (phc_now() >= restart[g])
            check_view(g, list_view(g, oper_list[g], oper_base[g], phc_now()), "restart");
          else check_view(g, held[g], "held after the step");
        end
        step_checked++;
        @(negedge clk);
      end
      for (int g = 0; g < 32; g += 4) begin
        if (pass == 0) begin
          if (change[g] < restart[g]) stat_change_first++;
          else stat_restart_first++;
          oper_list[g] = 3;
          oper_base[g] = step_base[g];
        end
      end
    end
    $display("steps: %0d cycles checked, change before restart %0d, after %0d", step_checked,
             stat_change_first, stat_restart_first);
    if (stat_change_first == 0 || stat_restart_first == 0) fail("step cases not all seen");

    if (stat_closed < 500 || stat_latched < 500 || stat_octets < 100 || stat_ipv < 500 ||
        stat_restart_pass < 100 || stat_restart_octets < 20)
      fail("cases not all seen");
    $display("pass %0d closed %0d latched %0d octets %0d ipv %0d, beats %0d", stat_pass,
             stat_closed, stat_latched, stat_octets, stat_ipv, checked);
    $display("one-entry list: %0d passes after a restart, %0d octet drops", stat_restart_pass,
             stat_restart_octets);
    if (errors == 0) $display("PASS psfp_gate");
    $finish;
  end

endmodule
