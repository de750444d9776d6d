source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/signoff.rpt
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME), build $::env(DESIGN_NICKNAME)"
puts $out "layout $::env(RESULTS_DIR)/6_final.odb"
puts $out "constraints $::env(SDC_FILE)"
puts $out ""

proc verdict {pass} {
  return [expr { $pass ? "pass" : "fail" }]
}

# cells without fill, tap and end caps
set block [ord::get_db_block]
set cells 0
foreach inst [$block getInsts] {
  if { ![regexp {SPACER|WELLTAP|ENDCAP} [[$inst getMaster] getType]] } {
    incr cells
  }
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# detailed router violations, one "violation type" entry each
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  error "$drc_file not found"
}
set drc [llength [regexp -all -inline -line {^\s*violation type} [read [open $drc_file r]]]]

puts $out "cells $cells"
puts $out "[verdict [expr { $unrouted == 0 }]] unrouted nets $unrouted"
puts $out "[verdict [expr { $drc == 0 }]] drc violations $drc"
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [sta::worst_slack_scene $scene max]
  set hold [sta::worst_slack_scene $scene min]
  puts $out "[verdict [expr { $setup >= 0 }]] $corner setup wns [sta::format_time $setup 1] ps"
  puts $out "[verdict [expr { $hold >= 0 }]] $corner hold wns [sta::format_time $hold 1] ps"
}
puts $out ""
close $out

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout capacitance slew} -digits 1 >> $report_file
  }
}

set out [open $report_file a]
puts $out "end of report"
close $out
