`verilator_config

// Only the scheduler's bound checker reads the fractional nanoseconds of
// the PHC, to measure its advance per cycle
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bf_time_if.sv" -match "*'phc_frac'*"

// The scheduler tells a copy of unknown length from its own queue entry at
// dequeue, so the reader's flag for it has no load
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bf_egress_if.sv" -match "*'copy_unknown_len'*"

// The edit stage writes whatever the MAC takes; a transmit side in reset
// accepts and drops words, so the edit stage has no use for the status
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/bf_tx_if.sv" -match "*'active'*"
