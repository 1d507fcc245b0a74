# Splits the flow's canonical RTLIL of bf_bridge into one design per
# partition, for make synth (see doc/synthesis.rst). Run by yosys -c with
#   CANONICAL   the flow's 1_1_yosys_canonicalize.rtlil of bf_bridge
#   PARTITIONS  instance paths below bf_bridge, e.g. "u_buf u_buf.u_cells"
#   PART_ROOT   results folder of the flow; partition NAME goes to
#               PART_ROOT/part_NAME/1_1_yosys_canonicalize.rtlil
#   PART_LIST   file that receives one line "NAME PATH" per partition
#
# Slang names each elaborated module after its instance, such as
# bf_buf$bf_bridge.u_buf. A partition's module is renamed to a plain name
# (bf_buf for a unit, bf_ram_1r1w_u_cells for a deeper instance), and its
# parent's instance follows, so that the flow's make variables never carry
# a dollar sign. Within every design, the other partitions below its top are
# black boxes with their ports, and the stitched netlist links them again.
yosys read_rtlil $::env(CANONICAL)
yosys hierarchy -top bf_bridge

set modules [split [string trim [yosys tee -q -s result.string select -list-mod =*]] "\n"]

set names {}
set list [open $::env(PART_LIST) w]
foreach path $::env(PARTITIONS) {
  set suffix "\$bf_bridge.$path"
  set found {}
  foreach module $modules {
    if {[string match "*$suffix" $module] && [string length $module] > [string length $suffix]
        && [string range $module end-[expr {[string length $suffix] - 1}] end] eq $suffix} {
      lappend found $module
    }
  }
  if {[llength $found] != 1} {
    error "partition $path: found [llength $found] modules ($found)"
  }
  set old [lindex $found 0]
  set base [lindex [split $old "\$"] 0]
  set name [expr {[string first . $path] < 0 ? $base : "${base}_[lindex [split $path .] end]"}]
  if {[lsearch -exact $modules $name] >= 0 || [lsearch -exact $names $name] >= 0} {
    error "partition $path: module name $name is taken"
  }
  yosys rename $old $name
  yosys chtype -map $old $name =*
  lappend names $name
  puts $list "$name $path"
}
close $list

yosys design -save full
foreach name [concat $names bf_bridge] {
  yosys design -load full
  foreach other $names {
    if {$other ne $name} {
      yosys blackbox =$other
    }
  }
  yosys hierarchy -top $name
  yosys opt_clean -purge
  set dir $::env(PART_ROOT)/part_$name
  file mkdir $dir
  yosys write_rtlil $dir/1_1_yosys_canonicalize.rtlil
}
