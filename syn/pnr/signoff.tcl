# Size, routing and timing of a finished block, one line per figure. Run by
# make pnr through the flow's run target, with PNR_REPORT set.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(PNR_REPORT) w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and area, without fill and tap cells
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "CORE"} {
    incr cells
  } elseif {$type eq "BLOCK"} {
    incr macros
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area %.1f" $area]
puts $report [format "core %.1f" $core_area]
puts $report [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report "unrouted $unrouted"

# Worst slack and failing endpoints of each clock at each corner, over
# every path group
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach clock [all_clocks] {
      set worst ""
      foreach path [find_timing_paths -path_delay $delay -scenes $corner -to $clock \
          -group_path_count 1 -endpoint_path_count 1] {
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      set failing [llength [find_timing_paths -path_delay $delay -scenes $corner -to $clock \
        -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
      if {$worst eq ""} {
        puts $report "slack $corner $check [get_name $clock] none 0"
      } else {
        puts $report [format "slack %s %s %s %.1f %d" $corner $check [get_name $clock] $worst $failing]
      }
    }
    report_checks -path_delay $delay -scenes $corner -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 1 > $::env(PNR_REPORT).$corner.$check
  }
}

# Hold at the data, address and enable inputs of the register file macros,
# already part of the figures above, once more on their own
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeregfile*" *]
set macro_inputs {}
if {[llength $macro_cells] > 0} {
  set macro_inputs [get_pins -of_objects $macro_cells -filter "direction == input"]
}
foreach corner $::env(CORNERS) {
  set worst ""
  if {[llength $macro_inputs] > 0} {
    foreach path [find_timing_paths -path_delay min -scenes $corner -to $macro_inputs \
        -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  puts $report [format "macro_hold %s %s" $corner [expr {$worst eq "" ? "none" : [format %.1f $worst]}]]
}

puts $report "end"
close $report
