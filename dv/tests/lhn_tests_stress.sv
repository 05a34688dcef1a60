// RANDOM: ADMISSION ORDER UNDER STRESS
// A few crowded sets, each with one hot line that every agent keeps asking for, both
// classes, late CompAck and slow memory. Trackers stay allocated long enough that the
// head wait, Retry, CreditGrant, the resend slots and the low-class headroom all act
// together. With +removal=1 agents are removed and enabled again while traffic runs.
// With +one_class=1 each agent keeps to one class, even agents low and odd agents
// high, so that no agent holds grants of both classes at once.
localparam int STRESS_ERR_CODES = 11;

function automatic void stress_agents(ref line_t pool[$], input bit one_class);
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pool = pool;
    agents[a].force_prio = one_class ? a % 2 : -1;
    agents[a].activity = $urandom_range(100, 50);
    agents[a].capacity = $urandom_range(6, 2);
    agents[a].pct_read_unique = $urandom_range(90, 50);
    agents[a].pct_upgrade = $urandom_range(40, 10);
    agents[a].pct_store = $urandom_range(60, 20);
    agents[a].pct_evict = $urandom_range(30, 5);
    agents[a].pct_prio = $urandom_range(70, 30);
    agents[a].pct_e_data = $urandom_range(100);
    agents[a].snoop_delay_min = 0;
    agents[a].snoop_delay_max = $urandom_range(60, 5);
    agents[a].ack_delay = $urandom_range(150, 20);
    agents[a].random_on = 1;
  end
  u_mesh.in_delay_max = $urandom_range(4, 1);
  u_mesh.out_delay_max = $urandom_range(4, 1);
  u_mesh.lcrd_hold_pct = $urandom_range(20);
  u_mem.read_latency = $urandom_range(400, 150);
  u_mem.ready_pct = $urandom_range(100, 60);
  u_mem.rvalid_pct = $urandom_range(100, 60);
  u_mem.b_delay_max = $urandom_range(40, 1);
  u_mem.interleave = $urandom_range(1);
endfunction

// One round of removal: the victims stop, leave, are enabled again and resume
task automatic stress_removal_round();
  int count = $urandom_range(2, 1);
  logic [31:0] victims = '0;
  for (int i = 0; i < count; i++) victims[$urandom_range(NUM_AGENTS-1)] = 1'b1;
  for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].stop_requests();
  remove_agents(victims);
  sample_trackers($urandom_range(400, 50));
  for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].random_on = 0;
  settle_removal(victims);
  enable_agents(victims);
  for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) wait_returned_credits(a);
  for (int a = 0; a < NUM_AGENTS; a++)
    if (victims[a]) begin
      agents[a].resume_requests();
      agents[a].random_on = 1;
    end
endtask

