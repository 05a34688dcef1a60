[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_fifo_fv lhn_fifo.sv lhn_fifo_fv.sv
prep -top lhn_fifo_fv

[files]
../../rtl/common/lhn_fifo.sv
lhn_fifo_fv.sv
