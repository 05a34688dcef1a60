[tasks]
n4
n5
n9

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang --top lhn_rr_arb_fv -G N=4 lhn_rr_arb.sv lhn_rr_arb_fv.sv
n5: read_slang --top lhn_rr_arb_fv -G N=5 lhn_rr_arb.sv lhn_rr_arb_fv.sv
n9: read_slang --top lhn_rr_arb_fv -G N=9 lhn_rr_arb.sv lhn_rr_arb_fv.sv
prep -top lhn_rr_arb_fv

[files]
../../rtl/common/lhn_rr_arb.sv
lhn_rr_arb_fv.sv
