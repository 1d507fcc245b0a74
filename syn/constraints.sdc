# Clocks, clock crossings and port delays of bf_bridge (times in ps). The
# same file constrains a unit timed alone, whose core clock port is clk.

set core_period  3200
set xgmii_period 6400
set ports        8

# Delays of the top-level ports outside the bridge, as maximum and minimum
set core_input_delay   {1000 100}
set core_output_delay  {1000 -100}
set xgmii_input_delay  {2000 200}
set xgmii_output_delay {2000 -200}

# A reset reaches a unit from its pin through a tree across the die. A layout
# block's reset port takes the pin's maximum delay plus this budget.
set reset_budget 400

# Margins (Synthesis and timing, section Constraints)
set clock_jitter     30
set clock_skew       20
set xgmii_ppm        100
set input_driver     BUFx2_ASAP7_75t_R
set input_transition 20
set output_load      4
set top [expr {[llength [get_ports -quiet clk_core]] == 1}]
set xgmii [expr {[llength [get_ports -quiet xgmii_rx_clk*]] > 0}]

# Clocks. A layout block of the MAC that runs on an XGMII clock is named
# by make pnr (PNR_CLOCK=xgmii) and gets that period on its clk. A block
# with a write and a read clock (a clock-crossing FIFO) gets one clock per
# side, PNR_CLOCK naming the domains as write:read (core:xgmii, for example).
set unit_clocks {}
set clock_ports {}
if {$top} {
  create_clock -name clk_core -period $core_period [get_ports clk_core]
  lappend clock_ports clk_core
  lappend unit_clocks clk_core $core_period *
} else {
  set domains {core}
  if {[info exists ::env(PNR_CLOCK)] && $::env(PNR_CLOCK) ne ""} {
    set domains [split $::env(PNR_CLOCK) :]
  }
  set sides [expr {[llength $domains] == 2 ? {wr rd} : {{}}}]
  foreach domain $domains side $sides {
    set name [expr {$domain eq "xgmii" ? "xgmii_clk" : "clk_core"}]
    set period [expr {$domain eq "xgmii" ? $xgmii_period : $core_period}]
    set port [expr {$side eq "" ? "clk" : "${side}_clk"}]
    if {$side ne ""} {
      append name _$side
    }
    create_clock -name $name -period $period [get_ports $port]
    lappend clock_ports $port
    lappend unit_clocks $name $period [expr {$side eq "" ? "*" : "${side}_*"}]
  }
}
set group_args {}
foreach {name period pattern} $unit_clocks {
  lappend group_args -group [get_clocks $name]
}
for {set port 0} {$xgmii && $port < $ports} {incr port} {
  create_clock -name xgmii_rx_clk_$port -period $xgmii_period [get_ports "xgmii_rx_clk\[$port\]"]
  create_clock -name xgmii_tx_clk_$port -period $xgmii_period [get_ports "xgmii_tx_clk\[$port\]"]
  lappend clock_ports "xgmii_rx_clk\[$port\]" "xgmii_tx_clk\[$port\]"
  lappend group_args -group [get_clocks xgmii_rx_clk_$port]
  lappend group_args -group [get_clocks xgmii_tx_clk_$port]
}

# The seventeen clocks have no phase relation. The groups allow paths, so
# that a crossing without an exception below is still timed against the
# clock edges and shows up instead of being cut silently.
set_clock_groups -asynchronous -allow_paths -name clock_domains {*}$group_args

