// P5 decision of a pass: table, unknown presence, walker and DMA rows, held in P6.
module lhn_tracker_p5
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned NUM_AGENTS   = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input lhn_mode_t                  mode,
    input logic      [MAX_AGENTS-1:0] agent_unknown,
    input lhn_pass_t                  p5,

    // LOOKUP RESULT
    input logic                        lk_valid,
    input logic                        lk_hit,
    input logic           [ WAY_W-1:0] lk_hit_way,
    input lhn_fword_t                  lk_hit_word,
    input logic                        lk_free_valid,
    input logic           [ WAY_W-1:0] lk_free_way,
    input logic                        lk_victim_valid,
    input logic           [ WAY_W-1:0] lk_victim_way,
    input lhn_fword_t                  lk_victim_word,
    input logic           [LINE_W-1:0] lk_victim_line,
    input logic                        lk_corrected,
    input logic           [  WAYS-1:0] lk_ue_tag,
    input logic                        lk_unknown,
    input logic                        lk_walk_valid,
    input logic           [ WAY_W-1:0] lk_walk_way,
    input logic           [LINE_W-1:0] lk_walk_line,
    input lhn_fword_t                  lk_walk_word,
    input logic                        lk_walk_lost,
    input lhn_win_entry_t              lk_win_entry,

    // TRACKER STATE
    input logic       [RSVD_TRACKERS-1:0]                 rsvd_alloc,
    input logic       [RSVD_TRACKERS-1:0]                 rsvd_installed,
    input logic       [RSVD_TRACKERS-1:0][ SET_W_MAX-1:0] rsvd_set,
    input logic       [RSVD_TRACKERS-1:0][     WAY_W-1:0] rsvd_way,
    input logic       [RSVD_TRACKERS-1:0][    LINE_W-1:0] rsvd_new_line,
    input lhn_fword_t [RSVD_TRACKERS-1:0]                 rsvd_new_word,
    input logic       [RSVD_TRACKERS-1:0]                 rsvd_walk,
    input logic       [RSVD_TRACKERS-1:0][MAX_AGENTS-1:0] rsvd_mask,
    input logic       [ NUM_TRACKERS-1:0]                 w_done,
    input logic       [ NUM_TRACKERS-1:0]                 w_full,
    input logic                                           merge_room,

    // DECISION AND WALKER RESULT
    output lhn_action_t                act,
    output logic                       walk_res_valid,
    output logic                       walk_res_found,
    output logic                       walk_res_alloc,
    output logic           [WAY_W-1:0] walk_res_way,
    output lhn_win_entry_t             walk_res_entry
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;
  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  // BACK-INVALIDATION VIEW
  lhn_binv_view_t binv_view;
  logic [RSVD_W-1:0] p5_rsvd;
  logic [RSVD_TRACKERS-1:0] rsvd_avail;
  lhn_action_t act_table;
  lhn_action_t act_unknown;
  lhn_action_t act_next;
  logic unknown_take;
  logic unknown_take_raw;
  logic [MAX_AGENTS-1:0] unknown_agents;
  lhn_action_t act_dma;
  logic p5_dma;

  assign p5_rsvd = RSVD_W'(p5.trk - TRK_W'(GEN_TRACKERS));
  assign binv_view.installed = rsvd_installed[p5_rsvd];
  assign binv_view.way = rsvd_way[p5_rsvd];
  assign binv_view.new_line = rsvd_new_line[p5_rsvd];
  assign binv_view.new_word = rsvd_new_word[p5_rsvd];
  assign binv_view.walk = rsvd_walk[p5_rsvd] && (p5.kind == PASS_BINV);
  assign binv_view.walk_mask = rsvd_mask[p5_rsvd];

  // A reserved tracker taken by the pass in P6 is not yet marked in the table.
  assign rsvd_avail = ~rsvd_alloc &
      ~((act.valid && act.binv_alloc) ? (RSVD_TRACKERS'(1) << act.binv_idx) : '0);

  lhn_tracker_decide #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_decide (
      .pass           (p5),
      .lk_valid       (lk_valid),
      .lk_hit         (lk_hit),
      .lk_hit_way     (lk_hit_way),
      .lk_hit_word    (lk_hit_word),
      .lk_free_valid  (lk_free_valid),
      .lk_free_way    (lk_free_way),
      .lk_victim_valid(lk_victim_valid),
      .lk_victim_way  (lk_victim_way),
      .lk_victim_word (lk_victim_word),
      .lk_victim_line (lk_victim_line),
      .lk_corrected   (lk_corrected),
      .mode           (mode),
      .rsvd_avail     (rsvd_avail),
      .binv           (binv_view),
      .act            (act_table)
  );

  // UNKNOWN PRESENCE
  assign unknown_agents = mode.agent_enable | agent_unknown;

  lhn_tracker_unknown #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_unknown (
      .pass          (p5),
      .lk_valid      (lk_valid),
      .lk_unknown    (lk_unknown),
      .lk_hit        (lk_hit),
      .lk_hit_way    (lk_hit_way),
      .lk_free_valid (lk_free_valid),
      .lk_free_way   (lk_free_way),
      .lk_corrected  (lk_corrected),
      .lk_ue_tag     (lk_ue_tag),
      .unknown_agents(unknown_agents),
      .rsvd_alloc    (rsvd_alloc),
      .rsvd_installed(rsvd_installed),
      .rsvd_set      (rsvd_set),
      .rsvd_way      (rsvd_way),
      .binv          (binv_view),
      .w_done        (w_done[IDX_W'(p5.trk)]),
      .w_full        (w_full[IDX_W'(p5.trk)]),
      .merge_room    (merge_room),
      .take          (unknown_take_raw),
      .act           (act_unknown)
  );

  // WALKER DECISION
  lhn_action_t act_walk;
  logic walk_take;
  logic walk_found_next;
  logic walk_alloc_next;

  lhn_tracker_walk #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_walk (
      .pass          (p5),
      .lk_valid      (lk_valid),
      .lk_hit        (lk_hit),
      .lk_hit_way    (lk_hit_way),
      .lk_hit_word   (lk_hit_word),
      .lk_corrected  (lk_corrected),
      .lk_unknown    (lk_unknown),
      .lk_walk_valid (lk_walk_valid),
      .lk_walk_way   (lk_walk_way),
      .lk_walk_line  (lk_walk_line),
      .lk_walk_word  (lk_walk_word),
      .lk_walk_lost  (lk_walk_lost),
      .unknown_agents(unknown_agents),
      .rsvd_avail    (rsvd_avail),
      .binv          (binv_view),
      .take          (walk_take),
      .act           (act_walk),
      .res_found     (walk_found_next),
      .res_alloc     (walk_alloc_next)
  );

  // Walker passes and the back-invalidations they start decide on their own.
  assign unknown_take = unknown_take_raw && !walk_take;
  // DMA DECISION
  lhn_tracker_dma #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_dma (
      .pass        (p5),
      .lk_valid    (lk_valid),
      .lk_hit      (lk_hit),
      .lk_hit_way  (lk_hit_way),
      .lk_hit_word (lk_hit_word),
      .lk_corrected(lk_corrected),
      .w_done      (w_done[IDX_W'(p5.trk)]),
      .w_full      (w_full[IDX_W'(p5.trk)]),
      .merge_room  (merge_room),
      .act         (act_dma)
  );

  assign p5_dma = (p5.kind == PASS_DECIDE) && (p5.dma != DMA_NONE);
  assign act_next = walk_take ? act_walk :
      (unknown_take ? act_unknown : (p5_dma ? act_dma : act_table));

  // WALKER RESULT AT P6
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_res_valid <= 1'b0;
    end else begin
      walk_res_valid <= p5.valid && p5.kind == PASS_WALK;
    end
  end

  always_ff @(posedge clk) begin
    walk_res_found <= walk_found_next;
    walk_res_alloc <= walk_alloc_next;
    walk_res_way   <= p5.walk_window ? p5.walk_from : lk_walk_way;
    walk_res_entry <= lk_win_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) act <= '0;
    else act <= act_next;
  end

endmodule
