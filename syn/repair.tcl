# Electrical repair of one unit of the synthesized netlist in OpenROAD, before
# it is timed. Run by make synth with NETLIST, TOP, SDC, LEFS, LIBS (slow
# corner), DONT_USE, OUTPUT and REPORT set.

foreach lef $::env(LEFS) {
  read_lef $lef
}
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
set_dont_use $::env(DONT_USE)

# Buffer trees for slew, capacitance and fanout, as the flow builds them
# after global placement. Nothing is placed yet, so the nets have no wire
# load and the trees are sized for pin loads alone. No sizing for setup and
# no repair_timing, so the logic depth of every path stays as synthesized.
set before [sta::network_leaf_instance_count]
repair_design -pre_placement
set after [sta::network_leaf_instance_count]

set report [open $::env(REPORT) w]
puts $report [format "repair %d %d %d %d %d" $before $after [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count] [sta::max_fanout_violation_count]]
close $report

write_verilog $::env(OUTPUT)