task automatic t_adm_stress();
  line_t pool[$];
  longint stop_cycle;
  int cycles;
  int hot_sets;
  int per_set;
  int removal;
  int one_class;
  int min_retries;
  int min_grants;
  int rounds = 0;
  int bound = NUM_AGENTS - 1;
  int retries0 = u_mon.retry_count();
  int grants0 = u_mon.grant_count();
  int resends0 = u_mon.resend_count();
  longint class_retries0[2] = retry_flits_of;
  longint class_grants0[2] = grant_flits_of;
  longint class_retries[2];
  longint class_grants[2];
  int busy_top = 0;
  real busy_sum = 0.0;
  int busy_windows = 0;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
  if (!$value$plusargs("hot_sets=%d", hot_sets)) hot_sets = 2;
  if (!$value$plusargs("per_set=%d", per_set)) per_set = 4;
  if (!$value$plusargs("removal=%d", removal)) removal = 0;
  if (!$value$plusargs("one_class=%d", one_class)) one_class = 0;
  if (!$value$plusargs("min_retries=%d", min_retries)) min_retries = 100;
  if (!$value$plusargs("min_grants=%d", min_grants)) min_grants = 100;

  // The hot line of a set is picked as often as the other lines of the set together.
  for (int g = 0; g < hot_sets; g++) begin
    for (int k = 0; k < per_set; k++) pool.push_back(set_line(g, k));
    for (int k = 1; k < per_set; k++) pool.push_back(set_line(g, 0));
  end
  stress_agents(pool, one_class[0]);
  u_mon.check_admission_order(1);
  watch_every = 1;
  every_max_transfers = 0;
  every_max_class[0] = 0;
  every_max_class[1] = 0;
  every_requests = 0;
  $display(
      "stress: %0d sets of %0d lines, mesh delay %0d/%0d, memory latency %0d, ready %0d%%, removal %0d, one class per agent %0d",
      hot_sets, per_set, u_mesh.in_delay_max, u_mesh.out_delay_max, u_mem.read_latency,
      u_mem.ready_pct, removal, one_class);

  // TRAFFIC
  stop_cycle = cycle + cycles;
  while (cycle < stop_cycle) begin
    sample_trackers(removal ? $urandom_range(3000, 1000) : stop_cycle - cycle);
    if (busy_max > busy_top) busy_top = busy_max;
    busy_sum += busy_mean;
    busy_windows++;
    if (removal && cycle < stop_cycle) begin
      stress_removal_round();
      rounds++;
    end
  end
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].random_on  = 0;
    agents[a].force_prio = -1;
  end
  wait_idle();

  // RESULTS
  for (int p = 0; p < 2; p++) begin
    class_retries[p] = retry_flits_of[p] - class_retries0[p];
    class_grants[p]  = grant_flits_of[p] - class_grants0[p];
  end
  $display(
      "retries: %0d Retry (low class %0d, high class %0d), %0d CreditGrant (low %0d, high %0d), %0d resends, in %0d requests, %0d removal rounds, trackers allocated at most %0d, mean %0.1f, longest wait from REQ flit to a first home message or memory read %0d cycles",
      u_mon.retry_count() - retries0, class_retries[0], class_retries[1],
      u_mon.grant_count() - grants0, class_grants[0], class_grants[1],
      u_mon.resend_count() - resends0, every_requests, rounds, busy_top,
      busy_sum / real'(busy_windows), u_mon.admission_wait_max());
  $display(
      "fairness: worst of %0d requests saw %0d ownership transfers from first acceptance, retries included (low class %0d, high class %0d), port monitor %0d (target <= %0d)",
      every_requests, every_max_transfers, every_max_class[0], every_max_class[1],
      u_mon.max_ownership_wait(), bound);
  check(u_mon.retry_count() - retries0 >= min_retries, $sformatf(
        "%0d Retry, fewer than %0d", u_mon.retry_count() - retries0, min_retries));
  check(u_mon.grant_count() - grants0 >= min_grants, $sformatf(
        "%0d CreditGrant, fewer than %0d", u_mon.grant_count() - grants0, min_grants));
  check(class_retries[0] != 0 && class_retries[1] != 0, "Retry missing in one class");
  check(u_mon.resend_count() - resends0 != 0, "no resend");
  check(!removal || rounds != 0, "no removal round");
  check(every_max_transfers <= bound, "fairness target missed");
  check(u_mon.max_ownership_wait() <= bound, "fairness target missed at the ports");
  watch_every = 0;

  // A REQ flit still in the mesh when its agent goes out is dropped and logged.
  if (removal) begin
    for (int code = 1; code < STRESS_ERR_CODES; code++) begin
      int count;
      read_count(code, count);
      check(count == 0, $sformatf("%0d errors of code %0d logged", count, code));
    end
    end_errors_expected = 1;
  end
endtask

// DIRECTED: TWO RESENDS OF ONE AGENT IN THE SLICE
// The other agents hold every general tracker with held CompAcks. Two requests of
// the last agent (or of +resend_agent) are retried and then granted one after the
// other. The agent banks both grants and sends both resends in consecutive cycles,
// the high-class one first, so that both reach the slice before either has
// allocated its promised tracker. With +same_class=1 both requests are of the low
// class, and the second one is retried once the first grant has taken the pair out
// of the queue. With +evict_first=1 the first request is an Evict of a line that
// the agent reads beforehand.
function automatic int general_trackers();
  return NUM_TRACKERS - 4;
endfunction

task automatic hold_all_but(int skip);
  int agent = 0;
  int waited = 0;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].hold_acks  = (a != skip);
    agents[a].force_prio = 1;
  end
  for (int i = 0; i < general_trackers(); i++) begin
    if (agent == skip) agent = (agent + 1) % NUM_AGENTS;
    agents[agent].request(REQ_READ_SHARED, fresh_line());
    agent = (agent + 1) % NUM_AGENTS;
  end
  while (held_total() < general_trackers()) begin
    @(posedge clk);
    if (waited_too_long(waited, 20000, "every general tracker held")) begin
      for (int a = 0; a < NUM_AGENTS; a++)
      $display(
          "hold: agent %0d, %0d directed requests waiting, %0d outstanding, %0d credits, %0d CompAcks held",
          a,
          agents[a].directed_q.size(),
          agents[a].outstanding(),
          agents[a].credits,
          agents[a].held_acks.size()
      );
      return;
    end
  end
  wait_cycles(4);
endtask

task automatic release_one_ack();
  for (int a = 0; a < NUM_AGENTS; a++) begin
    if (agents[a].held_acks.size() != 0) begin
      agents[a].release_acks(1);
      return;
    end
  end
  tb_error("no held CompAck left to release");
