// Assertions on the ingress credits, buffers and candidate.
module lhn_ingress_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS  = 32,
    parameter int unsigned FILTER_SETS = 4096,
    parameter int unsigned CNT_W       = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          req_crd_valid,
    input logic             [AGENT_W-1:0]                req_crd_agent,
    input logic                                          cand_valid,
    input lhn_ingress_req_t                              cand,
    input logic                                          cand_take,
    input logic             [  BANKS-1:0]                blk_bank,
    input logic             [        4:0]                blk_set_valid,
    input logic             [        4:0][SET_W_MAX-1:0] blk_set,
    input logic                                          admit,
    input logic                                          credits_given_q,
    input logic             [  CNT_W-1:0]                count_q        [NUM_AGENTS],
    input logic             [  CNT_W-1:0]                held_q         [NUM_AGENTS],
    input logic             [  CNT_W-1:0]                owed_q         [NUM_AGENTS]
);

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam logic [SET_W_MAX-1:0] SET_MASK = SET_W_MAX'((1 << SET_W) - 1);

  a_cand_set_index :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> (cand.set & ~SET_MASK) == '0);

  // CANDIDATE HANDSHAKE
  a_take_needs_cand :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take |-> cand_valid);

  a_cand_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> admit);

  a_cand_known_agent :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> (32'(cand.flit.src) < NUM_AGENTS));

  a_cand_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> !(cand.flit.opcode[2] && cand.flit.opcode[1]));

  a_cand_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> !blk_bank[cand.bank]);

  // SET INTERLOCK, RECHECKED LIVE
  for (genvar stage = 0; stage < 5; stage++) begin : g_stage
    a_cand_set_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid && blk_set_valid[stage]
        |-> (cand.set != blk_set[stage]));
  end

  // The stored compares assume every pass in P2..P5 moves one stage a cycle.
  for (genvar stage = 1; stage < 5; stage++) begin : g_shift
    a_stage_shift :
    assert property (@(posedge clk) disable iff (!rst_n) blk_set_valid[stage] |-> $past(
        blk_set_valid[stage-1]
    ) && (blk_set[stage] == $past(
        blk_set[stage-1]
    )));
  end

  // CREDITS
  a_crd_known_agent :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_crd_valid |-> (32'(req_crd_agent) < NUM_AGENTS));

  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_agent
    a_credit_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        credits_given_q
        |-> (32'(held_q[a]) + 32'(owed_q[a]) + 32'(count_q[a]) == REQ_CREDITS));

    a_no_credit_before_init :
    assert property (@(posedge clk) disable iff (!rst_n)
        !credits_given_q |-> (held_q[a] == '0) && (owed_q[a] == '0) && (count_q[a] == '0));

    a_buffer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[a]) <= REQ_CREDITS);
  end

endmodule
