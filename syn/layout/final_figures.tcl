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

# worst setup slack of each same-cycle crossing, from its input ports and to its output ports
set crossings {
  dres stat_dres eb_alloc eb_lookup eb_claim fill_ar eb_fwd eb_data eb_grant_ready umon_read_slot umon_read_index umon_read_data umon_bind_write
  ctl_lock ctl_maint wake stat_wake xmon_hit xmon_commit wdone eb_rsp queue_issue engine_q_issue req_valid
  bank_req_valid queue_valid queue_req engine_q_valid xmon_valid xmon_line xmon_c xmon_hold rsp_valid bank_rsp_valid port_rsp wbuf cfg_mask cfg_quota
  err evt_part_err
}
set crossing_file [open $::env(REPORTS_DIR)/6_crossings.txt w]
foreach crossing $crossings {
  set inputs {}
  set outputs {}
  foreach port [get_ports -quiet ${crossing}*] {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  foreach corner $::env(CORNERS) {
    foreach {side ports option} [list in $inputs -from out $outputs -to] {
      if {[llength $ports] == 0} {
        continue
      }
      set paths [find_timing_paths $option $ports -path_delay max -corner $corner]
      if {[llength $paths] == 0} {
        puts $crossing_file [format "%s %s %s unconstrained" $crossing $side $corner]
        continue
      }
      puts $crossing_file [format "%s %s %s %.3f" $crossing $side $corner \
        [get_property [lindex $paths 0] slack]]
    }
  }
}
close $crossing_file