# Core ports. Every AXI input is launched by an external flop on clk_core
# and every output is captured by one, with board and package delay.
if {$top} {
  set core_inputs [get_ports {rst_core s_axis_tdata* s_axis_tkeep* s_axis_tlast s_axis_tvalid
    m_axis_tready s_axil_awaddr* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid
    s_axil_bready s_axil_araddr* s_axil_arvalid s_axil_rready}]
  set core_outputs [get_ports {s_axis_tready m_axis_tdata* m_axis_tkeep* m_axis_tlast
    m_axis_tvalid s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid s_axil_arready
    s_axil_rdata* s_axil_rresp* s_axil_rvalid irq pps_out}]
  set_input_delay  -max [lindex $core_input_delay 0] -clock clk_core $core_inputs
  set_input_delay  -min [lindex $core_input_delay 1] -clock clk_core $core_inputs
  set_output_delay -max [lindex $core_output_delay 0] -clock clk_core $core_outputs
  set_output_delay -min [lindex $core_output_delay 1] -clock clk_core $core_outputs
} else {
  # A path between two units gets half a period in each
  foreach {name period pattern} $unit_clocks {
    set budget [expr {$period / 2}]
    set inputs {}
    set outputs {}
    foreach port [all_inputs] {
      set port_name [get_name $port]
      if {[string match $pattern $port_name] && ![string match *clk $port_name] &&
          ![string match xgmii_* $port_name]} {
        lappend inputs $port
      }
    }
    foreach port [all_outputs] {
      if {[string match $pattern [get_name $port]] && ![string match xgmii_* [get_name $port]]} {
        lappend outputs $port
      }
    }
    set_input_delay  -max $budget -clock $name $inputs
    set_input_delay  -min 0 -clock $name $inputs
    set_output_delay -max $budget -clock $name $outputs
    set_output_delay -min 0 -clock $name $outputs
  }

  # Port budgets of layout blocks other than half a period. Each splits a
  # path between two units of the bridge at the port, from the driver or the
  # load it has there, and is given on both sides (Synthesis and timing,
  # section Port budgets): block, direction, port, maximum delay.
  set port_budgets {
    bf_buf_writer output alloc_request 2800
    bf_buf_writer output alloc_urgent  2800
    bf_buf_alloc  input  request*      400
    bf_buf_alloc  input  urgent*       400
    bf_buf_stage  output status_re     1000
    bf_buf_alloc  input  status_grant  2200
    bf_buf_alloc  output free_ready    300
    bf_mac_tx_fifo  output rd_data*  2400
    bf_mac_core_tx  output rd_data*  2400
    bf_mac_tx       input  fifo_data 4000
    bf_mac_merge_tx input  fifo_data 4000

    bf_mac_tx_fifo  output rd_valid*     3600
    bf_mac_tx_fifo  output rd_active*    3600
    bf_mac_tx_fifo  output rd_level*     3600
    bf_mac_tx_fifo  input  rd_ready*     5000
    bf_mac_core_tx  output rd_valid*     3600
    bf_mac_core_tx  output rd_active*    3600
    bf_mac_core_tx  output rd_level*     3600
    bf_mac_core_tx  input  rd_ready*     5000
    bf_mac_merge_tx input  fifo_valid    2900
    bf_mac_merge_tx input  fifo_active   2900
    bf_mac_merge_tx input  fifo_level    2900
    bf_mac_merge_tx input  ends_written  400
    bf_mac_merge_tx output cut_ok        3000
    bf_mac_merge_tx output ahead_full    3000
    bf_mac_merge_tx output in_hand       3000
    bf_mac_merge_tx input  out_ready     4700
    bf_mac_merge_tx output fifo_ready    1400
    bf_mac_tx       input  fifo_valid    2900
    bf_mac_tx       input  fifo_active   2900
    bf_mac_tx       input  pre_active    2900
    bf_mac_tx       input  core_open     400
    bf_mac_tx       input  send_verify   400
    bf_mac_tx       input  send_respond  400
    bf_mac_tx       input  pre_cut_ok    3400
    bf_mac_tx       input  pre_ahead_full 3400
    bf_mac_tx       input  pre_in_hand   3400
    bf_mac_tx       output pre_ready     1700
    bf_mac_tx       output fifo_ready    1700
    bf_mac_tx       output event_valid   1000
    bf_mac_tx       output event_data    1000

    bf_mac_rx_fifo  output wr_active     3600
    bf_mac_core_rx  output wr_active*    3600
    bf_mac_rx       input  fifo_active   2800
    bf_mac_rx       output fifo_valid    2800
    bf_mac_rx       output fifo_data     2800
    bf_mac_rx_fifo  input  wr_valid      3600
    bf_mac_rx_fifo  input  wr_data       3600
    bf_mac_core_rx  input  wr_valid*     3600
    bf_mac_core_rx  input  wr_data*      3600
    bf_mac_rx       input  enable        400
    bf_mac_rx       input  tick          400
    bf_mac_rx       input  max_frame_len 400
    bf_mac_rx       output aligned_data  5800
    bf_mac_rx       output aligned_ctrl  5800
    bf_mac_rx       output start_capture 5800
    bf_mac_merge_rx input  data          600
    bf_mac_merge_rx input  ctrl          600
    bf_mac_merge_rx input  start_cap     600
    bf_mac_merge_rx input  max_frame_len 600
    bf_mac_merge_rx input  fifo_active   2800
    bf_mac_merge_rx output fifo_valid    2800
    bf_mac_merge_rx output fifo_data     2800

    bf_mac_tx_core  input  fifo_ready    1550
    bf_mac_tx_core  input  fifo_active   1550
    bf_mac_tx_core  input  fifo_level    1550
    bf_mac_tx_core  output ready         1300
    bf_mac_core_tx  output wr_ready*     1300
    bf_mac_tx_core  output fifo_valid    1000
    bf_mac_tx_core  output fifo_data     1000
    bf_mac_tx_fifo  output wr_ready      1650
    bf_mac_tx_fifo  output wr_active     1650
    bf_mac_tx_fifo  output wr_level      1650
    bf_mac_tx_fifo  input  wr_valid      2200
    bf_mac_tx_fifo  input  wr_data       2200
    bf_edit_ctx     input  out_ready     1900

    bf_gate_engine  input  arm           400
    bf_buf_writer   input  rx_*          400
    bf_buf_writer   output cell_taken    1900
    bf_buf_writer   output write_ready   2550
    bf_buf_writer   output write_last    2550
    bf_buf_writer   output drop_ready    2450
    bf_buf_writer   input  write_take    1000
    bf_buf_writer   input  drop_take     1350
    bf_buf_writer   input  slot_yield    700
    bf_buf_writer   input  write_slot_next 2000

    bf_csr_global   input  access        600
    bf_csr_global   input  access_we     600
    bf_csr_global   input  access_addr   600
    bf_csr_global   input  access_wdata  600
    bf_csr_global   input  access_wstrb  600
    bf_csr_global   output access_rdata  500
    bf_csr_global   output access_err    500
  }
  set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
  foreach {block direction pattern delay} $port_budgets {
    if {$block ne $design} {
      continue
    }
    foreach {name period clock_pattern} $unit_clocks {
      set ports [get_ports -quiet $pattern]
      if {[llength $ports] == 0 || ![string match $clock_pattern $pattern]} {
        continue
      }
      set_${direction}_delay -max $delay -clock $name $ports
    }
  }

  # A block port wired straight to a top-level port (make pnr lists them as
  # port:pin in PNR_TOP_PINS) takes that pin's delays, and a reset port the
  # reset budget on top of its maximum
  set top_pins [expr {[info exists ::env(PNR_TOP_PINS)] ? $::env(PNR_TOP_PINS) : ""}]
  foreach pair [split $top_pins ,] {
    lassign [split $pair :] port_name pin
    set pin_ports {}
    foreach port [concat [all_inputs] [all_outputs]] {
      set name [get_name $port]
      if {$name eq $port_name || [string first "$port_name\[" $name] == 0} {
        lappend pin_ports $port
      }
    }
    if {[llength $pin_ports] == 0} {
      error "top pin $pin: no port $port_name"
    }
    switch -glob -- $pin {
      xgmii_txd - xgmii_txc {set delay $xgmii_output_delay}
      xgmii_*               {set delay $xgmii_input_delay}
      default {
        set direction [get_property [lindex $pin_ports 0] direction]
        set delay [expr {$direction eq "output" ? $core_output_delay : $core_input_delay}]
      }
    }
    lassign $delay maximum minimum
    if {[string match *rst* $pin]} {
      incr maximum $reset_budget
    }
    foreach {name period clock_pattern} $unit_clocks {
      if {[string match $clock_pattern $port_name]} {
        set direction [get_property [lindex $pin_ports 0] direction]
        set_${direction}_delay -max $maximum -clock $name $pin_ports
        set_${direction}_delay -min $minimum -clock $name $pin_ports
      }
    }
  }
}

