// Cycle model of the PHC, from the bf_time unit document (Time)
package tb_time_model_pkg;

  // Each test uses only some of the offsets and the class is not the
  // file's name
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  // Register offsets in the time window
  localparam logic [15:0] RegPhcLow = 16'h0000;
  localparam logic [15:0] RegPhcHigh = 16'h0004;
  localparam logic [15:0] RegSnapshot = 16'h0008;
  localparam logic [15:0] RegSnapLow = 16'h0010;
  localparam logic [15:0] RegSnapHigh = 16'h0014;
  localparam logic [15:0] RegSnapFrac = 16'h0018;
  localparam logic [15:0] RegIncFrac = 16'h0020;
  localparam logic [15:0] RegIncNs = 16'h0024;
  localparam logic [15:0] RegStepLow = 16'h0028;
  localparam logic [15:0] RegStepHigh = 16'h002C;
  localparam logic [15:0] RegSetFrac = 16'h0030;
  localparam logic [15:0] RegSetLow = 16'h0034;
  localparam logic [15:0] RegSetHigh = 16'h0038;
  localparam logic [15:0] RegRxDelay = 16'h0040;
  localparam logic [15:0] RegTxDelay = 16'h0044;
  localparam logic [15:0] RegRxClamped = 16'h0048;
  localparam logic [15:0] RegTxClamped = 16'h004C;
  localparam logic [15:0] RegPpsControl = 16'h0060;
  localparam logic [15:0] RegPpsWidth = 16'h0064;
  localparam logic [15:0] RegPpsPeriod = 16'h0068;
  localparam logic [15:0] RegPpsTargetLow = 16'h0070;
  localparam logic [15:0] RegPpsTargetHigh = 16'h0074;
  localparam logic [15:0] RegIrqStatus = 16'h0080;
  localparam logic [15:0] RegIrqMask = 16'h0084;
  localparam logic [15:0] RegLatencyBase = 16'h0100;
  // TXTS_LEVEL[p] and TXTS_DROPS[p] at these plus 8p
  localparam logic [15:0] RegTxtsLevelBase = 16'h0140;
  localparam logic [15:0] RegTxtsDropsBase = 16'h0144;

  // Timing of commands, counted from the cycle in which ack is seen
  localparam longint unsigned PhcDelay = 10;
  localparam longint unsigned StepPulseDelay = 6;
  localparam longint unsigned LookAhead = 4;

  localparam logic [95:0] IncReset = {32'd0, 32'd3, 32'h3333_3333};

  typedef enum int {
    EV_INC,
    EV_STEP,
    EV_SET
  } event_e;

  typedef struct {
    event_e kind;
    logic [95:0] value;
  } event_t;

  class phc_model;
    logic [95:0] phc;
    logic [95:0] inc;
    longint unsigned reset_cycle;
    event_t pending[longint unsigned][$];
    bit step_at[longint unsigned];
    // Cycles whose PHC was stepped or set, from the previous one
    bit changed_at[longint unsigned];
    // PHC and increment of each cycle, by cycle number
    logic [95:0] phc_of[longint unsigned];
    logic [95:0] inc_of[longint unsigned];
    // Commands in the order written, with the cycle of their acknowledge
    event_t commands[$];
    longint unsigned command_acks[$];

    function new();
      phc = '0;
      inc = IncReset;
      reset_cycle = 0;
    endfunction

    // First cycle with reset low
    function void start(longint unsigned cycle);
      phc = '0;
      inc = IncReset;
      reset_cycle = cycle;
      pending.delete();
      step_at.delete();
      changed_at.delete();
      phc_of.delete();
      inc_of.delete();
      commands.delete();
      command_acks.delete();
      phc_of[cycle] = phc;
    endfunction

    function void write_inc(longint unsigned ack_cycle, logic [3:0] ns, logic [31:0] frac);
      pending[ack_cycle+PhcDelay].push_back('{EV_INC, {32'd0, 28'd0, ns, frac}});
      commands.push_back('{EV_INC, {32'd0, 28'd0, ns, frac}});
      command_acks.push_back(ack_cycle);
    endfunction

    function void write_step(longint unsigned ack_cycle, logic [63:0] delta);
      pending[ack_cycle+PhcDelay].push_back('{EV_STEP, {delta, 32'd0}});
      commands.push_back('{EV_STEP, {delta, 32'd0}});
      command_acks.push_back(ack_cycle);
      changed_at[ack_cycle+PhcDelay] = 1'b1;
      step_at[ack_cycle+StepPulseDelay] = 1'b1;
    endfunction

    function void write_set(longint unsigned ack_cycle, logic [63:0] ns, logic [31:0] frac);
      pending[ack_cycle+PhcDelay].push_back('{EV_SET, {ns, frac}});
      commands.push_back('{EV_SET, {ns, frac}});
      command_acks.push_back(ack_cycle);
      changed_at[ack_cycle+PhcDelay] = 1'b1;
      step_at[ack_cycle+StepPulseDelay] = 1'b1;
    endfunction

    // Moves the model to the given cycle, one after the last
    function void advance(longint unsigned cycle);
      logic [95:0] next;
      inc_of[cycle-1] = inc;
      next = phc + inc;
      if (pending.exists(cycle)) begin
        foreach (pending[cycle][i]) begin
          case (pending[cycle][i].kind)
            EV_INC: begin
              inc = pending[cycle][i].value;
              next = phc + inc;
              inc_of[cycle-1] = inc;
            end
            EV_STEP: next = phc + inc + pending[cycle][i].value;
            EV_SET:  next = pending[cycle][i].value;
            default: ;
          endcase
        end
        pending.delete(cycle);
      end
      phc = next;
      phc_of[cycle] = phc;
    endfunction

    // True when the PHC was stepped or set at an edge after first and up to
    // last
    function bit changed_between(longint unsigned first, longint unsigned last);
      for (longint unsigned c = first + 1; c <= last; c++) begin
        if (changed_at.exists(c)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit step_expected(longint unsigned cycle);
      return step_at.exists(cycle);
    endfunction

    // PHC at a point between edges: whole cycle plus a fraction of a cycle,
    // in nanoseconds as a real number relative to a base to keep precision
    function real time_at(longint unsigned cycle, real fraction, logic [63:0] base);
      logic [95:0] value;
      real ns;
      value = phc_of[cycle];
      ns = real'($signed(value[95:32] - base)) + real'(value[31:0]) / 4294967296.0;
      ns += fraction * (real'(inc_of[cycle][95:32]) + real'(inc_of[cycle][31:0]) / 4294967296.0);
      return ns;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */

endpackage
