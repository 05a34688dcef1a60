# Run by the flow after global placement and after its buffering step, with the placed design loaded.
proc unit_of {inst} {
  set parts [split $inst /]
  if {[llength $parts] > 1} { return [lindex $parts 0] }
  return top
}

if {[catch {
  set block [ord::get_db_block]
  set micron [$block getDbUnitsPerMicron]
  set lines {}
  set stage $::env(LHN_PLACE_STAGE)
  lappend lines "design $::env(DESIGN_NAME) $::env(FLOW_VARIANT)"
  lappend lines "stage $stage"

  # CELLS AND FLOORPLAN
  set cells 0
  set placed 0
  set macros 0
  set physical 0
  set cell_area 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {[$master getWidth] * [$master getHeight]}]
    if {[$master isBlock]} {
      incr macros
    } elseif {[$master getType] in {CORE_WELLTAP CORE_SPACER} || [$master isEndCap]} {
      incr physical
      continue
    } else {
      incr cells
      if {[$inst isPlaced]} { incr placed }
    }
    set cell_area [expr {$cell_area + $area}]
  }
  set die [$block getDieArea]
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy]}]
  lappend lines "cells $cells placed $placed"
  lappend lines "macros $macros"
  lappend lines "physical cells $physical"
  lappend lines [format "die %.1f x %.1f um" [expr {double([$die dx]) / $micron}] [expr {double([$die dy]) / $micron}]]
  lappend lines [format "utilization %.1f %%" [expr {100.0 * $cell_area / $core_area}]]

  # SETUP AT WC
  # The reset net gets its buffer tree after global placement, so its paths are
  # left for the routed unit runs, as in synthesis.
  set_false_path -from [get_ports rst_n]
  estimate_parasitics -placement
  lappend lines [format "corner WC setup %.1f" [worst_slack -corner WC -max]]

  set paths [find_timing_paths -corner WC -path_delay max -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} { error "no timed path" }
  set path [lindex $paths 0]
  lappend lines "path start [get_full_name [get_property $path startpoint]]"
  lappend lines "path end [get_full_name [get_property $path endpoint]]"

  # Each step into a cell input or an output port is wire, and each step to a
  # cell output is cell delay. The input delay and driving cell of a start port
  # are left out.
  set insts {}
  set units {}
  set wire 0.0
  set cell 0.0
  set external 0.0
  set previous ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    set arrival [get_property $point arrival]
    if {$previous eq ""} {
      set step $arrival
    } else {
      set step [expr {$arrival - $previous}]
    }
    set previous $arrival
    set unit port
    if {[llength [split $name /]] > 1} {
      set inst [join [lrange [split $name /] 0 end-1] /]
      if {[lsearch -exact $insts $inst] < 0} { lappend insts $inst }
      set unit [unit_of $inst]
      if {[get_property $pin direction] eq "output"} {
        set cell [expr {$cell + $step}]
      } else {
        set wire [expr {$wire + $step}]
      }
    } elseif {[get_property $pin direction] eq "input"} {
      set external [expr {$external + $step}]
    } else {
      set wire [expr {$wire + $step}]
    }
    if {[lindex $units end] ne $unit} { lappend units $unit }
  }
  lappend lines "path units [join $units { > }]"
  lappend lines "path cells [llength $insts]"
  lappend lines [format "path delay %.1f wire %.1f cell %.1f start %.1f ps" \
    [expr {$wire + $cell}] $wire $cell $external]

  set report [open $::env(REPORTS_DIR)/3_place_slice_$stage.rpt w]
  puts $report [join $lines \n]
  close $report

  # WORST PATHS
  set paths_file $::env(REPORTS_DIR)/3_place_slice_${stage}_paths.rpt
  file delete $paths_file
  report_checks -corner WC -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 > $paths_file
} message]} {
  puts stderr "place_report: $message"
}
