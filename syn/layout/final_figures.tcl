# worst slacks per corner, cells and area of the finished layout
set figures [open $::env(REPORTS_DIR)/6_figures.txt w]

foreach corner $::env(CORNERS) {
  puts $figures [format "setup_slack %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $figures [format "hold_slack %s %.3f" $corner [worst_slack -min -corner $corner]]
}

set cells 0
set area 0.0
set block [ord::get_db_block]
set units [[ord::get_db_tech] getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
}
puts $figures "cells $cells"
puts $figures [format "area_um2 %.0f" $area]
close $figures
