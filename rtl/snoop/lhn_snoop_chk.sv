// Assertions for the snoop unit.
module lhn_snoop_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      job_valid,
    input logic         [                 TRK_W-1:0] job_trk,
    input logic         [            MAX_AGENTS-1:0] job_targets,
    input logic         [          NUM_TRACKERS-1:0] active,
    input logic         [            LINK_CRD_W-1:0] credits,
    input logic                                      snp_lcrd,
    input logic                                      send,
    input logic                                      queue_push,
    input logic                                      queue_push_ready,
    input logic                                      cand_valid,
    input logic         [            MAX_AGENTS-1:0] cand_targets,
    input logic                                      done_valid,
    input logic         [                 TRK_W-1:0] done_trk,
    input logic                                      snp_valid,
    input logic         [               AGENT_W-1:0] snp_tgt,
    input logic         [            MAX_AGENTS-1:0] agent_out,
    input logic         [            MAX_AGENTS-1:0] owed_add,
    input logic         [            MAX_AGENTS-1:0] owed_sub,
    input logic         [$clog2(NUM_TRACKERS+1)-1:0] owed            [  MAX_AGENTS],
    input logic         [            MAX_AGENTS-1:0] snp_owed,
    input logic         [            MAX_AGENTS-1:0] waiting         [NUM_TRACKERS],
    input logic                                      rsp_hit,
    input logic         [                 TRK_W-1:0] rsp_htrk,
    input logic         [               AGENT_W-1:0] rsp_src,
    input logic                                      dat_hit,
    input logic         [                 TRK_W-1:0] dat_htrk,
    input logic         [               AGENT_W-1:0] dat_agent,
    input logic                                      dat_first,
    input logic                                      dat_valid,
    input logic                                      dat_open,
    input logic         [          NUM_TRACKERS-1:0] open,
    input logic         [               AGENT_W-1:0] open_agent      [NUM_TRACKERS],
    input logic                                      sdata_expected,
    input logic         [          NUM_TRACKERS-1:0] finish,
    input logic                                      report_valid,
    input logic         [  $clog2(NUM_TRACKERS)-1:0] report_idx,
    input logic                                      rsp_in_valid,
    input lhn_rspi_op_e                              rsp_in_op,
    input logic         [                 TRK_W-1:0] rsp_in_htrk,
    input logic         [               AGENT_W-1:0] rsp_in_src,
    input logic                                      dat_in_valid,
    input lhn_dat_op_e                               dat_in_op,
    input logic                                      dat_in_idx,
    input logic         [                 TRK_W-1:0] dat_in_htrk,
    input logic         [               AGENT_W-1:0] dat_in_agent,
    input lhn_err_evt_t                              err_rsp,
    input lhn_err_evt_t                              err_dat
);

  localparam logic [LINK_CRD_W-1:0] CREDIT_MAX = '1;
  localparam int unsigned OWED_W = $clog2(NUM_TRACKERS + 1);

  // JOBS
  a_one_job_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !active[job_trk]);

  a_job_has_targets :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_targets != '0);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready);

  a_queued_job_has_targets :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> cand_targets != '0);

  // LINK CREDITS
  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credits != '0);

  a_credit_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lcrd && credits == CREDIT_MAX |-> send);

  // DONE REPORTS
  logic [NUM_TRACKERS-1:0] active_q;

  always_ff @(posedge clk) active_q <= active;

  a_done_was_active :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> active_q[done_trk]);

  // AGENTS THAT ARE OUT
  a_no_snoop_to_out :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid |-> !agent_out[snp_tgt]);

  // OWED FLIT COUNTS
  for (genvar a = 0; a < int'(MAX_AGENTS); a++) begin : g_owed
    a_owed_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_sub[a] && !owed_add[a] |-> owed[a] != '0);

    a_owed_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_add[a] && !owed_sub[a] |-> owed[a] < OWED_W'(NUM_TRACKERS));
  end

  // OWED VIEW
  // An agent shows as owed in every cycle in which it has a flit offered or
  // queued or an answer expected. It may stay owed for one cycle after its
  // last expected answer is counted, and for no other reason.
  logic [MAX_AGENTS-1:0] expect_now;
  logic [MAX_AGENTS-1:0] expect_prev;
  logic [MAX_AGENTS-1:0] flit_owed;

  always_comb begin
    expect_now = '0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) expect_now |= waiting[t];
    for (int a = 0; a < int'(MAX_AGENTS); a++) flit_owed[a] = owed[a] != '0 || owed_add[a];
  end

  always_ff @(posedge clk) expect_prev <= rst_n ? expect_now : '0;

  a_owed_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((flit_owed | expect_now) & ~snp_owed) == '0);

  a_owed_lag_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_owed & ~(flit_owed | expect_now | expect_prev)) == '0);

  // PREVIOUS CYCLE
  localparam int unsigned TRK_IDX_W = $clog2(NUM_TRACKERS);

  logic                 rsp_hit_q;
  logic [TRK_IDX_W-1:0] rsp_trk_q;
  logic [  AGENT_W-1:0] rsp_src_q;
  logic                 dat_hit_q;
  logic [TRK_IDX_W-1:0] dat_trk_q;
  logic [  AGENT_W-1:0] dat_agent_q;
  logic                 report_valid_q;
  logic [TRK_IDX_W-1:0] report_idx_q;

  always_ff @(posedge clk) begin
    rsp_hit_q      <= rst_n && rsp_hit;
    rsp_trk_q      <= rsp_htrk[TRK_IDX_W-1:0];
    rsp_src_q      <= rsp_src;
    dat_hit_q      <= rst_n && dat_hit;
    dat_trk_q      <= dat_htrk[TRK_IDX_W-1:0];
    dat_agent_q    <= dat_agent;
    report_valid_q <= rst_n && report_valid;
    report_idx_q   <= report_idx;
  end

  // ANSWERS COUNTED ONCE
  // A counted answer clears its agent's bit, so the same agent cannot count
  // again for the job, and an agent answering on both channels counts once.
  a_answer_once_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_hit && dat_hit |-> !(rsp_htrk == dat_htrk && rsp_src == dat_agent));

  a_rsp_answer_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_hit_q |-> !waiting[rsp_trk_q][rsp_src_q]);

  a_dat_answer_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_hit_q |-> !waiting[dat_trk_q][dat_agent_q]);

  // DATA ANSWERS WHOLE
  // The buffer stores exactly the flits that open or close a data answer. An
  // open answer keeps its agent's bit, so its idx 1 flit still counts, and no
  // job starts on its tracker.
  a_sdata_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) sdata_expected == (dat_open || dat_hit));

  a_open_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_open |-> dat_first && waiting[dat_htrk[TRK_IDX_W-1:0]][dat_agent]);

  a_close_opened :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_hit |-> dat_valid && open[dat_htrk[TRK_IDX_W-1:0]] &&
      open_agent[dat_htrk[TRK_IDX_W-1:0]] == dat_agent);

  a_open_rsp_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_hit |-> !(open[rsp_htrk[TRK_IDX_W-1:0]] && open_agent[rsp_htrk[TRK_IDX_W-1:0]] == rsp_src));

  a_no_job_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !open[job_trk[TRK_IDX_W-1:0]]);

  for (genvar t = 0; t < int'(NUM_TRACKERS); t++) begin : g_open
    a_open_waits :
    assert property (@(posedge clk) disable iff (!rst_n) open[t] |-> waiting[t][open_agent[t]]);
  end

  // DONE AFTER THE LAST ANSWER, WITHIN ITS BOUND
  // The done report waits at most one round of the report arbiter.
  localparam int unsigned DONE_BOUND = NUM_TRACKERS + 1;

  a_report_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid |-> waiting[report_idx] == '0 && active[report_idx]);

  a_done_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid_q |-> done_valid && done_trk == TRK_W'(report_idx_q));

  a_done_only_reported :
  assert property (@(posedge clk) disable iff (!rst_n) !report_valid_q |-> !done_valid);

  for (genvar t = 0; t < int'(NUM_TRACKERS); t++) begin : g_done
    int unsigned done_wait;

    always_ff @(posedge clk) begin
      if (!rst_n || (report_valid && report_idx == TRK_IDX_W'(t))) done_wait <= 0;
      else if (finish[t] || done_wait != 0) done_wait <= done_wait + 1;
    end

    a_done_bound :
    assert property (@(posedge clk) disable iff (!rst_n) done_wait <= DONE_BOUND);
  end

  // EVERY ERROR EVENT REPORTED
  // A SnpResp that does not count, or an RSP flit with opcode 3, gives an
  // event two cycles after it arrived on RSP in. A SnpRespData message that
  // neither opens nor closes an answer gives one on DAT in: its idx 0 flit is
  // logged and noted for its slot, and an idx 1 flit is logged unless its
  // sender holds the note of that slot for the same tracker number. Any other
  // flit of the sender to that number takes the note away. The events of a
  // cycle match those flits one for one, whatever arrives around them.
  localparam int unsigned SLOTS = 1 << TRK_IDX_W;

  lhn_err_evt_t                              rsp_due;
  lhn_err_evt_t                              dat_due;
  logic                                      rsp_answer_in;
  logic                                      rsp_answer_q;
  logic                                      rsp_bad_q;
  logic                                      dat_first_q;
  logic                                      dat_answer_q;
  logic         [    TRK_W-1:0]              rsp_htrk_q;
  logic         [  AGENT_W-1:0]              rsp_src_in_q;
  logic         [    TRK_W-1:0]              dat_htrk_q;
  logic         [  AGENT_W-1:0]              dat_agent_in_q;
  logic         [    SLOTS-1:0]              note_held;
  logic         [    SLOTS-1:0][  TRK_W-1:0] note_trk;
  logic         [    SLOTS-1:0][AGENT_W-1:0] note_agent;
  logic         [TRK_IDX_W-1:0]              dat_slot;
  logic                                      noted_sender;
  logic                                      stray_first;
  logic                                      stray_logged;
  logic         [          1:0]              events_due;
  logic         [          1:0]              events_sent;

  assign rsp_answer_in = rsp_in_op == RSPI_SNP_RESP || rsp_in_op == RSPI_SNP_RESP_FWDED;

  always_ff @(posedge clk) begin
    rsp_answer_q   <= rst_n && rsp_in_valid && rsp_answer_in;
    rsp_bad_q      <= rst_n && rsp_in_valid && rsp_in_op == lhn_rspi_op_e'(2'd3);
    dat_first_q    <= rst_n && dat_in_valid && dat_in_op == DAT_SNP_RESP_DATA && !dat_in_idx;
    dat_answer_q   <= rst_n && dat_in_valid && dat_in_op == DAT_SNP_RESP_DATA && dat_in_idx;
    rsp_htrk_q     <= rsp_in_htrk;
    rsp_src_in_q   <= rsp_in_src;
    dat_htrk_q     <= dat_in_htrk;
    dat_agent_in_q <= dat_in_agent;
  end

  assign dat_slot = dat_htrk_q[TRK_IDX_W-1:0];
  assign noted_sender = note_held[dat_slot] && note_trk[dat_slot] == dat_htrk_q &&
      note_agent[dat_slot] == dat_agent_in_q;
  assign stray_first = dat_first_q && !dat_open;
  assign stray_logged = stray_first || (dat_answer_q && !dat_hit && !noted_sender);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_held <= '0;
    end else if (stray_first) begin
      note_held[dat_slot]  <= 1'b1;
      note_trk[dat_slot]   <= dat_htrk_q;
      note_agent[dat_slot] <= dat_agent_in_q;
    end else if ((dat_first_q || dat_answer_q) && noted_sender) begin
      note_held[dat_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    rsp_due.valid <= rst_n && ((rsp_answer_q && !rsp_hit) || rsp_bad_q);
    rsp_due.code  <= rsp_bad_q ? ERR_BAD_OPCODE : ERR_UNEXPECTED;
    rsp_due.agent <= rsp_src_in_q;
    rsp_due.trk   <= rsp_htrk_q;
    rsp_due.line  <= '0;
    dat_due.valid <= rst_n && stray_logged;
    dat_due.code  <= ERR_UNEXPECTED;
    dat_due.agent <= dat_agent_in_q;
    dat_due.trk   <= dat_htrk_q;
    dat_due.line  <= '0;
  end

  assign events_due  = 2'(rsp_due.valid) + 2'(dat_due.valid);
  assign events_sent = 2'(err_rsp.valid) + 2'(err_dat.valid);

  a_no_event_lost :
  assert property (@(posedge clk) disable iff (!rst_n) events_sent == events_due);

  a_rsp_event :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_due.valid |-> err_rsp == rsp_due);

  a_dat_event :
  assert property (@(posedge clk) disable iff (!rst_n) dat_due.valid |-> err_dat == dat_due);

  a_rsp_bad_opcode_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_in_valid && rsp_in_op == lhn_rspi_op_e'(2'd3) |->
      ##2 err_rsp.valid && err_rsp.code == ERR_BAD_OPCODE);

endmodule