# XGMII ports, each on its own clock. The packed per-port buses are flat
# vectors in the netlist, so port p owns bits 64p to 64p+63 of the data.
proc port_bits {name first count} {
  set bits {}
  for {set bit $first} {$bit < $first + $count} {incr bit} {
    lappend bits "$name\[$bit\]"
  }
  return $bits
}

for {set port 0} {$xgmii && $port < $ports} {incr port} {
  set rx_inputs [get_ports [concat [port_bits xgmii_rx_rst $port 1] \
    [port_bits xgmii_rxd [expr {64 * $port}] 64] [port_bits xgmii_rxc [expr {8 * $port}] 8]]]
  set tx_inputs [get_ports [port_bits xgmii_tx_rst $port 1]]
  set tx_outputs [get_ports [concat [port_bits xgmii_txd [expr {64 * $port}] 64] \
    [port_bits xgmii_txc [expr {8 * $port}] 8]]]
  set_input_delay  -max [lindex $xgmii_input_delay 0] -clock xgmii_rx_clk_$port $rx_inputs
  set_input_delay  -min [lindex $xgmii_input_delay 1] -clock xgmii_rx_clk_$port $rx_inputs
  set_input_delay  -max [lindex $xgmii_input_delay 0] -clock xgmii_tx_clk_$port $tx_inputs
  set_input_delay  -min [lindex $xgmii_input_delay 1] -clock xgmii_tx_clk_$port $tx_inputs
  set_output_delay -max [lindex $xgmii_output_delay 0] -clock xgmii_tx_clk_$port $tx_outputs
  set_output_delay -min [lindex $xgmii_output_delay 1] -clock xgmii_tx_clk_$port $tx_outputs
}

