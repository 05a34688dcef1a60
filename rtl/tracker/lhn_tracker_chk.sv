// Concurrent assertions on the tracker, bound into lhn_tracker.
module lhn_tracker_chk
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input logic [ NUM_TRACKERS-1:0] alloc,
    input logic                     new_valid,
    input logic [        TRK_W-1:0] new_trk,
    input logic                     act_valid,
    input logic [        TRK_W-1:0] act_trk,
    input logic                     binv_alloc,
    input logic [       RSVD_W-1:0] binv_idx,
    input logic                     binv_take,   // any pass, walker passes included
    input logic [RSVD_TRACKERS-1:0] rsvd_alloc,
    input logic [          TRK_W:0] trk_busy,

    // NEW REQUESTS AND AGENTS IN REMOVAL
    input logic new_dma,
    input lhn_req_op_e new_opcode,
    input logic [MAX_AGENTS-1:0] agent_removing,
    input logic [MAX_AGENTS-1:0] agent_unknown,

    // RESERVED RECORDS AND THE PIPELINE'S COPY
    input logic [RSVD_TRACKERS-1:0][   LINE_W-1:0] rsvd_line,
    input logic [RSVD_TRACKERS-1:0][SET_W_MAX-1:0] rsvd_set,
    input logic [RSVD_TRACKERS-1:0][   LINE_W-1:0] binv_line,
    input logic [RSVD_TRACKERS-1:0][SET_W_MAX-1:0] binv_set,

    // INGRESS CANDIDATE
    input logic                                ing_take,          // P1 takes an ingress entry
    input logic [   BANK_W-1:0]                ing_bank,
    input logic [SET_W_MAX-1:0]                ing_set,
    input logic                                stage_reserved,    // an ingress or DMA entry is held
    input logic                                ing_ready,
    input logic                                ing_load,
    input logic [          1:0]                ing_stage_valid,   // entries, the older at 0
    input logic [          1:0]                ing_stage_resend,
    input logic                                ing_take_valid,
    input logic                                ing_back_valid,
    input logic [  AGENT_W-1:0]                ing_take_agent,
    input logic [  AGENT_W-1:0]                ing_back_agent,
    input logic [    TRK_W-1:0]                free_count,
    input logic [    BANKS-1:0]                blk_bank,
    input logic [          4:0]                blk_set_valid,
    input logic [          4:0][SET_W_MAX-1:0] blk_set,

    // DMA
    input logic                    dma_cand_valid,    // oldest DMA entry
    input logic                    dma_cand_take,
    input logic [   SET_W_MAX-1:0] dma_cand_set,
    input logic                    dma_load,
    input logic                    dma_load_write,
    input logic [      LINE_W-1:0] dma_load_line,
    input logic                    dma_take_write,    // oldest DMA entry
    input logic [      LINE_W-1:0] dma_take_line,
    input logic                    dma_alloc_valid,
    input logic [NUM_TRACKERS-1:0] dma_held,
    input logic                    wr_ready_valid,
    input logic [       TRK_W-1:0] wr_ready_trk,
    input logic                    wr_release_valid,
    input logic [       TRK_W-1:0] wr_release_trk,
    input logic                    rd_ready_valid,
    input logic [       TRK_W-1:0] rd_ready_trk,
    input logic                    rd_done_valid,
    input logic [       TRK_W-1:0] rd_done_trk,
    input logic                    dma_evt_valid,
    input logic [       TRK_W-1:0] dma_evt_trk,

    // DMA MERGE CREDITS
    input logic                                   merge_take,
    input logic [                      TRK_W-1:0] merge_trk,
    input logic [$clog2(DMA_MERGE_LINES + 1)-1:0] merge_count,
    input logic [               NUM_TRACKERS-1:0] merge_held,
    input logic                                   merge_ret_done,
    input logic                                   merge_ret_data,

    // HAZARD
    input logic             ins_event_valid,
    input logic [TRK_W-1:0] ins_event_trk,
    input logic             ins_rsp_valid,
    input logic [TRK_W-1:0] ins_rsp_trk,
    input logic             rel_valid,
    input logic [TRK_W-1:0] rel_trk,
    input logic             unl_valid,
    input logic [TRK_W-1:0] unl_trk,
    input logic             wake_valid,
    input logic [TRK_W-1:0] wake_trk,

    // FILTER
    input logic lk_valid,
    input logic lk_expected,

    // JOBS
    input logic [NUM_TRACKERS-1:0] w_snp,
    input logic [NUM_TRACKERS-1:0] w_mwr,
    input logic [NUM_TRACKERS-1:0] inst_ok,
    input logic                    job_valid,
    input logic [       TRK_W-1:0] job_trk,
    input logic                    done_valid,
    input logic [       TRK_W-1:0] done_trk,
    input logic                    mem_grant_valid,
    input logic [       TRK_W-1:0] mem_grant_trk,
    input logic                    mem_grant_write,
    input logic                    mem_rd_valid,
    input logic                    mem_rd_ready,
    input logic [       TRK_W-1:0] mem_rd_trk,
    input logic [      LINE_W-1:0] mem_rd_line,
    input logic                    mem_wr_valid,
    input logic                    mem_wr_ready,
    input logic [       TRK_W-1:0] mem_wr_trk,
    input logic [      LINE_W-1:0] mem_wr_line,
    input logic                    cd_valid,
    input logic                    cd_ready,
    input logic [       TRK_W-1:0] cd_trk,
    input logic                    at_valid,
    input logic [       TRK_W-1:0] at_trk,
    input logic                    at_half,          // addr[5] of the Atomic

    // RSP OUT
    input logic                  rsp_go_any,
    input logic                  rsp_send,
    input logic                  msg_valid,
    input logic                  msg_take,
    input logic                  rsp_out_lcrd,
    input logic [LINK_CRD_W-1:0] rsp_credits,

    // COMPACK AND WRITEDATA SENDERS
    input logic                                         rsp_in_valid,
    input lhn_rspi_op_e                                 rsp_in_op,
    input logic         [     AGENT_W-1:0]              rsp_in_src,
    input logic         [       TRK_W-1:0]              rsp_in_trk,
    input logic                                         evt_valid,
    input lhn_buf_evt_e                                 evt_kind,
    input logic         [       TRK_W-1:0]              evt_trk,
    input logic         [     AGENT_W-1:0]              evt_agent,
    input logic         [NUM_TRACKERS-1:0][AGENT_W-1:0] requester,
    input logic         [NUM_TRACKERS-1:0]              ack_ok,
    input logic         [NUM_TRACKERS-1:0]              wd_wait,
    input logic                                         wd_in_valid,
    input logic         [       TRK_W-1:0]              wd_in_trk,
    input logic         [     AGENT_W-1:0]              wd_in_agent,
    input logic                                         wd_in_idx,
    input logic                                         wd_expected,
    input logic                                         wd_operand,
    input logic         [NUM_TRACKERS-1:0]              wd_due,
    input logic         [NUM_TRACKERS-1:0]              wd_half,
    input logic         [NUM_TRACKERS-1:0]              atomic,
    input lhn_err_evt_t                                 err_ack,
    input lhn_err_evt_t                                 err_data,
    input lhn_err_evt_t                                 err_done
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;
  localparam logic [LINK_CRD_W-1:0] CRD_MAX = '1;
  localparam int unsigned DMA_QUOTA = 32;

  // DMA QUOTA AND P1
  a_dma_quota :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(dma_held) <= DMA_QUOTA);

  a_dma_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(dma_cand_take && ing_take));

  a_dma_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cand_take |-> dma_cand_valid);

  a_dma_take_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cand_take |-> !blk_bank[set_bank(
      dma_cand_set
  )] && !(blk_set_valid[0] && blk_set[0] == dma_cand_set) &&
      !(blk_set_valid[1] && blk_set[1] == dma_cand_set) &&
      !(blk_set_valid[2] && blk_set[2] == dma_cand_set) &&
      !(blk_set_valid[3] && blk_set[3] == dma_cand_set) &&
      !(blk_set_valid[4] && blk_set[4] == dma_cand_set));

  // DMA REPORTS
  // A write is reported ready once, and released only after that. A read is
  // freed by the port only after its line was reported.
  logic [NUM_TRACKERS-1:0] ready_seen;
  logic [NUM_TRACKERS-1:0] line_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_seen <= '0;
      line_seen  <= '0;
    end else begin
      if (wr_ready_valid) ready_seen[wr_ready_trk] <= 1'b1;
      if (wr_release_valid) ready_seen[wr_release_trk] <= 1'b0;
      if (rd_ready_valid) line_seen[rd_ready_trk] <= 1'b1;
      if (rd_done_valid) line_seen[rd_done_trk] <= 1'b0;
    end
  end

  a_wr_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_ready_valid |-> dma_held[wr_ready_trk] && !ready_seen[wr_ready_trk]);

  a_wr_release_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release_valid |-> ready_seen[wr_release_trk]);

  a_rd_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready_valid |-> dma_held[rd_ready_trk]);

  a_rd_done_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done_valid |-> line_seen[rd_done_trk] && dma_held[rd_done_trk]);

  a_dma_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n) dma_evt_valid |-> dma_held[dma_evt_trk]);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // DMA MERGE CREDITS
  a_merge_at_most :
  assert property (int'(merge_count) <= int'(DMA_MERGE_LINES));
  a_merge_no_underflow :
  assert property (int'(merge_count) >= int'(merge_ret_done) + int'(merge_ret_data));
  a_merge_held_count :
  assert property (int'(merge_count) == $countones(merge_held));
  a_merge_take_once :
  assert property (merge_take |-> !merge_held[merge_trk]);
  a_merge_held_alloc :
  assert property ((merge_held & ~alloc) == '0);

  // ALLOCATION AND FREEING
  a_new_free :
  assert property (new_valid |-> !alloc[new_trk] && (int'(new_trk) < int'(GEN_TRACKERS)));
  a_binv_free :
  assert property (act_valid && binv_alloc |-> !alloc[TRK_W'(GEN_TRACKERS)+TRK_W'(binv_idx)]);

  // P1 reads the pipeline's copy of the victim line and set
  for (genvar b = 0; b < RSVD_TRACKERS; b++) begin : g_binv_copy
    a_binv_copy :
    assert property (rsvd_alloc[b] |-> binv_line[b] == rsvd_line[b] && binv_set[b] == rsvd_set[b]);
  end
  a_rel_alloc :
  assert property (rel_valid |-> alloc[rel_trk]);
  a_unl_alloc :
  assert property (unl_valid |-> alloc[unl_trk]);
  a_unl_rsvd :
  assert property (unl_valid |-> int'(unl_trk) >= int'(GEN_TRACKERS));
  a_wake_alloc :
  assert property (wake_valid |-> alloc[wake_trk]);
  a_act_alloc :
  assert property (act_valid |-> alloc[act_trk]);
  a_binv_take_free :
  assert property (binv_take |-> !alloc[TRK_W'(GEN_TRACKERS)+TRK_W'(binv_idx)]);

  // Reserved trackers are taken by back-invalidations only, and alloc is set
  // by no other path than a new request, a DMA burst or a back-invalidation.
  logic [NUM_TRACKERS-1:0] alloc_take;

  always_comb begin
    alloc_take = '0;
    if (new_valid) alloc_take[new_trk] = 1'b1;
    if (binv_take) alloc_take[TRK_W'(GEN_TRACKERS)+TRK_W'(binv_idx)] = 1'b1;
  end

  a_alloc_source :
  assert property (1'b1 |=> (alloc & ~$past(alloc) & ~$past(alloc_take)) == '0);
  a_rsvd_views :
  assert property (alloc[NUM_TRACKERS-1:GEN_TRACKERS] == rsvd_alloc);
  a_busy_count :
  assert property (1'b1 |=> trk_busy == $past((TRK_W + 1)'($countones(alloc))));

  // TRACKERS OF AN AGENT PAST ITS WALK
  // Ingress refuses the reads, Upgrades and Atomics of a drained agent, so a
  // tracker that an agent in out wait holds serves a WriteBack or Evict sent
  // after the drain. The walker keeps the agent in removal until it is freed.
  logic [GEN_TRACKERS-1:0] write_evict;
  logic [  MAX_AGENTS-1:0] out_wait;
  logic [GEN_TRACKERS-1:0] held_in_out_wait;

  always_ff @(posedge clk) begin
    for (int t = 0; t < int'(GEN_TRACKERS); t++) begin
      if (!rst_n) write_evict[t] <= 1'b0;
      else if (new_valid && new_trk == TRK_W'(t))
        write_evict[t] <= new_dma || new_opcode inside {REQ_WRITE_BACK, REQ_EVICT};
    end
  end

  assign out_wait = agent_removing & ~agent_unknown;

  always_comb begin
    for (int t = 0; t < int'(GEN_TRACKERS); t++) begin
      held_in_out_wait[t] = alloc[t] && out_wait[requester[t]];
    end
  end

  a_out_wait_write_evict :
  assert property ((held_in_out_wait & ~write_evict) == '0);

  // INGRESS ELIGIBILITY
  logic ing_blocked;
  always_comb begin
    ing_blocked = blk_bank[ing_bank];
    for (int s = 0; s < 5; s++) begin
      if (blk_set_valid[s] && blk_set[s] == ing_set) ing_blocked = 1'b1;
    end
  end
  a_cand_eligible :
  assert property (ing_take |-> !ing_blocked);

  // Ingress reserved a general tracker for every fresh and DMA entry and
  // promised one to every resend, so one is free whenever an entry is held.
  a_resend_finds_tracker :
  assert property (stage_reserved |-> alloc[GEN_TRACKERS-1:0] != '1);

  // CANDIDATE STAGE REPORTS
  // Each report follows its event by exactly one cycle, an agent has at most
  // one entry in the ingress stage, and a take and a give-back never name the
  // same agent.
  a_take_report :
  assert property (1'b1 |=> ing_take_valid == $past(ing_take));
  a_dma_alloc_report :
  assert property (1'b1 |=> dma_alloc_valid == $past(dma_cand_take));
  a_take_back_apart :
  assert property (ing_take_valid && ing_back_valid |-> ing_take_agent != ing_back_agent);
  a_load_ready :
  assert property (ing_load |-> ing_ready);

  // Every DMA load is allocated exactly once, in load order, and never given back.
  int unsigned dma_in_stage;
  always_ff @(posedge clk) begin
    if (!rst_n) dma_in_stage <= 0;
    else dma_in_stage <= dma_in_stage + 32'(dma_load) - 32'(dma_cand_take);
  end
  a_dma_stage_count :
  assert property (dma_in_stage <= 2);
  a_dma_stage_held :
  assert property (dma_in_stage != 0 |-> dma_cand_valid);

  // P1 takes the oldest DMA load still held, compared against a copy of the
  // loads kept here. A same-ID write pair on one line taken the other way
  // round deadlocks, each write waiting for the other.
  logic [LINE_W:0] dma_order[2];
  logic [     1:0] dma_slot;

  assign dma_slot = 2'(dma_in_stage - 32'(dma_cand_take));

  always_ff @(posedge clk) begin
    if (dma_cand_take) dma_order[0] <= dma_order[1];
    if (dma_load && !dma_slot[1]) dma_order[dma_slot[0]] <= {dma_load_write, dma_load_line};
  end

  a_dma_load_order :
  assert property (dma_cand_take |-> {dma_take_write, dma_take_line} == dma_order[0]);

  // A fresh request is never loaded behind a resend, so it cannot go to P1
  // ahead of a resend of its line (see the ingress checker for a resend given back).
  a_no_fresh_behind_resend :
  assert property (ing_stage_valid == 2'b11 && ing_stage_resend[0] |-> ing_stage_resend[1]);

  // The count is of this cycle but for the tracker that P1 took in the cycle before.
  a_free_count :
  assert property (1'b1 |=> free_count == TRK_W'($countones(
      ~alloc[GEN_TRACKERS-1:0]
  )) + TRK_W'($past(
      new_valid
  )));

  // HAZARD HANDSHAKES
  a_ins_rsp :
  assert property (ins_event_valid |-> ins_rsp_valid && ins_rsp_trk == ins_event_trk);
  a_ins_rsp_only :
  assert property (ins_rsp_valid |-> ins_event_valid);
  a_rel_unl_apart :
  assert property (!(rel_valid && unl_valid));
  a_rel_no_snoop :
  assert property (rel_valid |-> !w_snp[rel_trk] && !w_mwr[rel_trk]);
  a_unl_no_snoop :
  assert property (unl_valid |-> !w_snp[unl_trk] && !w_mwr[unl_trk]);

  // FILTER RESULT TIMING
  a_lk_timing :
  assert property (lk_valid == lk_expected);

  // ONE JOB OF A KIND PER TRACKER
  // Shadow vectors record the jobs a tracker has had since it was allocated.
  logic [NUM_TRACKERS-1:0] alloc_d;
  logic [NUM_TRACKERS-1:0] had_snp;
  logic [NUM_TRACKERS-1:0] had_rd;
  logic [NUM_TRACKERS-1:0] had_wr;
  logic [NUM_TRACKERS-1:0] had_cd;
  logic [NUM_TRACKERS-1:0] freed;

  assign freed = alloc_d & ~alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_d <= '0;
      had_snp <= '0;
      had_rd  <= '0;
      had_wr  <= '0;
      had_cd  <= '0;
    end else begin
      alloc_d <= alloc;
      had_snp <= (had_snp & ~freed) | ((NUM_TRACKERS)'(job_valid) << job_trk);
      had_rd  <= (had_rd & ~freed) | ((NUM_TRACKERS)'(mem_rd_valid && mem_rd_ready) << mem_rd_trk);
      had_wr  <= (had_wr & ~freed) | ((NUM_TRACKERS)'(mem_wr_valid && mem_wr_ready) << mem_wr_trk);
      had_cd  <= (had_cd & ~freed) | ((NUM_TRACKERS)'(cd_valid && cd_ready) << cd_trk);
    end
  end

  a_snoop_idle :
  assert property (job_valid |-> !w_snp[job_trk]);
  a_snoop_once :
  assert property (job_valid |-> !had_snp[job_trk]);
  a_mem_rd_once :
  assert property (mem_rd_valid |-> !had_rd[mem_rd_trk]);
  a_mem_wr_once :
  assert property (mem_wr_valid |-> !had_wr[mem_wr_trk]);
  a_mem_wr_grant :
  assert property (mem_grant_valid && mem_grant_write |-> !w_mwr[mem_grant_trk]);
  a_cd_once :
  assert property (cd_valid |-> !had_cd[cd_trk]);

  // NO COMPDATA BEFORE THE ENTRY IS INSTALLED
  a_cd_installed :
  assert property (cd_valid |-> inst_ok[cd_trk]);

  // VALID-READY HOLD
  a_mem_rd_hold :
  assert property (mem_rd_valid && !mem_rd_ready |=> mem_rd_valid && $stable(
      mem_rd_trk
  ) && $stable(
      mem_rd_line
  ));
  a_mem_wr_hold :
  assert property (mem_wr_valid && !mem_wr_ready |=> mem_wr_valid && $stable(
      mem_wr_trk
  ) && $stable(
      mem_wr_line
  ));
  a_cd_hold :
  assert property (cd_valid && !cd_ready |=> cd_valid && $stable(cd_trk));

  // RSP LINK CREDITS
  // msg_take is a ready, and ingress hands a message over when it is set with msg_valid
  logic msg_fire;

  assign msg_fire = msg_valid && msg_take;

  a_crd_never_negative :
  assert property (rsp_send || msg_fire |-> rsp_credits != '0);
  a_crd_at_most_31 :
  assert property (rsp_out_lcrd && !rsp_send && !msg_fire |-> rsp_credits != CRD_MAX);
  a_one_rsp_a_cycle :
  assert property (!(rsp_send && msg_fire));
  a_msg_ready_credit :
  assert property (msg_take |-> rsp_credits != '0);

  // TURNS ON RSP OUT
  a_msg_turn :
  assert property (rsp_send && msg_valid ##1 msg_valid && rsp_credits != '0 |-> msg_fire);
  a_trk_turn :
  assert property (msg_fire ##1 rsp_go_any && rsp_credits != '0 |-> rsp_send);

  // MESSAGES FROM ANOTHER AGENT
  localparam int unsigned SLOT_W = $clog2(NUM_TRACKERS);
  localparam int unsigned SLOTS = 1 << SLOT_W;

  logic                                 stray_ack;
  logic                                 stray_wd;
  logic                                 stray_wd_logged;
  logic                                 stray_done;
  logic [       TRK_W-1:0]              ack_trk_q;
  logic [     AGENT_W-1:0]              ack_src_q;
  logic [       TRK_W-1:0]              wd_trk_q;
  logic [     AGENT_W-1:0]              wd_agent_q;
  logic                                 wd_half_q;
  logic                                 wd_due_q;
  logic                                 wd_logged_q;
  logic [       TRK_W-1:0]              done_trk_q;
  logic                                 done_stray_q;
  logic [NUM_TRACKERS-1:0]              operand_half;
  logic [       SLOTS-1:0]              first_held;
  logic [       SLOTS-1:0][  TRK_W-1:0] first_trk;
  logic [       SLOTS-1:0][AGENT_W-1:0] first_agent;
  logic [      SLOT_W-1:0]              wd_slot;
  logic                                 first_by_sender;

  assign stray_ack = rsp_in_valid && rsp_in_op == RSPI_COMP_ACK &&
      requester[rsp_in_trk] != rsp_in_src;
  assign stray_done = done_valid && !w_snp[done_trk];

  // One event a stray WriteData message. Its idx 0 flit is logged and noted
  // for its tracker slot, and an idx 1 flit is logged unless its sender holds
  // the note of that slot for the same tracker number. Any other flit of the
  // sender to that number takes the note away.
  assign wd_slot = SLOT_W'(wd_in_trk);
  assign first_by_sender = first_held[wd_slot] && first_trk[wd_slot] == wd_in_trk &&
      first_agent[wd_slot] == wd_in_agent;
  assign stray_wd = wd_in_valid && !wd_expected;
  assign stray_wd_logged = stray_wd && !(wd_in_idx && first_by_sender);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_held <= '0;
    end else if (stray_wd && !wd_in_idx) begin
      first_held[wd_slot]  <= 1'b1;
      first_trk[wd_slot]   <= wd_in_trk;
      first_agent[wd_slot] <= wd_in_agent;
    end else if (wd_in_valid && first_by_sender) begin
      first_held[wd_slot] <= 1'b0;
    end
  end

  // The half of every Atomic as the buffer was told it
  always_ff @(posedge clk) begin
    if (at_valid) operand_half[at_trk] <= at_half;
  end

  lhn_err_evt_t ack_err_want;
  lhn_err_evt_t data_err_want;
  lhn_err_evt_t done_err_want;

  always_ff @(posedge clk) begin
    ack_trk_q  <= rsp_in_trk;
    ack_src_q  <= rsp_in_src;
    wd_trk_q   <= wd_in_trk;
    wd_agent_q <= wd_in_agent;
    wd_half_q  <= wd_half[wd_in_trk];
    wd_due_q   <= wd_due[wd_in_trk];
    done_trk_q <= done_trk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wd_logged_q  <= 1'b0;
      done_stray_q <= 1'b0;
    end else begin
      wd_logged_q  <= stray_wd_logged;
      done_stray_q <= stray_done;
    end
  end

  always_comb begin
    ack_err_want        = '0;
    ack_err_want.valid  = 1'b1;
    ack_err_want.code   = ERR_UNEXPECTED;
    ack_err_want.agent  = ack_src_q;
    ack_err_want.trk    = ack_trk_q;
    data_err_want       = '0;
    data_err_want.valid = 1'b1;
    data_err_want.code  = ERR_UNEXPECTED;
    data_err_want.agent = wd_agent_q;
    data_err_want.trk   = wd_trk_q;
    done_err_want       = '0;
    done_err_want.valid = 1'b1;
    done_err_want.code  = ERR_UNEXPECTED;
    done_err_want.trk   = done_trk_q;
  end

  a_stray_ack_ignored :
  assert property (stray_ack && !ack_ok[rsp_in_trk] |=> !ack_ok[ack_trk_q]);
  a_stray_ack_logged :
  assert property (stray_ack |=> err_ack == ack_err_want);

  // SNOOP DONE WITHOUT A JOB
  a_stray_done_logged :
  assert property (stray_done |=> err_done == done_err_want);
  a_done_event_only_stray :
  assert property (err_done.valid |-> done_stray_q);

  // WRITEDATA JUDGED ON ARRIVAL
  // The buffer stores only the flits judged expected, so a WriteData event is
  // always the requester's awaited message. A stray flit leaves the wait as it
  // was. An Atomic's operand is the one flit in the target's half.
  a_write_data_event_expected :
  assert property (evt_valid && evt_kind == EVT_WRITE_DATA |->
      requester[evt_trk] == evt_agent && wd_wait[evt_trk]);
  a_write_data_expected_from_requester :
  assert property (wd_expected |->
      wd_in_valid && wd_due[wd_in_trk] && requester[wd_in_trk] == wd_in_agent);
  a_operand_of_atomic :
  assert property (wd_operand |-> wd_expected && atomic[wd_in_trk]);
  a_operand_in_target_half :
  assert property (wd_operand |-> wd_in_idx == operand_half[wd_in_trk]);
  a_due_while_waiting :
  assert property ((wd_due & ~wd_wait) == '0 && (wd_half & ~wd_due & ~atomic) == '0);
  // An Atomic's decision may set the half while a stray flit to its tracker is
  // judged, before the GoWrite.
  a_stray_write_data_ignored :
  assert property (stray_wd && 32'(wd_in_trk) < NUM_TRACKERS |=>
      !wd_due_q || (wd_due[wd_trk_q] && wd_half[wd_trk_q] == wd_half_q));
  a_stray_write_data_logged :
  assert property (stray_wd_logged |=> err_data == data_err_want);
  a_write_data_event_only_stray :
  assert property (err_data.valid |-> wd_logged_q);

endmodule
