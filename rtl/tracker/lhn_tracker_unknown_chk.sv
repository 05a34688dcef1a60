// Assertions on unknown-presence decisions, bound into lhn_tracker_pipe.
module lhn_tracker_unknown_chk
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input lhn_pass_t                    pass,
    input logic                         lk_valid,
    input logic                         lk_unknown,
    input logic                         lk_hit,
    input logic        [      WAYS-1:0] lk_ue_tag,
    input logic        [MAX_AGENTS-1:0] unknown_agents,
    input logic                         take,
    input lhn_action_t                  act_unknown,
    input lhn_action_t                  act
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  logic                  decide;
  logic                  decide_agent;
  logic                  decide_dma;
  logic [MAX_AGENTS-1:0] q_bit;

  assign decide       = take && pass.kind == PASS_DECIDE && !pass.install;
  assign decide_agent = decide && pass.dma == DMA_NONE;
  assign decide_dma   = decide && pass.dma != DMA_NONE;
  assign q_bit        = MAX_AGENTS'(1) << pass.agent;

  // SELECTION
  a_taken_when_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> lk_valid && lk_unknown ||
      pass.kind == PASS_BINV && lk_valid && lk_ue_tag != '0 || pass.install);
  a_repick_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass.valid && pass.install |-> take && pass.kind == PASS_DECIDE);
  a_unknown_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass.valid && pass.active && pass.kind == PASS_DECIDE && lk_valid && lk_unknown &&
      pass.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK,
                          REQ_EVICT} |-> take);
  a_unknown_action_used :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> act == $past(act_unknown));

  // EVERY ROW SNOOPS U
  a_snoop_u :
  assert property (@(posedge clk) disable iff (!rst_n) decide_agent |->
      act_unknown.snp_valid == ((unknown_agents & AGENT_MASK) != '0) &&
      act_unknown.snp_op == SNP_UNIQUE && act_unknown.snp_targets == (unknown_agents & AGENT_MASK));

  // Only a WriteBack or Evict can come from an agent in out wait or out.
  a_requester_in_u :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_agent && !(pass.opcode inside {REQ_WRITE_BACK, REQ_EVICT}) |->
      (act_unknown.snp_targets & q_bit) != '0);
  a_no_forward :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !act_unknown.cd_if_nofwd &&
      act_unknown.fwd_agent == '0 && act_unknown.fwd_txn == '0 && !act_unknown.snp_keep_dirty);

  // DMA ROWS SNOOP U ALONE
  a_dma_unknown_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass.valid && pass.active && pass.kind == PASS_DECIDE && pass.dma != DMA_NONE && lk_valid &&
      lk_unknown |-> take);
  a_dma_snoop_u :
  assert property (@(posedge clk) disable iff (!rst_n) decide_dma && act_unknown.decided |->
      act_unknown.snp_valid == ((unknown_agents & AGENT_MASK) != '0) &&
      act_unknown.snp_targets == (unknown_agents & AGENT_MASK) &&
      act_unknown.snp_op == (pass.dma == DMA_READ ? SNP_UNIQUE : act_unknown.snp_op) &&
      act_unknown.snp_op inside {SNP_UNIQUE, SNP_INVALIDATE});
  a_dma_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) decide_dma && pass.dma == DMA_READ |->
      act_unknown.dma_data && (act_unknown.mrd_if_nodata != act_unknown.mrd_todo) &&
      !act_unknown.takes_dirty);
  a_dma_write_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_dma && pass.dma == DMA_WRITE && act_unknown.decided |-> act_unknown.mwr_todo &&
      act_unknown.merge_take == (act_unknown.snp_valid && act_unknown.snp_op == SNP_UNIQUE));
  a_dma_parked_idle :
  assert property (@(posedge clk) disable iff (!rst_n) decide_dma && !act_unknown.decided |->
      pass.dma == DMA_WRITE && (act_unknown.dma_park != act_unknown.merge_park) &&
      !act_unknown.snp_valid && !act_unknown.wr_b_valid && !act_unknown.wr_a_valid);
  a_dma_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) decide_dma |-> !act_unknown.wr_a_valid &&
      !act_unknown.cd_todo && !act_unknown.rsp_todo && !act_unknown.need_ack);

  // OUTCOMES
  a_no_victim :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !act_unknown.binv_alloc &&
      !act_unknown.inst_wait && !act_unknown.repass);
  a_read_grant_from_answers :
  assert property (@(posedge clk) disable iff (!rst_n) decide && act_unknown.cd_todo |->
      act_unknown.cd_state == ST_E && act_unknown.mrd_if_nodata && !act_unknown.mrd_todo);
  a_writeback_no_gowrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && pass.opcode inside {REQ_WRITE_BACK, REQ_EVICT} |->
      act_unknown.rsp_op == RSP_COMP && !act_unknown.write_back && !act_unknown.takes_dirty);
  a_installed_for_requester :
  assert property (@(posedge clk) disable iff (!rst_n) decide && act_unknown.wr_a_valid |->
      act_unknown.cd_todo && act_unknown.wr_a_word.presence == q_bit &&
      act_unknown.wr_a_word.fstate == FS_UNIQUE);
  a_rewritten_for_requester :
  assert property (@(posedge clk) disable iff (!rst_n) decide && act_unknown.wr_b_valid |->
      act_unknown.wr_b_word.presence == (act_unknown.cd_todo ? q_bit : '0));
  a_repick_entry_only :
  assert property (@(posedge clk) disable iff (!rst_n) take && pass.install |->
      act_unknown.inst_done && !act_unknown.decided && !act_unknown.snp_valid &&
      !act_unknown.rsp_todo && !act_unknown.cd_todo && !act_unknown.mrd_todo);
  a_repick_unique_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && pass.install && act_unknown.wr_a_valid |-> act_unknown.wr_a_word.presence == q_bit);
  a_quarantined_miss_free_way_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && !lk_hit |-> !act_unknown.wr_b_valid);

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^pass;

endmodule
