`verilator_config
// Coverage is measured on the RTL only. Counters in the testbench and its
// models would only slow the simulation.
coverage_off -file "dv/*"
