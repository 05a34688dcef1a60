// PORT WATCH OF THE AGENTS THAT ARE OUT
// An agent of a round is watched from the first AGENT_OUT read that shows it out
// until the AGENT_EN write that enables it again, both taken from the APB port. No
// snoop, response, CompData or request credit may reach it after the access cycle
// of that read. The watch reads the ports itself and does not rely on the port
// monitor or the home model.
logic [31:0] out_watch_armed;  // agents of the round not yet enabled again
longint out_watch_from[NUM_AGENTS];  // access cycle of the AGENT_OUT read, -1 while not watched
string out_watch_req[int];  // last REQ flit of each agent and txn
int out_messages;  // flits toward a watched agent
int out_requests;  // REQ flits of a watched agent, dropped by the slice
int evict_resends;  // Evict resends of any agent
bit out_watch_on;

function automatic string rsp_op_text(int op);
  case (op)
    0: return "Comp";
    1: return "GoWrite";
    2: return "Retry";
    3: return "CreditGrant";
    4: return "CompErr";
    default: return $sformatf("RSP opcode %0d", op);
  endcase
endfunction

function automatic string req_op_text(int op);
  case (op)
    0: return "ReadShared";
    1: return "ReadUnique";
    2: return "Upgrade";
    3: return "WriteBack";
    4: return "Evict";
    5: return "Atomic";
    default: return $sformatf("REQ opcode %0d", op);
  endcase
endfunction

function automatic string sent_request(int agent, int txn);
  int key = agent * 256 + txn;
  return out_watch_req.exists(key) ? out_watch_req[key] : "no REQ flit seen";
endfunction

function automatic void out_watch_message(int agent, string what);
  if (agent >= NUM_AGENTS || out_watch_from[agent] < 0 || cycle <= out_watch_from[agent]) return;
  out_messages++;
  if (out_messages <= 10)
    tb_error($sformatf(
             "%s to agent %0d at cycle %0d, shown out by the AGENT_OUT read at cycle %0d",
             what,
             agent,
             cycle,
             out_watch_from[agent]
             ));
endfunction

