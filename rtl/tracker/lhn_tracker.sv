// Transaction tracker and protocol engine of the home-node slice.
module lhn_tracker
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned NUM_AGENTS   = 32,
    parameter int unsigned FILTER_SETS  = 4096
) (
    input logic clk,
    input logic rst_n,

    lhn_ingress_if.tracker p1,
    lhn_hazard_if.tracker  hzd,
    lhn_filter_if.tracker  flt,
    lhn_snoop_if.tracker   snp,
    lhn_mem_if.tracker     mem,
    lhn_dataout_if.tracker dout,
    lhn_datin_if.tracker   datin,
    lhn_csr_if.tracker     csr,
    lhn_dma_if.tracker     dma,
    lhn_walk_if.tracker    walk,

    // RSP IN (COMPACK), DAT IN AND RSP OUT
    input  logic           rsp_in_valid,
    input  lhn_rspi_flit_t rsp_in_flit,
    input  logic           dat_in_valid,
    input  lhn_dat_flit_t  dat_in_flit,
    output logic           rsp_out_valid,
    output lhn_rsp_flit_t  rsp_out_flit,
    input  logic           rsp_out_lcrd
);

  // PIPELINE TO ENTRIES
  logic                                                pend_take_valid;
  logic            [        TRK_W-1:0]                 pend_take_trk;
  logic                                                new_valid;
  logic            [        TRK_W-1:0]                 new_trk;
  lhn_trk_static_t                                     new_static;
  logic                                                binv_insert_valid;
  logic            [       RSVD_W-1:0]                 binv_insert_idx;
  logic                                                ins_event_valid;
  logic            [        TRK_W-1:0]                 ins_event_trk;
  lhn_action_t                                         act;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_busy;

  // ENTRIES TO PIPELINE
  logic            [ NUM_TRACKERS-1:0]                 alloc;
  logic            [ NUM_TRACKERS-1:0]                 pend;
  logic            [ NUM_TRACKERS-1:0]                 pend_correct;
  logic            [ NUM_TRACKERS-1:0]                 corr_drop;
  logic            [ NUM_TRACKERS-1:0]                 corr_shared;
  logic            [ NUM_TRACKERS-1:0]                 repick;
  logic            [ NUM_TRACKERS-1:0][   AGENT_W-1:0] snp_agent;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_alloc;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_inserted;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_installed;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_active;
  logic            [RSVD_TRACKERS-1:0][ SET_W_MAX-1:0] rsvd_set;
  logic            [RSVD_TRACKERS-1:0][     WAY_W-1:0] rsvd_way;
  logic            [RSVD_TRACKERS-1:0][    LINE_W-1:0] rsvd_new_line;
  lhn_fword_t      [RSVD_TRACKERS-1:0]                 rsvd_new_word;
  logic            [RSVD_TRACKERS-1:0]                 rsvd_walk;
  logic            [RSVD_TRACKERS-1:0][MAX_AGENTS-1:0] rsvd_mask;
  logic            [ NUM_TRACKERS-1:0]                 w_done;
  logic            [ NUM_TRACKERS-1:0]                 w_full;
  logic            [ NUM_TRACKERS-1:0]                 dma_held;
  logic                                                gen_free_any;
  logic                                                merge_room;

  // PIPELINE TAPS, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [        BANKS-1:0]                 blk_bank;
  logic                                                lk_expected;
  /* verilator lint_on UNUSEDSIGNAL */

  // COHERENCE PIPELINE
  lhn_tracker_pipe #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_AGENTS  (NUM_AGENTS),
      .FILTER_SETS (FILTER_SETS)
  ) u_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (csr.init_done),
      .mode             (csr.mode),
      .agent_unknown    (csr.agent_unknown),
      .ing_load_valid   (p1.cand_valid),
      .ing_load         (p1.cand),
      .ing_ready        (p1.cand_ready),
      .ing_take_valid   (p1.take_valid),
      .ing_take_agent   (p1.take_agent),
      .ing_take_resend  (p1.take_resend),
      .ing_take_set     (p1.take_set),
      .ing_back_valid   (p1.back_valid),
      .ing_back_agent   (p1.back_agent),
      .ing_back_resend  (p1.back_resend),
      .agent_removing   (csr.agent_removing),
      .blk_bank         (blk_bank),
      .blk_set_valid    (p1.blk_set_valid),
      .blk_set          (p1.blk_set),
      .walk_cand_valid  (walk.cand_valid),
      .walk_cand_set    (walk.cand_set),
      .walk_cand_from   (walk.cand_from),
      .walk_cand_mask   (walk.cand_mask),
      .walk_cand_window (walk.cand_window),
      .walk_cand_ready  (walk.cand_ready),
      .walk_res_valid   (walk.res_valid),
      .walk_res_found   (walk.res_found),
      .walk_res_alloc   (walk.res_alloc),
      .walk_res_way     (walk.res_way),
      .walk_res_entry   (walk.res_entry),
      .dma_cand_valid   (dma.cand_valid),
      .dma_write        (dma.cand_write),
      .dma_line         (dma.cand_line),
      .dma_set          (dma.cand_set),
      .dma_cand_ready   (dma.cand_ready),
      .dma_admit        (p1.dma_admit),
      .dma_wait         (p1.dma_wait),
      .dma_alloc_valid  (dma.alloc_valid),
      .dma_alloc_trk    (dma.alloc_trk),
      .ins_valid        (hzd.ins_valid),
      .ins_trk          (hzd.ins_trk),
      .ins_line         (hzd.ins_line),
      .ins_behind_active(hzd.ins_behind_active),
      .ins_rsp_valid    (hzd.ins_rsp_valid),
      .ins_rsp_trk      (hzd.ins_rsp_trk),
      .ins_rsp_active   (hzd.ins_rsp_active),
      .rd_valid         (flt.rd_valid),
      .rd_set           (flt.rd_set),
      .rd_line          (flt.rd_line),
      .rd_agent         (flt.rd_agent),
      .rd_trk           (flt.rd_trk),
      .lk_valid         (flt.lk_valid),
      .lk_hit           (flt.lk_hit),
      .lk_hit_way       (flt.lk_hit_way),
      .lk_hit_word      (flt.lk_hit_word),
      .lk_free_valid    (flt.lk_free_valid),
      .lk_free_way      (flt.lk_free_way),
      .lk_victim_valid  (flt.lk_victim_valid),
      .lk_victim_way    (flt.lk_victim_way),
      .lk_victim_word   (flt.lk_victim_word),
      .lk_victim_line   (flt.lk_victim_line),
      .lk_corrected     (flt.lk_corrected),
      .lk_ue_tag        (flt.lk_ue_tag),
      .lk_ue_state      (flt.lk_ue_state),
      .wk_mask          (flt.wk_mask),
      .wk_from          (flt.wk_from),
      .wk_row_way       (flt.wk_row_way),
      .lk_walk_valid    (flt.lk_walk_valid),
      .lk_walk_way      (flt.lk_walk_way),
      .lk_walk_line     (flt.lk_walk_line),
      .lk_walk_word     (flt.lk_walk_word),
      .lk_walk_lost     (flt.lk_walk_lost),
      .lk_win_entry     (flt.lk_win_entry),
      .lk_unknown       (flt.lk_unknown),
      .alloc            (alloc),
      .pend             (pend),
      .pend_correct     (pend_correct),
      .corr_drop        (corr_drop),
      .corr_shared      (corr_shared),
      .repick           (repick),
      .snp_agent        (snp_agent),
      .rsvd_alloc       (rsvd_alloc),
      .rsvd_inserted    (rsvd_inserted),
      .rsvd_installed   (rsvd_installed),
      .rsvd_active      (rsvd_active),
      .rsvd_set         (rsvd_set),
      .rsvd_way         (rsvd_way),
      .rsvd_new_line    (rsvd_new_line),
      .rsvd_new_word    (rsvd_new_word),
      .rsvd_walk        (rsvd_walk),
      .rsvd_mask        (rsvd_mask),
      .w_done           (w_done),
      .w_full           (w_full),
      .dma_held         (dma_held),
      .evt_valid        (dout.evt_valid),
      .evt_kind         (dout.evt_kind),
      .evt_trk          (dout.evt_trk),
      .evt_full         (dout.evt_full),
      .gen_free_any     (gen_free_any),
      .merge_room       (merge_room),
      .pend_take_valid  (pend_take_valid),
      .pend_take_trk    (pend_take_trk),
      .new_valid        (new_valid),
      .new_trk          (new_trk),
      .new_static       (new_static),
      .binv_insert_valid(binv_insert_valid),
      .binv_insert_idx  (binv_insert_idx),
      .ins_event_valid  (ins_event_valid),
      .ins_event_trk    (ins_event_trk),
      .act              (act),
      .rsvd_busy        (rsvd_busy),
      .lk_expected      (lk_expected),
      .flt_wr_valid     (flt.wr_valid),
      .flt_wr_a_valid   (flt.wr_a_valid),
      .flt_wr_b_valid   (flt.wr_b_valid),
      .snp_job_valid    (snp.job_valid),
      .at_valid         (dout.at_valid),
      .new_dma_write    (dout.al_dma_write)
  );

  // ENTRIES, CREDITS, JOBS AND RSP OUT
  lhn_tracker_state #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .pend_take_valid  (pend_take_valid),
      .pend_take_trk    (pend_take_trk),
      .new_valid        (new_valid),
      .new_trk          (new_trk),
      .new_static       (new_static),
      .binv_insert_valid(binv_insert_valid),
      .binv_insert_idx  (binv_insert_idx),
      .ins_event_valid  (ins_event_valid),
      .ins_event_trk    (ins_event_trk),
      .ins_event_active (hzd.ins_rsp_active),
      .ins_event_pred   (hzd.ins_rsp_pred),
      .act              (act),
      .rsvd_busy        (rsvd_busy),
      .alloc            (alloc),
      .pend             (pend),
      .pend_correct     (pend_correct),
      .corr_drop        (corr_drop),
      .corr_shared      (corr_shared),
      .repick           (repick),
      .snp_agent        (snp_agent),
      .rsvd_alloc       (rsvd_alloc),
      .rsvd_inserted    (rsvd_inserted),
      .rsvd_installed   (rsvd_installed),
      .rsvd_active      (rsvd_active),
      .rsvd_set         (rsvd_set),
      .rsvd_way         (rsvd_way),
      .rsvd_new_line    (rsvd_new_line),
      .rsvd_new_word    (rsvd_new_word),
      .rsvd_walk        (rsvd_walk),
      .rsvd_mask        (rsvd_mask),
      .w_done           (w_done),
      .w_full           (w_full),
      .dma_held         (dma_held),
      .gen_free_any     (gen_free_any),
      .merge_room       (merge_room),
      .wake_valid       (hzd.wake_valid),
      .wake_trk         (hzd.wake_trk),
      .rel_valid        (hzd.rel_valid),
      .rel_trk          (hzd.rel_trk),
      .unl_valid        (hzd.unl_valid),
      .unl_trk          (hzd.unl_trk),
      .done_valid       (snp.done_valid),
      .done_trk         (snp.done_trk),
      .done_keep        (snp.done_keep),
      .done_owner_valid (snp.done_owner_valid),
      .done_owner       (snp.done_owner),
      .done_data        (snp.done_data),
      .done_dirty       (snp.done_dirty),
      .done_fwd_dirty   (snp.done_fwd_dirty),
      .done_fwded       (snp.done_fwded),
      .evt_valid        (dout.evt_valid),
      .evt_trk          (dout.evt_trk),
      .evt_kind         (dout.evt_kind),
      .evt_cancel       (dout.evt_cancel),
      .evt_full         (dout.evt_full),
      .evt_poison       (dout.evt_poison),
      .rsp_in_valid     (rsp_in_valid),
      .rsp_in_flit      (rsp_in_flit),
      .dat_in_valid     (dat_in_valid),
      .dat_in_flit      (dat_in_flit),
      .wd_expected      (datin.wd_expected),
      .wd_operand       (datin.wd_operand),
      .mem_rd_valid     (mem.rd_valid),
      .mem_rd_ready     (mem.rd_ready),
      .mem_rd_trk       (mem.rd_trk),
      .mem_rd_line      (mem.rd_line),
      .mem_wr_valid     (mem.wr_valid),
      .mem_wr_ready     (mem.wr_ready),
      .mem_wr_trk       (mem.wr_trk),
      .mem_wr_line      (mem.wr_line),
      .mem_wr_strb      (mem.wr_strb),
      .wr_done_valid    (mem.wr_done_valid),
      .wr_done_trk      (mem.wr_done_trk),
      .wr_done_err      (mem.wr_done_err),
      .cd_valid         (dout.cd_valid),
      .cd_ready         (dout.cd_ready),
      .cd_trk           (dout.cd_trk),
      .cd_agent         (dout.cd_agent),
      .cd_txn           (dout.cd_txn),
      .cd_state         (dout.cd_state),
      .at_done_valid    (dout.at_done_valid),
      .at_done_trk      (dout.at_done_trk),
      .at_take_valid    (dout.at_take_valid),
      .at_take_trk      (dout.at_take_trk),
      .wr_ready_valid   (dma.wr_ready_valid),
      .wr_ready_trk     (dma.wr_ready_trk),
      .wr_ready_err     (dma.wr_ready_err),
      .wr_release_valid (dma.wr_release_valid),
      .wr_release_trk   (dma.wr_release_trk),
      .rd_ready_valid   (dma.rd_ready_valid),
      .rd_ready_trk     (dma.rd_ready_trk),
      .rd_done_valid    (dma.rd_done_valid),
      .rd_done_trk      (dma.rd_done_trk),
      .dma_cand_bank    (dma.cand_bank),
      .free_count       (p1.free_count),
      .msg_valid        (p1.msg_valid),
      .msg              (p1.msg),
      .msg_take         (p1.msg_take),
      .walk_rsvd_free   (walk.rsvd_free),
      .agent_trk_busy   (csr.agent_trk_busy),
      .trk_busy         (csr.trk_busy),
      .err_ack          (csr.err_tracker_ack),
      .err_data         (csr.err_tracker_data),
      .err_done         (csr.err_tracker_done),
      .rsp_out_valid    (rsp_out_valid),
      .rsp_out_flit     (rsp_out_flit),
      .rsp_out_lcrd     (rsp_out_lcrd)
  );

  // DMA ALLOCATIONS AND RESERVED TRACKERS
  assign p1.dma_took        = dma.alloc_valid;
  assign walk.rsvd_alloc    = rsvd_alloc;

  // P6 FILTER WRITE
  assign flt.wr_set         = act.set;
  assign flt.wr_a_way       = act.wr_a_way;
  assign flt.wr_a_line      = act.wr_a_line;
  assign flt.wr_a_word      = act.wr_a_word;
  assign flt.wr_b_way       = act.wr_b_way;
  assign flt.wr_b_word      = act.wr_b_word;

  // P6 SNOOP JOB
  assign snp.job_trk        = act.trk;
  assign snp.job_op         = act.snp_op;
  assign snp.job_targets    = act.snp_targets;
  assign snp.job_line       = act.line;
  assign snp.job_keep_dirty = act.snp_keep_dirty;
  assign snp.job_fwd_agent  = act.fwd_agent;
  assign snp.job_fwd_txn    = act.fwd_txn;

  // BUFFER LINE ALLOCATION
  assign dout.al_valid      = new_valid;
  assign dout.al_trk        = new_trk;

  // ATOMIC JOB
  assign dout.at_trk        = act.trk;
  assign dout.at_op         = act.atomic_req.op;
  assign dout.at_size       = act.atomic_req.size;
  assign dout.at_offset     = act.atomic_req.offset;

endmodule
