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

# multipliers per unit, counted as $mul cells of two signals in the elaborated
# design, whose module names carry the instance path
proc unit_of_module {name} {
  if { [regexp {\$mcd_top\.((g_\w+\[\d+\]\.)?u_\w+)} $name -> unit] } {
    return $unit
  }
  return "(top)"
}

array set unit_muls {}
set rtlil [open $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil r]
set module ""
set in_mul 0
while { [gets $rtlil line] >= 0 } {
  if { [regexp {^module \\?(\S+)} $line -> name] } {
    set module [unit_of_module $name]
  } elseif { [regexp {^\s*cell \$mul } $line] } {
    set in_mul 1
    set signals 0
  } elseif { $in_mul && [regexp {^\s*connect \\[AB] (.*)$} $line -> value] } {
    if { [string first "\\" $value] >= 0 } {
      incr signals
    }
  } elseif { $in_mul && [regexp {^\s*end} $line] } {
    set in_mul 0
    if { $signals == 2 } {
      if { [info exists unit_muls($module)] } {
        incr unit_muls($module)
      } else {
        set unit_muls($module) 1
      }
    }
  }
}
close $rtlil

# cells, flops and macros per unit
set block [ord::get_db_block]
set cells 0
set flops 0
set macros {}
set latches 0
array set unit_cells {}
array set unit_flops {}
array set unit_macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  incr cells
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_flops($unit) 0
    set unit_macros($unit) 0
  }
  incr unit_cells($unit)
  if { [$master isBlock] } {
    lappend macros [$master getName]
    incr unit_macros($unit)
  } elseif { [string match "DHL*" [$master getName]] || [string match "DLL*" [$master getName]] } {
    incr latches
  } elseif { [$master isSequential] } {
    incr flops
    incr unit_flops($unit)
  }
}
puts $out "cells $cells"
puts $out "flops $flops"
puts $out "macros [llength $macros]"
foreach name [lsort -unique $macros] {
  puts $out "  $name [llength [lsearch -all $macros $name]]"
}
puts $out "latches $latches"
puts $out ""

# worst path and failing endpoints per unit, by the unit of the endpoint
set paths [find_timing_paths -path_delay max -scenes $corner -sort_by_slack \
  -group_path_count 1000000 -endpoint_path_count 1]
array set unit_fails {}
array set unit_worst {}
array set unit_path {}
set failing 0
foreach path $paths {
  set slack [get_property $path slack]
  set unit [unit_of_pin [get_full_name [get_property $path endpoint]]]
  if { ![info exists unit_worst($unit)] } {
    set unit_worst($unit) $slack
    set unit_path($unit) "[get_full_name [get_property $path startpoint]] ->\
      [get_full_name [get_property $path endpoint]]"
    set unit_fails($unit) 0
  }
  if { $slack < 0 } {
    incr unit_fails($unit)
    incr failing
  }
}

puts $out "units"
puts $out [format "  %-24s %8s %7s %6s %5s %10s %7s" unit cells flops macros muls "wns ps" failing]
foreach unit [lsort -dictionary [array names unit_cells]] {
  set muls [expr { [info exists unit_muls($unit)] ? $unit_muls($unit) : 0 }]
  if { [info exists unit_worst($unit)] } {
    set wns [format "%10.1f" $unit_worst($unit)]
    set fails $unit_fails($unit)
  } else {
    set wns [format "%10s" "-"]
    set fails 0
  }
  puts $out [format "  %-24s %8d %7d %6d %5d %s %7d" $unit $unit_cells($unit) \
    $unit_flops($unit) $unit_macros($unit) $muls $wns $fails]
}
puts $out ""

# slack
puts $out "setup wns [ps [sta::worst_slack_scene $scene max]] ps"
puts $out "setup tns [ps [sta::total_negative_slack_scene_cmd $scene max]] ps"
puts $out "hold wns [ps [sta::worst_slack_scene $scene min]] ps"
puts $out ""
puts $out "failing endpoints $failing"
puts $out ""

puts $out "worst paths"
foreach unit [lsort -dictionary [array names unit_worst]] {
  puts $out [format "  %-24s %10.1f ps  %s" $unit $unit_worst($unit) $unit_path($unit)]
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
