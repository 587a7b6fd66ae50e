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
