set corners {WC BC}
set report $::env(BGM_STA_REPORT)
set detail $::env(BGM_STA_DETAIL)
set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set path_count 10
set unit_path_limit 20000

# LIBRARIES AND NETLIST
# The ORFS run target exports the platform's library and LEF lists.
if { [info exists ::env(PLATFORM_TCL)] && [file exists $::env(PLATFORM_TCL)] } {
  source $::env(PLATFORM_TCL)
}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $netlist
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The reset tree is built during floorplan and placement, so before placement i_rst_n drives every
# register unbuffered. Its paths are left out here and are timed in the layout run.
set_false_path -from [get_ports i_rst_n]

# HELPERS
proc pin_name { pin } {
  return [get_full_name $pin]
}

# Hierarchy prefix made of instance names (u_*), at most two levels deep
proc unit_of { name } {
  set parts [split [string map {\\ ""} $name] "/."]
  set unit {}
  foreach part $parts {
    if { ![string match u_* $part] || [llength $unit] == 2 } {
      break
    }
    lappend unit $part
  }
  if { $unit eq {} } {
    return "(top)"
  }
  return [join $unit /]
}

proc worst_path { corner delay } {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at corner $corner"
  }
  return [lindex $paths 0]
}

set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "netlist $netlist"
puts $out [format "clock period %.0f ps" [get_property [get_clocks core_clock] period]]
puts $out "resets excluded (unbuffered before placement)"

# CELLS
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  incr cells
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
puts $out ""
puts $out "== CELLS"
puts $out "cells $cells"
puts $out "macros $macros"

# CELLS BY UNIT
# Rows are instances of bgm_top, each followed by its own sub-units, for choosing what to shrink.
set dbu [$block getDbUnitsPerMicron]
set tally [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  set flop [regexp {^(DFF|SDF|ASYNC_DFF|DHL|DLL)} [$master getName]]
  set path [unit_of [$inst getName]]
  set names [list [lindex [split $path /] 0]]
  if { [llength [split $path /]] == 2 } {
    lappend names $path
  }
  foreach name $names {
    if { ![dict exists $tally $name] } {
      dict set tally $name {0 0 0 0.0}
    }
    lassign [dict get $tally $name] count flops blocks total
    dict set tally $name [list [expr { $count + 1 }] [expr { $flops + $flop }] \
      [expr { $blocks + [$master isBlock] }] [expr { $total + $area }]]
  }
}
puts $out ""
puts $out "== UNIT CELLS"
puts $out [format "%-30s %8s %7s %6s %10s %6s" instance cells flops macros "area um2" "%"]
set counted 0
foreach name [lsort [dict keys $tally]] {
  if { [string first / $name] >= 0 } {
    continue
  }
  lassign [dict get $tally $name] count flops blocks total
  incr counted $count
  puts $out [format "%-30s %8d %7d %6d %10.0f %6.1f" $name $count $flops $blocks $total \
    [expr { 100.0 * $count / $cells }]]
  foreach sub [lsort [dict keys $tally $name/*]] {
    lassign [dict get $tally $sub] count flops blocks total
    puts $out [format "  %-28s %8d %7d %6d %10.0f %6.1f" [lindex [split $sub /] 1] $count $flops \
      $blocks $total [expr { 100.0 * $count / $cells }]]
  }
}
puts $out "counted $counted of $cells"

# SETUP AND HOLD
puts $out ""
puts $out "== SETUP"
foreach corner $corners {
  set path [worst_path $corner max]
  puts $out [format "setup %s %.1f ps" $corner [get_property $path slack]]
}
puts $out ""
puts $out "== HOLD"
foreach corner $corners {
  set path [worst_path $corner min]
  puts $out [format "hold %s %.1f ps" $corner [get_property $path slack]]
}

# WORST PATHS
set paths [find_timing_paths -path_delay max -scenes WC -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
puts $out ""
puts $out "== WORST PATHS WC"
set rank 0
foreach path $paths {
  incr rank
  puts $out [format "%2d %8.1f ps  %s -> %s" $rank [get_property $path slack] \
    [pin_name [get_property $path startpoint]] [pin_name [get_property $path endpoint]]]
}

# FAILING ENDPOINTS BY UNIT
set failing [find_timing_paths -path_delay max -scenes WC -group_path_count $unit_path_limit \
  -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
set units [dict create]
foreach path $failing {
  set unit [unit_of [pin_name [get_property $path endpoint]]]
  set slack [get_property $path slack]
  if { [dict exists $units $unit] } {
    lassign [dict get $units $unit] count worst
    dict set units $unit [list [expr { $count + 1 }] [expr { min($worst, $slack) }]]
  } else {
    dict set units $unit [list 1 $slack]
  }
}
puts $out ""
puts $out "== FAILING ENDPOINTS WC"
if { [llength $failing] >= $unit_path_limit } {
  puts $out "endpoints $unit_path_limit or more"
} else {
  puts $out "endpoints [llength $failing]"
}
dict for {unit entry} $units {
  lassign $entry count worst
  puts $out [format "%-28s %6d %8.1f ps" $unit $count $worst]
}

# RESULT
set wc_setup [get_property [worst_path WC max] slack]
puts $out ""
puts $out "== RESULT"
if { $wc_setup < 0 } {
  puts $out "FAIL negative setup slack at WC"
} else {
  puts $out "PASS"
}
close $out

# Full paths for tracing back to the RTL
report_checks -path_delay max -scenes WC -group_path_count 50 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 -sort_by_slack > $detail
report_checks -path_delay min -scenes BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $detail
