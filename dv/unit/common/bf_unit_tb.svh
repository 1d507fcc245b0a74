// Clocks, cycle watchdog and result lines of the unit testbenches
`ifndef BF_UNIT_TB_SVH
`define BF_UNIT_TB_SVH

// Included inside the testbench module, which declares TestName. The result
// lines are what the Makefile and dv/run_tests.sh look for.

// Free-running clock, period in the time unit of the including module
`define BF_UNIT_CLOCK(name, period) \
  logic name; \
  initial begin \
    name = 1'b0; \
    forever #((period) / 2) name = ~name; \
  end

// Rising edges of a clock since time zero
`define BF_UNIT_CYCLES(clock, count) \
  initial begin \
    count = 0; \
    forever begin \
      @(posedge clock); \
      count++; \
    end \
  end

// Fails the test once the clock has run this many cycles
`define BF_UNIT_WATCHDOG(clock, cycles) \
  initial begin \
    repeat (cycles) @(posedge clock); \
    fail("watchdog"); \
  end

function automatic void fail(input string reason);
  $display("FAIL %s: %s", TestName, reason);
  $fatal(1);
endfunction

function automatic void pass();
  $display("PASS %s", TestName);
  $finish;
endfunction

`endif
