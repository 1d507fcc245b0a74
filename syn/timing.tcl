# Static timing of one unit of the repaired netlist at one corner. Run by
# make synth with NETLIST, TOP (the unit's module), PREFIX (its instance),
# SDC, CORNER (WC or BC), LIBS and REPORT set, and WHOLE for the whole netlist.

# One corner per run, to halve the memory of the arrival times
set corner $::env(CORNER)
define_corners $corner
foreach lib $::env(LIBS) {
  read_liberty -corner $corner $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# A unit timed alone has no placement, and its reset reaches the unit from a
# pin across the die, so paths from its reset ports are left out and timed
# in layout. The whole netlist (WHOLE, set by syn/whole.sh) times them from
# the top-level pins with their delays.
if {![info exists ::env(WHOLE)]} {
  set_false_path -from [get_ports -quiet {rst rst_core xgmii_rx_rst* xgmii_tx_rst*}]
}

# Logic levels leave out the buffers of the repair step (input<n> at the
# unit inputs, gain<n> in the buffer trees, hold<n> for hold), so that a
# path shows the depth that synthesis gave it
proc logic_levels {path} {
  set levels 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" &&
        ![regexp {(^|/)(input|gain|hold)\d+/[^/]+$} [get_full_name $pin]]} {
      incr levels
    }
  }
  return $levels
}

set report [open $::env(REPORT) w]

# Crossing cells the SDC found, which must not be none
puts $report [format "crossings %d %d %d" [llength $sync_inputs] [llength $fifo_storage] \
  [llength $word_storage]]

# Worst slack per capture clock, over every path group (the crossings with a
# data-path limit form a group of their own), and the total negative slack
# over the clock's failing endpoints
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

    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -to $clock \
        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      set total [expr {$total + [get_property $path slack]}]
      incr failing
    }
    puts $report [format "tns %s %s %s %.1f %d" $corner $check $name $total $failing]
  }
}

# Twenty worst paths for setup at the slow corner and hold at the fast one,
# one per pair of start and end bus, since the bits of one bus share a path
foreach {check delay} [dict get {WC {setup max} BC {hold min}} $corner] {
  set paths {}
  foreach path [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 400 -endpoint_path_count 1 -sort_by_slack] {
    lappend paths [list [get_property $path slack] $path]
  }
  set count 0
  set seen {}
  foreach entry [lsort -real -index 0 $paths] {
    if {$count == 20} {
      break
    }
    set path [lindex $entry 1]
    set start $::env(PREFIX)/[get_full_name [get_property $path startpoint]]
    set end $::env(PREFIX)/[get_full_name [get_property $path endpoint]]
    set key [regsub -all {\[\d+\]} "$start $end" {}]
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    # A path of a data-path limit may end at a pin without a load, and then
    # has no capture clock
    set clock [get_property $path endpoint_clock]
    puts $report [format "path %s %s %.1f %d %s %s %s" $corner $check \
      [lindex $entry 0] [logic_levels $path] $start $end \
      [expr {$clock eq "NULL" ? "none" : [get_name $clock]}]]
    # Named nets on the way, which are the ports of kept modules and a few
    # registers, as the mapped nets of ABC and the repair buffers' nets
    # (net<n>) carry no RTL name
    if {$check eq "setup"} {
      foreach point [get_property $path points] {
        set net [[get_property $point pin] net]
        if {$net ne "NULL" && ![regexp {(^|/)(_\d+_|net\d+)$} [set net [get_full_name $net]]]} {
          puts $report [format "via %d %s/%s" $count $::env(PREFIX) $net]
        }
      }
    }
    incr count
  }
}

# Full reports of the worst paths, for the reader
report_checks -path_delay max -corner $corner -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORT).setup
report_checks -path_delay min -corner $corner -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $::env(REPORT).hold

# Hold at the register file inputs and at the outputs. With ideal clocks the
# margin there comes from the repair buffers alone, and the worst path of
# each goes to the hold report as well.
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fakeregfile_*"]
foreach {name targets} [list macros $macros outputs [all_outputs]] {
  set worst ""
  if {[llength $targets] > 0} {
    foreach path [find_timing_paths -path_delay min -corner $corner -to $targets \
        -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    report_checks -path_delay min -corner $corner -to $targets -digits 1 >> $::env(REPORT).hold
  }
  puts $report [expr {$worst eq "" ? "hold_at $corner $name none" :
    [format "hold_at %s %s %.1f" $corner $name $worst]}]
}

puts $report "end"
close $report
