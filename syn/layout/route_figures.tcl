# unrouted signal nets after detailed routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set figures [open $::env(REPORTS_DIR)/5_route_figures.txt w]
puts $figures "unrouted_nets $unrouted"
close $figures
