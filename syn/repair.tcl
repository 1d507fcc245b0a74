# Electrical and hold repair of one unit of the synthesized netlist in
# OpenROAD, before it is timed. Run by make synth with NETLIST, TOP, SDC,
# LEFS, LIBS_WC, LIBS_BC, DONT_USE, OUTPUT and REPORT set.

foreach lef $::env(LEFS) {
  read_lef $lef
}
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
set_dont_use $::env(DONT_USE)

# Buffer trees for slew, capacitance and fanout, as the flow builds them
# after global placement. Nothing is placed yet, so the nets have no wire
# load and the trees are sized for pin loads alone.
set before [sta::network_leaf_instance_count]
repair_design -pre_placement

# The resizer leaves the net of a port alone, and an input of bf_psfp
# reaches the read address of dozens of register file tiles. An input still
# over a limit gets a buffer of its own (input<n>), and the tree is built
# behind it. Other inputs keep their plain net, so that a path from a unit
# input carries no extra buffer.
with_output_to_variable violators {
  report_check_types -max_slew -max_capacitance -max_fanout -violators
}
set inputs {}
foreach port [all_inputs] {
  dict set inputs [get_name $port] 1
}
set overloaded {}
foreach line [split $violators "\n"] {
  if {[regexp {^(\S+)} $line -> name] && [dict exists $inputs $name] &&
      [lsearch -exact $overloaded $name] < 0} {
    lappend overloaded $name
  }
}
set count 0
foreach name $overloaded {
  incr count
  insert_buffer -buffer_cell BUFx2_ASAP7_75t_R -net $name -buffer_name input$count
}
if {[llength $overloaded] > 0} {
  repair_design -pre_placement
}
set trees [sta::network_leaf_instance_count]

# Hold buffers at both corners, as the flow inserts them after CTS. Only
# buffers are added, and none that would make a setup slack negative, so
# no gate is sized for setup and every path keeps the logic depth of
# synthesis. The clocks are ideal, so a flop that drives a top-level output
# with a negative minimum delay gets its whole margin from buffers here. A
# unit input has a minimum delay of 0 and often goes straight to a flop, so
# a small unit can need more hold buffers than the resizer's default limit
# of 20 % of its instances, and the limit is 60 % as in layout.
set stopped 0
if {[catch {repair_timing -hold -max_buffer_percent 60} message]} {
  puts "hold repair stopped: $message"
  set stopped 1
}
set after [sta::network_leaf_instance_count]

set report [open $::env(REPORT) w]
puts $report [format "repair %d %d %d %d %d %d %d %d" $before $trees $after \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count] [sta::endpoint_violation_count min] $stopped]
close $report

write_verilog $::env(OUTPUT)
