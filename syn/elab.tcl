set macros {}
foreach model [glob syn/models/*.sv] {
  lappend macros --blackboxed-module [file rootname [file tail $model]] $model
}

# READ AS SYNTHESIS SEES IT, WITH THE RAMS AS MACROS
# The front end options are those of the synthesis flow, which keeps the hierarchy.
set sizes [list -G FILTER_SETS=$::env(LHN_FILTER_SETS)]
foreach name {NUM_AGENTS NUM_TRACKERS} {
  if {[info exists ::env(LHN_$name)]} { lappend sizes -G $name=$::env(LHN_$name) }
}
yosys read_slang -D SYNTHESIS -D LHN_FAKERAM --keep-hierarchy --compat=vcs --ignore-assertions \
  {*}$macros -f rtl/lhn.f --top lhn_top {*}$sizes
yosys hierarchy -check -top lhn_top
yosys proc
yosys opt_clean

# LATCHES AND DRIVERS
# The drivers are checked on the hierarchy. A modport output that its module
# leaves undriven still drives the net outside, and flattening would merge it
# away.
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*}
yosys check -assert -noinit -nolatches

# LOOPS THROUGH THE HIERARCHY
yosys flatten
yosys scc -expect 0
yosys stat
