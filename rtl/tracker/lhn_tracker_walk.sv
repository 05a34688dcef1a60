// P5 decision of walker passes and of the back-invalidations they start.
module lhn_tracker_walk
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input lhn_pass_t                          pass,
    input logic                               lk_valid,
    input logic                               lk_hit,
    input logic           [        WAY_W-1:0] lk_hit_way,
    input lhn_fword_t                         lk_hit_word,
    input logic                               lk_corrected,
    input logic                               lk_unknown,
    input logic                               lk_walk_valid,
    input logic           [        WAY_W-1:0] lk_walk_way,
    input logic           [       LINE_W-1:0] lk_walk_line,
    input lhn_fword_t                         lk_walk_word,
    input logic                               lk_walk_lost,
    input logic           [   MAX_AGENTS-1:0] unknown_agents,
    input logic           [RSVD_TRACKERS-1:0] rsvd_avail,
    input lhn_binv_view_t                     binv,

    output logic        take,
    output lhn_action_t act,
    output logic        res_found,
    output logic        res_alloc
);

  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  // FIRST FREE RESERVED TRACKER
  logic              rsvd_any;
  logic [RSVD_W-1:0] rsvd_pick;

  always_comb begin
    rsvd_any  = |rsvd_avail;
    rsvd_pick = '0;
    for (int i = RSVD_TRACKERS - 1; i >= 0; i--) begin
      if (rsvd_avail[i]) rsvd_pick = RSVD_W'(i);
    end
  end

  // LINE VIEW OF A WALKER BACK-INVALIDATION
  logic                        at_way;
  logic                        live;
  logic       [MAX_AGENTS-1:0] holders;
  logic       [MAX_AGENTS-1:0] targets;
  logic       [MAX_AGENTS-1:0] remain;
  logic                        owner_gone;
  lhn_fword_t                  kept_word;

  always_comb begin
    at_way = lk_valid && lk_hit && (lk_hit_way == binv.way);
    live = at_way && (lk_hit_word.fstate != FS_INVALID);
    holders = live ? (lk_hit_word.presence & AGENT_MASK) : '0;
    targets = holders & binv.walk_mask;
    remain = holders & ~targets;
    owner_gone = (lk_hit_word.fstate == FS_UNIQUE || lk_hit_word.fstate == FS_OWNED) &&
        targets[lk_hit_word.owner];

    // The walker marked the way evicting, and its own pass clears the mark.
    kept_word = '0;
    if (|remain) begin
      kept_word.fstate   = owner_gone ? FS_SHARED : lk_hit_word.fstate;
      kept_word.owner    = lk_hit_word.owner;
      kept_word.presence = remain;
    end
  end

  // DECISION
  always_comb begin
    act        = '0;
    act.valid  = pass.valid;
    act.trk    = pass.trk;
    act.kind   = pass.kind;
    act.lookup = pass.lookup;
    act.line   = pass.line;
    act.set    = pass.set;
    act.snp_op = SNP_UNIQUE;
    take       = 1'b0;
    res_found  = 1'b0;
    res_alloc  = 1'b0;

    if (pass.kind == PASS_WALK) begin
      take      = 1'b1;
      res_found = lk_walk_valid && !pass.walk_window;
      res_alloc = res_found && rsvd_any;
      // A lost state word is left as it is, so that the line keeps unknown
      // presence until the back-invalidation snoops every agent that may hold it.
      if (pass.valid && res_alloc) begin
        act.wr_b_valid         = !lk_walk_lost;
        act.wr_b_way           = lk_walk_way;
        act.wr_b_word          = lk_walk_word;
        act.wr_b_word.evicting = 1'b1;
        act.binv_alloc         = 1'b1;
        act.binv_idx           = rsvd_pick;
        act.binv_line          = lk_walk_line;
        act.binv_way           = lk_walk_way;
        act.binv_walk          = 1'b1;
        act.binv_mask          = pass.walk_mask;
      end
    end else if (pass.kind == PASS_BINV && binv.walk) begin
      take = 1'b1;
      if (pass.valid && !binv.installed) begin
        if (lk_unknown) begin
          // Holders cannot be read, so every agent that may hold the line is
          // snooped and the entry is written empty. A waiting pass is dropped.
          if (pass.active) begin
            act.binv_install = 1'b1;
            act.snp_valid    = |(unknown_agents & AGENT_MASK);
            act.snp_targets  = unknown_agents & AGENT_MASK;
            act.wr_b_valid   = 1'b1;
            act.wr_b_way     = binv.way;
            act.wr_b_word    = '0;
          end
        end else if (!live) begin
          // The line left the way. A tombstone there is cleared.
          act.binv_install = 1'b1;
          act.wr_b_valid   = at_way && lk_hit_word.evicting;
          act.wr_b_way     = binv.way;
          act.wr_b_word    = '0;
        end else if (pass.active) begin
          act.binv_install = 1'b1;
          act.snp_valid    = |targets;
          act.snp_targets  = targets;
          act.wr_b_valid   = 1'b1;
          act.wr_b_way     = binv.way;
          act.wr_b_word    = kept_word;
        end
      end
    end

    act.wr_valid = act.wr_b_valid || (lk_valid && lk_corrected);
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{pass.inserted, pass.agent, pass.txn, pass.opcode, pass.atomic,
                           pass.corr_drop, pass.corr_shared, pass.snp_agent, pass.dma, pass.walk_from, pass.install, binv.new_line,
                           binv.new_word};

endmodule
