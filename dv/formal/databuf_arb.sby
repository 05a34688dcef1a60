[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_databuf_arb_fv lhn_rr_arb.sv lhn_databuf_arb.sv lhn_databuf_arb_fv.sv
prep -top lhn_databuf_arb_fv

[files]
../../rtl/common/lhn_rr_arb.sv
../../rtl/databuf/lhn_databuf_arb.sv
lhn_databuf_arb_fv.sv
