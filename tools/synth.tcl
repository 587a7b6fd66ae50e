# Synthesis script

# Take the settings of the make include
set out $env(SYNTH_OUT)
set_thread_count $env(SYNTH_THREADS)

# Read the libraries
# The first library sets the units, so the standard cells come before the macros. The
# macros are cells of their Liberty files, so their instances stay black boxes.
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(SYNTH_DONT_USE)

# Read the design from its file list
set rtl_files {}
set list_file [open $env(SYNTH_RTL_LIST)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend rtl_files $line
  }
}
close $list_file
read_rtl -top $env(SYNTH_TOP) -parameter NUM_LANES=$env(SYNTH_LANES) $rtl_files

# Keep each register's polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity

# Keep registers that equal others
# The RTL copies walk control per lane group and carries the slot bits in every lane. Joined,
# one register drives the tag selects of all 32 lanes, so every copy must stay.
set_keep_registers

# Aim at 85% of the clock period
# The clock stays as constrained. Built to the full period, the adders become ripple chains
# that meet the layout estimate only just and miss the clock in the reports of ideal clocks,
# which take longer wires and no repair, so the build keeps 15% of the period in hand.
set_layout_estimate -figures {aim 0.85}

# Read the constraints
read_sdc $env(SYNTH_SDC)

# Build the netlist
synthesize

# Write the netlist and reports
write_netlist $out/oph_top.v
report_results > $out/summary.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/paths_by_group.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_checks > $out/worst_path.rpt
report_check_types > $out/design_rules.rpt

# Add the worst endpoints of each group by ideal clocks
set inputs [all_inputs -no_clocks]
set registers [all_registers]
set outputs [all_outputs]
foreach {group from to} [list \
    "input to register" $inputs $registers \
    "register to register" $registers $registers \
    "register to output" $registers $outputs \
    "input to output" $inputs $outputs] {
  set report [open $out/paths_by_group.rpt a]
  puts $report "\nIdeal clocks, $group:"
  close $report
  report_checks -from $from -to $to -path_count 4 -format end >> $out/paths_by_group.rpt
}
