# Port timing against the block's own clock tree, and the buffer limit of
# timing repair, for CTS and global route

# Inside the bridge a unit port is driven or sampled by a flop of another
# unit on the same balanced clock tree. After CTS we therefore time every port
# delay from the clock pin of one of the block's own flops: inputs from the
# earliest flop and outputs to the latest, which is the worst case for hold
# and leaves port setup optimistic by at most the block's clock skew. The
# delay values stay those of the SDC. A port wired straight to a top-level
# port (PNR_TOP_PINS) keeps the ideal edge instead, because the clock at that
# pin is the reference of its delays, so its paths see the block's own tree.
proc pnr_reference_ports {} {
  set top_ports {}
  if {[info exists ::env(PNR_TOP_PINS)]} {
    foreach pair [split $::env(PNR_TOP_PINS) ,] {
      lappend top_ports [lindex [split $pair :] 0]
    }
  }
  set reference [dict create]
  foreach clock [all_clocks] {
    set pins [all_registers -clock [get_name $clock] -clock_pins]
    if {[llength $pins] == 0} {
      continue
    }
    set early [lindex $pins 0]
    set late $early
    foreach pin $pins {
      if {[get_property $pin arrival_min_rise] < [get_property $early arrival_min_rise]} {
        set early $pin
      }
      if {[get_property $pin arrival_max_rise] > [get_property $late arrival_max_rise]} {
        set late $pin
      }
    }
    dict set reference [get_name $clock] input [get_full_name $early]
    dict set reference [get_name $clock] output [get_full_name $late]
  }

  # The port delays as the SDC left them, with min and max of a port given
  # together, so that the first replaces and the second adds
  set file [file join $::env(OBJECTS_DIR) port_delays.sdc]
  write_sdc -no_timestamp $file
  set stream [open $file]
  set delays [dict create]
  while {[gets $stream line] >= 0} {
    if {[regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{(\S+)\}\] (.*)\[get_ports \{(.+)\}\]$} \
        $line -> direction value clock options port]} {
      dict lappend delays [list $direction $port] [list $value $clock $options]
    }
  }
  close $stream

  set count 0
  dict for {key entries} $delays {
    lassign $key direction port
    if {[lsearch -exact $top_ports [regsub {\[\d+\]$} $port {}]] >= 0} {
      continue
    }
    set add {}
    foreach entry $entries {
      lassign $entry value clock options
      if {![dict exists $reference $clock]} {
        continue
      }
      set options [regsub {\-reference_pin \[get_pins \{[^\}]*\}\] } $options {}]
      set options [regsub {\-add_delay } $options {}]
      set_${direction}_delay $value -clock $clock {*}$options {*}$add \
        -reference_pin [get_pins [dict get $reference $clock $direction]] [get_ports $port]
      set add -add_delay
      incr count
    }
  }
  utl::info FLW 901 "Port delays from the clock tree: $count"
}

# Hold repair buffers most input bits of a small block, more than the
# resizer's default limit of 20 % of the instances
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  pnr_reference_ports
  flow_repair_timing_helper -max_buffer_percent $::env(PNR_MAX_BUFFER_PERCENT) {*}$args
}
