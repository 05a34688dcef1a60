// Filter walker: agent removal, filter flush, scrub and the filter read window.
module lhn_walker
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS  = 32,
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic clk,
    input logic rst_n,

    lhn_maint_if.walker maint,
    lhn_csr_if.walker   csr,
    lhn_walk_if.walker  walk
);

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);
  localparam int unsigned QUIET_CYCLES = 3;  // idle samples before the one that drains or makes out
  localparam int unsigned QUIET_W = 2;
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(FILTER_SETS - 1);
  localparam logic [WAY_W-1:0] LAST_WAY = WAY_W'(WAYS - 1);

  typedef logic [MAX_AGENTS-1:0] agent_vec_t;

  typedef enum logic [1:0] {
    KIND_WALK   = 2'd0,
    KIND_SCRUB  = 2'd1,
    KIND_WINDOW = 2'd2
  } pass_kind_e;

  // AGENT REMOVAL STATE
  agent_vec_t removing_q;  // AGENT_EN cleared, not out yet
  agent_vec_t drained_q;  // waits for a walk round
  agent_vec_t walking_q;  // in the round under way
  agent_vec_t flush_wait_q;
  agent_vec_t out_wait_q;  // done, messages still owed
  agent_vec_t out_q;
  logic [QUIET_W-1:0] quiet_q[MAX_AGENTS];

  // ROUND STATE
  logic round_q;  // visiting the sets
  logic tail_q;  // waiting for the round's back-invalidations
  logic tail_snap_q;  // reserved trackers not sampled yet
  logic round_flush_q;
  agent_vec_t round_mask_q;
  logic [SET_W-1:0] set_q;
  logic [WAY_W-1:0] from_q;
  logic [RSVD_TRACKERS-1:0] tail_wait_q;
  logic flush_pending_q;

  // SCRUB AND WINDOW STATE
  logic [23:0] scrub_timer_q;
  logic scrub_pending_q;
  logic [SET_W-1:0] scrub_set_q;
  logic [15:0] scrub_rounds_q;
  logic walk_turn_q;  // the last pass was scrub, so a round step goes next
  logic win_pending_q;
  logic win_stale_q;  // the window pass in flight has been replaced
  logic win_valid_q;
  lhn_win_entry_t win_entry_q;

  // PASS IN FLIGHT
  logic inflight_q;
  pass_kind_e inflight_kind_q;
  logic cand_take;  // loaded into the tracker's walk stage

  // EVENTS OF THIS CYCLE
  logic round_start;
  logic round_end;
  logic tail_done;
  logic res_walk;
  logic res_scrub;
  logic res_window;
  logic cand_walk;
  logic cand_scrub;
  logic cand_window;
  agent_vec_t removal_done;
  agent_vec_t make_out;
  agent_vec_t enable_again;

  // PASS CHOICE
  // One walker pass is in the pipeline at a time. The window goes first.
  // Scrub and the round take turns, because a scrub interval shorter than
  // the pass latency keeps a scrub pass due whenever the walker is free.
  always_comb begin
    cand_window = win_pending_q;
    cand_scrub  = !cand_window && scrub_pending_q && maint.scrub_en && !(round_q && walk_turn_q);
    cand_walk   = !cand_window && !cand_scrub && round_q;
  end

  assign walk.cand_valid = !inflight_q && (cand_window || cand_scrub || cand_walk);
  assign walk.cand_set = cand_window ? maint.win_set : SET_W_MAX'(cand_scrub ? scrub_set_q : set_q);
  assign walk.cand_from = cand_window ? maint.win_way : (cand_scrub ? '0 : from_q);
  assign walk.cand_mask = cand_walk ? round_mask_q : '0;
  assign walk.cand_window = cand_window;
  assign cand_take = walk.cand_valid && walk.cand_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q      <= 1'b0;
      inflight_kind_q <= KIND_WALK;
    end else begin
      if (cand_take) begin
        inflight_q      <= 1'b1;
        inflight_kind_q <= cand_window ? KIND_WINDOW : (cand_scrub ? KIND_SCRUB : KIND_WALK);
      end else if (walk.res_valid) begin
        inflight_q <= 1'b0;
      end
    end
  end

  assign res_walk   = walk.res_valid && inflight_kind_q == KIND_WALK;
  assign res_scrub  = walk.res_valid && inflight_kind_q == KIND_SCRUB;
  assign res_window = walk.res_valid && inflight_kind_q == KIND_WINDOW;

  // DRAIN
  // An agent is idle when ingress holds nothing of it and it has no tracker.
  // Both views lag the pipeline by a cycle or two, and a request between them
  // shows in neither, so drain and out both need the agent idle in several
  // cycles in a row. The count runs through every step of the removal.
  agent_vec_t quiet;
  agent_vec_t settled;  // quiet now and in the QUIET_CYCLES before

  assign quiet = ~csr.agent_ingress_busy & ~csr.agent_trk_busy;

  for (genvar a = 0; a < int'(MAX_AGENTS); a++) begin : g_quiet
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quiet_q[a] <= '0;
      end else if (!removing_q[a] || !quiet[a]) begin
        quiet_q[a] <= '0;
      end else if (quiet_q[a] != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q[a] <= quiet_q[a] + QUIET_W'(1);
      end
    end
  end

  agent_vec_t now_drained;

  always_comb begin
    for (int a = 0; a < int'(MAX_AGENTS); a++) begin
      settled[a] = quiet[a] && quiet_q[a] == QUIET_W'(QUIET_CYCLES);
      now_drained[a] = removing_q[a] && !drained_q[a] && !walking_q[a] && !flush_wait_q[a] &&
          !out_wait_q[a] && settled[a];
    end
  end

  // ROUNDS
  // A round visits every set once for the agents drained at its start, or
  // for every agent when it is a flush. Agents drained later wait for the
  // next round.
  logic last_step;

  assign round_start = !round_q && !tail_q && (flush_pending_q || (|drained_q));
  assign last_step = res_walk && set_q == LAST_SET &&
      (!walk.res_found || (walk.res_alloc && walk.res_way == LAST_WAY));
  assign round_end = last_step;
  assign tail_done = tail_q && !tail_snap_q && (tail_wait_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_q       <= 1'b0;
      tail_q        <= 1'b0;
      tail_snap_q   <= 1'b0;
      tail_wait_q   <= '0;
      round_flush_q <= 1'b0;
      round_mask_q  <= '0;
      set_q         <= '0;
      from_q        <= '0;
    end else begin
      if (round_start) begin
        round_q       <= 1'b1;
        round_flush_q <= flush_pending_q;
        round_mask_q  <= flush_pending_q ? AGENT_MASK : drained_q;
        set_q         <= '0;
        from_q        <= '0;
      end else if (res_walk) begin
        if (walk.res_found && !walk.res_alloc) begin
          from_q <= walk.res_way;
        end else if (walk.res_found && walk.res_way != LAST_WAY) begin
          from_q <= walk.res_way + WAY_W'(1);
        end else begin
          from_q <= '0;
          set_q  <= set_q + SET_W'(1);
          if (last_step) round_q <= 1'b0;
        end
      end

      // The last pass may have taken a reserved tracker at P6, which the
      // table shows a cycle later, so the snapshot waits one cycle. A tracker
      // counts as done at its free event, because it may be taken again in the
      // same cycle and then never shows free. The free event arrives registered,
      // a cycle after the table cleared the tracker, and is then still applied.
      if (round_end) begin
        tail_q      <= 1'b1;
        tail_snap_q <= 1'b1;
      end else if (tail_snap_q) begin
        tail_snap_q <= 1'b0;
        tail_wait_q <= walk.rsvd_alloc;
      end else if (tail_q) begin
        tail_wait_q <= tail_wait_q & walk.rsvd_alloc & ~walk.rsvd_free;
        if (tail_done) tail_q <= 1'b0;
      end
    end
  end

  // FLUSH REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
    end else if (round_start) begin
      flush_pending_q <= 1'b0;
    end else if (maint.flush_start && !maint.flush_busy) begin
      flush_pending_q <= 1'b1;
    end
  end

  assign maint.flush_busy = flush_pending_q || ((round_q || tail_q) && round_flush_q);
  assign maint.flush_done_event = tail_done && round_flush_q;
  assign maint.removal_busy = |walking_q;

  // AGENT STATES
  // The removal is done after the round when no way is quarantined, and
  // otherwise when software confirms the flush of its cache. The agent then
  // leaves the unknown-presence snoop set and goes out once the snoop unit
  // owes it no flit and it is settled. A job chosen at P5 in the cycle of the
  // change is offered to the snoop unit a cycle later, which the owed view
  // already includes.
  logic safe;

  assign safe = !csr.flt_quarantined;

  always_comb begin
    removal_done = '0;
    if (tail_done) removal_done = safe ? walking_q : '0;
    removal_done = removal_done | (flush_wait_q & ~out_wait_q & maint.flush_done_wr);
    // A WriteBack or Evict that the agent sent after it drained may still wait
    // in ingress, in the pipeline or in a tracker, and its Comp must reach the
    // agent before out. Out waits for it even when its tracker waits for
    // another agent's snoop answer.
    make_out = out_wait_q & ~csr.agent_snp_owed & ~csr.agent_ingress_busy;
    make_out = make_out & settled;
    enable_again = out_q & maint.agent_en & AGENT_MASK;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      removing_q   <= '0;
      drained_q    <= '0;
      walking_q    <= '0;
      flush_wait_q <= '0;
      out_wait_q   <= '0;
      out_q        <= '0;
    end else begin
      removing_q <= (removing_q & ~make_out) |
          (~removing_q & ~out_q & ~maint.agent_en & AGENT_MASK);
      drained_q <= (drained_q & ~(round_start ? drained_q : '0)) | now_drained;
      walking_q <= (walking_q & ~(tail_done ? walking_q : '0)) | (round_start ? drained_q : '0);
      flush_wait_q <= (flush_wait_q & ~make_out) | ((tail_done && !safe) ? walking_q : '0);
      out_wait_q <= (out_wait_q & ~make_out) | removal_done;
      out_q <= (out_q & ~enable_again) | make_out;
    end
  end

  assign csr.agent_removing = removing_q;
  assign csr.agent_out = out_q;
  assign csr.agent_unknown = removing_q & ~out_wait_q;
  assign maint.agent_removing = removing_q;
  assign maint.agent_flush_wait = flush_wait_q;
  assign maint.agent_out = out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) maint.agent_out_event <= 1'b0;
    else maint.agent_out_event <= |make_out;
  end

  // SCRUB
  // The timer runs while scrub is enabled and restarts when a pass is
  // requested. A request waits while an earlier one is pending.
  // Clearing the enable drops a request that is still waiting. Otherwise the
  // pass would run after the clear, or at once after a quick enable again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer_q   <= '0;
      scrub_pending_q <= 1'b0;
      scrub_set_q     <= '0;
      scrub_rounds_q  <= '0;
      walk_turn_q     <= 1'b0;
    end else begin
      if (!maint.scrub_en) begin
        scrub_timer_q   <= '0;
        scrub_pending_q <= 1'b0;
      end else if (!scrub_pending_q && scrub_timer_q + 24'd1 >= maint.scrub_interval) begin
        scrub_timer_q   <= '0;
        scrub_pending_q <= 1'b1;
      end else if (!scrub_pending_q) begin
        scrub_timer_q <= scrub_timer_q + 24'd1;
      end

      if (cand_take && cand_scrub) begin
        scrub_pending_q <= 1'b0;
        walk_turn_q     <= 1'b1;
      end else if (cand_take && cand_walk) begin
        walk_turn_q <= 1'b0;
      end

      if (res_scrub) begin
        scrub_set_q <= scrub_set_q + SET_W'(1);
        if (scrub_set_q == LAST_SET && scrub_rounds_q != '1) begin
          scrub_rounds_q <= scrub_rounds_q + 16'd1;
        end
      end
    end
  end

  assign maint.scrub_rounds = scrub_rounds_q;

  // READ WINDOW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_pending_q <= 1'b0;
      win_stale_q   <= 1'b0;
      win_valid_q   <= 1'b0;
      win_entry_q   <= '0;
    end else begin
      if (maint.win_start) begin
        win_pending_q <= 1'b1;
        win_valid_q   <= 1'b0;
        win_stale_q   <= inflight_q && inflight_kind_q == KIND_WINDOW && !walk.res_valid;
      end else begin
        if (cand_take && cand_window) win_pending_q <= 1'b0;
        if (res_window) begin
          win_stale_q <= 1'b0;
          if (!win_stale_q) begin
            win_valid_q <= 1'b1;
            win_entry_q <= walk.res_entry;
          end
        end
      end
    end
  end

  assign maint.win_busy  = win_pending_q || (inflight_q && inflight_kind_q == KIND_WINDOW);
  assign maint.win_valid = win_valid_q;
  assign maint.win_entry = win_entry_q;

endmodule
