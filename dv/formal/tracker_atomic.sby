[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top lhn_tracker_atomic_fv lhn_pkg.sv lhn_rr_arb.sv lhn_tracker_rsp.sv lhn_tracker_atomic.sv lhn_tracker_atomic_fv.sv
prep -top lhn_tracker_atomic_fv

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/common/lhn_rr_arb.sv
../../rtl/tracker/lhn_tracker_rsp.sv
../../rtl/tracker/lhn_tracker_atomic.sv
lhn_tracker_atomic_fv.sv
