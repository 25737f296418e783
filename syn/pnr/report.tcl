source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NICKNAME)

proc fail {message} {
  puts "FAIL $::design: $message"
  exit 1
}

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $::env(RESULTS_DIR)/$name]} {
    fail "missing $name"
  }
}
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# WORST SLACK PER CORNER
set failed 0
foreach corner $::env(CORNERS) {
  set line "$design $corner"
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      fail "no $check path at $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    if {![string is double -strict $slack]} {
      fail "$check slack at $corner is not a number ($slack)"
    }
    append line [format " %s %.1f ps" $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
  puts $line
}

# UNROUTED NETS
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ROUTER DRC
# Each violation opens with its type, and the lines below it give sources,
# comment and box.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  fail "missing 5_route_drc.rpt"
}
set drc 0
set handle [open $drc_file]
while {[gets $handle text] >= 0} {
  if {[regexp {^violation type:} $text]} {
    incr drc
  } elseif {![regexp {^\s*(srcs:|comment:|bbox\s*=|$)} $text]} {
    fail "cannot parse DRC line: $text"
  }
}
close $handle

# CELLS, MACROS AND AREA
set cells 0
set macros 0
set area 0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER}
      || [string match ENDCAP* [$master getType]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "%s cells %d macros %d area %.1f um2 utilization %.1f %% unrouted %d drc %d" \
  $design $cells $macros $area [expr {100.0 * $area / $core_area}] $unrouted $drc]

if {$failed || $unrouted > 0 || $drc > 0} {
  fail "negative slack, unrouted net or DRC violation"
}
puts "PASS $design"
exit 0
