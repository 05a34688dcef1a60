#!/usr/bin/env bash
# Usage: syn/synth.sh FILTER_SETS WORK_DIR [FLOW_VARIABLE=VALUE ...]
# NUM_AGENTS=n and NUM_TRACKERS=n among the flow variables set a reduced slice.
set -euo pipefail

sets=${1:-4096}
work=${2:-build/synth}
shift $(($# < 2 ? $# : 2))
root=$(cd "$(dirname "$0")/.." && pwd)

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

# Yosys abc can hang when TMPDIR is a long path.
export TMPDIR=/tmp

mkdir -p "$work"
cd "$work"

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$root/syn/config.mk" "FILTER_SETS=$sets")
if [[ -n "${NUM_CORES:-}" ]]; then
  flow+=("NUM_CORES=$NUM_CORES")
fi
flow+=("$@")
variant=$("${flow[@]}" --no-print-directory print-FLOW_VARIANT | sed -n 's/^FLOW_VARIANT: //p')
if [[ -z "$variant" ]]; then
  echo "synth.sh: flow variant unknown" >&2
  exit 1
fi

# SYNTHESIS
/usr/bin/time -f '%e %M' -o "synth_$variant.time" "${flow[@]}" synth
read -r seconds kbytes < "synth_$variant.time"

netlist=results/asap7/lhn_top/$variant/1_2_yosys.v
libs=$("${flow[@]}" --no-print-directory print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
if [[ ! -s "$netlist" || -z "$libs" ]]; then
  echo "synth.sh: netlist or library list missing" >&2
  exit 1
fi

# TIMING AT THE SLOW CORNER
cat > "sta_$variant.tcl" << EOF
proc unit_of {name} {
  set parts [split \$name /]
  if {[llength \$parts] > 1} { return [lindex \$parts 0] }
  return top
}

if {[catch {
  foreach lib {$libs} { read_liberty \$lib }
  read_verilog $netlist
  link_design lhn_top
  read_sdc $root/syn/constraints.sdc

  # The reset net has no buffer tree before placement, so its paths are left for the placed design.
  set_false_path -from [get_ports rst_n]

  # CELLS AND AREA
  set cells 0
  set area 0.0
  set macros 0
  array set unit_cells {}
  array set unit_flops {}
  array set unit_macros {}
  array set unit_area {}
  foreach inst [get_cells -hierarchical *] {
    if {[get_property \$inst is_hierarchical]} { continue }
    set lib_cell [get_property \$inst liberty_cell]
    set ref [get_property \$inst ref_name]
    set cell_area [get_property \$lib_cell area]
    set unit [unit_of [get_full_name \$inst]]
    if {![info exists unit_cells(\$unit)]} {
      set unit_cells(\$unit) 0
      set unit_flops(\$unit) 0
      set unit_macros(\$unit) 0
      set unit_area(\$unit) 0.0
    }
    incr cells
    incr unit_cells(\$unit)
    set area [expr {\$area + \$cell_area}]
    set unit_area(\$unit) [expr {\$unit_area(\$unit) + \$cell_area}]
    if {[string match DFF* \$ref]} { incr unit_flops(\$unit) }
    if {[string match fake* \$ref]} {
      incr macros
      incr unit_macros(\$unit)
      puts "macro: [get_full_name \$inst] (\$ref)"
    }
  }
  puts "flow variant $variant"
  puts "run time: $seconds s, peak memory: [expr {$kbytes / 1024}] MB"
  puts "cells: \$cells (macros: \$macros)"
  puts [format "area: %.1f um2" \$area]
  puts [format "  %-12s %8s %8s %6s %12s" unit cells flops macros "area um2"]
  foreach unit [lsort [array names unit_cells]] {
    puts [format "  %-12s %8d %8d %6d %12.1f" \$unit \$unit_cells(\$unit) \$unit_flops(\$unit) \$unit_macros(\$unit) \$unit_area(\$unit)]
  }

  # SETUP
  puts [format "worst setup slack: %.1f ps" [worst_slack -max]]
  puts "worst 10 paths:"
  foreach path [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack] {
    set start [get_full_name [get_property \$path startpoint]]
    set end [get_full_name [get_property \$path endpoint]]
    set slack [get_property \$path slack]
    set insts {}
    set units {}
    foreach point [get_property \$path points] {
      set pin [get_property \$point pin]
      set name [get_full_name \$pin]
      set unit port
      if {[llength [split \$name /]] > 1} {
        set inst [join [lrange [split \$name /] 0 end-1] /]
        if {[lsearch -exact \$insts \$inst] < 0} { lappend insts \$inst }
        set unit [unit_of \$inst]
      }
      if {[lindex \$units end] ne \$unit} { lappend units \$unit }
    }
    puts [format "  %8.1f  %s -> %s  (%d cells, %s)" \$slack \$start \$end [llength \$insts] [join \$units " > "]]
  }
  report_checks -path_delay max -group_path_count 3 -fields {fanout} -digits 1
} message]} {
  puts stderr "synth.sh: timing failed: \$message"
  exit 1
}
EOF
sta -no_splash -exit "sta_$variant.tcl" | tee "sta_$variant.txt"
for section in '^cells: ' '^area: ' '^worst setup slack: ' '^worst 10 paths:'; do
  grep -q "$section" "sta_$variant.txt" || { echo "synth.sh: report section missing: $section" >&2; exit 1; }
done
