`verilator_config

// TESTBENCH AND CHECKERS
// The figures are for the RTL only. Cover statements and covergroups in these
// files keep their points, because coverage_off leaves user coverage alone.
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*_bind.sv"
coverage_off -file "*verilated_std.sv"

// RTL REGIONS
// The mask functions of the SECDED encoder and decoder only build localparams.
// They are evaluated during elaboration, so their points can never count.
coverage_off -file "*rtl/common/lhn_secded_enc.sv" -lines 13-24
coverage_off -file "*rtl/common/lhn_secded_dec.sv" -lines 16-35

// peek and poke of the RAM wrappers are the testbench's access to the arrays
// for error injection and the inclusion checker. They are not part of the
// hardware, and their $fatal guards fire only on a testbench mistake.
coverage_off -file "*rtl/common/lhn_ram_1p.sv" -lines 27-42
coverage_off -file "*rtl/common/lhn_ram_1r1w.sv" -lines 28-43
