set macros {}
foreach model [glob syn/models/*.sv] {
  lappend macros --blackboxed-module [file rootname [file tail $model]] $model
}

# READ AS SYNTHESIS SEES IT, WITH THE RAMS AS MACROS
set sizes [list -G FILTER_SETS=$::env(LHN_FILTER_SETS)]
foreach name {NUM_AGENTS NUM_TRACKERS} {
  if {[info exists ::env(LHN_$name)]} { lappend sizes -G $name=$::env(LHN_$name) }
}
yosys read_slang -D LHN_FAKERAM {*}$macros -f rtl/lhn.f --top lhn_top {*}$sizes
yosys hierarchy -check -top lhn_top
yosys proc
yosys opt_clean

# LATCHES, DRIVERS AND LOOPS
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*}
yosys check -assert -noinit -nolatches
yosys scc -expect 0
yosys stat
