// Tracker entries with their credits, memory and CompData jobs, and RSP out.
module lhn_tracker_state
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // PIPELINE EVENTS
    input logic                                pend_take_valid,
    input logic            [        TRK_W-1:0] pend_take_trk,
    input logic                                new_valid,
    input logic            [        TRK_W-1:0] new_trk,
    input lhn_trk_static_t                     new_static,
    input logic                                binv_insert_valid,
    input logic            [       RSVD_W-1:0] binv_insert_idx,
    input logic                                ins_event_valid,
    input logic            [        TRK_W-1:0] ins_event_trk,
    input logic                                ins_event_active,
    input logic            [        TRK_W-1:0] ins_event_pred,
    input lhn_action_t                         act,
    input logic            [RSVD_TRACKERS-1:0] rsvd_busy,

    // STATE FOR THE PIPELINE
    output logic       [ NUM_TRACKERS-1:0]                 alloc,
    output logic       [ NUM_TRACKERS-1:0]                 pend,
    output logic       [ NUM_TRACKERS-1:0]                 pend_correct,
    output logic       [ NUM_TRACKERS-1:0]                 corr_drop,
    output logic       [ NUM_TRACKERS-1:0]                 corr_shared,
    output logic       [ NUM_TRACKERS-1:0]                 repick,
    output logic       [ NUM_TRACKERS-1:0][   AGENT_W-1:0] snp_agent,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_alloc,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_inserted,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_installed,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_active,
    output logic       [RSVD_TRACKERS-1:0][ SET_W_MAX-1:0] rsvd_set,
    output logic       [RSVD_TRACKERS-1:0][     WAY_W-1:0] rsvd_way,
    output logic       [RSVD_TRACKERS-1:0][    LINE_W-1:0] rsvd_new_line,
    output lhn_fword_t [RSVD_TRACKERS-1:0]                 rsvd_new_word,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_walk,
    output logic       [RSVD_TRACKERS-1:0][MAX_AGENTS-1:0] rsvd_mask,
    output logic       [ NUM_TRACKERS-1:0]                 w_done,
    output logic       [ NUM_TRACKERS-1:0]                 w_full,
    output logic       [ NUM_TRACKERS-1:0]                 dma_held,
    output logic                                           gen_free_any,
    output logic                                           merge_room,

    // HAZARD
    input  logic             wake_valid,
    input  logic [TRK_W-1:0] wake_trk,
    output logic             rel_valid,
    output logic [TRK_W-1:0] rel_trk,
    output logic             unl_valid,
    output logic [TRK_W-1:0] unl_trk,

    // SNOOP ANSWERS
    input logic                  done_valid,
    input logic [     TRK_W-1:0] done_trk,
    input logic [MAX_AGENTS-1:0] done_keep,
    input logic                  done_owner_valid,
    input logic [   AGENT_W-1:0] done_owner,
    input logic                  done_data,
    input logic                  done_dirty,
    input logic                  done_fwd_dirty,
    input logic                  done_fwded,

    // BUFFER EVENTS AND COMPACK
    input logic                       evt_valid,
    input logic           [TRK_W-1:0] evt_trk,
    input lhn_buf_evt_e               evt_kind,
    input logic                       evt_cancel,
    input logic                       evt_full,
    input logic                       evt_poison,
    input logic                       rsp_in_valid,
    input lhn_rspi_flit_t             rsp_in_flit,

    // DAT IN AND THE VERDICT ON WRITEDATA
    input  logic          dat_in_valid,
    input  lhn_dat_flit_t dat_in_flit,
    output logic          wd_expected,
    output logic          wd_operand,

    // MEMORY JOBS
    output logic                    mem_rd_valid,
    input  logic                    mem_rd_ready,
    output logic [       TRK_W-1:0] mem_rd_trk,
    output logic [      LINE_W-1:0] mem_rd_line,
    output logic                    mem_wr_valid,
    input  logic                    mem_wr_ready,
    output logic [       TRK_W-1:0] mem_wr_trk,
    output logic [      LINE_W-1:0] mem_wr_line,
    output logic [2*FLIT_BYTES-1:0] mem_wr_strb,
    input  logic                    wr_done_valid,
    input  logic [       TRK_W-1:0] wr_done_trk,
    input  logic                    wr_done_err,

    // COMPDATA JOB AND ATOMICS
    output logic                     cd_valid,
    input  logic                     cd_ready,
    output logic       [  TRK_W-1:0] cd_trk,
    output logic       [AGENT_W-1:0] cd_agent,
    output logic       [  TXN_W-1:0] cd_txn,
    output lhn_state_e               cd_state,
    input  logic                     at_done_valid,
    input  logic       [  TRK_W-1:0] at_done_trk,
    input  logic                     at_take_valid,
    input  logic       [  TRK_W-1:0] at_take_trk,

    // I/O PORT
    output logic              wr_ready_valid,
    output logic [ TRK_W-1:0] wr_ready_trk,
    output logic              wr_ready_err,
    input  logic              wr_release_valid,
    input  logic [ TRK_W-1:0] wr_release_trk,
    output logic              rd_ready_valid,
    output logic [ TRK_W-1:0] rd_ready_trk,
    input  logic              rd_done_valid,
    input  logic [ TRK_W-1:0] rd_done_trk,
    input  logic [BANK_W-1:0] dma_cand_bank,

    // INGRESS, WALKER AND REGISTERS
    output logic          [        TRK_W-1:0] free_count,
    input  logic                              msg_valid,
    input  lhn_rsp_flit_t                     msg,
    output logic                              msg_take,
    output logic          [RSVD_TRACKERS-1:0] walk_rsvd_free,
    output logic          [   MAX_AGENTS-1:0] agent_trk_busy,
    output logic          [          TRK_W:0] trk_busy,
    output lhn_err_evt_t                      err_ack,
    output lhn_err_evt_t                      err_data,
    output lhn_err_evt_t                      err_done,

    // RSP OUT
    output logic          rsp_out_valid,
    output lhn_rsp_flit_t rsp_out_flit,
    input  logic          rsp_out_lcrd
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;
  localparam int unsigned MERGE_W = $clog2(DMA_MERGE_LINES + 1);
  localparam int unsigned ATOMIC_W = $clog2(ATOMIC_CREDITS + 1);

  // TABLE STATE
  logic        [ GEN_TRACKERS-1:0]              gen_freeing;
  logic        [ GEN_TRACKERS-1:0]              gen_rd_freeable;
  logic        [RSVD_TRACKERS-1:0]              rsvd_free;
  logic        [RSVD_TRACKERS-1:0][ LINE_W-1:0] rsvd_line;
  logic        [ NUM_TRACKERS-1:0]              mrd_go;
  logic        [ NUM_TRACKERS-1:0]              mwr_go;
  logic        [ NUM_TRACKERS-1:0]              cd_go;
  logic        [ NUM_TRACKERS-1:0]              rsp_go;
  logic        [ NUM_TRACKERS-1:0]              atomic;
  logic        [ NUM_TRACKERS-1:0][AGENT_W-1:0] agent;
  logic        [ NUM_TRACKERS-1:0][  TXN_W-1:0] txn;
  lhn_state_e  [ NUM_TRACKERS-1:0]              cd_state_v;
  lhn_rsp_op_e [ NUM_TRACKERS-1:0]              rsp_op;
  lhn_state_e  [ NUM_TRACKERS-1:0]              rsp_state;
  logic        [ NUM_TRACKERS-1:0]              w_snp;
  logic        [ NUM_TRACKERS-1:0]              sdata_got;

  // JOB GRANTS
  logic                                         mem_grant_valid;
  logic        [        TRK_W-1:0]              mem_grant_trk;
  logic                                         mem_grant_write;
  logic                                         cd_grant_valid;
  logic        [        TRK_W-1:0]              cd_grant_trk;
  logic                                         rsp_grant_valid;
  logic        [        TRK_W-1:0]              rsp_grant_trk;

  // CREDITS
  logic                                         merge_wake_valid;
  logic        [        TRK_W-1:0]              merge_wake_trk;
  logic        [ NUM_TRACKERS-1:0]              rsp_offer;

  // CHECKER TAPS, read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_TRACKERS-1:0]              w_mwr;
  logic        [ NUM_TRACKERS-1:0]              inst_ok;
  logic        [      MERGE_W-1:0]              merge_count;
  logic        [ NUM_TRACKERS-1:0]              merge_held;
  logic                                         merge_ret_done;
  logic                                         merge_ret_data;
  logic                                         atomic_go;
  logic        [     ATOMIC_W-1:0]              atomic_count;
  logic        [ NUM_TRACKERS-1:0]              atomic_held;
  logic                                         atomic_ret;
  logic        [   LINK_CRD_W-1:0]              rsp_credits;
  /* verilator lint_on UNUSEDSIGNAL */

  // TRACKER ENTRIES
  lhn_tracker_table #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .pend_take_valid  (pend_take_valid),
      .pend_take_trk    (pend_take_trk),
      .new_valid        (new_valid),
      .new_trk          (new_trk),
      .new_agent        (new_static.agent),
      .new_txn          (new_static.txn),
      .new_dma          (new_static.dma),
      .binv_insert_valid(binv_insert_valid),
      .binv_insert_idx  (binv_insert_idx),
      .ins_event_valid  (ins_event_valid),
      .ins_event_trk    (ins_event_trk),
      .ins_event_active (ins_event_active),
      .ins_event_pred   (ins_event_pred),
      .act              (act),
      .rsvd_busy        (rsvd_busy),
      .merge_wake_valid (merge_wake_valid),
      .merge_wake_trk   (merge_wake_trk),
      .wake_valid       (wake_valid),
      .wake_trk         (wake_trk),
      .rel_valid        (rel_valid),
      .rel_trk          (rel_trk),
      .unl_valid        (unl_valid),
      .unl_trk          (unl_trk),
      .done_valid       (done_valid),
      .done_trk         (done_trk),
      .done_keep        (done_keep),
      .done_owner_valid (done_owner_valid),
      .done_data        (done_data),
      .done_dirty       (done_dirty),
      .done_fwded       (done_fwded),
      .evt_valid        (evt_valid),
      .evt_trk          (evt_trk),
      .evt_kind         (evt_kind),
      .evt_cancel       (evt_cancel),
      .evt_full         (evt_full),
      .rsp_in_valid     (rsp_in_valid),
      .rsp_in_flit      (rsp_in_flit),
      .dat_in_valid     (dat_in_valid),
      .dat_in_flit      (dat_in_flit),
      .wd_expected      (wd_expected),
      .wd_operand       (wd_operand),
      .wr_done_valid    (wr_done_valid),
      .wr_done_trk      (wr_done_trk),
      .wr_done_err      (wr_done_err),
      .atomic_done_valid(at_done_valid),
      .atomic_done_trk  (at_done_trk),
      .mem_grant_valid  (mem_grant_valid),
      .mem_grant_trk    (mem_grant_trk),
      .mem_grant_write  (mem_grant_write),
      .cd_grant_valid   (cd_grant_valid),
      .cd_grant_trk     (cd_grant_trk),
      .rsp_grant_valid  (rsp_grant_valid),
      .rsp_grant_trk    (rsp_grant_trk),
      .wr_ready_valid   (wr_ready_valid),
      .wr_ready_trk     (wr_ready_trk),
      .wr_ready_err     (wr_ready_err),
      .wr_release_valid (wr_release_valid),
      .wr_release_trk   (wr_release_trk),
      .rd_ready_valid   (rd_ready_valid),
      .rd_ready_trk     (rd_ready_trk),
      .rd_done_valid    (rd_done_valid),
      .rd_done_trk      (rd_done_trk),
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
      .rsvd_line        (rsvd_line),
      .rsvd_set         (rsvd_set),
      .rsvd_way         (rsvd_way),
      .rsvd_new_line    (rsvd_new_line),
      .rsvd_new_word    (rsvd_new_word),
      .rsvd_walk        (rsvd_walk),
      .rsvd_free        (rsvd_free),
      .rsvd_mask        (rsvd_mask),
      .w_done           (w_done),
      .w_full           (w_full),
      .dma_held         (dma_held),
      .mrd_go           (mrd_go),
      .mwr_go           (mwr_go),
      .cd_go            (cd_go),
      .rsp_go           (rsp_go),
      .atomic           (atomic),
      .agent            (agent),
      .txn              (txn),
      .cd_state         (cd_state_v),
      .rsp_op           (rsp_op),
      .rsp_state        (rsp_state),
      .w_snp            (w_snp),
      .sdata_got        (sdata_got),
      .w_mwr            (w_mwr),
      .inst_ok          (inst_ok),
      .gen_freeing      (gen_freeing),
      .gen_rd_freeable  (gen_rd_freeable),
      .trk_busy         (trk_busy),
      .err_ack          (err_ack),
      .err_data         (err_data),
      .err_done         (err_done)
  );

  // FREE GENERAL TRACKERS
  // Counted after the frees of this cycle, so a tracker freed now is in the
  // count of the next cycle, the first in which P1 can allocate it. The take
  // of this cycle is not in it, and ingress subtracts that one.
  // The read-done event of the I/O port arrives late in the cycle, so its free
  // only selects between the count and the count plus one.
  logic [GEN_TRACKERS-1:0] gen_free_early;
  logic [GEN_TRACKERS-1:0] rd_done_sel;
  logic [       TRK_W-1:0] free_base;
  logic                    rd_done_frees;

  always_comb begin
    for (int t = 0; t < int'(GEN_TRACKERS); t++) begin
      rd_done_sel[t] = rd_done_trk == TRK_W'(t);
    end
  end

  assign gen_free_early = ~(alloc[GEN_TRACKERS-1:0] & ~gen_freeing);
  assign free_base = TRK_W'($countones(gen_free_early));
  assign rd_done_frees = rd_done_valid && |(rd_done_sel & gen_rd_freeable & ~gen_free_early);

  // P1 allocates only while a general tracker is free
  assign gen_free_any = |(~alloc[GEN_TRACKERS-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) free_count <= '0;
    else if (rd_done_frees) free_count <= free_base + TRK_W'(1);
    else free_count <= free_base;
  end

  // RESERVED TRACKERS AND AGENTS WITH A TRACKER
  // Registered so that no input event reaches the walker in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) walk_rsvd_free <= '0;
    else walk_rsvd_free <= rsvd_free;
  end

  logic [MAX_AGENTS-1:0] agent_held;

  always_comb begin
    agent_held = '0;
    for (int t = 0; t < int'(GEN_TRACKERS); t++) begin
      agent_held = agent_held | ({MAX_AGENTS{alloc[t] && !dma_held[t]}} & (MAX_AGENTS'(1) << agent[t]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) agent_trk_busy <= '0;
    else agent_trk_busy <= agent_held;
  end

  // DMA MERGE CREDITS
  lhn_tracker_merge #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .act        (act),
      .done_valid (done_valid),
      .done_trk   (done_trk),
      .done_data  (done_data),
      .sdata_valid(evt_valid && evt_kind == EVT_SNOOP_DATA),
      .sdata_trk  (evt_trk),
      .w_snp      (w_snp),
      .sdata_got  (sdata_got),
      .room       (merge_room),
      .wake_valid (merge_wake_valid),
      .wake_trk   (merge_wake_trk),
      .count      (merge_count),
      .held       (merge_held),
      .ret_done   (merge_ret_done),
      .ret_data   (merge_ret_data)
  );

  // MEMORY AND COMPDATA JOBS
  lhn_tracker_jobs #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_jobs (
      .clk            (clk),
      .rst_n          (rst_n),
      .new_valid      (new_valid),
      .new_trk        (new_trk),
      .new_line       (new_static.line),
      .rsvd_line      (rsvd_line),
      .mrd_go         (mrd_go),
      .mwr_go         (mwr_go),
      .cd_go          (cd_go),
      .agent          (agent),
      .txn            (txn),
      .cd_state       (cd_state_v),
      .mem_rd_valid   (mem_rd_valid),
      .mem_rd_ready   (mem_rd_ready),
      .mem_rd_trk     (mem_rd_trk),
      .mem_rd_line    (mem_rd_line),
      .mem_wr_valid   (mem_wr_valid),
      .mem_wr_ready   (mem_wr_ready),
      .mem_wr_trk     (mem_wr_trk),
      .mem_wr_line    (mem_wr_line),
      .mem_wr_strb    (mem_wr_strb),
      .cd_valid       (cd_valid),
      .cd_ready       (cd_ready),
      .cd_trk         (cd_trk),
      .cd_agent       (cd_agent),
      .cd_txn         (cd_txn),
      .cd_out_state   (cd_state),
      .mem_grant_valid(mem_grant_valid),
      .mem_grant_trk  (mem_grant_trk),
      .mem_grant_write(mem_grant_write),
      .cd_grant_valid (cd_grant_valid),
      .cd_grant_trk   (cd_grant_trk)
  );

  // ATOMIC CREDITS
  lhn_tracker_atomic #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_atomic (
      .clk        (clk),
      .rst_n      (rst_n),
      .rsp_go     (rsp_go),
      .atomic     (atomic),
      .rsp_offer  (rsp_offer),
      .grant_valid(rsp_grant_valid),
      .grant_trk  (rsp_grant_trk),
      .go_valid   (atomic_go),
      .take_valid (at_take_valid),
      .take_trk   (at_take_trk),
      .count      (atomic_count),
      .held       (atomic_held),
      .ret        (atomic_ret)
  );

  // RSP OUT
  lhn_tracker_rsp #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsp_go       (rsp_offer),
      .agent        (agent),
      .txn          (txn),
      .rsp_op       (rsp_op),
      .rsp_state    (rsp_state),
      .grant_valid  (rsp_grant_valid),
      .grant_trk    (rsp_grant_trk),
      .msg_valid    (msg_valid),
      .msg          (msg),
      .msg_ready    (msg_take),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit (rsp_out_flit),
      .rsp_out_lcrd (rsp_out_lcrd),
      .credits      (rsp_credits)
  );

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{done_owner, done_fwd_dirty, evt_poison, dma_cand_bank,
                           new_static.opcode, new_static.atomic};

endmodule
