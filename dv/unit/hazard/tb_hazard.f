rtl/common/lhn_pkg.sv
rtl/common/lhn_hazard_if.sv
rtl/hazard/lhn_hazard.sv
rtl/hazard/lhn_hazard_chk.sv
rtl/hazard/lhn_hazard_bind.sv
dv/unit/hazard/tb_hazard.sv
