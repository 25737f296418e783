# MACRO COLUMNS
# The register files have every pin on one long edge. They are stood in four
# columns, in two facing pairs with the logic between each pair, so that
# every pin edge faces a channel and the clock sinks stay close together. The
# default macro placer packed them with their pin edges against each other,
# which congested global routing. Two columns at the far edges of a tall die
# left hold short at the macros by more than the hold buffer limit could fix.
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]

set columns 4
set rows [expr {([llength $names] + $columns - 1) / $columns}]
set master [[$block findInst [lindex $names 0]] getMaster]
set width [expr {[$master getWidth] / $dbu}]
set pitch [expr {[$master getHeight] / $dbu + 2}]
set left [expr {[$core xMin] / $dbu}]
set span [expr {([$core xMax] - [$core xMin]) / $dbu / ($columns / 2)}]
set bottom [expr {([$core yMin] + [$core yMax]) / $dbu / 2 - $rows * $pitch / 2}]

set index 0
foreach name $names {
  set column [expr {$index / $rows}]
  set y [expr {$bottom + ($index % $rows) * $pitch}]
  set pair_left [expr {$left + ($column / 2) * $span}]
  if {$column % 2 == 0} {
    place_macro -macro_name $name -location [list [expr {$pair_left + 1}] $y] -orientation MY
  } else {
    place_macro -macro_name $name -location [list [expr {$pair_left + $span - $width - 1}] $y] \
      -orientation R0
  }
  incr index
}
