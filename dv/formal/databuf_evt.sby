[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_databuf_evt_fv lhn_pkg.sv lhn_fifo.sv lhn_rr_arb.sv lhn_databuf_evt.sv lhn_databuf_evt_fv.sv
prep -top lhn_databuf_evt_fv

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/common/lhn_fifo.sv
../../rtl/common/lhn_rr_arb.sv
../../rtl/databuf/lhn_databuf_evt.sv
lhn_databuf_evt_fv.sv
