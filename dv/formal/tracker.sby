[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lhn_tracker_fv lhn_pkg.sv lhn_tracker_pkg.sv lhn_buf_rd_if.sv lhn_buf_wr_if.sv lhn_csr_if.sv lhn_dataout_if.sv lhn_datin_if.sv lhn_dma_if.sv lhn_filter_if.sv lhn_hazard_if.sv lhn_ingress_if.sv lhn_maint_if.sv lhn_mem_if.sv lhn_snoop_if.sv lhn_walk_if.sv lhn_fifo.sv lhn_rr_arb.sv lhn_ram_1r1w.sv lhn_ram_1p.sv lhn_walk_select.sv lhn_tracker_binv.sv lhn_tracker_decide.sv lhn_tracker_dma.sv lhn_tracker_fields.sv lhn_tracker_jobs.sv lhn_tracker_merge.sv lhn_tracker_atomic.sv lhn_tracker_p5.sv lhn_tracker_cand.sv lhn_tracker_pipe.sv lhn_tracker_rsp.sv lhn_tracker_release.sv lhn_tracker_table.sv lhn_tracker_state.sv lhn_tracker_unknown.sv lhn_tracker_walk.sv lhn_tracker.sv lhn_tracker_fv.sv
prep -top lhn_tracker_fv
setundef -undriven -anyseq

[files]
../../rtl/common/lhn_pkg.sv
../../rtl/tracker/lhn_tracker_pkg.sv
../../rtl/common/lhn_buf_rd_if.sv
../../rtl/common/lhn_buf_wr_if.sv
../../rtl/common/lhn_csr_if.sv
../../rtl/common/lhn_dataout_if.sv
../../rtl/common/lhn_datin_if.sv
../../rtl/common/lhn_dma_if.sv
../../rtl/common/lhn_filter_if.sv
../../rtl/common/lhn_hazard_if.sv
../../rtl/common/lhn_ingress_if.sv
../../rtl/common/lhn_maint_if.sv
../../rtl/common/lhn_mem_if.sv
../../rtl/common/lhn_snoop_if.sv
../../rtl/common/lhn_walk_if.sv
../../rtl/common/lhn_fifo.sv
../../rtl/common/lhn_rr_arb.sv
../../rtl/common/lhn_ram_1r1w.sv
../../rtl/common/lhn_ram_1p.sv
../../rtl/maint/lhn_walk_select.sv
../../rtl/tracker/lhn_tracker_binv.sv
../../rtl/tracker/lhn_tracker_decide.sv
../../rtl/tracker/lhn_tracker_dma.sv
../../rtl/tracker/lhn_tracker_fields.sv
../../rtl/tracker/lhn_tracker_jobs.sv
../../rtl/tracker/lhn_tracker_merge.sv
../../rtl/tracker/lhn_tracker_atomic.sv
../../rtl/tracker/lhn_tracker_p5.sv
../../rtl/tracker/lhn_tracker_cand.sv
../../rtl/tracker/lhn_tracker_pipe.sv
../../rtl/tracker/lhn_tracker_rsp.sv
../../rtl/tracker/lhn_tracker_release.sv
../../rtl/tracker/lhn_tracker_table.sv
../../rtl/tracker/lhn_tracker_state.sv
../../rtl/tracker/lhn_tracker_unknown.sv
../../rtl/tracker/lhn_tracker_walk.sv
../../rtl/tracker/lhn_tracker.sv
lhn_tracker_fv.sv
