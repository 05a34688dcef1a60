yosys read_slang -f rtl/lhn.f --top lhn_top -G FILTER_SETS=$::env(LHN_FILTER_SETS)
yosys hierarchy -check -top lhn_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*}
yosys check -assert -noinit
