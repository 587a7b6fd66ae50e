# Layout sign-off figures

set signoff_dir $::env(REPORTS_DIR)
set summary [open $signoff_dir/signoff.rpt w]
puts "signoff: writing $signoff_dir/signoff.rpt"

# Take the worst slack of one corner and one check from a slack-only report
proc corner_worst_slack { corner delay path_file args } {
  set slack_file $path_file.slack
  report_checks -path_delay $delay -corner $corner {*}$args -format slack_only > $slack_file
  report_checks -path_delay $delay -corner $corner {*}$args -group_path_count 5 \
    -fields {slew cap fanout} -format full_clock_expanded > $path_file
  set worst ""
  set handle [open $slack_file]
  foreach line [split [read $handle] "\n"] {
    set words [regexp -inline -all {\S+} $line]
    if { [llength $words] == 2 && [string is double -strict [lindex $words 1]] } {
      set slack [lindex $words 1]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
  }
  close $handle
  file delete $slack_file
  if { $worst eq "" } {
    return "unknown"
  }
  return $worst
}

# Report setup and hold slack at every corner
foreach corner $::env(CORNERS) {
  set setup [corner_worst_slack $corner max $signoff_dir/signoff_${corner}_setup.rpt]
  set hold [corner_worst_slack $corner min $signoff_dir/signoff_${corner}_hold.rpt]
  puts $summary "setup_slack $corner $setup"
  puts $summary "hold_slack $corner $hold"
}

# Report the port paths of every corner apart, with the virtual clock's latency in full
foreach corner $::env(CORNERS) {
  foreach delay {max min} check {setup hold} {
    set from_inputs [corner_worst_slack $corner $delay \
      $signoff_dir/signoff_${corner}_${check}_inputs.rpt -from [all_inputs -no_clocks]]
    set to_outputs [corner_worst_slack $corner $delay \
      $signoff_dir/signoff_${corner}_${check}_outputs.rpt -to [all_outputs]]
    puts $summary "input_${check}_slack $corner $from_inputs"
    puts $summary "output_${check}_slack $corner $to_outputs"
  }
}

# Count cells, macros and their area
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { ![$master isFiller] && [$master getType] ne "CORE_WELLTAP" } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set um2 [expr { $dbu * $dbu }]
set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr { double([$core dx]) * [$core dy] / $um2 }]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "cell_area_um2 %.1f" [expr { $cell_area / $um2 }]]
puts $summary [format "macro_area_um2 %.1f" [expr { $macro_area / $um2 }]]
puts $summary [format "die_um %.2f %.2f" [expr { [$die dx] / $dbu }] [expr { [$die dy] / $dbu }]]
puts $summary [format "core_area_um2 %.1f" $core_area]
puts $summary [format "utilisation_percent %.1f" \
  [expr { 100.0 * ($cell_area + $macro_area) / $um2 / $core_area }]]

# Count signal nets with two or more pins and those that carry wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "routed_nets $routed_nets"
puts $summary "design_is_routed [design_is_routed]"

close $summary
