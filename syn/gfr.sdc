# Guardafui-ROB timing constraints

# Times in picoseconds, loads in femtofarads (the units of the ASAP7 libraries)
set clk_period 1739

# Clock shared with the controller interface
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets as shares of the period
set in_max_share 0.30
set in_min_share 0.05
set out_max_share 0.30

# External hold requirement at the outputs
set out_hold 20

# Set input delays, the reset's included
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {$in_max_share * $clk_period}] $inputs
set_input_delay -clock clk -min [expr {$in_min_share * $clk_period}] $inputs

# Set output delays
set_output_delay -clock clk -max [expr {$out_max_share * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-$out_hold}] [all_outputs]

# Count the clock tree in a unit's port delays. A unit laid out alone has its registers clocked
# through its own tree, about 500 ps after the ideal edge, while the registers of its neighbours in
# the whole design sit on the same balanced tree. Its port delays are therefore given from the
# clock at one of its own flip-flops, which is the ideal edge until the tree is built. The top's
# ports meet the outside world and keep the ideal edge.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] == 0} {
  set tree_pin [lindex [get_pins -of_objects [all_registers -edge_triggered] \
    -filter "lib_pin_name==CLK"] 0]
  set_input_delay -clock clk -max [expr {$in_max_share * $clk_period}] -reference_pin $tree_pin \
    $inputs
  set_input_delay -clock clk -min [expr {$in_min_share * $clk_period}] -reference_pin $tree_pin \
    $inputs
  set_output_delay -clock clk -max [expr {$out_max_share * $clk_period}] -reference_pin $tree_pin \
    [all_outputs]
  set_output_delay -clock clk -min [expr {-$out_hold}] -reference_pin $tree_pin [all_outputs]
}

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# The top's reset is asynchronous and enters through the synchronizer, so no path from its port
# is timed. A unit's rst_n comes from that synchronizer and is timed like any input.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Leave reset pins untimed before placement, because the synchronized reset net is not yet
# buffered and its recovery time would only measure the missing tree. The layout lifts this
# exception before the clock tree is built, so recovery and removal are timed from then on.
set_false_path -to [all_registers -async_pins]
