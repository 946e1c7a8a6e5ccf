# Synthesis and timing of one top

# Read the options
array set opt {-top "" -build 0 -sdc "" -filelist "" -out "" -threads 1 -paths 200}
set libs {}
set lefs {}
set dont_use {}
foreach {name value} $argv {
  switch -- $name {
    -lib {lappend libs $value}
    -lef {lappend lefs $value}
    -dont_use {lappend dont_use $value}
    -top - -build - -sdc - -filelist - -out - -threads - -paths {set opt($name) $value}
    default {error "synth.tcl: unknown option $name"}
  }
}
foreach name {-top -sdc -filelist -out} {
  if {$opt($name) eq ""} {
    error "synth.tcl: $name is missing"
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no -lib given"
}

# Expand the file list, with paths taken from its own folder
proc list_sources {list_file} {
  set base [file dirname $list_file]
  set sources {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend sources [file join $base $line]
  }
  close $channel
  return $sources
}

set top $opt(-top)
set out $opt(-out)
file mkdir $out
puts "synth: $top, BUILD=$opt(-build), into $out"

# Read the libraries, standard cells first so that they set the units
puts "synth: reading [llength $libs] libraries"
read_liberty {*}$libs

# Read the technology and cell views, which give the estimate its wire loads
if {[llength $lefs] > 0} {
  puts "synth: reading [llength $lefs] LEF files"
  read_lef -tech [lindex $lefs 0]
  read_lef -library {*}[lrange $lefs 1 end]
}

# Keep out the cells that the platform bars
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# Read the design. The top takes the build number, a unit takes the configuration itself.
if {$top eq "gfr_top"} {
  set parameter "BUILD=$opt(-build)"
} else {
  set parameter "CFG=gfr_pkg::build_cfg($opt(-build))"
}
set sources [list_sources $opt(-filelist)]
puts "synth: reading [llength $sources] sources"
read_rtl -top $top -parameter $parameter -ignore_assertions {*}$sources

# Keep every register in its own polarity, so that the equivalence check can pair them
set_design_rules -same_polarity

# Name the reset, which every top and unit takes as rst_n
set_reset_inputs rst_n
set_thread_count $opt(-threads)

# Port delays of a unit count from the clock at its registers, which this tool times only on a
# virtual clock
set ports_on_virtual_clock 1
read_sdc $opt(-sdc)

# Build
puts "synth: building"
synthesize -stages [file join $out stages]

# Write the netlist
write_netlist [file join $out $top.v]
puts "synth: wrote [file join $out $top.v]"

# Print the reports between markers, which synth.sh splits into files
puts "==== area"
report_cell_usage -flat
report_memories
report_design_area

# Paths by the estimate of the layout first, then the netlist under ideal clocks, which has no
# buffers yet on nets that layout will buffer
puts "==== timing"
puts "worst setup slack under ideal clocks (ps): [format %.1f [worst_slack -max]]"
puts "total negative slack under ideal clocks (ps): [format %.1f [total_negative_slack -max]]"
puts ""
report_estimate -path_count $opt(-paths)
report_checks -path_count $opt(-paths) -format end
report_checks -path_count 10

# Paths inside a unit, which the port budgets would otherwise hide behind its input paths
puts ""
puts "Worst endpoints under ideal clocks from register to register:"
report_checks -from [all_registers] -to [all_registers] -path_count $opt(-paths) -format end

# Port paths, which the budgets between units decide
puts ""
puts "Worst endpoints under ideal clocks from the inputs:"
report_checks -from [all_inputs -no_clocks] -path_count 40 -format end
report_checks -from [all_inputs -no_clocks] -path_count 3
puts ""
puts "Worst outputs under ideal clocks:"
report_checks -to [all_outputs] -path_count 40 -format end
report_checks -to [all_outputs] -path_count 3

puts "==== end"
