// WALKER TEST HELPERS

// A line of the given set that no other test of this file uses
function automatic line_t walk_line(int set, int k);
  return line_at(set, 40 + k);
endfunction

function automatic logic [MAX_AGENTS-1:0] holders_now(line_t line);
  logic [MAX_AGENTS-1:0] holders = '0;
  for (int a = 0; a < NUM_AGENTS; a++) holders[a] = lhn_ref::state_of(a, line) != ST_I;
  return holders;
endfunction

// FILTER CONTENTS
// The stored entry of a line against the holders in the reference model. A line that
// nobody holds must have no entry, not even a tombstone.
function automatic void expect_entry(line_t line, string what);
  logic [MAX_AGENTS-1:0] holders = holders_now(line);
  int way = way_of(line);
  int uniques = 0;
  int owners = 0;
  int owner = 0;
  lhn_fword_t word;
  lhn_fstate_e fstate;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    lhn_state_e st = lhn_ref::state_of(a, line);
    if (is_unique(st)) begin
      uniques++;
      owner = a;
    end
    if (st == ST_O) begin
      owners++;
      owner = a;
    end
  end
  if (holders == 0) begin
    check(way < 0, $sformatf(
          "%s: line %h has an entry in way %0d of set %0d and no holder",
          what,
          line,
          way,
          set_of(
              line
          )
          ));
    return;
  end
  if (way < 0) begin
    tb_error($sformatf("%s: line %h is held by %h and has no filter entry", what, line, holders));
    return;
  end
  word   = word_of(entry_of(row_peek(set_of(line)), way));
  fstate = uniques != 0 ? FS_UNIQUE : owners != 0 ? FS_OWNED : FS_SHARED;
  check(word.presence == holders, $sformatf(
        "%s: line %h has presence %h in the filter, holders %h in the model",
        what,
        line,
        word.presence,
        holders
        ));
  check(word.fstate == fstate, $sformatf(
        "%s: line %h is %s in the filter, %s expected from the holders",
        what,
        line,
        word.fstate.name(),
        fstate.name()
        ));
  if (fstate != FS_SHARED)
    check(int'(word.owner) == owner, $sformatf(
          "%s: line %h has owner %0d in the filter, %0d in the model", what, line, word.owner, owner
          ));
  check(!word.evicting, $sformatf("%s: line %h is left evicting", what, line));
endfunction

// SNOOPS OF THE WALK
// Every (agent, line) pair of the expected set gets exactly one SnpUnique from a
// reserved tracker from entry first of walk_snoops on, and nothing else is snooped there.
typedef int walk_pairs_t[string];

function automatic string pair_key(int agent, line_t line);
  return $sformatf("%0d:%h", agent, line);
endfunction

function automatic void add_pairs(ref walk_pairs_t pairs, input line_t line,
                                  input logic [31:0] agents_mask);
  logic [MAX_AGENTS-1:0] holders = holders_now(line);
  for (int a = 0; a < NUM_AGENTS; a++)
  if (holders[a] && agents_mask[a]) pairs[pair_key(a, line)] = 0;
endfunction

function automatic void expect_walk_snoops(int first, ref walk_pairs_t pairs, input string what);
  for (int i = first; i < walk_snoops.size(); i++) begin
    string key = pair_key(walk_snoops[i].target, walk_snoops[i].line);
    check(walk_snoops[i].opcode == SNP_UNIQUE, $sformatf(
          "%s: back-invalidation snoop of opcode %0d to agent %0d line %h",
          what,
          walk_snoops[i].opcode,
          walk_snoops[i].target,
          walk_snoops[i].line
          ));
    if (!pairs.exists(key)) begin
      tb_error($sformatf(
               "%s: back-invalidation snoop to agent %0d line %h, which it must not get",
               what,
               walk_snoops[i].target,
               walk_snoops[i].line
               ));
      continue;
    end
    pairs[key]++;
    check(pairs[key] == 1, $sformatf("%s: second back-invalidation snoop for %s", what, key));
  end
  foreach (pairs[key])
  check(pairs[key] != 0, $sformatf("%s: no back-invalidation snoop for agent:line %s", what, key));
endfunction

function automatic int walk_snoops_to(int first, int agent);
  int count = 0;
  for (int i = first; i < walk_snoops.size(); i++) if (walk_snoops[i].target == agent) count++;
  return count;
endfunction

task automatic wait_walk_snoop(int first, int agent, string what, int limit = 4000);
  longint since = cycle;
  while (walk_snoops_to(
      first, agent
  ) == 0) begin
    @(posedge clk);
    if (cycle - since > limit) begin
      tb_error($sformatf(
               "%s: no back-invalidation snoop to agent %0d in %0d cycles", what, agent, limit));
      return;
    end
  end
endtask

// REMOVAL STATUS IN ITS ORDER
// Each round reads AGENT_OUT, then AGENT_REMOVING and AGENT_FLUSH_WAIT. An agent
// seen out in the first read must already have left removal in the later ones. An
// agent that leaves removal between the reads shows out in the next round. One whose
// enable bit was set again during its removal may show out for one cycle only, so
// with enabled_again leaving AGENT_REMOVING ends its removal.
task automatic follow_removal(logic [31:0] victims, bit wait_allowed, int limit,
                              output longint left_at[MAX_AGENTS], input bit quiet = 0,
                              input bit enabled_again = 0);
  logic [31:0] out;
  logic [31:0] removing;
  logic [31:0] waiting;
  logic [31:0] maint;
  logic [31:0] left = '0;
  bit busy_seen = 0;
  longint since = cycle;
  for (int a = 0; a < MAX_AGENTS; a++) left_at[a] = -1;
  while ((left & victims) != victims) begin
    longint out_read_at;
    apb_read(REG_AGENT_OUT, out);
    out_read_at = cycle;
    apb_read(REG_AGENT_REMOVING, removing);
    apb_read(REG_AGENT_FLUSH_WAIT, waiting);
    apb_read(REG_MAINT_STATUS, maint);
    if (maint[1]) busy_seen = 1;
    check((out & ~victims) == 0, $sformatf(
          "AGENT_OUT %h names agents not removed (%h)", out, victims));
    check((removing & ~victims) == 0, $sformatf(
          "AGENT_REMOVING %h names agents not removed (%h)", removing, victims));
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (!victims[a] || left[a]) continue;
      if (out[a]) begin
        check(!removing[a], $sformatf("agent %0d shown out and then still in AGENT_REMOVING", a));
        check(!waiting[a], $sformatf("agent %0d shown out and then still in AGENT_FLUSH_WAIT", a));
      end
      if (waiting[a] && !wait_allowed)
        tb_error($sformatf("agent %0d in AGENT_FLUSH_WAIT with no quarantined way", a));
      if (out[a] || (enabled_again && !removing[a])) begin
        left[a] = 1'b1;
        left_at[a] = out_read_at;
        if (!quiet)
          $display("removal: agent %0d left removal at cycle %0d, AGENT_OUT %0d", a, cycle, out[a]);
        if (enabled_again) begin
          if (lhn_home_agent_status(a) == 1) void'(lhn_home_agent_out(a));
        end else if (out[a]) begin
          agents[a].credits = 0;
          u_mon.agent_out(a);
        end
      end
    end
    if (cycle - since > limit) begin
      tb_error($sformatf(
               "agents %h still in removal after %0d cycles (left %h)", victims, limit, left));
      break;
    end
  end
  if (!quiet && busy_seen) $display("removal: MAINT_STATUS.removal_busy seen by the polls");
  else if (!quiet) $display("removal: MAINT_STATUS.removal_busy never seen by the polls");
endtask

task automatic remove_now(logic [31:0] victims, string what);
  for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].stop_requests();
  remove_agents(victims);
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, victims, what);
endtask

task automatic enable_again(logic [31:0] victims);
  enable_agents(victims);
  for (int a = 0; a < NUM_AGENTS; a++)
    if (victims[a]) begin
      wait_returned_credits(a);
      agents[a].resume_requests();
    end
endtask

