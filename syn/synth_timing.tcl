source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# The reset tree is one unbuffered net before placement, so recovery and
# removal checks are left to the routed design and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set corner WC
set scene [sta::find_scene $corner]
set report_file $::env(REPORTS_DIR)/synth_timing_wc.rpt
set out [open $report_file w]

proc unit_of {name} {
  set path [split [string map {\\ ""} $name] /]
  if { [llength $path] < 2 } {
    # small units are flattened into the top with dotted names
    if { [regexp {^((g_\w+\[\d+\]\.)?u_\w+)\.} [lindex $path 0] -> unit] } {
      return $unit
    }
    return "(top)"
  }
  return [lindex $path 0]
}

proc unit_of_pin {name} {
  return [unit_of [join [lrange [split $name /] 0 end-1] /]]
}

proc ps {seconds} {
  return [sta::format_time $seconds 1]
}

puts $out "design $::env(DESIGN_NAME), build $::env(DESIGN_NICKNAME), corner $corner"
puts $out "netlist $::env(RESULTS_DIR)/1_synth.odb"
puts $out "constraints $::env(SDC_FILE)"
puts $out ""

# cell counts
set block [ord::get_db_block]
set cells 0
set macros {}
set latches 0
array set unit_cells {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { [$master isBlock] } {
    lappend macros [$master getName]
  }
  if { [string match "DHL*" [$master getName]] || [string match "DLL*" [$master getName]] } {
    incr latches
  }
  set unit [unit_of [$inst getName]]
  if { [info exists unit_cells($unit)] } {
    incr unit_cells($unit)
  } else {
    set unit_cells($unit) 1
  }
}
puts $out "cells $cells"
puts $out "macros [llength $macros]"
foreach name [lsort -unique $macros] {
  puts $out "  $name [llength [lsearch -all $macros $name]]"
}
puts $out "latches $latches"
puts $out ""

puts $out "units"
foreach unit [lsort -dictionary [array names unit_cells]] {
  puts $out [format "  %-28s %8d" $unit $unit_cells($unit)]
}
puts $out ""

# slack
puts $out "setup wns [ps [sta::worst_slack_scene $scene max]] ps"
puts $out "setup tns [ps [sta::total_negative_slack_scene_cmd $scene max]] ps"
puts $out "hold wns [ps [sta::worst_slack_scene $scene min]] ps"
puts $out ""

set paths [find_timing_paths -path_delay max -scenes $corner -sort_by_slack \
  -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
array set unit_fails {}
array set unit_worst {}
foreach path $paths {
  set slack [get_property $path slack]
  set unit [unit_of_pin [get_full_name [get_property $path endpoint]]]
  if { [info exists unit_fails($unit)] } {
    incr unit_fails($unit)
  } else {
    set unit_fails($unit) 1
    set unit_worst($unit) $slack
  }
}
puts $out "failing endpoints [llength $paths]"
foreach unit [lsort -dictionary [array names unit_fails]] {
  puts $out [format "  %-28s %8d %10.1f ps" $unit $unit_fails($unit) $unit_worst($unit)]
}
puts $out ""

puts $out "worst paths"
set worst [find_timing_paths -path_delay max -scenes $corner -sort_by_slack \
  -group_path_count 3 -endpoint_path_count 1]
foreach path [lrange $worst 0 2] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $out [format "  %10.1f ps  %-20s %s -> %s" [get_property $path slack] \
    [unit_of_pin $end] $start $end]
}
puts $out ""
close $out

report_checks -path_delay max -scenes $corner -group_path_count 3 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout capacitance slew} -digits 1 >> $report_file
set out [open $report_file a]
puts $out "\nsetup checks"
close $out
check_setup -verbose >> $report_file

set out [open $report_file a]
puts $out "end of report"
close $out
