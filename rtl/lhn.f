rtl/common/lhn_pkg.sv
rtl/tracker/lhn_tracker_pkg.sv
rtl/common/lhn_ingress_if.sv
rtl/common/lhn_hazard_if.sv
rtl/common/lhn_filter_if.sv
rtl/common/lhn_snoop_if.sv
rtl/common/lhn_mem_if.sv
rtl/common/lhn_dataout_if.sv
rtl/common/lhn_datin_if.sv
rtl/common/lhn_buf_wr_if.sv
rtl/common/lhn_buf_rd_if.sv
rtl/common/lhn_csr_if.sv
rtl/common/lhn_dma_if.sv
rtl/common/lhn_maint_if.sv
rtl/common/lhn_walk_if.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_rr_arb.sv
rtl/common/lhn_secded_enc.sv
rtl/common/lhn_secded_dec.sv
rtl/common/lhn_ram_1p.sv
rtl/common/lhn_ram_1r1w.sv
rtl/ingress/lhn_ingress_retry.sv
rtl/ingress/lhn_ingress_credit.sv
rtl/ingress/lhn_ingress_reject.sv
rtl/ingress/lhn_ingress_age.sv
rtl/ingress/lhn_ingress_slots.sv
rtl/ingress/lhn_ingress_admit.sv
rtl/ingress/lhn_ingress.sv
rtl/hazard/lhn_hazard.sv
rtl/filter/lhn_filter_lookup.sv
rtl/maint/lhn_walk_select.sv
rtl/filter/lhn_filter.sv
rtl/tracker/lhn_tracker_decide.sv
rtl/tracker/lhn_tracker_dma.sv
rtl/tracker/lhn_tracker_walk.sv
rtl/tracker/lhn_tracker_unknown.sv
rtl/tracker/lhn_tracker_merge.sv
rtl/tracker/lhn_tracker_atomic.sv
rtl/tracker/lhn_tracker_jobs.sv
rtl/tracker/lhn_tracker_p5.sv
rtl/tracker/lhn_tracker_cand.sv
rtl/tracker/lhn_tracker_pipe.sv
rtl/tracker/lhn_tracker_rsp.sv
rtl/tracker/lhn_tracker_binv.sv
rtl/tracker/lhn_tracker_fields.sv
rtl/tracker/lhn_tracker_release.sv
rtl/tracker/lhn_tracker_table.sv
rtl/tracker/lhn_tracker_state.sv
rtl/tracker/lhn_tracker.sv
rtl/snoop/lhn_snoop.sv
rtl/atomic/lhn_atomic.sv
rtl/databuf/lhn_databuf_enc.sv
rtl/databuf/lhn_databuf_dec.sv
rtl/databuf/lhn_databuf_atomic.sv
rtl/databuf/lhn_databuf_mem.sv
rtl/databuf/lhn_databuf_merge.sv
rtl/databuf/lhn_databuf_dma.sv
rtl/databuf/lhn_databuf_evt.sv
rtl/databuf/lhn_databuf_out.sv
rtl/databuf/lhn_databuf_arb.sv
rtl/databuf/lhn_databuf_din.sv
rtl/databuf/lhn_databuf_banks.sv
rtl/databuf/lhn_databuf_core.sv
rtl/databuf/lhn_databuf.sv
rtl/memport/lhn_memport.sv
rtl/regs/lhn_regs.sv
rtl/ioport/lhn_ioport_pkg.sv
rtl/ioport/lhn_ioport_order.sv
rtl/ioport/lhn_ioport_wr.sv
rtl/ioport/lhn_ioport_rd.sv
rtl/ioport/lhn_ioport.sv
rtl/maint/lhn_walker.sv
rtl/top/lhn_top.sv
