// Assertions for the snoop unit.
module lhn_snoop_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       job_valid,
    input logic          [                 TRK_W-1:0] job_trk,
    input logic          [            MAX_AGENTS-1:0] job_targets,
    input logic          [          NUM_TRACKERS-1:0] active,
    input logic          [            LINK_CRD_W-1:0] credits,
    input logic                                       snp_lcrd,
    input logic                                       send,
    input logic                                       queue_push,
    input logic                                       queue_push_ready,
    input logic                                       cand_valid,
    input logic          [            MAX_AGENTS-1:0] cand_targets,
    input logic                                       done_valid,
    input logic          [                 TRK_W-1:0] done_trk,
    input logic                                       snp_valid,
    input logic          [               AGENT_W-1:0] snp_tgt,
    input logic          [            MAX_AGENTS-1:0] agent_out,
    input logic          [            MAX_AGENTS-1:0] owed_add,
    input logic          [            MAX_AGENTS-1:0] owed_sub,
    input logic          [$clog2(NUM_TRACKERS+1)-1:0] owed            [MAX_AGENTS],
    input logic                                       rsp_in_valid,
    input lhn_rspi_op_e                               rsp_in_op,
    input logic                                       err_valid,
    input lhn_err_code_e                              err_code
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

  // RSP IN OPCODE 3
  // The event waits at most one cycle in the hold register.
  a_rsp_bad_opcode_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_in_valid && rsp_in_op == lhn_rspi_op_e'(2'd3) |->
      ##[2:3] err_valid && err_code == ERR_BAD_OPCODE);

  // OWED FLIT COUNTS
  for (genvar a = 0; a < int'(MAX_AGENTS); a++) begin : g_owed
    a_owed_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_sub[a] && !owed_add[a] |-> owed[a] != '0);

    a_owed_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_add[a] && !owed_sub[a] |-> owed[a] < OWED_W'(NUM_TRACKERS));
  end

endmodule