endtask

task automatic t_adm_two_resends();
  int agent;
  int same_class;
  int waited = 0;
  lhn_request first;
  lhn_request second;
  int grants0;
  int evict_first;
  line_t held_line = fresh_line();
  if (!$value$plusargs("same_class=%d", same_class)) same_class = 0;
  if (!$value$plusargs("evict_first=%d", evict_first)) evict_first = 0;
  if (!$value$plusargs("resend_agent=%d", agent)) agent = NUM_AGENTS - 1;
  u_mon.check_admission_order(1);
  u_mesh.in_delay_min = 0;
  u_mesh.in_delay_max = 0;
  if (evict_first) do_request(agent, REQ_READ_SHARED, held_line);
  hold_all_but(agent);
  agents[agent].hold_grants = 1;
  if (evict_first) begin
    agents[agent].force_prio = same_class ? 0 : 1;
    first = agents[agent].start_eviction(held_line);
  end else begin
    first = issue(agent, REQ_READ_SHARED, fresh_line(), same_class ? 0 : 1);
  end
  second = issue(agent, REQ_READ_SHARED, fresh_line(), 0);
  wait_retried(first, "Retry of the first request");
  if (!same_class) wait_retried(second, "Retry of the second request");
  grants0 = u_mon.grant_count();

  // One grant a freed tracker
  release_one_ack();
  if (same_class) begin
    while (u_mon.grant_count() == grants0) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, "CreditGrant of the first request")) break;
    end
    wait_retried(second, "Retry of the second request after the first grant");
  end
  release_one_ack();
  waited = 0;
  while (agents[agent].grants_banked[0] + agents[agent].grants_banked[1] < 2) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, "two CreditGrants at the agent")) break;
  end
  agents[agent].hold_grants = 0;
  agents[agent].use_banked(first.prio);
  agents[agent].use_banked(second.prio);
  if (evict_first) begin
    waited = 0;
    while (agents[agent].pend.exists(
        held_line
    )) begin
      @(posedge clk);
      if (waited_too_long(waited, 5000, "Comp of the resent Evict")) break;
    end
  end else begin
    wait_filled(first, "fill of the first resend");
  end
  wait_filled(second, "fill of the second resend");
  $display(
      "two resends: agent %0d, classes %0d and %0d, Retry at %0d and %0d, resends at %0d and %0d, fills at %0d and %0d",
      agent, first.prio, second.prio, first.retry_time, second.retry_time, first.resend_time,
      second.resend_time, first.fill_time, second.fill_time);
  check(second.resend_time - first.resend_time == 1,
        "the two resends did not reach the slice in consecutive cycles");
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].hold_acks = 0;
    agents[a].release_acks(agents[a].held_acks.size());
    agents[a].force_prio = -1;
  end
endtask

// DIRECTED: SECOND GRANT WHILE THE FIRST RESEND ARRIVES
// As above, but the agent resends each grant as it arrives, and the second tracker
// is freed 0 to 11 cycles after the first CreditGrant left, one case an offset, so
// that the second grant is decided around the arrival of the first resend. The
// high-class request is retried and granted first. Every case ends with the caches
// flushed. A 16-set filter would otherwise fill up, and a read that takes as its
// victim a line whose CompAck is held waits until the test releases it.
task automatic t_adm_grant_sweep();
  int agent;
  if (!$value$plusargs("resend_agent=%d", agent)) agent = NUM_AGENTS - 1;
  u_mon.check_admission_order(1);
  u_mesh.in_delay_min  = 0;
  u_mesh.in_delay_max  = 0;
  u_mesh.out_delay_min = 0;
  u_mesh.out_delay_max = 0;
  for (int offset = 0; offset < 12; offset++) begin
    lhn_request first;
    lhn_request second;
    int grants0;
    int waited = 0;
    hold_all_but(agent);
    first  = issue(agent, REQ_READ_SHARED, fresh_line(), 1);
    second = issue(agent, REQ_READ_UNIQUE, fresh_line(), 0);
    wait_retried(first, "Retry of the first request");
    wait_retried(second, "Retry of the second request");
    grants0 = u_mon.grant_count();
    release_one_ack();
    while (u_mon.grant_count() == grants0) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, "first CreditGrant")) break;
    end
    wait_cycles(offset);
    release_one_ack();
    wait_filled(first, "fill of the first resend");
    wait_filled(second, "fill of the second resend");
    $display("grant sweep: offset %0d, resends at %0d and %0d, fills at %0d and %0d", offset,
             first.resend_time, second.resend_time, first.fill_time, second.fill_time);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agents[a].hold_acks = 0;
      agents[a].release_acks(agents[a].held_acks.size());
    end
    flush_caches();
  end
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].force_prio = -1;
endtask