# Margins. Setup loses the clock jitter and the skew between units, which no
# block layout sees, and an XGMII cycle may also be 100 ppm short. Hold loses
# the skew only, since launch and capture share one edge.
foreach clock [all_clocks] {
  set fast 0
  if {[string match xgmii* [get_name $clock]]} {
    set fast [expr {int(ceil($xgmii_period * $xgmii_ppm * 1e-6))}]
  }
  set_clock_uncertainty -setup [expr {$clock_jitter + $clock_skew + $fast}] $clock
  set_clock_uncertainty -hold $clock_skew $clock
}
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports [get_name $port]] < 0} {
    lappend data_inputs $port
  }
}
set_driving_cell -lib_cell $input_driver -pin Y -input_transition_rise $input_transition \
  -input_transition_fall $input_transition $data_inputs
set_input_transition $input_transition [get_ports $clock_ports]
set_load $output_load [all_outputs]

# Clock crossings. Every bf_sync first stage samples another domain, and the
# storage of each bf_cdc_fifo and the holding register of each bf_sync_word
# are read without a register on the other clock. These paths have no clock
# relation, so they get a data-path limit of one core period instead: the
# bits of a Gray pointer then land within one period of the faster clock, and
# FIFO data or a held word settles before the toggle covering it has passed
# its two synchronizer stages.
set crossing_limit $core_period
set sync_inputs [get_cells -hierarchical -filter "ref_name =~ *DFF*" *stage\[0\]*]
set fifo_storage [get_cells -hierarchical -filter "ref_name =~ *DFF*" *fifo*storage*]
set word_storage [get_cells -hierarchical -filter "ref_name =~ *DFF*" *crossing_word*]
set_max_delay $crossing_limit -to $sync_inputs
set_max_delay $crossing_limit -from $fifo_storage
set_max_delay $crossing_limit -from $word_storage

# Hold has no meaning between two unrelated clocks, so it is removed per pair
# of clocks rather than per cell. Yosys maps both stages of a bf_sync to one
# register named stage[0], and the path between the stages keeps its hold
# check this way.
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {[get_name $launch] ne [get_name $capture]} {
      set_false_path -hold -from $launch -to $capture
    }
  }
}
