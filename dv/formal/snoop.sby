[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_snoop_fv lhn_pkg.sv lhn_snoop_if.sv lhn_datin_if.sv lhn_csr_if.sv lhn_fifo.sv lhn_rr_arb.sv lhn_ram_1r1w.sv lhn_snoop.sv lhn_snoop_fv.sv
prep -top lhn_snoop_fv

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/common/lhn_snoop_if.sv
../../rtl/common/lhn_datin_if.sv
../../rtl/common/lhn_csr_if.sv
../../rtl/common/lhn_fifo.sv
../../rtl/common/lhn_rr_arb.sv
../../rtl/common/lhn_ram_1r1w.sv
../../rtl/snoop/lhn_snoop.sv
lhn_snoop_fv.sv
