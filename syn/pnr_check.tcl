set corners {WC BC}
set clock_period 2777
set report $::env(BGM_PNR_REPORT)
set failures {}

proc fail { message } {
  global failures
  lappend failures $message
}

# LIBRARIES, LAYOUT AND PARASITICS
if { [info exists ::env(PLATFORM_TCL)] && [file exists $::env(PLATFORM_TCL)] } {
  source $::env(PLATFORM_TCL)
}
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"

# CELLS
set block [ord::get_db_block]
puts $out ""
puts $out "== CELLS"
puts $out "instances [llength [$block getInsts]]"

# ROUTING
# A net with fewer than two pins needs no wire.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out ""
puts $out "== ROUTING"
puts $out "unrouted nets $unrouted"
if { $unrouted != 0 } {
  fail "$unrouted unrouted nets"
}

set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  fail "router DRC report missing"
  set violations unknown
} else {
  set handle [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  if { $violations != 0 } {
    fail "$violations router DRC violations"
  }
}
puts $out "router DRC violations $violations"

# CLOCK AND PORT DELAYS
set period [get_property [get_clocks core_clock] period]
puts $out ""
puts $out "== CONSTRAINTS"
puts $out [format "clock period %.0f ps" $period]
if { abs($period - $clock_period) > 0.5 } {
  fail "clock period $period is not $clock_period"
}

# Every port but the clock needs its own -min and -max delay, read back from the constraints as
# the timer holds them.
set sdc_copy [file join $::env(OBJECTS_DIR) bgm_ports.sdc]
write_sdc $sdc_copy
set handle [open $sdc_copy r]
set delays [dict create]
foreach line [split [read $handle] "\n"] {
  if { ![regexp {^set_(input|output)_delay } $line] } {
    continue
  }
  if { ![regexp {get_ports \{([^\}]*)\}} $line match names]
    && ![regexp {get_ports ([^\s\{\}]+)\]} $line match names] } {
    continue
  }
  set kinds {}
  if { [string match "* -min*" $line] } { lappend kinds min }
  if { [string match "* -max*" $line] } { lappend kinds max }
  if { $kinds eq {} } { set kinds {min max} }
  foreach name $names {
    set name [string map {\\ ""} $name]
    foreach kind $kinds {
      dict set delays $name $kind 1
    }
  }
}
close $handle

set missing {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if { $name eq "i_clk" } {
    continue
  }
  foreach kind {min max} {
    if { ![dict exists $delays $name $kind] } {
      lappend missing "$name ($kind)"
    }
  }
}
puts $out "ports without separate min and max delay [llength $missing]"
foreach entry [lrange $missing 0 19] {
  puts $out "  $entry"
}
if { [llength $missing] != 0 } {
  fail "[llength $missing] port delays missing"
}

# TIMING
puts $out ""
puts $out "== TIMING"
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      fail "no $check path at $corner"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $out [format "%s %s %.1f ps" $check $corner $slack]
    if { $slack < 0 } {
      fail "negative $check slack at $corner"
    }
  }
}

# RESULT
puts $out ""
puts $out "== RESULT"
if { $failures eq {} } {
  puts $out "PASS"
} else {
  foreach message $failures {
    puts $out "FAIL $message"
  }
}
close $out

report_checks -path_delay max -scenes WC -group_path_count 5 -digits 1 \
  > $::env(REPORTS_DIR)/bgm_worst_setup.txt
report_checks -path_delay min -scenes BC -group_path_count 5 -digits 1 \
  > $::env(REPORTS_DIR)/bgm_worst_hold.txt
