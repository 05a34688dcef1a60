[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_hazard_fv lhn_pkg.sv lhn_hazard_if.sv lhn_hazard.sv lhn_hazard_fv.sv
prep -top lhn_hazard_fv

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/common/lhn_hazard_if.sv
../../rtl/hazard/lhn_hazard.sv
lhn_hazard_fv.sv
