`verilator_config

// TESTBENCH AND CHECKERS
// The figures are for the RTL only. Cover statements and covergroups in these
// files keep their points, because coverage_off leaves user coverage alone.
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*_bind.sv"
coverage_off -file "*verilated_std.sv"

// RTL REGIONS
