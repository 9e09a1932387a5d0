# gatesyn tools/synth.tcl key=value ...
# keys: top file_list sdc out_dir stages threads libs lefs macros dont_use parameters figures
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
foreach key {dont_use macros parameters} {
  if {![info exists option($key)]} {
    set option($key) ""
  }
}
if {![info exists option(figures)]} {
  set option(figures) {pin_trees 16}
}
file mkdir $option(out_dir)
set started [clock seconds]

proc out_file {name} {
  global option
  return [file join $option(out_dir) $name]
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# sources from the file list, paths relative to the list
proc list_sources {file_list} {
  set base [file dirname $file_list]
  set sources {}
  foreach line [split [read_text $file_list] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    lappend sources [file join $base $line]
  }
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

# Signals that reach many register or macro data pins get buffer trees here, as layout will give
# them, so that the reports time those trees instead of one gate driving every pin. The caller
# adds the figures of the whole block's die (tools.mk, SYNTH_FIGURES_block).
set_layout_estimate -figures $option(figures)
set parameter_options {}
foreach parameter $option(parameters) {
  lappend parameter_options -parameter $parameter
}
read_rtl -top $option(top) {*}$parameter_options {*}[list_sources $option(file_list)]
read_sdc $option(sdc)

synthesize -stages [out_file stages]
set synthesized [clock seconds]

write_netlist [out_file $option(top).v]
write_register_record -declared [out_file registers.txt]
report_results > [out_file results.txt]
report_cell_usage > [out_file cells.txt]
report_memories > [out_file memories.txt]
report_estimate > [out_file estimate.txt]
report_checks > [out_file worst_path.txt]

# stage sides: "-" for any cell, "ports", or patterns joined by commas
proc side_objects {side direction} {
  if {$side eq "-"} {
    return {}
  }
  if {$side eq "ports"} {
    return [expr {$direction eq "from" ? [all_inputs] : [all_outputs]}]
  }
  set objects {}
  foreach pattern [split $side ","] {
    lappend objects {*}[get_cells -hierarchical -quiet $pattern]
  }
  return $objects
}

# register names without the cell suffix of synthesis
proc short_name {name} {
  regsub {\$_[A-Za-z0-9_]+_/[A-Z]+$} $name "" name
  regsub {/CLK$} $name "" name
  return $name
}

# slack, start, end and depth of one path report
proc path_figures {text} {
  if {![regexp -line {^Endpoint (\S+), slack (-?[0-9.]+)} $text -> end slack]} {
    return {}
  }
  regexp -line {^Startpoint (\S+),} $text -> start
  set depth [regexp -all -line {^\s+[0-9.-]+\s+[0-9.-]+ .* -> } $text]
  if {[string first "/" $start] >= 0} {
    incr depth -1
  }
  return [list $slack [short_name $start] [short_name $end] $depth]
}

set stage_rows {}
set missing 0
set covered [dict create]
foreach line [split [read_text $option(stages)] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  lassign $line name from to
  set arguments {}
  set ends any
  set empty ""
  foreach direction {from to} side [list $from $to] {
    if {$side eq "-"} {
      continue
    }
    set objects [side_objects $side $direction]
    if {[llength $objects] == 0} {
      set empty $side
      break
    }
    lappend arguments -$direction $objects
    if {$direction eq "to"} {
      set ends [llength $objects]
      if {$side ne "ports"} {
        foreach object $objects {
          dict set covered [get_full_name $object] 1
        }
      }
    }
  }
  if {$empty ne ""} {
    lappend stage_rows [list $name "no cells match $empty"]
    incr missing
    continue
  }
  set report [out_file stage_$name.txt]
  report_checks {*}$arguments > $report
  set figures [path_figures [read_text $report]]
  if {[llength $figures] == 0} {
    lappend stage_rows [list $name "no timed path"]
  } else {
    lappend stage_rows [list $name {*}$figures $ends]
  }
}

# registers that no stage ends at, by family
set uncovered [dict create]
set uncovered_bits 0
foreach register [all_registers -cells] {
  set register_name [get_full_name $register]
  if {![dict exists $covered $register_name]} {
    regsub -all {\[[0-9]+\]} [short_name $register_name] {[*]} family
    dict incr uncovered $family
    incr uncovered_bits
  }
}

# figures for the summary
set fates [dict create removed 0 merged 0]
foreach line [split [read_text [out_file registers.txt]] "\n"] {
  set fields [split $line "\t"]
  if {[llength $fields] >= 2 && [dict exists $fates [lindex $fields 1]]} {
    dict incr fates [lindex $fields 1]
  }
}
set results [read_text [out_file results.txt]]
foreach key {cells registers area} {
  regexp -line "^$key (\\S+)" $results -> figure($key)
}
set worst [worst_slack -max]
set negative [total_negative_slack -max]
set macro_cells 0
set macro_area 0.0
foreach line [split [read_text [out_file cells.txt]] "\n"] {
  if {[regexp {^\s*([0-9]+)\s+([0-9.]+)\s+(\S+)\s*$} $line -> count area cell]
      && [lsearch -exact $option(macros) $cell] >= 0} {
    incr macro_cells $count
    set macro_area [expr {$macro_area + $area}]
  }
}
set estimates [regexp -all -inline -line {^Path from .*, slack -?[0-9.]+$} \
    [read_text [out_file estimate.txt]]]

set summary [open [out_file summary.txt] w]
puts $summary "design $option(top), constraints $option(sdc)"
puts $summary "libraries [join [lmap lib $option(libs) {file tail $lib}] {, }]"
puts $summary [format "cells %s, of them %s registers and %d macros" \
    $figure(cells) $figure(registers) $macro_cells]
puts $summary [format "area %.0f um2: macros %.0f, standard cells %.0f" \
    $figure(area) $macro_area [expr {$figure(area) - $macro_area}]]
puts $summary [format "worst slack %.3f ns, total negative slack %.1f ns" $worst $negative]
puts $summary "(ideal clocks, wires estimated by fan-out, before repair)"
puts $summary "layout estimate, latest path of each kind:"
foreach estimate $estimates {
  puts $summary "  $estimate"
}
puts $summary ""
puts $summary [format "%-13s %9s %6s  %s" stage "slack/ns" depth "start -> end (end cells of the stage)"]
foreach row $stage_rows {
  if {[llength $row] == 2} {
    puts $summary [format "%-13s %s" {*}$row]
  } else {
    lassign $row name slack start end depth ends
    puts $summary [format "%-13s %9.3f %6d  %s -> %s (%s)" $name $slack $depth $start $end $ends]
  }
}
puts $summary ""
puts $summary "register bits of the source without a cell of their own (registers.txt):"
foreach fate {removed merged} {
  puts $summary [format "  %s %d" $fate [dict get $fates $fate]]
}
puts $summary ""
puts $summary "registers that no stage ends at: $uncovered_bits"
foreach family [lrange [lsort [dict keys $uncovered]] 0 19] {
  puts $summary "  $family ([dict get $uncovered $family])"
}
set verdict [expr {$worst < 0 ? "not met" : "met"}]
puts $summary [format "timing %s; synthesis %d s, reports %d s" $verdict \
    [expr {$synthesized - $started}] [expr {[clock seconds] - $synthesized}]]
close $summary

if {$missing > 0} {
  error "synth.tcl: $missing stage patterns match no cells, see [out_file summary.txt]"
}
if {$worst < 0} {
  error "synth.tcl: timing not met, worst slack [format %.3f $worst] ns, see [out_file summary.txt]"
}
