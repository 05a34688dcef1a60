module tb_walker;
  import lhn_pkg::*;

  localparam int unsigned NUM_AGENTS = 8;
  localparam int unsigned FILTER_SETS = 64;
  localparam int unsigned RESULT_DELAY = 5;  // P1 take to the result at P6
  localparam int unsigned PASS_GAP = 16;  // at least one walker pass in sixteen cycles
  localparam int unsigned WATCHDOG = 400000;

  // CLOCK, RESET AND DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lhn_maint_if maint ();
  lhn_csr_if csr ();
  lhn_walk_if walk ();

  lhn_walker #(
      .NUM_AGENTS (NUM_AGENTS),
      .FILTER_SETS(FILTER_SETS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .maint(maint.walker),
      .csr  (csr.walker),
      .walk (walk.walker)
  );

  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // FILTER MODEL
  // Presence of every way. A walk result names the lowest way at or above the
  // pass's way that is held by an agent of its mask, as the filter lookup does.
  logic [MAX_AGENTS-1:0] presence[FILTER_SETS][WAYS];

  function automatic logic [MAX_AGENTS-1:0] all_presence();
    logic [MAX_AGENTS-1:0] acc;
    acc = '0;
    for (int s = 0; s < int'(FILTER_SETS); s++) begin
      for (int w = 0; w < int'(WAYS); w++) acc |= presence[s][w];
    end
    return acc;
  endfunction

  task automatic fill_filter(input int unsigned density);
    for (int s = 0; s < int'(FILTER_SETS); s++) begin
      for (int w = 0; w < int'(WAYS); w++) begin
        presence[s][w] = ($urandom() % 100 < density) ?
            (MAX_AGENTS'($urandom()) & MAX_AGENTS'((1 << NUM_AGENTS) - 1)) : '0;
      end
    end
  endtask

  // PIPELINE MODEL
  // The tracker's walk stage loads the walker candidate when P1 has room for
  // it by chance, or once it has waited URGENT_WAIT cycles, when P1 puts the
  // walker first. The pass is answered RESULT_DELAY cycles after its load.
  typedef struct {
    logic [SET_W_MAX-1:0]   set;
    logic [WAY_W-1:0] from;
    logic [MAX_AGENTS-1:0]  mask;
    logic                   window;
    int unsigned            due;
  } pass_t;

  pass_t inflight[$];
  int unsigned accept_percent;
  int unsigned waited;
  localparam int unsigned URGENT_WAIT = 9;
  int unsigned alloc_percent;
  int unsigned last_take;
  logic had_work;
  int unsigned max_gap;

  // Reserved trackers in use, each busy for a random time after a walk result.
  int unsigned rsvd_left[RSVD_TRACKERS];

  // Observed passes
  int unsigned walk_passes;
  int unsigned scrub_passes;
  int unsigned window_passes;
  int unsigned alloc_results;
  int unsigned no_tracker_results;
  logic [SET_W_MAX-1:0] expect_scrub_set;
  logic [SET_W_MAX-1:0] expect_walk_set;
  logic [WAY_W-1:0] expect_walk_from;
  logic walk_retry_same;
  int unsigned scrubs_since_walk;
  int unsigned max_scrubs_between_walks;

  // FILTER READ WINDOW MODEL
  lhn_win_entry_t win_answer;

  always @(negedge clk) begin
    if (!rst_n) begin
      walk.cand_ready = 1'b0;
    end else begin
      walk.cand_ready = (waited >= URGENT_WAIT) || ($urandom() % 100 < accept_percent);
    end
  end

  always @(posedge clk) begin
    pass_t p;
    if (!rst_n) begin
      inflight.delete();
      walk.res_valid  <= 1'b0;
      walk.rsvd_alloc <= '0;
      walk.rsvd_free  <= '0;
      foreach (rsvd_left[i]) rsvd_left[i] = 0;
      last_take = cycle;
      waited = 0;
    end else begin
      cycle++;

      // passes taken this cycle
      if (walk.cand_valid && !walk.cand_ready) waited++;
      else waited = 0;
      if (walk.cand_valid && walk.cand_ready) begin
        p.set = walk.cand_set;
        p.from = walk.cand_from;
        p.mask = walk.cand_mask;
        p.window = walk.cand_window;
        p.due = cycle + RESULT_DELAY;
        inflight.push_back(p);
        if (had_work && cycle - last_take > max_gap) max_gap = cycle - last_take;
        last_take = cycle;
        check_pass(p);
      end
      had_work = walk.cand_valid || inflight.size() != 0 || walk.res_valid;
      if (!had_work) last_take = cycle;

      // result of the oldest pass
      walk.res_valid <= 1'b0;
      if (inflight.size() != 0 && inflight[0].due == cycle) begin
        p = inflight.pop_front();
        answer(p);
      end

      for (int i = 0; i < int'(RSVD_TRACKERS); i++) begin
        walk.rsvd_free[i] <= rsvd_left[i] == 1;
        if (rsvd_left[i] != 0) rsvd_left[i]--;
      end
      for (int i = 0; i < int'(RSVD_TRACKERS); i++) walk.rsvd_alloc[i] <= rsvd_left[i] != 0;
    end
  end

  // One walker pass at a time, in set order, resuming after the way taken.
  task automatic check_pass(input pass_t p);
    if (inflight.size() > 1) fail("a second walker pass while one is in the pipeline");
    if (p.window) begin
      window_passes++;
      if (p.set != maint.win_set || p.from != maint.win_way) fail("window pass names another way");
    end else if (p.mask == '0) begin
      scrub_passes++;
      scrubs_since_walk++;
      if (p.set != expect_scrub_set) begin
        fail($sformatf("scrub pass on set %0d, expected %0d", p.set, expect_scrub_set));
      end
      expect_scrub_set = (expect_scrub_set + 1) % FILTER_SETS;
    end else begin
      walk_passes++;
      if (scrubs_since_walk > max_scrubs_between_walks)
        max_scrubs_between_walks = scrubs_since_walk;
      scrubs_since_walk = 0;
      if (p.set != expect_walk_set || p.from != expect_walk_from) begin
        fail($sformatf(
             "walk pass on set %0d way %0d, expected set %0d way %0d",
             p.set,
             p.from,
             expect_walk_set,
             expect_walk_from
             ));
      end
    end
  endtask

  task automatic answer(input pass_t p);
    int   found_way;
    logic alloc;
    int   free_idx;

    found_way = -1;
    if (!p.window && p.mask != '0) begin
      for (int w = int'(WAYS) - 1; w >= int'(p.from); w--) begin
        if ((presence[p.set][w] & p.mask) != '0) found_way = w;
      end
    end

    free_idx = -1;
    for (int i = int'(RSVD_TRACKERS) - 1; i >= 0; i--) if (rsvd_left[i] == 0) free_idx = i;
    alloc = found_way >= 0 && free_idx >= 0 && ($urandom() % 100 < alloc_percent);

    walk.res_valid <= 1'b1;
    walk.res_found <= found_way >= 0;
    walk.res_alloc <= alloc;
    walk.res_way   <= (found_way >= 0) ? WAY_W'(found_way) : WAY_W'($urandom());
    walk.res_entry <= win_answer;

    // The back-invalidation removes the mask's agents from the way.
    if (alloc) begin
      alloc_results++;
      presence[p.set][found_way] &= ~p.mask;
      rsvd_left[free_idx] = 1 + $urandom_range(40);
    end else if (found_way >= 0) begin
      no_tracker_results++;
    end

    // next walk pass expected
    if (!p.window && p.mask != '0) begin
      if (found_way >= 0 && !alloc) begin
        expect_walk_from = WAY_W'(found_way);
      end else if (found_way >= 0 && found_way != int'(WAYS) - 1) begin
        expect_walk_from = WAY_W'(found_way + 1);
      end else begin
        expect_walk_from = '0;
        expect_walk_set  = (expect_walk_set + 1) % FILTER_SETS;
      end
    end
  endtask

  // OUT REFERENCE
  // An agent in out wait goes out in the cycle after the first one in which
  // the snoop unit owes it nothing and neither ingress nor the tracker has
  // shown it busy for OUT_QUIET samples in a row, this one included.
  localparam int unsigned OUT_QUIET = 4;

  int unsigned idle_run[MAX_AGENTS];
  logic [MAX_AGENTS-1:0] out_expect;
  logic [MAX_AGENTS-1:0] out_before;
  int unsigned outs_checked;

  always @(posedge clk) begin
    logic [MAX_AGENTS-1:0] out_rise;
    logic [MAX_AGENTS-1:0] in_out_wait;
    if (!rst_n) begin
      foreach (idle_run[a]) idle_run[a] = 0;
      out_expect = '0;
      out_before = '0;
    end else begin
      out_rise = maint.agent_out & ~out_before;
      if (out_rise != out_expect) begin
        fail($sformatf("agents out %b, reference %b", out_rise, out_expect));
      end
      outs_checked += $countones(out_expect);

      in_out_wait = csr.agent_removing & ~csr.agent_unknown;
      for (int a = 0; a < int'(MAX_AGENTS); a++) begin
        if (csr.agent_ingress_busy[a] || csr.agent_trk_busy[a]) idle_run[a] = 0;
        else if (idle_run[a] < OUT_QUIET) idle_run[a]++;
        out_expect[a] = in_out_wait[a] && !csr.agent_snp_owed[a] && idle_run[a] == OUT_QUIET;
      end
      out_before = maint.agent_out;
    end
  end

  // AGENT SIDE
  task automatic idle_inputs();
    maint.agent_en = '1;
    maint.flush_start = 1'b0;
    maint.flush_done_wr = '0;
    maint.scrub_en = 1'b0;
    maint.scrub_interval = 24'd16;
    maint.win_start = 1'b0;
    maint.win_set = '0;
    maint.win_way = '0;
    csr.agent_ingress_busy = '0;
    csr.agent_trk_busy = '0;
    csr.agent_snp_owed = '0;
    csr.flt_quarantined = 1'b0;
    win_answer = '0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expect_scrub_set = '0;
    expect_walk_set = '0;
    expect_walk_from = '0;
  endtask

  function automatic logic rsvd_busy();
    for (int i = 0; i < int'(RSVD_TRACKERS); i++) if (rsvd_left[i] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Waits until the agent is out or the cycle limit passes.
  task automatic wait_out(input int agent, input int unsigned limit);
    int unsigned n;
    n = 0;
    while (!maint.agent_out[agent] && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  // REMOVAL OF ONE AGENT WITH TRAFFIC IN FLIGHT
  task automatic removal_basic(input int agent, input logic quarantine);
    int unsigned n;
    logic [MAX_AGENTS-1:0] bit_a;

    bit_a = MAX_AGENTS'(1) << agent;
    fill_filter(40);
    csr.flt_quarantined = quarantine;
    csr.agent_ingress_busy = bit_a;
    csr.agent_trk_busy = bit_a;
    maint.agent_en = ~bit_a;
    repeat (3) @(negedge clk);
    if (maint.agent_removing !== bit_a) fail("AGENT_REMOVING not set after the AGENT_EN write");

    // No walk while the agent is busy.
    repeat (50) begin
      @(negedge clk);
      if (walk.cand_valid && walk.cand_mask != '0) fail("walk started before the agent drained");
      if (maint.agent_out[agent]) fail("out before drained");
    end
    csr.agent_ingress_busy = '0;
    repeat (2) @(negedge clk);
    if (walk.cand_valid && walk.cand_mask != '0) fail("walk started with a tracker held");
    csr.agent_trk_busy = '0;

    // The walk clears the agent from every entry, and it is out only after
    // the reserved trackers of the round have finished.
    n = 0;
    while (!maint.agent_out[agent] && !maint.agent_flush_wait[agent] && n < 50000) begin
      @(negedge clk);
      n++;
      if ((maint.agent_out[agent] || maint.agent_flush_wait[agent]) && rsvd_busy())
        fail("removal finished with a back-invalidation in flight");
    end
    if ((all_presence() & bit_a) != '0) fail("agent left in the filter after its walk");

    if (quarantine) begin
      if (!maint.agent_flush_wait[agent] || maint.agent_out[agent])
        fail("quarantined filter: agent not waiting for AGENT_FLUSH_DONE");
      repeat (20) @(negedge clk);
      if (maint.agent_out[agent]) fail("out without AGENT_FLUSH_DONE");
      maint.flush_done_wr = bit_a;
      @(negedge clk);
      maint.flush_done_wr = '0;
      @(negedge clk);
    end
    if (!maint.agent_out[agent]) fail($sformatf("agent %0d not out", agent));
    if (maint.agent_removing[agent]) fail("AGENT_REMOVING still set when out");
    if (maint.agent_flush_wait[agent]) fail("AGENT_FLUSH_WAIT still set when out");
    if (csr.agent_out !== maint.agent_out) fail("csr and maint views of AGENT_OUT differ");

    // Enabled again.
    maint.agent_en = '1;
    repeat (2) @(negedge clk);
    if (maint.agent_out[agent]) fail("AGENT_OUT still set after the enable");
    csr.flt_quarantined = 1'b0;
  endtask

  // OUT HELD BY OWED SNOOP FLITS
  task automatic removal_snoop_owed(input int agent, input logic quarantine);
    int unsigned n;
    logic [MAX_AGENTS-1:0] bit_a;

    bit_a = MAX_AGENTS'(1) << agent;
    fill_filter(30);
    csr.flt_quarantined = quarantine;
    csr.agent_snp_owed = bit_a;
    maint.agent_en = ~bit_a;
    repeat (3) @(negedge clk);
    if (!csr.agent_unknown[agent]) fail("removing agent left out of the unknown-presence set");

    n = 0;
    while (csr.agent_unknown[agent] && !maint.agent_flush_wait[agent] && n < 50000) begin
      @(negedge clk);
      n++;
    end
    if (quarantine) begin
      if (!maint.agent_flush_wait[agent]) fail("quarantined filter: no AGENT_FLUSH_WAIT");
      maint.flush_done_wr = bit_a;
      @(negedge clk);
      maint.flush_done_wr = '0;
      @(negedge clk);
    end
    if (csr.agent_unknown[agent]) fail("done agent still in the unknown-presence set");

    // Out waits for the snoop unit.
    repeat (30) begin
      @(negedge clk);
      if (maint.agent_out[agent]) fail("out while snoop flits are owed");
      if (!maint.agent_removing[agent]) fail("AGENT_REMOVING cleared before out");
    end
    csr.agent_snp_owed = '0;
    repeat (2) @(negedge clk);
    if (!maint.agent_out[agent]) fail("not out after the owed flits were sent");
    if (maint.agent_removing[agent] || maint.agent_flush_wait[agent])
      fail("removal bits still set when out");

    maint.agent_en = '1;
    repeat (2) @(negedge clk);
    csr.flt_quarantined = 1'b0;
  endtask

  // OUT WITH A LATE REQUEST
  // A late request holds the agent in removal while ingress or a tracker holds
  // it, in the cycles between the two, and for OUT_QUIET samples after the
  // tracker is freed. With a quarantined filter out follows AGENT_FLUSH_DONE.
  task automatic removal_late_request(input int agent, input logic quarantine);
    int unsigned n;
    logic [MAX_AGENTS-1:0] bit_a;

    bit_a = MAX_AGENTS'(1) << agent;
    fill_filter(30);
    csr.flt_quarantined = quarantine;
    maint.agent_en = ~bit_a;
    n = 0;
    while (!maint.removal_busy && n < 50000) begin
      @(negedge clk);
      n++;
    end
    if (!maint.removal_busy) fail("walk round never started");

    // The request is sent during the walk.
    csr.agent_ingress_busy = bit_a;
    n = 0;
    while (csr.agent_unknown[agent] && !maint.agent_flush_wait[agent] && n < 50000) begin
      @(negedge clk);
      n++;
    end
    if (quarantine) begin
      if (!maint.agent_flush_wait[agent]) fail("quarantined filter: no AGENT_FLUSH_WAIT");
      maint.flush_done_wr = bit_a;
      @(negedge clk);
      maint.flush_done_wr = '0;
    end
    @(negedge clk);
    if (csr.agent_unknown[agent]) fail("done agent still in the unknown-presence set");
    repeat (30) begin
      @(negedge clk);
      if (maint.agent_out[agent]) fail("out while ingress holds a late request");
    end

    // Two cycles in neither view, then a tracker.
    csr.agent_ingress_busy = '0;
    repeat (2) @(negedge clk);
    if (maint.agent_out[agent]) fail("out while a late request is between ingress and a tracker");
    csr.agent_trk_busy = bit_a;
    repeat (60) begin
      @(negedge clk);
      if (maint.agent_out[agent]) fail("out while a tracker serves a late request");
      if (!maint.agent_removing[agent]) fail("AGENT_REMOVING cleared before out");
    end

    csr.agent_trk_busy = '0;
    n = 0;
    while (!maint.agent_out[agent] && n < 20) begin
      @(negedge clk);
      n++;
    end
    if (n != OUT_QUIET) begin
      fail($sformatf("out %0d cycles after the tracker was freed, expected %0d", n, OUT_QUIET));
    end
    if (maint.agent_removing[agent] || maint.agent_flush_wait[agent])
      fail("removal bits still set when out");

    maint.agent_en = '1;
    repeat (2) @(negedge clk);
    csr.flt_quarantined = 1'b0;
  endtask

  // A bit set again during removal takes effect when the agent is out.
  task automatic removal_enable_early(input int agent);
    logic [MAX_AGENTS-1:0] bit_a;
    logic seen_out;

    bit_a = MAX_AGENTS'(1) << agent;
    fill_filter(20);
    maint.agent_en = ~bit_a;
    repeat (2) @(negedge clk);
    maint.agent_en = '1;
    seen_out = 1'b0;
    repeat (40000) begin
      @(negedge clk);
      if (maint.agent_out[agent]) seen_out = 1'b1;
      if (!maint.agent_removing[agent]) break;
    end
    repeat (2) @(negedge clk);
    if (!seen_out) fail("early enable skipped the out state");
    if (maint.agent_out[agent] || maint.agent_removing[agent]) fail("early enable not applied");
    if ((all_presence() & bit_a) != '0) fail("agent left in the filter after early enable");
  endtask

  // Several agents at once.
  task automatic removal_several();
    logic [MAX_AGENTS-1:0] mask;

    fill_filter(50);
    mask = MAX_AGENTS'(8'b1010_0110);
    maint.agent_en = ~mask;
    repeat (100000) begin
      @(negedge clk);
      if ((maint.agent_out & mask) == mask) break;
    end
    if ((maint.agent_out & mask) != mask) fail("several agents: not all out");
    if ((all_presence() & mask) != '0) fail("several agents: left in the filter");
    if ((maint.agent_out & ~mask) != '0) fail("several agents: another agent out");
    maint.agent_en = '1;
    repeat (3) @(negedge clk);
  endtask

  // FILTER FLUSH
  task automatic flush();
    int unsigned n;

    fill_filter(60);
    maint.flush_start = 1'b1;
    @(negedge clk);
    maint.flush_start = 1'b0;
    if (!maint.flush_busy) fail("FLUSH_CTRL.busy not set by the write");
    n = 0;
    while (maint.flush_busy && n < 60000) begin
      @(negedge clk);
      n++;
      if (!maint.flush_busy && rsvd_busy()) fail("flush done with a back-invalidation in flight");
      // a second start during the flush changes nothing
      if (n == 10) begin
        maint.flush_start = 1'b1;
        @(negedge clk);
        maint.flush_start = 1'b0;
      end
    end
    if (maint.flush_busy) fail("flush did not finish");
    if (all_presence() != '0) fail("valid entries left after the flush");
    repeat (40) begin
      @(negedge clk);
      if (maint.flush_busy || (walk.cand_valid && walk.cand_mask != '0))
        fail("second flush started by a write during the first");
    end
  endtask

  // SCRUB
  task automatic scrub(input int unsigned interval);
    int unsigned start_passes;
    int unsigned start_cycle;

    maint.scrub_interval = 24'(interval);
    maint.scrub_en = 1'b1;
    start_passes = scrub_passes;
    start_cycle = cycle;
    while (maint.scrub_rounds < 16'd2) @(negedge clk);
    maint.scrub_en = 1'b0;
    if (scrub_passes - start_passes < 2 * FILTER_SETS)
      fail("scrub rounds counted before every set was read");
    if ((cycle - start_cycle) < 2 * FILTER_SETS * interval)
      fail($sformatf("scrub faster than its interval: %0d cycles", cycle - start_cycle));
    repeat (3 * interval + 20) @(negedge clk);
  endtask

  // A flush beside scrub at an interval below the pass latency. The round and
  // scrub take turns, so the flush finishes and no two scrub passes come
  // between walk passes.
  task automatic flush_beside_scrub(input int unsigned interval);
    maint.scrub_interval = 24'(interval);
    maint.scrub_en = 1'b1;
    repeat (50) @(negedge clk);
    scrubs_since_walk = 0;
    max_scrubs_between_walks = 0;
    flush();
    maint.scrub_en = 1'b0;
    $display("scrub passes between walk passes beside scrub at interval %0d: at most %0d",
             interval, max_scrubs_between_walks);
    if (max_scrubs_between_walks > 1) begin
      fail($sformatf("%0d scrub passes between two walk passes of a flush", max_scrubs_between_walks
           ));
    end
    repeat (3 * interval + 20) @(negedge clk);
  endtask

  // READ WINDOW
  task automatic window();
    maint.win_set = SET_W_MAX'(37);
    maint.win_way = WAY_W'(9);
    win_answer = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    maint.win_start = 1'b1;
    @(negedge clk);
    maint.win_start = 1'b0;
    if (!maint.win_busy || maint.win_valid) fail("window not busy after its write");
    repeat (200) begin
      @(negedge clk);
      if (maint.win_valid) break;
    end
    if (!maint.win_valid || maint.win_busy) fail("window read did not finish");
    if (maint.win_entry !== win_answer) fail("window entry is not the pass result");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    outs_checked = 0;
    cycle = 0;
    max_gap = 0;
    accept_percent = 20;
    alloc_percent = 70;
    apply_reset();

    removal_basic(3, 1'b0);
    removal_basic(5, 1'b1);
    removal_enable_early(1);
    removal_snoop_owed(6, 1'b0);
    removal_snoop_owed(7, 1'b1);
    removal_late_request(4, 1'b1);
    removal_late_request(2, 1'b0);
    removal_several();
    flush();
    window();

    // Starved pipeline: the walker is taken only when urgent.
    accept_percent = 0;
    flush();
    removal_basic(0, 1'b0);
    $display("largest gap between walker passes while busy: %0d cycles", max_gap);
    if (max_gap > PASS_GAP) fail($sformatf("walker waited %0d cycles for a pass", max_gap));

    accept_percent = 30;
    scrub(3);
    window();
    flush_beside_scrub(1);
    flush_beside_scrub(5);

    // Reset in the middle of a removal clears every state.
    fill_filter(60);
    maint.agent_en = ~MAX_AGENTS'(4);
    repeat (300) @(negedge clk);
    apply_reset();
    @(negedge clk);
    if (maint.agent_removing != '0 || maint.agent_out != '0 || maint.flush_busy || walk.cand_valid)
      fail("state left after reset");
    removal_basic(2, 1'b0);

    $display("walk passes %0d, scrub passes %0d, window passes %0d", walk_passes, scrub_passes,
             window_passes);
    $display("back-invalidations %0d, passes without a tracker %0d", alloc_results,
             no_tracker_results);
    $display("agents out checked against the reference %0d", outs_checked);
    if (alloc_results == 0 || no_tracker_results == 0 || window_passes == 0 || outs_checked == 0)
      fail("a scenario was never reached");

    if (errors == 0) begin
      $display("PASS tb_walker");
      $finish;
    end else begin
      $display("FAIL tb_walker: %0d errors", errors);
      $fatal(1, "tb_walker failed");
    end
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_walker: watchdog");
    $fatal(1);
  end

endmodule
