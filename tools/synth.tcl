# gatesyn tools/synth.tcl key=value ...
# keys: top file_list sdc out_dir stages threads libs lefs dont_use
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set option($key) $value
}
foreach key {top file_list sdc out_dir stages threads libs lefs} {
  if {![info exists option($key)]} {
    error "synth.tcl: missing $key="
  }
}
foreach key {dont_use} {
  if {![info exists option($key)]} {
    set option($key) ""
  }
}
file mkdir $option(out_dir)

# sources from the file list, paths relative to the list
proc list_sources {file_list} {
  set base [file dirname $file_list]
  set channel [open $file_list r]
  set sources {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend sources [file join $base $line]
  }
  close $channel
  return $sources
}

# libraries, standard cells first so that they set the units
foreach lib $option(libs) {
  read_liberty $lib
}
foreach lef $option(lefs) {
  read_lef $lef
}
if {$option(dont_use) ne ""} {
  set_dont_use $option(dont_use)
}
set_thread_count $option(threads)
set_design_rules -same_polarity
read_rtl -top $option(top) {*}[list_sources $option(file_list)]
read_sdc $option(sdc)

synthesize -stages [file join $option(out_dir) stages]

write_netlist [file join $option(out_dir) $option(top).v]
report_results > [file join $option(out_dir) results.txt]
report_cell_usage > [file join $option(out_dir) cells.txt]
report_memories > [file join $option(out_dir) memories.txt]
report_estimate > [file join $option(out_dir) estimate.txt]
report_checks > [file join $option(out_dir) worst_path.txt]

# worst path per stage
proc stage_objects {pattern direction} {
  if {$pattern eq "ports"} {
    return [expr {$direction eq "from" ? [all_inputs] : [all_outputs]}]
  }
  return [get_cells -hierarchical -quiet $pattern]
}

set summary [open [file join $option(out_dir) stages.txt] w]
set missing 0
set channel [open $option(stages) r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  lassign $line name direction pattern
  set objects [stage_objects $pattern $direction]
  if {[llength $objects] == 0} {
    puts $summary [format "%-16s no cells match %s" $name $pattern]
    incr missing
    continue
  }
  set report [file join $option(out_dir) stage_$name.txt]
  report_checks -$direction $objects > $report
  set text [read [set stage_channel [open $report r]]]
  close $stage_channel
  if {[regexp {(-?[0-9.]+)\s+slack} $text -> slack]} {
    puts $summary [format "%-16s slack %8s ns  (%d cells)" $name $slack [llength $objects]]
  } else {
    puts $summary [format "%-16s no timed path" $name]
  }
}
close $channel
close $summary
if {$missing > 0} {
  error "synth.tcl: $missing stage patterns match no cells, see [file join $option(out_dir) stages.txt]"
}