function automatic void out_watch_cycle();
  if (!rst_n) return;

  // messages toward the agents that are out
  if (snp_valid)
    out_watch_message(int'(snp_flit.tgt), $sformatf(
                      "snoop opcode %0d htrk %0d line %h",
                      int'(snp_flit.opcode),
                      int'(snp_flit.htrk),
                      snp_flit.line
                      ));
  if (rsp_out_valid)
    out_watch_message(int'(rsp_out_flit.tgt), $sformatf(
                      "%s txn %0d htrk %0d (%s)",
                      rsp_op_text(
                          int'(rsp_out_flit.opcode)
                      ),
                      int'(rsp_out_flit.txn),
                      int'(rsp_out_flit.htrk),
                      sent_request(
                          int'(rsp_out_flit.tgt), int'(rsp_out_flit.txn)
                      )
                      ));
  if (dat_out_valid)
    out_watch_message(int'(dat_out_flit.agent), $sformatf(
                      "DAT-out opcode %0d txn %0d htrk %0d idx %0d (%s)",
                      int'(dat_out_flit.opcode),
                      int'(dat_out_flit.txn),
                      int'(dat_out_flit.htrk),
                      int'(dat_out_flit.idx),
                      sent_request(
                          int'(dat_out_flit.agent), int'(dat_out_flit.txn)
                      )
                      ));
  if (req_crd_valid) out_watch_message(int'(req_crd_agent), "request credit");

  // requests
  if (req_valid) begin
    int agent = int'(req_flit.src);
    string kind = req_op_text(int'(req_flit.opcode));
    if (req_flit.resend) kind = {kind, " resend"};
    if (agent < NUM_AGENTS && out_watch_from[agent] >= 0 && cycle > out_watch_from[agent])
      out_requests++;
    if (req_flit.resend && req_flit.opcode == REQ_EVICT) evict_resends++;
    out_watch_req[agent*256+int'(req_flit.txn)] =
        $sformatf("%s of line %h, REQ flit at cycle %0d", kind, addr_to_line(req_flit.addr), cycle);
  end

  // AGENT_OUT reads and AGENT_EN writes
  if (psel && penable && pready && !pslverr) begin
    if (!pwrite && paddr == REG_AGENT_OUT)
      for (int a = 0; a < NUM_AGENTS; a++)
      if (out_watch_armed[a] && prdata[a] && out_watch_from[a] < 0) out_watch_from[a] = cycle;
    if (pwrite && paddr == REG_AGENT_EN)
      for (int a = 0; a < NUM_AGENTS; a++)
      if (out_watch_armed[a] && pwdata[a]) begin
        out_watch_armed[a] = 1'b0;
        out_watch_from[a]  = -1;
      end
  end
endfunction

task automatic out_watch_start();
  foreach (out_watch_from[a]) out_watch_from[a] = -1;
  out_watch_armed = '0;
  out_messages = 0;
  out_requests = 0;
  evict_resends = 0;
  out_watch_on = 1;
  fork
    while (out_watch_on) begin
      @(posedge clk);
      out_watch_cycle();
    end
  join_none
endtask

// Late evictions of every line the agent holds and may evict now
function automatic int evict_held(int agent);
  line_t lines[$];
  int sent = 0;
  foreach (agents[agent].state_of[l]) lines.push_back(l);
  foreach (lines[i]) begin
    if (!agents[agent].can_issue(lines[i])) continue;
    if (agents[agent].start_eviction(lines[i]) != null) sent++;
  end
  return sent;
endfunction

// RANDOM: PROMPT OUT OF AGENTS IN REMOVAL
// Every agent, three DMA masters and a memory with random latency run on a pool of
// crowded sets and spread lines. Each round removes one to three agents. Some go on
// evicting at random after their bit is cleared, and the others keep their lines
// until their walk starts and then evict all of them at once. Some hold their snoop
// answers for a while, another agent may hold its answers, the memory may hold
// AWREADY or WREADY, and some rounds start a flush. AGENT_OUT is read back to back
// until every agent of the round is out.
task automatic t_removal_prompt_out();
  line_t pool[$];
  int cycles;
  int min_rounds;
  int short_trackers;
  int rounds = 0;
  int flushes = 0;
  int late_bursts = 0;
  int late_evictions = 0;
  int walk_bursts = 0;  // late bursts sent while the walk was under way
  int holds = 0;
  int self_holds = 0;
  int memory_holds = 0;
  int polls = 0;
  int retries0 = u_mon.retry_count();
  longint dma_before = u_dma.reads_done + u_dma.writes_done;
  longint dropped_before = 0;
  longint dropped_after = 0;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("rounds=%d", min_rounds)) min_rounds = 3;
  if (!$value$plusargs("short_trackers=%d", short_trackers)) short_trackers = 0;
  for (int g = 0; g < 3; g++) for (int k = 0; k < 20; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 24; k++) pool.push_back(plain_line(1300 + k));
  randomize_agents(pool);
  // late CompAcks keep trackers after their agents count the request done, so the pool runs dry
  if (short_trackers) begin
    shorten_tracker_pool();
    for (int a = 0; a < NUM_AGENTS; a++) agents[a].ack_delay = $urandom_range(150, 20);
  end
  mix_dma_on(pool, $urandom_range(70, 30));
  for (int a = 0; a < NUM_AGENTS; a++) dropped_before += agents[a].dropped;
  out_watch_start();

  while (cycle < cycles || rounds < min_rounds) begin
    int count = $urandom_range(3, 1);
    logic [31:0] victims = '0;
    logic [31:0] out_seen = '0;
    logic [31:0] late = '0;
    logic [31:0] late_done = '0;
    logic [31:0] self_hold = '0;
    logic [31:0] value;
    longint removed_at;
    longint late_at;
    longint stop_at;
    longint hold_end;
    longint flush_at;
    longint memory_end;
    longint limit;
    int holder = -1;
    bit flush;
    bit flush_started = 0;
    for (int i = 0; i < count; i++) victims[$urandom_range(NUM_AGENTS-1)] = 1'b1;

    // A flush of the full-size filter takes about 70,000 cycles, so there it runs in the first round only
    flush = rounds == 0 || (FILTER_SETS <= 256 && $urandom_range(2) == 0);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      late[a] = victims[a] && $urandom_range(1);
      self_hold[a] = victims[a] && $urandom_range(3) == 0;
    end
    if ($urandom_range(1)) do holder = $urandom_range(NUM_AGENTS - 1); while (victims[holder]);
    wait_cycles($urandom_range(1200, 300));

    // memory of the round
    u_mem.read_latency = short_trackers ? $urandom_range(400, 150) : $urandom_range(200, 10);
    u_mem.ready_pct = $urandom_range(100, 50);
    if ($urandom_range(1)) begin
      u_mem.stall_aw = $urandom_range(1);
      u_mem.stall_w  = !u_mem.stall_aw || $urandom_range(1);
      memory_holds++;
    end

    // removal
    for (int a = 0; a < NUM_AGENTS; a++)
    if (victims[a]) begin
      agents[a].stop_requests();
      if (late[a]) agents[a].random_on = 0;
      if (self_hold[a]) agents[a].hold_snoops = 1;
    end
    if (holder >= 0) agents[holder].hold_snoops = 1;
    holds += holder >= 0;
    self_holds += $countones(self_hold);
    out_watch_armed |= victims;
    remove_agents(victims);
    removed_at = cycle;
    stop_at = cycle + $urandom_range(600, 50);
    hold_end = cycle + $urandom_range(800, 100);
    flush_at = cycle + $urandom_range(300);
    late_at = cycle + $urandom_range(1500, 200);
    memory_end = cycle + $urandom_range(1500, 200);
    limit = 20 * FILTER_SETS + 20000;

    // back-to-back AGENT_OUT reads until every agent of the round is out
    while ((out_seen & victims) != victims) begin
      apb_read(REG_AGENT_OUT, value);
      polls++;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (!victims[a] || out_seen[a] || !value[a]) continue;
        out_seen[a] = 1'b1;
        agents[a].credits = 0;
        u_mon.agent_out(a);
        $display("removal: agent %0d out at cycle %0d, %0d cycles after its removal", a, cycle,
                 cycle - removed_at);
      end
      if ((out_seen & victims) == victims) break;

      // late evictions once the walk has started, or after a while when drain is slow
      if ((late & ~late_done & ~out_seen) != 0 && polls % 2 == 0) begin
        apb_read(REG_MAINT_STATUS, value);
        if (value[1] || cycle >= late_at)
          for (int a = 0; a < NUM_AGENTS; a++) begin
            int sent;
            if (!late[a] || late_done[a] || out_seen[a]) continue;
            late_done[a] = 1'b1;
            sent = evict_held(a);
            late_evictions += sent;
            late_bursts += sent != 0;
            walk_bursts += sent != 0 && value[1];
            $display("removal: walk %0s at cycle %0d, agent %0d evicts %0d lines",
                     value[1] ? "under way" : "not started", cycle, a, sent);
          end
      end

      // timed events of the round
      if (cycle >= stop_at)
        for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].random_on = 0;
      if (cycle >= hold_end) begin
        for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].hold_snoops = 0;
        if (holder >= 0) agents[holder].hold_snoops = 0;
      end
      if (cycle >= memory_end) begin
        u_mem.stall_aw = 0;
        u_mem.stall_w  = 0;
      end
      if (flush && !flush_started && cycle >= flush_at) begin
        mix_flush_start();
        flush_started = 1;
      end
      if (cycle - removed_at > limit) begin
        tb_error($sformatf(
                 "agents %h not out within %0d cycles of their removal (out %h)",
                 victims,
                 limit,
                 out_seen
                 ));
        break;
      end
    end
    for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) agents[a].hold_snoops = 0;
    if (holder >= 0) agents[holder].hold_snoops = 0;
    u_mem.stall_aw = 0;
    u_mem.stall_w  = 0;
    if (flush && !flush_started) begin
      mix_flush_start();
      flush_started = 1;
    end

    // what the agents still had in the mesh is dropped at the port
    for (int a = 0; a < NUM_AGENTS; a++) begin
      longint since = cycle;
      if (!victims[a]) continue;
      agents[a].random_on = 0;
      while (!agents[a].settled() && cycle - since < 20000) @(posedge clk);
      check(agents[a].settled(), $sformatf("agent %0d not settled 20,000 cycles after out", a));
      agents[a].reset_requests();
      check(agents[a].resident() == 0, $sformatf("agent %0d out holding lines", a));
    end
    expect_reg(REG_AGENT_REMOVING, victims, 32'h0, "agents out");
    if (flush) begin
      poll_bit(REG_FLUSH_CTRL, 0, 1'b0, 16 * FILTER_SETS + 10000, "flush of the round");
      flushes++;
    end
    wait_cycles($urandom_range(300));

    // enabled again
    apb_read(REG_AGENT_EN, value);
    apb_write(REG_AGENT_EN, value | victims);
    $display("removal: AGENT_EN %h at cycle %0d", value | victims, cycle);
    for (int a = 0; a < NUM_AGENTS; a++) if (victims[a]) wait_returned_credits(a);
    for (int a = 0; a < NUM_AGENTS; a++)
    if (victims[a]) begin
      agents[a].resume_requests();
      agents[a].random_on = 1;
    end
    rounds++;
  end

  mix_traffic_off();
  out_watch_on = 0;
  for (int a = 0; a < NUM_AGENTS; a++) dropped_after += agents[a].dropped;
  $display(
      "prompt out: %0d rounds, %0d flushes, %0d AGENT_OUT reads, %0d late bursts of %0d evictions (%0d during the walk), %0d held agents, %0d agents holding their own answers, %0d memory holds, %0d Evict resends, %0d Retry, %0d requests and %0d DMA bursts completed, %0d evictions dropped after out, %0d REQ flits after out, %0d flits to agents that were out",
      rounds, flushes, polls, late_bursts, late_evictions, walk_bursts, holds, self_holds,
      memory_holds, evict_resends, u_mon.retry_count() - retries0, completions,
      u_dma.reads_done + u_dma.writes_done - dma_before, dropped_after - dropped_before,
      out_requests, out_messages);
  check(flushes != 0, "no flush during a removal");
  check(late_bursts != 0, "no agent in removal evicted its lines at once");
  if (short_trackers) check(evict_resends != 0, "no Evict was retried and resent");
  expect_reg(REG_MAINT_STATUS, 32'h3, 32'h0, "at the end");
  expect_reg(REG_AGENT_REMOVING, 32'hFFFF_FFFF, 32'h0, "at the end");

  // a flit dropped at the port after out is logged as ERR_AGENT_OFF
  end_errors_expected = dropped_after != dropped_before || out_requests != 0;
endtask
