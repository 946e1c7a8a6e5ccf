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
# laid out alone is checked against one period in the whole design.
set unit_out_share 0.45
set wire_share 0.10
set unit_in_share 0.45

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
if {!$is_top && ![info exists unit_top_ports($design_name)]} {
  catch {set design_name [get_name $design_name]}
}
set top_port_names {}
if {[info exists unit_top_ports($design_name)]} {
  set top_port_names $unit_top_ports($design_name)
} elseif {!$is_top} {
  puts "constraints: $design_name is not a unit of gfr_top, every port is budgeted as internal"
}

# Split the ports into the top's and those between units
set top_inputs {}
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  regsub {\[.*} [get_name $port] {} base
  if {$is_top || [lsearch -exact $top_port_names $base] >= 0} {
    lappend top_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set top_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  regsub {\[.*} [get_name $port] {} base
  if {$is_top || [lsearch -exact $top_port_names $base] >= 0} {
    lappend top_outputs $port
  } else {
    lappend unit_outputs $port
  }
}
puts "constraints: $design_name has [llength $top_inputs] top input bits,\
  [llength $unit_inputs] unit input bits, [llength $top_outputs] top output bits and\
  [llength $unit_outputs] unit output bits"

# Count the clock tree in a unit's port delays. A unit laid out alone has its registers clocked
# through its own tree, about 500 ps after the ideal edge, while the registers of its neighbours in
# the whole design sit on the same balanced tree. Its port delays are therefore given from the
# clock at one of its own flip-flops, which is the ideal edge until the tree is built. The top's
# ports meet the outside world and keep the ideal edge.
set reference {}
if {!$is_top} {
  set tree_pin [lindex [get_pins -of_objects [all_registers -edge_triggered] \
    -filter "lib_pin_name==CLK"] 0]
  set reference [list -reference_pin $tree_pin]
}

# Set input and output delays, the reset's included
if {[llength $top_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$top_in_max_share * $clk_period}] {*}$reference \
    $top_inputs
  set_input_delay -clock clk -min [expr {$top_in_min_share * $clk_period}] {*}$reference \
    $top_inputs
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -max [expr {(1.0 - $unit_in_share) * $clk_period}] {*}$reference \
    $unit_inputs
  set_input_delay -clock clk -min $out_hold {*}$reference $unit_inputs
}
if {[llength $top_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$top_out_max_share * $clk_period}] {*}$reference \
    $top_outputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max [expr {(1.0 - $unit_out_share) * $clk_period}] \
    {*}$reference $unit_outputs
}
set_output_delay -clock clk -min [expr {-$out_hold}] {*}$reference [all_outputs]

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
