# Static timing of the synthesized netlist at the slow and fast corners.
# Run by make synth with NETLIST, SDC, WC_LIBS, BC_LIBS and REPORT set.

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(NETLIST)
link_design bf_bridge
read_sdc $::env(SDC)

# Before placement the reset nets are single unbuffered wires to every flop
# of their domain, and their delay means nothing until the placer has built
# their trees. We time data pins only, so paths from the reset ports are
# left out here and timed after placement.
set_false_path -from [get_ports {rst_core xgmii_rx_rst* xgmii_tx_rst*}]

proc logic_levels {path} {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

set report [open $::env(REPORT) w]

# Crossing cells the SDC found, which must not be none
puts $report [format "crossings %d %d" [llength $sync_inputs] [llength $fifo_storage]]

# Worst slack per capture clock and corner, over every path group (the
# crossings with a data-path limit form a group of their own)
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    foreach clock [get_clocks *] {
      set name [get_name $clock]
      set worst ""
      foreach path [find_timing_paths -path_delay $delay -corner $corner -to $clock \
          -group_path_count 1 -endpoint_path_count 1] {
        set slack [get_property $path slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      if {$worst eq ""} {
        puts $report "slack $corner $check $name none"
      } else {
        puts $report [format "slack %s %s %s %.1f" $corner $check $name $worst]
      }
    }
  }
}

# Twenty worst endpoints for setup at the slow corner and hold at the fast one
foreach {corner check delay} {WC setup max BC hold min} {
  set paths {}
  foreach path [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 20 -endpoint_path_count 1 -sort_by_slack] {
    lappend paths [list [get_property $path slack] $path]
  }
  set count 0
  foreach entry [lsort -real -index 0 $paths] {
    if {$count == 20} {
      break
    }
    set path [lindex $entry 1]
    puts $report [format "path %s %s %.1f %d %s %s %s" $corner $check \
      [lindex $entry 0] [logic_levels $path] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] \
      [get_name [get_property $path endpoint_clock]]]
    incr count
  }
}

# Full reports of the worst paths, for the reader
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 > $::env(REPORT).$corner.setup
  report_checks -path_delay min -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -digits 1 > $::env(REPORT).$corner.hold
}

puts $report "end"
close $report
