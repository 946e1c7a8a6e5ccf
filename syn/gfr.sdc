# Guardafui-ROB timing constraints

# Times in picoseconds, loads in femtofarads (the units of the ASAP7 libraries)
set clk_period 1739

# Clock shared with the controller interface
create_clock -name clk -period $clk_period [get_ports clk]

# Budgets of the top's own ports, as the outside's share of the period
set top_in_max_share 0.30
set top_in_min_share 0.05
set top_out_max_share 0.30

# Budgets between two units. The launching unit's share before its output, the wire and the
# capturing unit's share after its input add up to one period, so a path that crosses two units
# laid out alone is checked against one period in the whole design. Most unit outputs leave a
# register, so the capturing unit gets the larger share. Nets with a split of their own are
# listed in net_budgets.txt.
set unit_out_share 0.30
set wire_share 0.10
set unit_in_share [expr {1.0 - $unit_out_share - $wire_share}]

# External hold requirement at every output. An input between units can change as early as the
# output hold of the unit that drives it, because no minimum wire delay is counted.
set out_hold 20

# Find the top's ports among those of a unit. The top's reset synchronizer marks the whole
# design, whose ports all meet the outside. A module that the top does not instance has no top
# ports.
set is_top [expr {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0}]
source [file join [file dirname [info script]] unit_ports.tcl]

# Take the design's name. The router gives it as a string, synthesis as an object.
set design_name [current_design]
if {$is_top} {
  set design_name "the top"
} elseif {![info exists unit_top_ports($design_name)]} {
  catch {set design_name [get_name $design_name]}
}
set top_port_names {}
if {[info exists unit_top_ports($design_name)]} {
  set top_port_names $unit_top_ports($design_name)
} elseif {!$is_top} {
  puts "constraints: $design_name is not a unit of gfr_top, every port is budgeted as internal"
}

# Give every port bit its maximum delay from its budget, and gather the bits by delay
set net_shares {}
if {[info exists unit_port_shares($design_name)]} {
  set net_shares $unit_port_shares($design_name)
}
proc port_budget {port is_top top_port_names net_shares top_share unit_share side} {
  regsub {\[.*} [get_name $port] {} base
  if {$is_top || [lsearch -exact $top_port_names $base] >= 0} {
    return [list top $top_share]
  }
  if {[dict exists $net_shares $base]} {
    return [list unit [format %.2f [expr {1.0 - [lindex [dict get $net_shares $base] $side]}]]]
  }
  return [list unit [format %.2f [expr {1.0 - $unit_share}]]]
}
array set input_groups {}
foreach port [all_inputs -no_clocks] {
  lappend input_groups([port_budget $port $is_top $top_port_names $net_shares \
    $top_in_max_share $unit_in_share 1]) $port
}
array set output_groups {}
foreach port [all_outputs] {
  lappend output_groups([port_budget $port $is_top $top_port_names $net_shares \
    $top_out_max_share $unit_out_share 0]) $port
}
foreach {budget ports} [array get input_groups] {
  puts "constraints: $design_name, [llength $ports] input bits of [lindex $budget 0] budget\
    [lindex $budget 1]"
}
foreach {budget ports} [array get output_groups] {
  puts "constraints: $design_name, [llength $ports] output bits of [lindex $budget 0] budget\
    [lindex $budget 1]"
}

# Count the clock tree in a unit's port delays. A unit laid out alone has its registers clocked
# through its own tree, about 500 ps after the ideal edge, while the registers of its neighbours in
# the whole design sit on the same balanced tree. Its port delays are therefore given from the
# clock at one of its own flip-flops, which is the ideal edge until the tree is built. The top's
# ports meet the outside world and keep the ideal edge. Synthesis estimates the tree itself and
# does not read a reference pin, so its script sets ports_on_virtual_clock, and the port delays
# then go on a virtual clock of the same period, which it times from the edge at the registers.
set port_clock clk
set reference {}
if {!$is_top} {
  if {[info exists ports_on_virtual_clock] && $ports_on_virtual_clock} {
    create_clock -name clk_ports -period $clk_period
    set port_clock clk_ports
  } else {
    set tree_pin [lindex [get_pins -of_objects [all_registers -edge_triggered] \
      -filter "lib_pin_name==CLK"] 0]
    set reference [list -reference_pin $tree_pin]
  }
}

# Set input and output delays, the reset's included. The top's inputs may change from a share
# of the period after the edge, an input between units from the output hold of its driver.
foreach {budget ports} [array get input_groups] {
  set_input_delay -clock $port_clock -max [expr {[lindex $budget 1] * $clk_period}] {*}$reference $ports
  if {[lindex $budget 0] eq "top"} {
    set_input_delay -clock $port_clock -min [expr {$top_in_min_share * $clk_period}] {*}$reference $ports
  } else {
    set_input_delay -clock $port_clock -min $out_hold {*}$reference $ports
  }
}
foreach {budget ports} [array get output_groups] {
  set_output_delay -clock $port_clock -max [expr {[lindex $budget 1] * $clk_period}] {*}$reference $ports
}
set_output_delay -clock $port_clock -min [expr {-$out_hold}] {*}$reference [all_outputs]

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# The top's reset is asynchronous and enters through the synchronizer, so no path from its port
# is timed. A unit's rst_n comes from that synchronizer and is timed like any input.
if {$is_top} {
  set_false_path -from [get_ports rst_n]
}

# Leave reset pins untimed before placement, because the synchronized reset net is not yet
# buffered and its recovery time would only measure the missing tree. The layout lifts this
# exception before the clock tree is built, so recovery and removal are timed from then on.
set_false_path -to [all_registers -async_pins]
