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

# Clock uncertainty. Setup keeps 30 ps for the period jitter of the clock that the controller
# shares and for the error of the extracted wires. Hold keeps 10 ps for variation between two
# clock pins that the tree model does not show, because both ends of a hold check see one edge.
set setup_uncertainty 30
set hold_uncertainty 10

# External hold requirement at the top's outputs
set out_hold 20

# Hold between units. Each unit builds its own clock tree, and the top's tree meets the unit
# trees only within 30 ps of one another. The launching unit therefore holds its outputs 40 ps
# past its own tree edge, and the capturing unit takes an input change from 10 ps after its own
# edge, so the 30 ps between the two covers a capturing tree that is late by that much. No
# minimum wire delay is counted.
set skew_allowance 30
set unit_in_min 10
set unit_out_hold [expr {$unit_in_min + $skew_allowance}]

# Slow and fast corner derates of the memory macros, whose Liberty files hold one typical
# characterization (0.7 V, 25 C) that is read at both corners. The factors are the ratios of the
# clock-to-output delay of DFFHQNx1_ASAP7_75t_R in the SS and FF libraries to the TT one at equal
# slew and load, rounded away from one (1.497 and 0.713 at 20 ps and 2.88 fF).
set macro_late_derate 1.50
set macro_early_derate 0.71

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
# Count the clock tree in the port delays between units. A unit laid out alone has its registers
# clocked through its own tree, about 500 ps after the ideal edge, while the registers of its
# neighbours in the whole design sit on the same balanced tree. Its port delays between units are
# therefore given from the clock at one of its own flip-flops, which is the ideal edge until the
# tree is built. Synthesis estimates the tree itself and does not read a reference pin, so its
# script sets ports_on_virtual_clock, and these delays then go on a virtual clock of the same
# period, which it times from the edge at the registers.
set unit_clock clk
set unit_reference {}
set unit_edge "the ideal edge"
if {!$is_top} {
  if {[info exists ports_on_virtual_clock] && $ports_on_virtual_clock} {
    create_clock -name clk_ports -period $clk_period
    set unit_clock clk_ports
    set unit_edge "the edge at the registers"
  } else {
    set tree_pin [lindex [get_pins -of_objects [all_registers -edge_triggered] \
      -filter "lib_pin_name==CLK"] 0]
    set unit_reference [list -reference_pin $tree_pin]
    set unit_edge "the clock at [get_full_name $tree_pin]"
  }
}

# Keep the ideal edge at the top's ports, in a unit as in the whole design. They meet the
# controller and the other blocks of the chip, whose registers are clocked from the chip's
# balanced tree and not from the tree of the unit.
proc port_timing {kind unit_clock unit_reference unit_edge} {
  if {$kind eq "top"} {
    return [list clk {} "the ideal edge"]
  }
  return [list $unit_clock $unit_reference $unit_edge]
}

# Set input and output delays, the reset's included. The top's inputs may change from a share
# of the period after the edge, an input between units from the output hold of its driver less
# the skew allowance.
foreach {budget ports} [array get input_groups] {
  set kind [lindex $budget 0]
  lassign [port_timing $kind $unit_clock $unit_reference $unit_edge] clock reference edge
  set_input_delay -clock $clock -max [expr {[lindex $budget 1] * $clk_period}] {*}$reference $ports
  if {$kind eq "top"} {
    set min_delay [expr {$top_in_min_share * $clk_period}]
  } else {
    set min_delay $unit_in_min
  }
  set_input_delay -clock $clock -min $min_delay {*}$reference $ports
  puts "constraints: $design_name, [llength $ports] input bits of $kind budget [lindex $budget 1],\
    minimum $min_delay ps, on $clock from $edge"
}
foreach {budget ports} [array get output_groups] {
  set kind [lindex $budget 0]
  lassign [port_timing $kind $unit_clock $unit_reference $unit_edge] clock reference edge
  set_output_delay -clock $clock -max [expr {[lindex $budget 1] * $clk_period}] {*}$reference $ports
  if {$kind eq "top"} {
    set hold $out_hold
  } else {
    set hold $unit_out_hold
  }
  set_output_delay -clock $clock -min [expr {-$hold}] {*}$reference $ports
  puts "constraints: $design_name, [llength $ports] output bits of $kind budget [lindex $budget 1],\
    hold $hold ps, on $clock from $edge"
}

# Leave hold unchecked from a port between units straight to another. Every unit tree lies within
# the skew allowance of every other, so the output hold of the unit that launches such a path
# already covers the unit that captures it, and the unit in between needs no delay of its own.
# Checked in that unit alone, the path would pay the allowance twice.
set unit_inputs {}
foreach {budget ports} [array get input_groups] {
  if {[lindex $budget 0] eq "unit"} {
    lappend unit_inputs {*}$ports
  }
}
set unit_outputs {}
foreach {budget ports} [array get output_groups] {
  if {[lindex $budget 0] eq "unit"} {
    lappend unit_outputs {*}$ports
  }
}
if {[llength $unit_inputs] > 0 && [llength $unit_outputs] > 0} {
  set_false_path -hold -from $unit_inputs -to $unit_outputs
}

# Add the uncertainty to every clock, the virtual one included
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]
puts "constraints: $design_name, clock uncertainty $setup_uncertainty ps setup and\
  $hold_uncertainty ps hold"

# Derate the memory macros. Every derate covers both corners, because a derate cannot be given
# per corner. The late factor is then also applied at the fast corner, which is only pessimistic
# for setup there, and the early factor at the slow corner, which is only pessimistic for hold.
# The hold time of the macros is a flat 50 ps in their Liberty files and is not scaled.
set macro_cells [get_cells -quiet -hierarchical -filter "ref_name=~fake*"]
if {[llength $macro_cells] > 0} {
  set_timing_derate -late -cell_delay $macro_late_derate $macro_cells
  set_timing_derate -late -cell_check $macro_late_derate $macro_cells
  set_timing_derate -early -cell_delay $macro_early_derate $macro_cells
}
puts "constraints: $design_name, [llength $macro_cells] macros derated late $macro_late_derate and\
  early $macro_early_derate"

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