// DIRECTED: AN AGENT THAT HOLDS A LINE IN EVERY WAY OF A SET
// Ways 0 to 15 of one set hold the agent's lines in M, E, S beside two sharers, and
// O with a sharer (MOESI) or S beside a former owner (MESI). The walk must snoop
// the agent once for each line and nobody else, leave the other holders, and free the
// ways that only the agent held, so that eight new lines fit without a
// back-invalidation.
task automatic t_walk_full_set();
  int victim = 3;
  int group = 2;
  line_t lines[$];
  line_t outside[2];
  walk_pairs_t pairs;
  int first;
  longint left_at[MAX_AGENTS];
  for (int k = 0; k < WAYS; k++) begin
    line_t line = set_line(group, k);
    lines.push_back(line);
    case (k % 4)
      0: make_dirty(victim, line);
      1: do_request(victim, REQ_READ_UNIQUE, line);
      2: begin
        do_request(victim, REQ_READ_SHARED, line);
        do_request(10, REQ_READ_SHARED, line);
        do_request(11, REQ_READ_SHARED, line);
      end
      default:
      if (cfg_moesi) begin
        make_dirty(victim, line);
        do_request(10, REQ_READ_SHARED, line);
      end else begin
        make_dirty(10, line);
        do_request(victim, REQ_READ_SHARED, line);
      end
    endcase
  end
  for (int k = 0; k < WAYS; k++)
    check(way_of(lines[k]) >= 0, $sformatf("line %0d of the full set has no entry", k));
  outside[0] = walk_line((set_of(lines[0]) + 3) % FILTER_SETS, 0);
  outside[1] = walk_line((set_of(lines[0]) + 5) % FILTER_SETS, 0);
  make_dirty(victim, outside[0]);
  do_request(12, REQ_READ_SHARED, outside[1]);
  foreach (lines[i]) add_pairs(pairs, lines[i], 32'h1 << victim);
  add_pairs(pairs, outside[0], 32'h1 << victim);

  u_mesh.clear_stats();
  first = walk_snoops.size();
  remove_now(32'h1 << victim, "full set");
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
  wait_idle();
  expect_walk_snoops(first, pairs, "full set");
  for (int a = 0; a < NUM_AGENTS; a++)
    if (a != victim)
      check(u_mesh.snoop_to[a] == 0, $sformatf(
            "agent %0d snooped during the removal of agent %0d", a, victim));
  check(agents[victim].resident() == 0, $sformatf(
        "agent %0d out holding %0d lines", victim, agents[victim].resident()));
  foreach (lines[i]) begin
    expect_entry(lines[i], $sformatf("full set, way line %0d after the walk", i));
    if (i % 4 == 0) expect_memory(lines[i], "M line of the removed agent");
  end
  expect_entry(outside[0], "M line outside the set");
  expect_entry(outside[1], "line of another agent outside the set");
  expect_memory(outside[0], "M line outside the set");
  for (int k = 2; k < WAYS; k += 4) begin
    expect_state(10, lines[k], ST_S, "sharer beside the removed agent");
    expect_state(11, lines[k], ST_S, "sharer beside the removed agent");
    expect_state(10, lines[k+1], ST_S, "sharer of a line the removed agent owned or shared");
    if (cfg_moesi) expect_memory(lines[k+1], "Owned line of the removed agent");
  end
  expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h0, "full set");
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h0, "full set");
  expect_reg(REG_IRQ_STATUS, 32'h4, 32'h4, "full set");
  apb_write(REG_IRQ_STATUS, 32'h4);

  // the eight freed ways take new lines without a victim
  first = walk_snoops.size();
  for (int k = WAYS; k < WAYS + 8; k++) do_request(12, REQ_READ_UNIQUE, set_line(group, k));
  check(walk_snoops.size() == first, $sformatf(
        "%0d back-invalidation snoops while eight new lines took the freed ways",
        walk_snoops.size() - first
        ));
  for (int k = WAYS; k < WAYS + 8; k++) expect_state(12, set_line(group, k), ST_E, "freed way");

  enable_again(32'h1 << victim);
  do_request(victim, REQ_READ_SHARED, lines[2]);
  expect_state(victim, lines[2], ST_S, "agent enabled again");
endtask

// DIRECTED: A FLUSH WHILE A REMOVAL WALKS, AND A REMOVAL WHILE A FLUSH RUNS
// Snoop answers are held so that the first walk is still running when the second
// starts. Together they must snoop every holder of every line exactly once.
task automatic walk_holdings(int base, int victim, ref line_t lines[$], ref bit dirty[$]);
  for (int i = 0; i < 12; i++) begin
    line_t line = walk_line((base + i) % FILTER_SETS, base);
    lines.push_back(line);
    dirty.push_back(i < 4 || (i >= 6 && i < 8));
    case (i)
      0, 1, 2, 3: make_dirty(victim, line);
      4, 5: begin
        do_request(victim, REQ_READ_SHARED, line);
        do_request(9, REQ_READ_SHARED, line);
      end
      6, 7: make_dirty(9, line);
      8, 9: do_request(13, REQ_READ_UNIQUE, line);
      default: begin
        do_request(13, REQ_READ_SHARED, line);
        do_request(9, REQ_READ_SHARED, line);
      end
    endcase
  end
endtask

task automatic t_walk_flush();
  int victim = 4;
  for (int order = 0; order < 2; order++) begin
    line_t lines[$];
    bit dirty[$];
    walk_pairs_t pairs;
    int first;
    longint left_at[MAX_AGENTS];
    longint flush_start;
    int holder = order == 0 ? victim : 9;
    walk_holdings(order * 3, victim, lines, dirty);
    foreach (lines[i]) add_pairs(pairs, lines[i], 32'hFFFF_FFFF);
    apb_write(REG_IRQ_STATUS, 32'h6);
    first = walk_snoops.size();
    agents[holder].hold_snoops = 1;
    if (order == 0) begin
      remove_now(32'h1 << victim, "flush during a removal");
      wait_walk_snoop(first, victim, "removal before the flush");
      expect_reg(REG_MAINT_STATUS, 32'h1, 32'h0, "walk waiting for a held answer");
      flush_start = cycle;
      apb_write(REG_FLUSH_CTRL, 32'h1);
    end else begin
      flush_start = cycle;
      apb_write(REG_FLUSH_CTRL, 32'h1);
      wait_walk_snoop(first, holder, "flush before the removal");
      expect_reg(REG_MAINT_STATUS, 32'h1, 32'h1, "flush waiting for a held answer");
      remove_now(32'h1 << victim, "removal during a flush");
    end
    expect_reg(REG_FLUSH_CTRL, 32'hFFFF_FFFF, 32'h1, "flush started");

    // writing 0, and 1 again, during the flush changes nothing
    apb_write(REG_FLUSH_CTRL, 32'h0);
    expect_reg(REG_FLUSH_CTRL, 32'hFFFF_FFFF, 32'h1, "FLUSH_CTRL written 0 during a flush");
    apb_write(REG_FLUSH_CTRL, 32'h1);
    expect_reg(REG_FLUSH_CTRL, 32'hFFFF_FFFF, 32'h1, "FLUSH_CTRL written 1 during a flush");
    expect_reg(REG_MAINT_STATUS, 32'h1, 32'h1, "flush and removal together");
    wait_cycles(300);
    expect_reg(REG_FLUSH_CTRL, 32'h1, 32'h1, "flush held by an answer");
    begin
      logic [31:0] maint;
      apb_read(REG_MAINT_STATUS, maint);
      $display("walker: order %0d, MAINT_STATUS %h while an answer is held", order, maint);
    end
    agents[holder].hold_snoops = 0;

    follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
    poll_bit(REG_FLUSH_CTRL, 0, 1'b0, 16 * FILTER_SETS + 10000, "flush end");
    $display("walker: order %0d, flush ended %0d cycles after its write", order,
             cycle - flush_start);
    wait_idle();
    expect_walk_snoops(first, pairs,
                       order == 0 ? "flush during a removal" : "removal during a flush");
    foreach (lines[i]) begin
      for (int a = 0; a < NUM_AGENTS; a++)
      check(agents[a].state(lines[i]) == ST_I, $sformatf(
            "agent %0d holds line %h after the flush", a, lines[i]));
      expect_entry(lines[i], "after the flush and the removal");
      if (dirty[i]) expect_memory(lines[i], "dirty line after the flush and the removal");
    end
    expect_reg(REG_IRQ_STATUS, 32'h6, 32'h6, "flush done and agent out");
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h0, "flush done and agent out");
    apb_write(REG_IRQ_STATUS, 32'h6);
    enable_again(32'h1 << victim);
  end
  do_request(victim, REQ_READ_UNIQUE, walk_line(1, 9));
endtask

// DIRECTED: TWO AGENTS REMOVED BY BACK-TO-BACK WRITES
// Lines held by both, by both beside a third agent, and owned by one of them or by
// the third agent. Each removed agent gets one SnpUnique for each line it holds.
task automatic t_walk_two();
  int one = 5;
  int two = 6;
  int third = 7;
  logic [31:0] victims = (32'h1 << one) | (32'h1 << two);
  line_t lines[8];
  walk_pairs_t pairs;
  int first;
  int writes;
  longint left_at[MAX_AGENTS];
  for (int i = 0; i < 8; i++) lines[i] = walk_line(2 * i, 1);
  make_dirty(one, lines[0]);
  make_dirty(one, lines[1]);
  make_dirty(two, lines[2]);
  do_request(two, REQ_READ_UNIQUE, lines[3]);
  do_request(one, REQ_READ_SHARED, lines[4]);
  do_request(two, REQ_READ_SHARED, lines[4]);
  do_request(one, REQ_READ_SHARED, lines[5]);
  do_request(two, REQ_READ_SHARED, lines[5]);
  do_request(third, REQ_READ_SHARED, lines[5]);
  make_dirty(one, lines[6]);
  do_request(two, REQ_READ_SHARED, lines[6]);
  make_dirty(third, lines[7]);
  do_request(one, REQ_READ_SHARED, lines[7]);
  do_request(two, REQ_READ_SHARED, lines[7]);
  foreach (lines[i]) add_pairs(pairs, lines[i], victims);

  u_mesh.clear_stats();
  first  = walk_snoops.size();
  writes = enable_writes_at.size();
  agents[one].stop_requests();
  agents[two].stop_requests();
  apb_write(REG_AGENT_EN, 32'hFFFF_FFFF & ~(32'h1 << one));
  apb_write(REG_AGENT_EN, 32'hFFFF_FFFF & ~victims);
  $display("removal: AGENT_EN writes %0d cycles apart",
           enable_writes_at[writes+1] - enable_writes_at[writes]);
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, victims, "two removals");
  follow_removal(victims, 0, 20 * FILTER_SETS + 20000, left_at);
  wait_idle();
  expect_walk_snoops(first, pairs, "two removals");
  for (int a = 0; a < NUM_AGENTS; a++)
    if (!victims[a])
      check(u_mesh.snoop_to[a] == 0, $sformatf("agent %0d snooped during the two removals", a));
  check(agents[one].resident() == 0 && agents[two].resident() == 0, "a removed agent holds lines");
  foreach (lines[i]) expect_entry(lines[i], "after two removals");
  expect_state(third, lines[5], ST_S, "sharer beside two removed agents");
  expect_state(third, lines[7], cfg_moesi ? ST_O : ST_S, "owner beside two removed sharers");
  for (int i = 0; i < 3; i++) expect_memory(lines[i], "M line of a removed agent");
  expect_memory(lines[6], "line owned or shared by the removed agents");
  enable_again(victims);
  do_request(one, REQ_READ_SHARED, lines[5]);
  do_request(two, REQ_READ_UNIQUE, lines[0]);
endtask

// DIRECTED: SCRUB PASSES DURING A REMOVAL WALK
// A check bit is flipped in four rows of another agent's lines and in one row of a
// line of the agent to be removed. The walk waits on a held answer while scrub runs
// at a short interval. Scrub rounds must go on, every flipped row must be corrected
// exactly once, and the walk must still snoop the agent once for each line.
task automatic t_walk_scrub();
  int victim = 6;
  int other = 9;
  line_t own[6];
  line_t theirs[4];
  filter_row_t clean[4];
  walk_pairs_t pairs;
  logic [31:0] value;
  logic [31:0] info;
  logic [31:0] line_lo;
  int first;
  int rounds_before;
  int rounds_held;
  int interval;
  int floor_rounds;
  longint started;
  int count;
  bit line_known = 0;
  longint left_at[MAX_AGENTS];
  for (int i = 0; i < 6; i++) begin
    own[i] = walk_line(i, 2);
    make_dirty(victim, own[i]);
  end
  for (int i = 0; i < 4; i++) begin
    theirs[i] = walk_line(8 + i, 2);
    do_request(other, REQ_READ_SHARED, theirs[i]);
  end
  foreach (own[i]) add_pairs(pairs, own[i], 32'h1 << victim);
  wait_idle();
  clear_error_log();
  for (int i = 0; i < 4; i++) begin
    clean[i] = row_peek(set_of(theirs[i]));
    flip_tag(set_of(theirs[i]), way_of(theirs[i]), FILTER_TAG_W + i);
  end
  flip_state(set_of(own[0]), way_of(own[0]), FWORD_W + 2);

  apb_read(REG_MAINT_STATUS, value);
  rounds_before = int'(value[31:16]);
  if (!$value$plusargs("scrub_interval=%d", interval)) interval = 5;
  apb_write(REG_SCRUB_INTERVAL, 32'(interval));
  agents[victim].hold_snoops = 1;
  first = walk_snoops.size();
  apb_write(REG_SCRUB_CTRL, 32'h1);
  remove_now(32'h1 << victim, "scrub during a removal");
  started = cycle;
  wait_walk_snoop(first, victim, $sformatf("walk beside a scrub at interval %0d", interval));
  $display("walker: first walk snoop %0d cycles after the removal with scrub at interval %0d",
           cycle - started, interval);

  // scrub is switched off to let the rest of the case run when the walk is starved
  if (walk_snoops_to(first, victim) == 0) begin
    apb_write(REG_SCRUB_CTRL, 32'h0);
    wait_walk_snoop(first, victim, "walk with scrub switched off");
    apb_write(REG_SCRUB_CTRL, 32'h1);
  end
  apb_read(REG_MAINT_STATUS, value);
  $display("walker: %0d scrub rounds before the walk's first snoop",
           int'(value[31:16]) - rounds_before);
  rounds_before = int'(value[31:16]);
  wait_cycles(1500);
  apb_read(REG_MAINT_STATUS, value);
  rounds_held = int'(value[31:16]) - rounds_before;
  $display("walker: %0d scrub rounds while the walk waited 1,500 cycles for an answer",
           rounds_held);
  $display("walker: MAINT_STATUS %h while the walk waits for an answer", value);
  // a pass waits at most 16 cycles for the pipeline, and one round may be partial
  floor_rounds = 1500 / (16 * (interval + 17)) - 1;
  if (floor_rounds < 0) floor_rounds = 0;
  check(rounds_held >= floor_rounds, $sformatf(
        "%0d scrub rounds at interval %0d over 1,500 cycles while a removal walk waited, %0d expected",
        rounds_held,
        interval,
        floor_rounds
        ));
  agents[victim].hold_snoops = 0;
  started = cycle;
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
  if (left_at[victim] < 0) begin
    apb_write(REG_SCRUB_CTRL, 32'h0);
    follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
    apb_write(REG_SCRUB_CTRL, 32'h1);
  end
  $display("walker: agent %0d out %0d cycles after its answers were released", victim,
           left_at[victim] - started);
  apb_read(REG_MAINT_STATUS, value);
  wait_scrub_rounds(int'(value[31:16]) + 2, 8 * FILTER_SETS + 20000);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_idle();

  expect_walk_snoops(first, pairs, "scrub during a removal");
  read_count(ERR_FLT_CE, count);
  check(count == 5, $sformatf("ERR_CNT_FLT_CE %0d after five flipped rows", count));
  for (int i = 0; i < 4; i++)
    check(row_peek(set_of(theirs[i])) == clean[i], $sformatf(
          "row of set %0d not rewritten as it was before the flip", set_of(theirs[i])));
  foreach (own[i]) begin
    expect_entry(own[i], "M line after the removal beside the scrub");
    expect_memory(own[i], "M line after the removal beside the scrub");
  end
  foreach (theirs[i]) expect_entry(theirs[i], "line with a corrected row");

  // the first correction was made by a walker pass: agent and tracker 0
  apb_read(REG_ERR_INFO0, info);
  apb_read(REG_ERR_LINE_LO, line_lo);
  check(info[15:0] == 16'(ERR_FLT_CE), $sformatf(
        "ERR_INFO0 %h, a correction by a walker pass (agent and tracker 0) expected", info));
  foreach (theirs[i]) if (line_lo == theirs[i][31:0]) line_known = 1;
  if (line_lo == own[0][31:0]) line_known = 1;
  check(line_known, $sformatf("ERR_LINE_LO %h names none of the flipped lines", line_lo));
  enable_again(32'h1 << victim);
  do_request(victim, REQ_READ_SHARED, theirs[0]);
  end_errors_expected = 1;
endtask

// DIRECTED: THE READ WINDOW WHILE THE WALK PASSES THE SETS
// The removed agent shares a line of every set with another agent and holds its
// snoop answers, so the walk stops after four back-invalidations and the window reads,
// which start right after the AGENT_EN write, meet sets before and after their walk
// pass. Each read must show the entry before the walk (perhaps marked evicting) or
// after it, never anything else. A second FLT_WIN_SEL write during a read replaces
// the selection.
task automatic window_collect(output logic [31:0] status, output filter_entry_t shown);
  logic [31:0] tag_lo;
  logic [31:0] tag_hi;
  logic [31:0] presence;
  logic [31:0] state;
  lhn_fword_t word;
  logic [LINE_W-1:0] tag;
  longint since = cycle;
  forever begin
    apb_read(REG_FLT_WIN_STATUS, status);
    if (status[1]) break;
    if (cycle - since > 2000) begin
      tb_error("filter window never valid");
      break;
    end
  end
  check(!status[0], "FLT_WIN_STATUS busy and valid together");
  apb_read(REG_FLT_WIN_TAG_LO, tag_lo);
  apb_read(REG_FLT_WIN_TAG_HI, tag_hi);
  apb_read(REG_FLT_WIN_PRESENCE, presence);
  apb_read(REG_FLT_WIN_STATE, state);
  tag = LINE_W'({tag_hi[1:0], tag_lo});
  word = '0;
  word.presence = presence;
  word.fstate = lhn_fstate_e'(state[1:0]);
  word.owner = state[8:4];
  word.evicting = state[12];
  shown = '0;
  shown[FILTER_TAG_W-1:0] = tag[FILTER_TAG_W-1:0];
  shown[FILTER_TAG_W+:7] = tag_hi[14:8];
  shown[FILTER_TAG_CW+:FWORD_W] = word;
  shown[FILTER_TAG_CW+FWORD_W+:7] = state[22:16];
endtask

task automatic window_fields(int set, int way, output logic [31:0] status,
                             output filter_entry_t shown);
  apb_write(REG_FLT_WIN_SEL, {12'd0, 4'(way), 4'd0, 12'(set)});
  window_collect(status, shown);
endtask

function automatic filter_entry_t comparable(filter_entry_t entry);
  filter_entry_t kept = '0;
  kept[FILTER_TAG_W+7-1:0] = entry[FILTER_TAG_W+7-1:0];
  kept[FILTER_TAG_CW+:FWORD_W+7] = entry[FILTER_TAG_CW+:FWORD_W+7];
  return kept;
endfunction

task automatic t_walk_window();
  int victim = 7;
  int other = 9;
  line_t shared_lines[$];
  line_t own_line = walk_line(4, 3);
  line_t owned_line = walk_line(5, 3);
  line_t steady = walk_line(6, 3);
  int steady_way;
  logic [31:0] status;
  logic [31:0] value;
  filter_entry_t shown;
  lhn_fword_t word;
  int first;
  int before_walk = 0;
  int marked = 0;
  int after_walk = 0;
  longint left_at[MAX_AGENTS];
  for (int s = 0; s < FILTER_SETS; s++) begin
    shared_lines.push_back(walk_line(s, 4));
    do_request(victim, REQ_READ_SHARED, shared_lines[s]);
    do_request(other, REQ_READ_SHARED, shared_lines[s]);
  end
  make_dirty(victim, own_line);
  make_dirty(victim, owned_line);
  do_request(other, REQ_READ_SHARED, owned_line);
  do_request(other, REQ_READ_SHARED, steady);
  steady_way = way_of(steady);

  agents[victim].hold_snoops = 1;
  first = walk_snoops.size();
  remove_now(32'h1 << victim, "window during a walk");
  for (int round = 0; round < 2 * FILTER_SETS; round++) begin
    line_t line = shared_lines[(FILTER_SETS-1-round)%FILTER_SETS];
    window_fields(set_of(line), way_of(line), status, shown);
    word = word_of(shown);
    check(status[7:4] == 0, $sformatf("window status %b for a clean way", status[7:4]));
    check(shown[FILTER_TAG_W-1:0] == FILTER_TAG_W'(line >> SET_W), $sformatf(
          "window tag %h during the walk, line %h expected", shown[FILTER_TAG_W-1:0], line));
    check(word.fstate == FS_SHARED, $sformatf("window state %s during the walk", word.fstate.name()
          ));
    if (word.presence == ((32'h1 << victim) | (32'h1 << other))) begin
      if (word.evicting) marked++;
      else before_walk++;
    end else begin
      check(word.presence == 32'h1 << other && !word.evicting, $sformatf(
            "window shows presence %h evicting %0d during the walk, neither the entry before nor after it",
            word.presence,
            word.evicting
            ));
      after_walk++;
    end

    // the later of two selections wins
    if (round == FILTER_SETS) begin
      apb_write(REG_FLT_WIN_SEL, {12'd0, 4'(way_of(line)), 4'd0, 12'(set_of(line))});
      expect_reg(REG_FLT_WIN_STATUS, 32'h3, 32'h1, "FLT_WIN_STATUS right after a write");
      apb_write(REG_FLT_WIN_SEL, {12'd0, 4'(steady_way), 4'd0, 12'(set_of(steady))});
      window_collect(status, shown);
      expect_reg(REG_FLT_WIN_SEL, 32'hFFFF_FFFF, {12'd0, 4'(steady_way), 4'd0, 12'(set_of(steady))},
                 "selection replaced");
      check(comparable(shown) == comparable(entry_of(row_peek(set_of(steady)), steady_way)),
            "window after a replaced selection does not show the later way as stored");
    end
  end
  $display("walker: window of the walked lines: %0d reads before the walk, %0d marked, %0d after",
           before_walk, marked, after_walk);
  check(before_walk + marked != 0 && after_walk != 0,
        "the window reads did not meet sets both before and after their walk pass");
  agents[victim].hold_snoops = 0;
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
  wait_idle();

  // after the walk the window shows the stored rows, as the model holds them
  begin
    line_t checked[$] = shared_lines;
    checked.push_back(own_line);
    checked.push_back(owned_line);
    checked.push_back(steady);
    foreach (checked[i]) begin
      int at = way_of(checked[i]);
      expect_entry(checked[i], "after the walk");
      if (at < 0) continue;
      window_fields(set_of(checked[i]), at, status, shown);
      check(comparable(shown) == comparable(entry_of(row_peek(set_of(checked[i])), at)), $sformatf(
            "window of line %h after the walk differs from the stored way", checked[i]));
      word = word_of(shown);
      check(word.presence == holders_now(checked[i]), $sformatf(
            "window presence %h for line %h, holders %h in the model",
            word.presence,
            checked[i],
            holders_now(
                checked[i]
            )
            ));
    end
  end
  expect_memory(own_line, "M line of the removed agent");
  expect_memory(owned_line, "line the removed agent owned");
  enable_again(32'h1 << victim);
endtask

// DIRECTED: THE READ WINDOW OVER BROKEN WORDS
// A correctable tag word, an uncorrectable state word and an uncorrectable tag word,
// each read through the window of an idle set. The window shows the words as they
// were stored, with the error bits, and its pass logs the error as a walker pass:
// agent and tracker 0, and for a tag word the line with tag zero in the set.
task automatic window_broken(int set, int way, logic [3:0] errors, int code, line_t logged,
                             string what);
  filter_entry_t stored;
  filter_entry_t shown;
  logic [31:0] status;
  wait_idle();
  clear_error_log();
  stored = entry_of(row_peek(set), way);
  window_fields(set, way, status, shown);
  check(status[7:4] == errors, $sformatf(
        "%s: window error bits %b, %b expected", what, status[7:4], errors));
  check(comparable(shown) == comparable(stored), $sformatf(
        "%s: window shows %h, the way stored %h", what, comparable(shown), comparable(stored)));
  expect_reg(REG_ERR_STATUS, 32'h1, 32'h1, what);
  expect_reg(REG_ERR_INFO0, 32'hFFFF, 32'(code), what);
  expect_reg(REG_ERR_LINE_LO, 32'hFFFF_FFFF, logged[31:0], what);
  expect_reg(REG_ERR_LINE_HI, 32'hFFFF_FFFF, 32'(logged >> 32), what);
endtask

task automatic t_walk_window_errors();
  line_t tag_ce_line = walk_line(2, 5);
  line_t state_line = walk_line(3, 5);
  line_t lost = walk_line(4, 5);
  int set;
  int way;
  make_dirty(1, tag_ce_line);
  make_dirty(2, state_line);
  make_dirty(3, lost);

  set = set_of(tag_ce_line);
  way = way_of(tag_ce_line);
  flip_tag(set, way, 3);
  window_broken(set, way, 4'b0001, ERR_FLT_CE, tag_ce_line, "correctable tag word");

  set = set_of(state_line);
  way = way_of(state_line);
  break_state(state_line);
  window_broken(set, way, 4'b1000, ERR_FLT_UE_STATE, state_line, "uncorrectable state word");

  set = set_of(lost);
  way = way_of(lost);
  quarantine_line(lost);
  window_broken(set, way, 4'b0010, ERR_FLT_UE_TAG, tag_to_line(LINE_W'(0), SET_W_MAX'(set), SET_W),
                "uncorrectable tag word");
  expect_reg(REG_MAINT_STATUS, 32'h4, 32'h4, "window over a quarantined way");

  // the lines are still served
  do_request(4, REQ_READ_SHARED, tag_ce_line);
  do_request(5, REQ_READ_SHARED, state_line);
  agents[3].evict(lost);
  wait_idle();
  expect_memory(lost, "line of the quarantined way");
  end_errors_expected = 1;
endtask

// DIRECTED: ENABLED AGAIN DURING THE DRAIN, AND AFTER AGENT_OUT
// The agent has a ReadShared waiting behind an owner that answers late when its bit
// is cleared, and the bit is set again before that request completes. It must still
// be walked and go out, then come back with two credits.
task automatic t_walk_reenable();
  int victim = 8;
  int owner = 9;
  line_t late = walk_line(2, 4);
  line_t held = walk_line(3, 4);
  logic [31:0] value;
  int credits_seen;
  longint left_at[MAX_AGENTS];
  make_dirty(owner, late);
  make_dirty(victim, held);

  agents[owner].answer_hold_until = cycle + 400;
  agents[victim].request(REQ_READ_SHARED, late);
  wait_cycles(40);
  check(agents[victim].credits == REQ_CREDITS, $sformatf(
        "agent %0d holds %0d credits with its request in a tracker", victim, agents[victim].credits
        ));
  remove_now(32'h1 << victim, "enabled again during the drain");
  agents[victim].credits = 0;
  u_mon.forget_credits(victim);
  credit_agent = victim;
  credit_at.delete();
  apb_write(REG_AGENT_EN, 32'hFFFF_FFFF);
  expect_reg(REG_AGENT_EN, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "bit set during the drain reads back");
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h1 << victim, "bit set during the drain");
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "bit set during the drain");
  check(agents[victim].pend.num() == 1,
        "the request of the agent completed before the late answer");
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at, 0, 1);
  wait_idle();
  credits_seen = credit_at.size();
  credit_agent = -1;
  check(credits_seen == REQ_CREDITS, $sformatf(
        "%0d request credits to agent %0d between the removal and its return", credits_seen, victim
        ));
  if (credits_seen != 0)
    check(credit_at[0] >= left_at[victim] - 4 * 16, $sformatf(
          "credit at cycle %0d, the agent left removal only by cycle %0d",
          credit_at[0],
          left_at[victim]
          ));
  check(agents[victim].resident() == 0, $sformatf(
        "agent %0d enabled again holding %0d lines", victim, agents[victim].resident()));
  expect_memory(held, "M line of the agent enabled during its drain");
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "back after a bit set during the drain");
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h0, "back after a bit set during the drain");
  check(agents[victim].credits == REQ_CREDITS, $sformatf(
        "agent %0d holds %0d credits after it came back", victim, agents[victim].credits));
  agents[victim].resume_requests();
  do_request(victim, REQ_READ_UNIQUE, held);
  expect_state(victim, held, ST_E, "request after the return");

  // removed again, out, and enabled after AGENT_OUT
  remove_now(32'h1 << victim, "second removal");
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h1 << victim, "out");
  expect_reg(REG_AGENT_EN, 32'hFFFF_FFFF, 32'hFFFF_FFFF & ~(32'h1 << victim), "out");
  apb_write(REG_AGENT_EN, 32'hFFFF_FFFF);
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "read right after the enabling write");
  wait_returned_credits(victim);
  agents[victim].resume_requests();
  do_request(victim, REQ_READ_SHARED, late);
  expect_memory(held, "line written back by the second walk");
endtask

// DIRECTED: THE AGENT_FLUSH_WAIT HANDSHAKE
// AGENT_FLUSH_DONE written before the walk ends must do nothing, and one written
// while a snoop flit to the agent is still owed must not make it out before that
// flit leaves. The SNP link credits are held so that the unknown-presence snoops of a
// later miss in the quarantined set queue in the slice.
task automatic t_walk_flush_wait();
  int victim = NUM_AGENTS - 1;
  int group = 2;
  line_t lost = set_line(group, 0);
  line_t found = walk_line(6, 5);
  line_t probe = set_line(group, 3);
  logic [31:0] value;
  int first;
  longint left_at[MAX_AGENTS];
  longint out_at;
  make_dirty(victim, lost);
  make_dirty(victim, found);
  quarantine_line(lost);
  apb_write(REG_IRQ_EN, 32'h8);

  // written a few cycles after the removal, before sixteen sets can have been walked
  agents[victim].hold_snoops = 1;
  first = walk_snoops.size();
  remove_now(32'h1 << victim, "flush handshake");
  expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h0, "walk just started");
  apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << victim);
  wait_walk_snoop(first, victim, "flush handshake");
  agents[victim].hold_snoops = 0;
  poll_bit(REG_AGENT_FLUSH_WAIT, victim, 1'b1, 20 * FILTER_SETS + 20000, "AGENT_FLUSH_WAIT");
  wait_cycles(200);
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "AGENT_FLUSH_DONE written before the wait");
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h1 << victim, "waiting for the flush");
  expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h1 << victim, "waiting for the flush");
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "waiting for the flush");
  expect_reg(REG_IRQ_STATUS, 32'h8, 32'h8, "waiting for the flush");
  check(agents[victim].state(found) == ST_I, "the walk left the agent's line outside the set");
  expect_memory(found, "M line walked before the wait");

  // another agent's bit does nothing
  apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << 2);
  wait_cycles(20);
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "AGENT_FLUSH_DONE of an enabled agent");
  expect_reg(REG_AGENT_EN, 32'h4, 32'h4, "AGENT_FLUSH_DONE of an enabled agent");

  // the software flush of the agent
  agents[victim].evict(lost);
  wait_idle();
  check(agents[victim].resident() == 0, "the agent holds lines after its flush");

  // a snoop to the agent is owed when AGENT_FLUSH_DONE is written
  u_mesh.lcrd_stop[0] = 1;
  wait_cycles(20);
  u_mesh.clear_stats();
  agents[12].request(REQ_READ_SHARED, probe);
  wait_cycles(200);
  $display("walker: %0d snoops left with the SNP link credits held, %0d to agent %0d",
           snoop_total(), u_mesh.snoop_to[victim], victim);
  if (u_mesh.snoop_to[victim] != 0)
    tb_error("the snoop to the agent left before AGENT_FLUSH_DONE, so none was owed");
  apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << victim);
  wait_cycles(300);
  expect_reg(REG_AGENT_OUT, 32'h1 << victim, 32'h0, "a snoop flit still owed to the agent");
  expect_reg(REG_AGENT_REMOVING, 32'h1 << victim, 32'h1 << victim, "a snoop flit still owed");
  u_mesh.lcrd_stop[0] = 0;
  follow_removal(32'h1 << victim, 1, 20000, left_at);
  out_at = left_at[victim];
  wait_idle();
  check(
      u_mesh.snoop_to[victim] == 1, $sformatf(
      "%0d snoops to agent %0d for the miss in the quarantined set", u_mesh.snoop_to[victim], victim
      ));
  check(last_snoop_at[victim] < out_at, $sformatf(
        "agent %0d shown out by cycle %0d, its last snoop left at cycle %0d",
        victim,
        out_at,
        last_snoop_at[victim]
        ));
  expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h0, "out after AGENT_FLUSH_DONE");
  expect_reg(REG_IRQ_STATUS, 32'h8, 32'h0, "out after AGENT_FLUSH_DONE");
  expect_memory(lost, "line of the quarantined way");
  apb_write(REG_IRQ_EN, 32'h0);
  enable_again(32'h1 << victim);
  end_errors_expected = 1;
endtask

// DIRECTED: SCRUB INTERVAL AND ENABLE
// A round takes at least 16 counted intervals and at most 16 intervals and 16-cycle
// waits on an idle slice. With SCRUB_CTRL clear no round is counted and no flipped
// row is corrected.
task automatic scrub_spans(int interval, output longint shortest, output longint longest);
  logic [31:0] value;
  int last;
  longint marks[$];
  longint since = cycle;
  apb_write(REG_SCRUB_INTERVAL, 32'(interval));
  apb_read(REG_MAINT_STATUS, value);
  last = int'(value[31:16]);
  while (marks.size() < 4 && cycle - since < 8 * 16 * (interval + 17) + 2000) begin
    apb_read(REG_MAINT_STATUS, value);
    if (int'(value[31:16]) != last) begin
      marks.push_back(cycle);
      last = int'(value[31:16]);
    end
  end
  shortest = 0;
  longest  = 0;
  if (marks.size() < 4) begin
    tb_error($sformatf(
             "%0d scrub rounds at interval %0d in %0d cycles", marks.size(), interval, cycle - since
             ));
    return;
  end
  for (int i = 2; i < marks.size(); i++) begin
    longint span = marks[i] - marks[i-1];
    if (shortest == 0 || span < shortest) shortest = span;
    if (span > longest) longest = span;
  end
endtask

task automatic t_walk_scrub_interval();
  line_t low_line = walk_line(3, 6);
  line_t high_line = walk_line(12 % FILTER_SETS, 6);
  int intervals[3] = '{1, 7, 50};
  logic [31:0] value;
  logic [31:0] line_lo;
  int count;
  int rounds;
  make_dirty(1, low_line);
  make_dirty(2, high_line);
  wait_idle();
  clear_error_log();
  flip_tag(set_of(high_line), way_of(high_line), FILTER_TAG_W + 1);
  flip_tag(set_of(low_line), way_of(low_line), FILTER_TAG_W + 2);
  apb_write(REG_SCRUB_INTERVAL, 32'd7);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  wait_scrub_rounds(1, 4 * 16 * (7 + 17) + 2000);
  read_count(ERR_FLT_CE, count);
  check(count == 2, $sformatf("ERR_CNT_FLT_CE %0d after a round over two flipped rows", count));
  apb_read(REG_ERR_LINE_LO, line_lo);
  check(line_lo == low_line[31:0] || line_lo == high_line[31:0], $sformatf(
        "scrub logged line %h, neither of the two flipped lines", line_lo));

  // round times at three intervals
  foreach (intervals[i]) begin
    longint shortest;
    longint longest;
    scrub_spans(intervals[i], shortest, longest);
    $display("walker: scrub rounds of %0d sets at interval %0d took %0d to %0d cycles",
             FILTER_SETS, intervals[i], shortest, longest);
    check(shortest >= FILTER_SETS * intervals[i] - 8, $sformatf(
          "scrub round in %0d cycles at interval %0d, below %0d counted cycles",
          shortest,
          intervals[i],
          FILTER_SETS * intervals[i]
          ));
    check(longest <= FILTER_SETS * (intervals[i] + 17) + 64, $sformatf(
          "scrub round in %0d cycles at interval %0d on an idle slice", longest, intervals[i]));
  end

  // switched off, nothing is visited
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(100);
  apb_read(REG_MAINT_STATUS, value);
  rounds = int'(value[31:16]);
  flip_tag(set_of(low_line), way_of(low_line), FILTER_TAG_W + 3);
  wait_cycles(4 * FILTER_SETS * (50 + 17));
  expect_reg(REG_MAINT_STATUS, 32'hFFFF_0000, 32'(rounds) << 16, "scrub switched off");
  read_count(ERR_FLT_CE, count);
  check(count == 2, $sformatf("ERR_CNT_FLT_CE %0d with scrub switched off", count));
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  wait_scrub_rounds(rounds + 2, 4 * 16 * 18 + 2000);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  read_count(ERR_FLT_CE, count);
  check(count == 3, $sformatf("ERR_CNT_FLT_CE %0d after scrub was switched on again", count));
  do_request(3, REQ_READ_SHARED, low_line);
  do_request(4, REQ_READ_SHARED, high_line);
  end_errors_expected = 1;
endtask

// DIRECTED: WALKER REGISTERS FROM THE FIRST CYCLE AFTER RESET
// The first transfer is posted one edge before reset ends, so that its setup cycle is
// cycle 0. Each case resets the slice again.
task automatic reset_with_first_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                                       output logic [31:0] rdata, output bit error);
  rst_n <= 1'b0;
  repeat (9) @(posedge clk);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].reset();
  latest.delete();
  errors_before_reset += lhn_ref::errors();
  lhn_ref::reset();
  lhn_ref::configure(NUM_AGENTS, cfg_moesi, cfg_dct, FILTER_SETS);

  // posted after the driver has looked at this edge, so that it starts at the next one
  #1;
  apb_write_q = write;
  apb_addr_q = addr;
  apb_wdata_q = wdata;
  apb_done = 0;
  apb_go = 1;
  @(posedge clk);
  rst_n <= 1'b1;
  while (!apb_done) @(posedge clk);
  rdata = apb_rdata_q;
  error = apb_error_q;
endtask

task automatic wait_credits_except(int agent, int limit = 2000);
  longint since = cycle;
  forever begin
    bit all = 1;
    for (int a = 0; a < NUM_AGENTS; a++) if (a != agent && agents[a].credits < REQ_CREDITS) all = 0;
    if (all) break;
    @(posedge clk);
    if (cycle - since > limit) begin
      tb_error("request credits not returned after reset");
      break;
    end
  end
endtask

task automatic t_walk_apb_reset();
  logic [31:0] value;
  bit error;
  int victim = 9;
  longint left_at[MAX_AGENTS];
  filter_entry_t shown;
  logic [31:0] status;
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
  } reset_value_t;
  reset_value_t reads[$];
  reads.push_back('{REG_MAINT_STATUS, 32'h0});
  reads.push_back('{REG_AGENT_REMOVING, 32'h0});
  reads.push_back('{REG_AGENT_OUT, 32'h0});
  reads.push_back('{REG_AGENT_FLUSH_WAIT, 32'h0});
  reads.push_back('{REG_FLUSH_CTRL, 32'h0});
  reads.push_back('{REG_SCRUB_CTRL, 32'h0});
  reads.push_back('{REG_SCRUB_INTERVAL, 32'h0000_1000});
  reads.push_back('{REG_FLT_WIN_STATUS, 32'h0});
  reads.push_back('{REG_AGENT_EN, 32'hFFFF_FFFF});

  // reads of every walker register as the first transfer
  foreach (reads[i]) begin
    reset_with_first_access(0, reads[i].addr, '0, value, error);
    check(!error && value == reads[i].reset, $sformatf(
          "%s reads %h (PSLVERR %0d) in the first transfer after reset, %h expected",
          reg_name(
              reads[i].addr
          ),
          value,
          error,
          reads[i].reset
          ));
  end
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();

  // a flush started in cycle 0 runs after the sweep
  reset_with_first_access(1, REG_FLUSH_CTRL, 32'h1, value, error);
  check(!error, "FLUSH_CTRL write in the first cycle got PSLVERR");
  expect_reg(REG_FLUSH_CTRL, 32'h1, 32'h1, "flush written in the first cycle");
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  poll_bit(REG_FLUSH_CTRL, 0, 1'b0, 16 * FILTER_SETS + 10000, "flush from the first cycle");
  expect_reg(REG_IRQ_STATUS, 32'h2, 32'h2, "flush from the first cycle");
  wait_credits();
  do_request(1, REQ_READ_UNIQUE, walk_line(1, 6));

  // scrub enabled in the sweep with interval zero, which acts as one
  reset_with_first_access(1, REG_SCRUB_INTERVAL, 32'h0, value, error);
  check(!error, "SCRUB_INTERVAL write in the first cycle got PSLVERR");
  apb_write(REG_SCRUB_CTRL, 32'h1);
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_scrub_rounds(3, 3 * 32 * FILTER_SETS + 2000);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  expect_reg(REG_SCRUB_INTERVAL, 32'hFFFF_FFFF, 32'h0, "interval zero");
  wait_credits();

  // a window read asked in cycle 0 shows a swept way
  reset_with_first_access(1, REG_FLT_WIN_SEL, {12'd0, 4'd3, 4'd0, 12'(5 % FILTER_SETS)}, value,
                          error);
  check(!error, "FLT_WIN_SEL write in the first cycle got PSLVERR");
  window_collect(status, shown);
  check(status[7:4] == 0 && shown == '0, $sformatf(
        "window of a swept way shows status %h entry %h", status, shown));
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();

  // an agent removed in cycle 0 gets the credits of the post-sweep return, goes out and comes back
  credit_agent = victim;
  credit_at.delete();
  reset_with_first_access(1, REG_AGENT_EN, 32'hFFFF_FFFF & ~(32'h1 << victim), value, error);
  check(!error, "AGENT_EN write in the first cycle got PSLVERR");
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h1 << victim,
             "removal written in the first cycle");
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at);
  wait_credits_except(victim);
  wait_cycles(100);
  foreach (credit_at[i])
    $display(
        "walker: credit to agent %0d at cycle %0d, reset released at cycle %0d, AGENT_EN access cycle %0d",
        victim,
        credit_at[i],
        rst_release_at,
        enable_writes_at[enable_writes_at.size()-1]
    );
  check(credit_at.size() == REQ_CREDITS, $sformatf(
        "%0d request credits to agent %0d, in removal from the first cycle after reset, %0d expected",
        credit_at.size(),
        victim,
        REQ_CREDITS
        ));
  credit_agent = -1;

  // The agent resets its request state before it is enabled again.
  agents[victim].credits = 0;
  u_mon.forget_credits(victim);
  expect_reg(REG_IRQ_STATUS, 32'h4, 32'h4, "agent out after a removal in cycle 0");
  apb_write(REG_IRQ_STATUS, 32'h4);
  enable_again(32'h1 << victim);
  do_request(victim, REQ_READ_SHARED, walk_line(1, 6));
  do_request(2, REQ_READ_SHARED, walk_line(1, 6));
endtask

// TARGET: THE WALKER'S SHARE OF THE PIPELINE UNDER STREAMING TRAFFIC
// Every agent streams ReadShared misses. Scrub at interval 1 asks for a pass each cycle
// in which no pass waits, so a round of FILTER_SETS passes may take at most 16 cycles
// a set plus the one counted cycle. A removal of an idle agent that holds a few lines
// must walk every set within 16 cycles a set and the time of its back-invalidations.
localparam int SHARE_SLACK = 200;

task automatic stream_all(int except);
  u_mesh.in_delay_max  = 1;
  u_mesh.out_delay_max = 1;
  u_mesh.lcrd_hold_pct = 0;
  u_mem.read_latency   = 120;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    if (a == except) continue;
    agents[a].capacity = 8;
    agents[a].stream_next = line_t'(42'h0_0100_0000 + a);
    agents[a].stream_stride = NUM_AGENTS;
    agents[a].stream_on = 1;
  end
endtask

task automatic scrub_round_time(output longint best, output longint worst);
  logic [31:0] value;
  int start_round;
  longint marks[$];
  longint since = cycle;
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  apb_read(REG_MAINT_STATUS, value);
  start_round = int'(value[31:16]);
  while (marks.size() < 4 && cycle - since < 40 * FILTER_SETS + 20000) begin
    apb_read(REG_MAINT_STATUS, value);
    if (int'(value[31:16]) != start_round + marks.size()) marks.push_back(cycle);
  end
  apb_write(REG_SCRUB_CTRL, 32'h0);
  best  = 0;
  worst = 0;
  if (marks.size() < 4) begin
    tb_error($sformatf("%0d scrub rounds in %0d cycles", marks.size(), cycle - since));
    return;
  end
  for (int i = 1; i < marks.size(); i++) begin
    longint span = marks[i] - marks[i-1];
    if (best == 0 || span < best) best = span;
    if (span > worst) worst = span;
  end
endtask

task automatic t_walk_share();
  int victim = NUM_AGENTS - 1;
  longint idle_best;
  longint idle_worst;
  longint best;
  longint worst;
  longint beats0;
  longint cycle0;
  longint start;
  longint walk;
  longint left_at[MAX_AGENTS];
  real fill;
  for (int i = 0; i < 4; i++) make_dirty(victim, walk_line(i * FILTER_SETS / 4, 7));

  scrub_round_time(idle_best, idle_worst);
  $display("walker share: idle scrub round of %0d sets in %0d to %0d cycles", FILTER_SETS,
           idle_best, idle_worst);

  stream_all(-1);
  wait_cycles(3000);
  beats0 = u_mem.r_beats;
  cycle0 = cycle;
  scrub_round_time(best, worst);
  fill = real'(u_mem.r_beats - beats0) / real'(cycle - cycle0);
  $display(
      "walker share: scrub round of %0d sets in %0d to %0d cycles with every agent streaming, R channel %0.1f%% full (limit %0d)",
      FILTER_SETS, best, worst, fill * 100.0, 17 * FILTER_SETS + SHARE_SLACK);
  check(worst <= 17 * FILTER_SETS + SHARE_SLACK, $sformatf(
        "a scrub round of %0d sets took %0d cycles under streaming traffic, one pass in sixteen allows %0d",
        FILTER_SETS,
        worst,
        17 * FILTER_SETS + SHARE_SLACK
        ));
  check(fill >= 0.5, $sformatf("streaming traffic filled the R channel only %0.1f%%", fill * 100.0
        ));

  // the removed agent stays idle while the others stream
  agents[victim].stream_on = 0;
  wait_agent_idle(victim);
  start = cycle;
  remove_now(32'h1 << victim, "walk under streaming traffic");
  follow_removal(32'h1 << victim, 0, 20 * FILTER_SETS + 20000, left_at, 1);
  walk = left_at[victim] - start;
  $display(
      "walker share: removal walk of %0d sets in %0d cycles with the other agents streaming (limit %0d)",
      FILTER_SETS, walk, 16 * FILTER_SETS + SHARE_SLACK);
  check(walk <= 16 * FILTER_SETS + SHARE_SLACK, $sformatf(
        "a removal walk of %0d sets took %0d cycles under streaming traffic, one pass in sixteen allows %0d",
        FILTER_SETS,
        walk,
        16 * FILTER_SETS + SHARE_SLACK
        ));
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].stream_on = 0;
  wait_idle();
  check(agents[victim].resident() == 0, "the removed agent holds lines");
  enable_again(32'h1 << victim);
endtask

// DIRECTED: SCRUB ROUND COUNT AT ITS TOP
// Scrub runs at interval 1 on an idle slice until MAINT_STATUS.scrub_rounds reaches
// 0xFFFF. The count must rise by one a round and then hold 0xFFFF while rounds go on,
// which a correction made after the top shows. Reads follow each other closely at
// the start and near the top, where every step must be exactly one.
localparam int SCRUB_TOP = 'hFFFF;

task automatic scrub_count(output int rounds);
  logic [31:0] value;
  apb_read(REG_MAINT_STATUS, value);
  rounds = int'(value[31:16]);
endtask

task automatic t_walk_scrub_top();
  line_t probe = walk_line(5, 10);
  filter_row_t clean;
  int rounds;
  int last;
  int count;
  longint last_at;
  longint changed_at;
  longint started;
  longint marks[$];
  longint top_at;
  longint round_limit = FILTER_SETS * (1 + 17) + 64;
  real early_round;
  real mean_round;
  make_dirty(1, probe);
  wait_idle();
  clear_error_log();
  clean = row_peek(set_of(probe));

  // the first rounds give the round time
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  started = cycle;
  last = 0;
  while (marks.size() < 9 && cycle - started < 10 * round_limit) begin
    scrub_count(rounds);
    check(rounds == last || rounds == last + 1, $sformatf(
          "scrub_rounds went from %0d to %0d in one read", last, rounds));
    if (rounds != last) marks.push_back(cycle);
    last = rounds;
  end
  if (marks.size() < 9) begin
    tb_error($sformatf("%0d scrub rounds in %0d cycles at interval 1", marks.size(), cycle - started
             ));
    return;
  end
  early_round = real'(marks[8] - marks[0]) / 8.0;
  $display("walker: scrub round of %0d sets in %0.1f cycles at interval 1", FILTER_SETS,
           early_round);

  // far from the top, the count may not rise faster than a set a cycle, and never falls
  last_at = cycle;
  changed_at = cycle;
  while (last < SCRUB_TOP - 512) begin
    wait_cycles(1000);
    scrub_count(rounds);
    check(rounds >= last, $sformatf("scrub_rounds fell from %0d to %0d", last, rounds));
    check(rounds - last <= int'((cycle - last_at) / FILTER_SETS) + 1, $sformatf(
          "scrub_rounds rose from %0d to %0d in %0d cycles", last, rounds, cycle - last_at));
    if (rounds != last) changed_at = cycle;
    if (cycle - changed_at > 4 * round_limit) begin
      tb_error($sformatf("scrub_rounds stopped at %0d below the top", last));
      return;
    end
    last = rounds;
    last_at = cycle;
    if (tb_errors != 0) return;
  end

  // near the top, one step at a time up to 0xFFFF
  last_at = cycle;
  top_at  = -1;
  while (top_at < 0) begin
    scrub_count(rounds);
    check(rounds == last || rounds == last + 1, $sformatf(
          "scrub_rounds went from %h to %h in one read", last, rounds));
    if (rounds == SCRUB_TOP) top_at = cycle;
    if (cycle - last_at > 2 * round_limit) begin
      tb_error($sformatf("scrub_rounds stopped at %h below the top", rounds));
      return;
    end
    if (rounds != last) last_at = cycle;
    last = rounds;
    if (tb_errors != 0) return;
  end
  mean_round = real'(top_at - started) / real'(SCRUB_TOP);
  $display(
      "walker: scrub_rounds reached 0xFFFF at cycle %0d, %0d cycles after scrub started, %0.2f a round",
      top_at, top_at - started, mean_round);
  check(mean_round >= 0.9 * early_round && mean_round <= 1.1 * early_round, $sformatf(
        "0xFFFF rounds took %0.2f cycles a round, the first rounds %0.1f", mean_round, early_round
        ));

  // held at the top while rounds go on
  flip_tag(set_of(probe), way_of(probe), FILTER_TAG_W + 5);
  last_at = cycle;
  while (cycle - last_at < 4 * round_limit) begin
    scrub_count(rounds);
    if (rounds != SCRUB_TOP) begin
      tb_error($sformatf("scrub_rounds reads %h after it reached 0xFFFF", rounds));
      break;
    end
  end
  read_count(ERR_FLT_CE, count);
  check(count == 1, $sformatf(
        "ERR_CNT_FLT_CE %0d after a flip made at the top of the round count, 1 expected", count));
  check(row_peek(set_of(probe)) == clean,
        "row flipped at the top of the round count not rewritten");
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(100);
  expect_reg(REG_MAINT_STATUS, 32'hFFFF_0000, 32'hFFFF_0000, "scrub switched off at the top");
  do_request(2, REQ_READ_SHARED, probe);
  end_errors_expected = 1;
endtask

// DIRECTED: SCRUB_INTERVAL WRITTEN WHILE AN INTERVAL IS COUNTED
// Every set holds one line with a flipped check bit, so each scrub pass counts one
// ERR_FLT_CE. The specification does not say whether a new interval applies to the
// count in progress, so the checks allow the old count to finish, restart or be
// compared with the new value. A long interval cut short must give passes at the new
// interval after at most the rest of the old one. A short interval made long must
// give no pass after the first few cycles until one new interval has passed. A long
// interval made somewhat shorter shows which of the three the slice does.
localparam int RETIME_LONG = 2000;
localparam int RETIME_SHORTER = 1500;

task automatic flip_scrub_rows(ref line_t lines[$]);
  foreach (lines[i]) flip_tag(set_of(lines[i]), way_of(lines[i]), FILTER_TAG_W + 4);
endtask

// Corrections seen from now to the deadline or to the count wanted
task automatic watch_corrections(int base, int wanted, longint deadline, ref longint seen_at[$]);
  int count;
  forever begin
    read_count(ERR_FLT_CE, count);
    while (count - base > seen_at.size()) seen_at.push_back(cycle);
    if (seen_at.size() >= wanted || cycle >= deadline) return;
  end
endtask

task automatic t_walk_scrub_retime();
  line_t lines[$];
  filter_row_t clean[$];
  longint seen_at[$];
  longint first_at;
  longint written_at;
  longint limit;
  int base;
  int count;
  for (int s = 0; s < FILTER_SETS; s++) begin
    lines.push_back(walk_line(s, 11));
    do_request(1 + s % 8, REQ_READ_SHARED, lines[s]);
  end
  wait_idle();
  clear_error_log();
  foreach (lines[i]) clean.push_back(row_peek(set_of(lines[i])));

  // long to short, halfway through an interval
  apb_write(REG_SCRUB_INTERVAL, 32'(RETIME_LONG));
  flip_scrub_rows(lines);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  watch_corrections(0, 1, cycle + 2 * RETIME_LONG + 200, seen_at);
  if (seen_at.size() == 0) begin
    tb_error($sformatf(
             "no scrub pass within %0d cycles at interval %0d", 2 * RETIME_LONG + 200, RETIME_LONG
             ));
    return;
  end
  first_at = seen_at[0];
  wait_cycles(RETIME_LONG / 2 - int'(cycle - first_at));
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  written_at = cycle;
  limit = first_at + RETIME_LONG + 17 + (FILTER_SETS - 1) * (1 + 17) + 64 + 16;
  watch_corrections(0, FILTER_SETS, limit, seen_at);
  if (seen_at.size() > 1)
    $display(
        "walker: interval %0d cut to 1 at cycle %0d, %0d cycles after a pass: next pass seen %0d cycles after the write, last of %0d at %0d",
        RETIME_LONG,
        written_at,
        written_at - first_at,
        seen_at[1] - written_at,
        FILTER_SETS,
        seen_at[seen_at.size()-1] - written_at
    );
  check(seen_at.size() == FILTER_SETS, $sformatf(
        "%0d of %0d flipped rows corrected by cycle %0d, %0d cycles after interval %0d was cut to 1",
        seen_at.size(),
        FILTER_SETS,
        limit,
        limit - written_at,
        RETIME_LONG
        ));
  wait_cycles(100);
  foreach (lines[i])
    check(row_peek(set_of(lines[i])) == clean[i], $sformatf(
          "row of set %0d not rewritten after the interval was cut", set_of(lines[i])));

  // short to long; the rows are flipped once the old interval is surely over
  wait_cycles(200);
  apb_write(REG_SCRUB_INTERVAL, 32'(RETIME_LONG));
  written_at = cycle;
  wait_cycles(100);
  read_count(ERR_FLT_CE, base);
  flip_scrub_rows(lines);
  seen_at.delete();
  for (int m = 1; m <= 4; m++) begin
    watch_corrections(base, FILTER_SETS, written_at + m * RETIME_LONG - 64, seen_at);
    $display("walker: %0d passes by %0d cycles after interval 1 was made %0d", seen_at.size(),
             cycle - written_at, RETIME_LONG);
    check(seen_at.size() <= m - 1 && seen_at.size() >= m - 2, $sformatf(
          "%0d scrub passes %0d cycles after interval 1 was made %0d, %0d to %0d expected",
          seen_at.size(),
          cycle - written_at,
          RETIME_LONG,
          m - 2 < 0 ? 0 : m - 2,
          m - 1
          ));
  end
  limit = written_at + (FILTER_SETS + 1) * (RETIME_LONG + 17) + 64;
  watch_corrections(base, FILTER_SETS, limit, seen_at);
  check(seen_at.size() == FILTER_SETS, $sformatf(
        "%0d of %0d flipped rows corrected at interval %0d by cycle %0d",
        seen_at.size(),
        FILTER_SETS,
        RETIME_LONG,
        limit
        ));
  read_count(ERR_FLT_CE, count);
  check(count == 2 * FILTER_SETS, $sformatf(
        "ERR_CNT_FLT_CE %0d after two rounds of %0d flipped rows", count, FILTER_SETS));
  foreach (lines[i])
    check(row_peek(set_of(lines[i])) == clean[i], $sformatf(
          "row of set %0d not rewritten after the interval was made long", set_of(lines[i])));

  // long to somewhat shorter, halfway through an interval. The next pass may come
  // when the count reaches the new value, when the old interval ends or one new
  // interval after the write.
  base = count;
  flip_scrub_rows(lines);
  seen_at.delete();
  watch_corrections(base, 1, cycle + RETIME_LONG + 200, seen_at);
  if (seen_at.size() == 0) begin
    tb_error($sformatf(
             "no scrub pass within %0d cycles at interval %0d", RETIME_LONG + 200, RETIME_LONG));
    return;
  end
  first_at = seen_at[0];
  wait_cycles(RETIME_LONG / 2 - int'(cycle - first_at));
  apb_write(REG_SCRUB_INTERVAL, 32'(RETIME_SHORTER));
  written_at = cycle;
  watch_corrections(base, 2, written_at + RETIME_SHORTER + 64, seen_at);
  if (seen_at.size() > 1)
    $display(
        "walker: interval %0d made %0d at cycle %0d, %0d cycles after a pass: next pass seen %0d cycles after the write",
        RETIME_LONG,
        RETIME_SHORTER,
        written_at,
        written_at - first_at,
        seen_at[1] - written_at
    );
  check(seen_at.size() == 2 && seen_at[1] - written_at >= RETIME_SHORTER - RETIME_LONG / 2 - 32,
        $sformatf(
        "interval %0d made %0d %0d cycles after a pass: %0d passes by %0d cycles after the write",
        RETIME_LONG,
        RETIME_SHORTER,
        written_at - first_at,
        seen_at.size() - 1,
        cycle - written_at
        ));

  // the rest of the flipped rows at interval 1
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  watch_corrections(base, FILTER_SETS, cycle + FILTER_SETS * (1 + 17) + 64, seen_at);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  read_count(ERR_FLT_CE, count);
  check(count == 3 * FILTER_SETS, $sformatf(
        "ERR_CNT_FLT_CE %0d after three rounds of %0d flipped rows", count, FILTER_SETS));
  do_request(12, REQ_READ_UNIQUE, lines[3]);
  end_errors_expected = 1;
endtask

// DIRECTED: A FLUSH WHILE AN AGENT WAITS FOR AGENT_FLUSH_DONE
// The filter has a quarantined way, so the removed agent ends its walk in
// AGENT_FLUSH_WAIT. A flush started then must back-invalidate every other holder,
// snoop the waiting agent for nothing, finish, and leave the agent waiting until
// AGENT_FLUSH_DONE. In the second case AGENT_FLUSH_DONE is written while the flush
// waits for a held answer, and the agent must be out before the flush ends.
task automatic flush_wait_holdings(int k, ref line_t lines[$], ref bit dirty[$]);
  int others[3] = '{9, 13, 14};
  for (int i = 0; i < 9; i++) begin
    line_t line = i == 8 ? set_line(2, k + 1) : walk_line((3 * i + k) % FILTER_SETS, 12 + k);
    lines.push_back(line);
    dirty.push_back(i % 3 == 0);
    case (i % 3)
      0: make_dirty(others[i/3], line);
      1: do_request(others[i/3], REQ_READ_UNIQUE, line);
      default: begin
        do_request(others[i/3], REQ_READ_SHARED, line);
        do_request(others[(i/3+1)%3], REQ_READ_SHARED, line);
      end
    endcase
  end
endtask

task automatic t_walk_flush_in_wait();
  int victim = 5;
  int holder = 13;
  line_t lost = set_line(2, 0);
  line_t own = walk_line(7, 13);
  logic [31:0] maint;
  longint left_at[MAX_AGENTS];
  make_dirty(victim, lost);
  quarantine_line(lost);

  for (int order = 0; order < 2; order++) begin
    line_t lines[$];
    bit dirty[$];
    walk_pairs_t pairs;
    int first;
    longint flush_start;
    longint done_at;
    int victim_snoops;
    flush_wait_holdings(order * 2, lines, dirty);
    if (order == 1) make_dirty(victim, own);
    apb_write(REG_IRQ_STATUS, 32'h6);

    // the agent's walk ends in AGENT_FLUSH_WAIT
    remove_now(32'h1 << victim, "flush while an agent waits");
    poll_bit(REG_AGENT_FLUSH_WAIT, victim, 1'b1, 20 * FILTER_SETS + 20000, "AGENT_FLUSH_WAIT");
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "agent waiting before the flush");
    check(agents[victim].state(own) == ST_I, "the walk left the agent's line outside the set");
    foreach (lines[i]) add_pairs(pairs, lines[i], 32'hFFFF_FFFF);
    first = walk_snoops.size();
    u_mesh.clear_stats();
    if (order == 1) agents[holder].hold_snoops = 1;
    flush_start = cycle;
    apb_write(REG_FLUSH_CTRL, 32'h1);
    expect_reg(REG_FLUSH_CTRL, 32'hFFFF_FFFF, 32'h1, "flush started while an agent waits");
    expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h1 << victim, "flush started");

    if (order == 0) begin
      poll_bit(REG_FLUSH_CTRL, 0, 1'b0, 16 * FILTER_SETS + 10000, "flush beside a waiting agent");
      $display("walker: flush beside an agent in AGENT_FLUSH_WAIT ended %0d cycles after its write",
               cycle - flush_start);
      victim_snoops = u_mesh.snoop_to[victim];
      expect_reg(REG_IRQ_STATUS, 32'h2, 32'h2, "flush beside a waiting agent");
      wait_cycles(300);
      expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h1 << victim, "after the flush");
      expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h1 << victim, "after the flush");
      expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'h0, "after the flush");
      expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "after the flush");
      expect_reg(REG_IRQ_STATUS, 32'h8, 32'h8, "after the flush");
      expect_state(victim, lost, ST_M, "line of the quarantined way after the flush");

      // the software flush of the agent, then the handshake
      agents[victim].evict(lost);
      wait_idle();
      check(agents[victim].resident() == 0, "the agent holds lines after its flush");
      apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << victim);
      follow_removal(32'h1 << victim, 1, 20000, left_at);
      expect_memory(lost, "line of the quarantined way");
    end else begin
      wait_walk_snoop(first, holder, "flush while an agent waits");
      expect_reg(REG_FLUSH_CTRL, 32'h1, 32'h1, "flush held by an answer");
      apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << victim);
      done_at = cycle;
      follow_removal(32'h1 << victim, 1, 2000, left_at);
      $display("walker: agent %0d out %0d cycles after AGENT_FLUSH_DONE, during the flush", victim,
               left_at[victim] - done_at);
      expect_reg(REG_FLUSH_CTRL, 32'h1, 32'h1, "agent out while the flush waits for an answer");
      agents[holder].hold_snoops = 0;
      poll_bit(REG_FLUSH_CTRL, 0, 1'b0, 16 * FILTER_SETS + 10000, "flush after the agent left");
      $display("walker: flush ended %0d cycles after its write", cycle - flush_start);
      victim_snoops = u_mesh.snoop_to[victim];
      expect_memory(own, "M line walked before the flush");
    end
    wait_idle();
    apb_read(REG_MAINT_STATUS, maint);
    $display("walker: order %0d, MAINT_STATUS %h after the flush", order, maint);

    expect_walk_snoops(
        first, pairs,
        order == 0 ? "flush beside a waiting agent" : "flush with AGENT_FLUSH_DONE during it");
    check(victim_snoops == 0, $sformatf(
          "%0d snoops to agent %0d during the flush, which could find none of its lines",
          victim_snoops,
          victim
          ));
    foreach (lines[i]) begin
      for (int a = 0; a < NUM_AGENTS; a++)
      check(agents[a].state(lines[i]) == ST_I, $sformatf(
            "agent %0d holds line %h after the flush", a, lines[i]));
      expect_entry(lines[i], "after the flush");
      if (dirty[i]) expect_memory(lines[i], "dirty line after the flush");
    end
    expect_reg(REG_IRQ_STATUS, 32'hE, 32'h6, "flush done and agent out");
    expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h0, "agent out");
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "flush done and agent out");
    apb_write(REG_IRQ_STATUS, 32'h6);
    enable_again(32'h1 << victim);
  end
  do_request(victim, REQ_READ_SHARED, lost);
  end_errors_expected = 1;
endtask

// DIRECTED: THE FIRST SCRUB PASS AFTER THE ENABLE
// Every set holds a line with a flipped check bit, so every scrub pass counts one
// ERR_FLT_CE. The register description requests the first pass in cycle A+N+1, where
// A is the access cycle of the write that sets SCRUB_CTRL.enable and N the interval
// (zero acting as one). The pass reads its set in P1 no earlier than its request, so
// no read whose setup cycle is at or before the request may show it. On an idle slice
// it enters P1 at most 16 cycles after the request and is counted from the cycle after
// its P6, so every read from the request plus FIRST_PASS_COUNTED on must show it.
localparam int FIRST_PASS_COUNTED = 16 + 6;

// Flips the check bit again in every row that a pass has rewritten
task automatic reflip_rows(ref line_t lines[$], ref filter_row_t clean[$], input int skip_set = -1);
  foreach (lines[i])
    if (set_of(lines[i]) != skip_set && row_peek(set_of(lines[i])) == clean[i])
      flip_tag(set_of(lines[i]), way_of(lines[i]), FILTER_TAG_W + 4);
endtask

// Corrections read until the first pass after a request must have been counted. A
// later pass is requested at least N cycles after the first one, so below that the
// count may rise by one only.
task automatic watch_first_pass(int base, longint request, int interval, string what);
  int count;
  longint before_at = -1;
  longint after_at = -1;
  forever begin
    read_count(ERR_FLT_CE, count);
    if (read_setup_at <= request)
      check(count == base, $sformatf(
            "%s: ERR_CNT_FLT_CE %0d in a read %0d cycles before the first scrub request",
            what,
            count,
            request - read_setup_at
            ));
    if (read_setup_at <= request + interval)
      check(count <= base + 1, $sformatf(
            "%s: %0d scrub passes counted %0d cycles after the first request, interval %0d",
            what,
            count - base,
            read_setup_at - request,
            interval
            ));
    if (count == base) before_at = read_setup_at;
    else if (after_at < 0) after_at = read_setup_at;
    if (read_setup_at >= request + FIRST_PASS_COUNTED) break;
  end
  check(count > base, $sformatf(
        "%s: no scrub pass counted %0d cycles after its request", what, read_setup_at - request));
  $display("walker: %s, first scrub pass counted between reads at request %0d and %0d", what,
           before_at - request, after_at - request);
endtask

// Enables scrub and checks its first pass
task automatic first_pass_after(ref line_t lines[$], ref filter_row_t clean[$], input int interval,
                                input string what);
  int base;
  longint request;
  reflip_rows(lines, clean);
  read_count(ERR_FLT_CE, base);
  apb_write(REG_SCRUB_INTERVAL, 32'(interval));
  apb_write(REG_SCRUB_CTRL, 32'h1);
  request = write_access_at + (interval == 0 ? 1 : interval) + 1;
  watch_first_pass(base, request, interval == 0 ? 1 : interval, what);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(40);
endtask

task automatic t_walk_scrub_first_pass();
  line_t lines[$];
  filter_row_t clean[$];
  int window_set = 5;
  int base;
  longint cleared_at;
  longint enabled_at;
  longint request;
  logic [31:0] status;
  for (int s = 0; s < FILTER_SETS; s++) begin
    lines.push_back(walk_line(s, 14));
    do_request(1 + s % 8, REQ_READ_SHARED, lines[s]);
  end
  wait_idle();
  clear_error_log();
  foreach (lines[i]) clean.push_back(row_peek(set_of(lines[i])));

  // from reset, then at the smallest intervals
  first_pass_after(lines, clean, 100, "interval 100 from reset");
  first_pass_after(lines, clean, 1, "interval 1");
  first_pass_after(lines, clean, 0, "interval 0");
  first_pass_after(lines, clean, 2000, "interval 2000");

  // the enable cleared halfway through the first interval restarts the count
  reflip_rows(lines, clean);
  read_count(ERR_FLT_CE, base);
  apb_write(REG_SCRUB_INTERVAL, 32'd300);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  wait_cycles(150);
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(50);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  watch_first_pass(base, write_access_at + 300 + 1, 300, "enable cleared and set again");
  apb_write(REG_SCRUB_CTRL, 32'h0);
  wait_cycles(40);

  // The enable cleared while read-window passes, which go first, may hold a requested
  // scrub pass back. No scrub pass may start after the clearing write, so reads from
  // six cycles after its access cycle up to the next request keep one count.
  reflip_rows(lines, clean, window_set);
  apb_write(REG_FLT_WIN_SEL, 32'(window_set));
  poll_bit(REG_FLT_WIN_STATUS, 0, 1'b0, 200, "window read before the chain");
  apb_write(REG_SCRUB_INTERVAL, 32'd1);
  for (int i = 0; i < 8; i++) apb_write(REG_FLT_WIN_SEL, 32'(window_set) | (32'(i) << 16));
  apb_write(REG_SCRUB_CTRL, 32'h1);
  for (int i = 0; i < 8; i++) apb_write(REG_FLT_WIN_SEL, 32'(window_set) | (32'(i) << 16));
  apb_write(REG_SCRUB_CTRL, 32'h0);
  cleared_at = write_access_at;
  for (int i = 0; i < 8; i++) apb_write(REG_FLT_WIN_SEL, 32'(window_set) | (32'(i) << 16));
  apb_write(REG_SCRUB_INTERVAL, 32'd200);
  apb_write(REG_SCRUB_CTRL, 32'h1);
  enabled_at = write_access_at;
  for (int i = 0; i < 8; i++) apb_write(REG_FLT_WIN_SEL, 32'(window_set) | (32'(i) << 16));
  poll_bit(REG_FLT_WIN_STATUS, 0, 1'b0, 200, "window reads after the chain");
  read_count(ERR_FLT_CE, base);
  check(read_setup_at >= cleared_at + 6, "count read too soon after the clearing write");
  reflip_rows(lines, clean);
  request = enabled_at + 200 + 1;
  $display("walker: enable cleared at cycle %0d and set at %0d, count %0d read at %0d", cleared_at,
           enabled_at, base, read_setup_at);
  watch_first_pass(base, request, 200, "enable cleared behind window reads");
  apb_write(REG_SCRUB_CTRL, 32'h0);
  apb_read(REG_FLT_WIN_STATUS, status);
  check(status[1], "window read not valid after the chain");
  do_request(12, REQ_READ_UNIQUE, lines[3]);
  end_errors_expected = 1;
endtask

// DIRECTED: MAINT_STATUS.REMOVAL_BUSY THROUGH A REMOVAL AND A FLUSH
// The register description shows removal_busy while a walk round for agents in
// removal runs, clears it in the cycle in which those agents enter AGENT_FLUSH_WAIT,
// and keeps it clear while agents only wait there, a filter flush included. An agent
// that drains during the flush is walked by a round of its own after the flush.
task automatic removal_busy_edge(int agent, int limit, string what);
  logic [31:0] maint;
  logic [31:0] waiting;
  longint busy_last = -1;
  longint wait_clear_last = -1;
  longint busy_clear_first = -1;
  longint wait_first = -1;
  longint since = cycle;
  while (wait_first < 0 || busy_clear_first < 0) begin
    apb_read(REG_MAINT_STATUS, maint);
    if (maint[1]) busy_last = read_setup_at;
    else if (busy_clear_first < 0) busy_clear_first = read_setup_at;
    apb_read(REG_AGENT_FLUSH_WAIT, waiting);
    if (!waiting[agent]) wait_clear_last = read_setup_at;
    else if (wait_first < 0) wait_first = read_setup_at;
    if (cycle - since > limit) begin
      tb_error($sformatf("%s: AGENT_FLUSH_WAIT not set within %0d cycles", what, limit));
      return;
    end
  end
  $display(
      "walker: %s, removal_busy last read 1 at %0d and first 0 at %0d, AGENT_FLUSH_WAIT last 0 at %0d and first 1 at %0d",
      what, busy_last, busy_clear_first, wait_clear_last, wait_first);
  check(busy_last >= 0, $sformatf("%s: removal_busy never read 1 during the walk", what));
  check(busy_last < wait_first && wait_clear_last < busy_clear_first, $sformatf(
        "%s: removal_busy and AGENT_FLUSH_WAIT do not change in one cycle", what));
endtask

// One held snoop of an agent answered, the others kept
function automatic bit answer_held_snoop(int agent, line_t line);
  foreach (agents[agent].snoop_q[i]) begin
    if (agents[agent].snoop_q[i].flit.line != line) continue;
    agents[agent].answer_snoop(agents[agent].snoop_q[i].flit);
    agents[agent].snoop_q.delete(i);
    return 1;
  end
  return 0;
endfunction

// The waiting agent's WriteBack of its quarantined line snoops every agent under unknown
// presence, and holder keeps that answer with those of the flush. The agent must stay
// in removal after AGENT_FLUSH_DONE until the WriteBack has its Comp.
task automatic t_walk_removal_busy();
  int victim = 5;
  int holder = 13;
  int late = 20;
  line_t lost = set_line(2, 0);
  line_t own = walk_line(7, 13);
  line_t lines[$];
  bit dirty[$];
  walk_pairs_t pairs;
  int first;
  longint since;
  longint comp_at = -1;
  longint out_at;
  logic [31:0] out;
  logic [31:0] removing;
  bit answered;
  lhn_request eviction;
  logic [31:0] maint;
  make_dirty(victim, lost);
  quarantine_line(lost);
  flush_wait_holdings(0, lines, dirty);
  make_dirty(victim, own);
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "before the removal");

  // the walk, held on the agent's answer
  agents[victim].hold_snoops = 1;
  first = walk_snoops.size();
  remove_now(32'h1 << victim, "removal_busy");
  wait_walk_snoop(first, victim, "removal_busy");
  since = cycle;
  while (cycle - since < 300) begin
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h6, "walk held on the agent's answer");
    expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h0, "walk held on the agent's answer");
  end
  agents[victim].hold_snoops = 0;
  removal_busy_edge(victim, 20 * FILTER_SETS + 20000, "walk of the removed agent");
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "agent in AGENT_FLUSH_WAIT");

  // a flush while the agent waits, held on another agent's answer
  foreach (lines[i]) add_pairs(pairs, lines[i], 32'hFFFF_FFFF);
  first = walk_snoops.size();
  agents[holder].hold_snoops = 1;
  apb_write(REG_FLUSH_CTRL, 32'h1);
  wait_walk_snoop(first, holder, "flush beside a waiting agent");
  since = cycle;
  while (cycle - since < 200) begin
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h5, "flush beside a waiting agent");
    expect_reg(REG_AGENT_FLUSH_WAIT, 32'hFFFF_FFFF, 32'h1 << victim,
               "flush beside a waiting agent");
  end

  // another agent removed during the flush drains and waits for the next round
  agents[late].stop_requests();
  remove_agents(32'h1 << late);
  since = cycle;
  while (cycle - since < 300) begin
    expect_reg(REG_MAINT_STATUS, 32'h7, 32'h5, "agent drained during the flush");
    expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, (32'h1 << victim) | (32'h1 << late),
               "agent drained during the flush");
  end

  // the software flush of the waiting agent and its AGENT_FLUSH_DONE, during the flush
  agents[victim].evict(lost);
  since = cycle;
  while (agents[victim].resident() != 0 && cycle - since < 2000) @(posedge clk);
  check(agents[victim].resident() == 0, "the waiting agent holds lines after its flush");
  eviction = agents[victim].pend.exists(lost) ? agents[victim].pend[lost] : null;
  check(eviction != null, "the WriteBack of the quarantined line was not sent");
  wait_cycles(100);
  apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << victim);

  // its WriteBack waits for the held answer of holder, so the agent stays in removal
  since = cycle;
  while (cycle - since < 400) begin
    apb_read(REG_AGENT_OUT, out);
    apb_read(REG_AGENT_REMOVING, removing);
    if (!out[victim] && removing == ((32'h1 << victim) | (32'h1 << late))) continue;
    tb_error($sformatf(
             "WriteBack held on another agent's answer: AGENT_OUT %h, AGENT_REMOVING %h %0d cycles after AGENT_FLUSH_DONE",
             out,
             removing,
             cycle - since
             ));
    break;
  end
  check(agents[victim].pend.exists(lost),
        "the WriteBack of the quarantined line was answered before holder's answer");

  // holder answers the WriteBack's snoop alone, the flush stays held
  answered = answer_held_snoop(holder, lost);
  check(answered, "holder got no snoop for the quarantined line");
  wait_agent_out(victim, 2000);
  out_at = u_mon.out_seen_cycle(victim);
  if (eviction != null) comp_at = u_mon.last_response_at(victim, int'(eviction.txn));
  check(comp_at >= 0 && comp_at < out_at, $sformatf(
        "the WriteBack of the waiting agent answered at port cycle %0d, out seen at %0d",
        comp_at,
        out_at
        ));
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h1 << late,
             "waiting agent out during the flush");
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h5, "waiting agent out during the flush");

  // the flush ends, then the late agent's own round
  agents[holder].hold_snoops = 0;
  since = cycle;
  forever begin
    apb_read(REG_MAINT_STATUS, maint);
    if (!maint[0]) break;
    check(!maint[1], "removal_busy set while the flush still runs");
    if (cycle - since > 16 * FILTER_SETS + 10000) begin
      tb_error("flush not finished");
      break;
    end
  end
  removal_busy_edge(late, 20 * FILTER_SETS + 20000, "round of the agent removed during the flush");
  expect_walk_snoops(first, pairs, "flush beside a waiting agent");
  wait_idle();
  apb_write(REG_AGENT_FLUSH_DONE, 32'h1 << late);
  wait_agent_out(late, 2000);
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h0, "both agents out");
  expect_reg(REG_MAINT_STATUS, 32'h7, 32'h4, "both agents out");
  expect_memory(lost, "line of the quarantined way");
  expect_memory(own, "M line walked before the wait");
  foreach (lines[i]) if (dirty[i]) expect_memory(lines[i], "dirty line after the flush");
  apb_write(REG_IRQ_STATUS, 32'h6);
  enable_again((32'h1 << victim) | (32'h1 << late));
  do_request(victim, REQ_READ_SHARED, lost);
  end_errors_expected = 1;
endtask

// DISPATCH
function automatic bit is_walker_test(string name);
  return name.substr(0, 4) == "walk_";
endfunction

task automatic run_walker_test(string name);
  case (name)
    "walk_full_set": t_walk_full_set();
    "walk_flush": t_walk_flush();
    "walk_two": t_walk_two();
    "walk_scrub": t_walk_scrub();
    "walk_window": t_walk_window();
    "walk_window_errors": t_walk_window_errors();
    "walk_scrub_interval": t_walk_scrub_interval();
    "walk_reenable": t_walk_reenable();
    "walk_flush_wait": t_walk_flush_wait();
    "walk_apb_reset": t_walk_apb_reset();
    "walk_share": t_walk_share();
    "walk_scrub_top": t_walk_scrub_top();
    "walk_scrub_retime": t_walk_scrub_retime();
    "walk_flush_in_wait": t_walk_flush_in_wait();
    "walk_scrub_first_pass": t_walk_scrub_first_pass();
    "walk_removal_busy": t_walk_removal_busy();
    default: report(0, $sformatf("unknown test '%s'", name));
  endcase
endtask
