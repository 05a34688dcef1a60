// DIRECTED: A LATE EVICT OF AN AGENT IN REMOVAL
// The agent drains, its walk starts, and only then does it evict its lines. With
// every general tracker held, the Evict waits at its ingress head until it gets
// Retry, and the walk ends while its pair waits for a grant. The agent must stay
// in removal until the Evict is served. Had it gone out, ingress would drop the
// resend that answers the grant and keep the grant's promise and record. Fresh
// requests would then need Retry, and the closing flush stops at the record.
task automatic t_removal_late_evict();
  int victim = 1;
  line_t lines[$];
  lhn_request reads[4];
  logic [31:0] value;
  int retries0;
  longint dropped0;
  longint since;
  bit out_early = 0;

  for (int i = 0; i < 4; i++) begin
    lines.push_back(plain_line(900 + i));
    do_request(victim, REQ_READ_SHARED, lines[i]);
  end
  hold_trackers(GENERAL_TRACKERS);
  retries0 = u_mon.retry_count();
  dropped0 = agents[victim].dropped;
  remove_agents(32'h1 << victim);

  // EVICT AFTER THE DRAIN
  since = cycle;
  do apb_read(REG_MAINT_STATUS, value); while (!value[1] && cycle - since < 2000);
  check(value[1], "the walk of the agent in removal did not start");
  foreach (agents[victim].state_of[l]) agents[victim].evict(l);
  since = cycle;
  while (u_mon.retry_count() == retries0 && cycle - since < 2000) @(posedge clk);
  check(u_mon.retry_count() > retries0, "the late Evict got no Retry");

  // END OF THE WALK WITH THE PAIR QUEUED
  since = cycle;
  do apb_read(REG_MAINT_STATUS, value); while (value[1] && cycle - since < 5000);
  check(!value[1], "the walk of the agent in removal did not end");
  wait_cycles(200);
  apb_read(REG_AGENT_OUT, value);
  if (value[victim]) begin
    out_early = 1;
    agents[victim].credits = 0;
    u_mon.agent_out(victim);
  end
  $display("removal: walk ended at cycle %0d, agent %0d out %0d, %0d Retry", cycle, victim,
           out_early, u_mon.retry_count() - retries0);

  // GRANT AND TRAFFIC OF OTHER AGENTS
  free_all_trackers();
  for (int i = 0; i < 4; i++) reads[i] = issue(2 + i, REQ_READ_SHARED, fresh_line(), 0);
  for (int i = 0; i < 4; i++) wait_filled(reads[i], "read after the late Evict", 40000);

  // OUT AND ENABLED AGAIN
  if (!out_early) wait_agent_out(victim);
  agents[victim].reset_requests();
  enable_agents(32'h1 << victim);
  wait_returned_credits(victim);
  wait_idle();
  check(!out_early, "the agent went out while its retried Evict waited in ingress");
  check(agents[victim].dropped == dropped0, $sformatf(
        "%0d late Evicts of the agent dropped", agents[victim].dropped - dropped0));
endtask

// DIRECTED: AN EVICT HELD BEHIND A DMA WRITE AT THE END OF THE WALK
// Agent 1 holds line L in E and is removed. Its walk's SnpUnique for L is held at
// the agent, a DMA full-line write to L queues behind it with memory holding AW and W,
// and the agent's Evict of L queues behind the write. The walk ends when the agent
// answers, but the Evict still waits for the write's B, so the agent may go out only
// after its Comp.
task automatic t_removal_evict_held();
  int victim = 1;
  line_t line = plain_line(940);
  line_data_t value = dma_random_value();
  lhn_dma_burst write;
  lhn_request eviction;
  logic [31:0] out;
  logic [31:0] removing;
  logic [31:0] maint;
  int first;
  int waited;
  longint snoop_at;
  longint answer_at;
  longint walk_end_at;
  longint release_at = -1;
  longint out_at = -1;
  longint comp_at;
  bit hold_checked = 0;
  bit left_between = 0;

  u_mem.read_latency = $urandom_range(60, 10);
  do_request(victim, REQ_READ_SHARED, line);
  expect_state(victim, line, ST_E, "ReadShared miss before the removal");

  // WALK HELD ON THE AGENT
  agents[victim].hold_snoops = 1;
  first = walk_snoops.size();
  remove_now(32'h1 << victim, "evict_held");
  wait_walk_snoop(first, victim, "evict_held");
  snoop_at = cycle;
  if (walk_snoops.size() > first)
    check(walk_snoops[first].line == line && walk_snoops[first].opcode == SNP_UNIQUE, $sformatf(
          "evict_held: walk snoop %0d for line %h, SnpUnique for %h expected",
          walk_snoops[first].opcode,
          walk_snoops[first].line,
          line
          ));

  // DMA WRITE HELD AT MEMORY
  u_mem.stall_aw = 1;
  u_mem.stall_w = 1;
  write = u_dma.write_line(0, 8'd2, line, value);
  waited = 0;
  while (!write.addr_done || write.w_beats < write.beats()) begin
    @(posedge clk);
    if (waited_too_long(waited, 200, "evict_held: DMA write accepted")) break;
  end
  wait_cycles(4);

  // EVICT BEHIND THE WRITE
  eviction = agents[victim].start_eviction(line);
  waited   = 0;
  while (eviction.port_time < 0 || agents[victim].credits < REQ_CREDITS) begin
    @(posedge clk);
    if (waited_too_long(waited, 200, "evict_held: request credit of the Evict")) break;
  end
  while (cycle < snoop_at + 70) @(posedge clk);
  agents[victim].hold_snoops = 0;
  answer_at = cycle;

  // END OF THE WALK, MEMORY STILL HELD
  waited = 0;
  do begin
    apb_read(REG_MAINT_STATUS, maint);
    if (waited_too_long(waited, 200, "evict_held: end of the walk")) break;
  end while (maint[1]);
  walk_end_at = cycle;

  // AGENT_OUT POLLED UNTIL OUT, MEMORY RELEASED 400 CYCLES AFTER THE WALK
  forever begin
    apb_read(REG_AGENT_OUT, out);
    apb_read(REG_AGENT_REMOVING, removing);
    if (out[victim]) begin
      out_at = cycle;
      agents[victim].credits = 0;
      u_mon.agent_out(victim);
      check(!removing[victim], "evict_held: agent shown out and then still in AGENT_REMOVING");
      break;
    end
    // An agent that goes out between the two reads shows out in the next round.
    check(removing[victim] || !left_between,
          "evict_held: agent neither out nor in AGENT_REMOVING in two rounds");
    left_between = !removing[victim];
    if (release_at < 0 && cycle - walk_end_at >= 400) begin
      hold_checked = 1;
      u_mem.stall_aw = 0;
      u_mem.stall_w = 0;
      release_at = cycle;
    end
    if (cycle - walk_end_at > 20000) begin
      tb_error("evict_held: agent not out 20000 cycles after its walk");
      break;
    end
    wait_cycles(2);
  end
  u_mem.stall_aw = 0;
  u_mem.stall_w = 0;
  comp_at = u_mon.last_response_at(victim, int'(eviction.txn));
  $display(
      "removal: walk snoop at %0d, answer at %0d, walk ended at %0d, memory released at %0d, AGENT_OUT read at %0d, Evict Comp at port cycle %0d, out taken at port cycle %0d",
      snoop_at, answer_at, walk_end_at, release_at, out_at, comp_at, u_mon.out_seen_cycle(victim));
  check(hold_checked, "evict_held: agent out while its Evict waited behind the held DMA write");
  check(comp_at >= 0 && comp_at < u_mon.out_seen_cycle(victim),
        "evict_held: the Evict had no Comp when AGENT_OUT showed the agent");

  // ENABLED AGAIN
  wait_idle();
  check(write.done_cycle >= 0, "evict_held: the DMA write got no B");
  expect_memory(line, "evict_held: line after the DMA write");
  agents[victim].reset_requests();
  enable_again(32'h1 << victim);
  do_request(victim, REQ_READ_SHARED, line);
endtask
