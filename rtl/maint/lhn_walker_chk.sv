// Assertions on the walker's passes and agent removal states.
module lhn_walker_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS   = 32,
    parameter int unsigned QUIET_CYCLES = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cand_valid,
    input logic                  cand_take,
    input logic                  cand_ready,
    input logic [MAX_AGENTS-1:0] cand_mask,
    input logic                  cand_window,
    input logic                  scrub_take,
    input logic                  scrub_en,
    input logic                  res_valid,
    input logic                  inflight_q,
    input logic [MAX_AGENTS-1:0] removing_q,
    input logic [MAX_AGENTS-1:0] drained_q,
    input logic [MAX_AGENTS-1:0] walking_q,
    input logic [MAX_AGENTS-1:0] flush_wait_q,
    input logic [MAX_AGENTS-1:0] out_wait_q,
    input logic [MAX_AGENTS-1:0] make_out,
    input logic [MAX_AGENTS-1:0] snp_owed,
    input logic [MAX_AGENTS-1:0] ingress_busy,
    input logic [MAX_AGENTS-1:0] trk_busy,
    input logic [MAX_AGENTS-1:0] out_q,
    input logic                  round_q,
    input logic                  tail_q,
    input logic [MAX_AGENTS-1:0] round_mask_q
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  // PASS HANDSHAKE
  // A pass is loaded into the tracker's walk stage once, with the stage's ready.
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take == (cand_valid && cand_ready));

  a_loaded_once :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take |=> !cand_valid);

  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> !inflight_q);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> inflight_q);

  a_window_no_mask :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && cand_window |-> cand_mask == '0);

  // Scrub passes start only while scrub is enabled
  a_scrub_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_take |-> scrub_en);

  // AGENT STATES
  a_agents_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((removing_q | out_q | drained_q | walking_q | flush_wait_q | out_wait_q) & ~AGENT_MASK) ==
      '0);

  a_out_not_removing :
  assert property (@(posedge clk) disable iff (!rst_n) (out_q & removing_q) == '0);

  a_steps_in_removal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((drained_q | walking_q | flush_wait_q | out_wait_q) & ~removing_q) == '0);

  a_steps_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drained_q & walking_q) == '0 && (walking_q & flush_wait_q) == '0 &&
      (drained_q & flush_wait_q) == '0 &&
      (out_wait_q & (drained_q | walking_q)) == '0);

  a_out_owes_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (make_out & snp_owed) == '0);

  // BUSY HISTORY
  // Reset to busy, so that no agent looks idle before it has been seen idle.
  logic [MAX_AGENTS-1:0] busy_now;
  logic [MAX_AGENTS-1:0] busy_past[QUIET_CYCLES];
  logic [MAX_AGENTS-1:0] busy_recent;

  assign busy_now = ingress_busy | trk_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < int'(QUIET_CYCLES); i++) busy_past[i] <= '1;
    end else begin
      busy_past[0] <= busy_now;
      for (int i = 1; i < int'(QUIET_CYCLES); i++) busy_past[i] <= busy_past[i-1];
    end
  end

  always_comb begin
    busy_recent = busy_now;
    for (int i = 0; i < int'(QUIET_CYCLES); i++) busy_recent = busy_recent | busy_past[i];
  end

  // A late WriteBack or Evict keeps its agent in removal while ingress or a
  // tracker holds it, and for QUIET_CYCLES more cycles that cover the pipeline
  // between the two views.
  a_out_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (make_out & busy_recent) == '0);

  a_out_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      make_out == (out_wait_q & ~snp_owed & ~busy_recent));

  a_walking_in_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_q != '0 |-> (round_q || tail_q) && ((walking_q & ~round_mask_q) == '0));

  // An agent leaves removal only through out.
  a_removal_ends_out :
  assert property (@(posedge clk) disable iff (!rst_n) (($past(
      removing_q
  ) & ~removing_q) & ~out_q) == '0);

endmodule
