// SETUP
bit cfg_moesi;
bit cfg_dct;
int cfg_policy;
int errors_before_reset;  // reference model errors cleared by a mid-test reset
bit end_errors_expected;

function automatic void read_mode_args();
  int value;
  cfg_moesi = $value$plusargs("moesi=%d", value) ? value[0] : 1'b0;
  cfg_dct = $value$plusargs("dct=%d", value) ? value[0] : 1'b0;
  cfg_policy = $value$plusargs("policy=%d", value) ? value : 0;
endfunction

function automatic void check(bit condition, string msg);
  if (!condition) tb_error(msg);
endfunction

function automatic line_t plain_line(int n);
  return line_t'(42'h0_0040_0000 + n * 5);
endfunction

// Lines that differ only above the index bits share one filter set
function automatic line_t set_line(int group, int k);
  return (line_t'(k + 1) << (2 * SET_W)) | line_t'(group * 3 + 1);
endfunction

task automatic set_mode(bit moesi, bit dct, int policy = 0);
  cfg_moesi = moesi;
  cfg_dct   = dct;
  apb_write(REG_MODE, {28'd0, 2'(policy), dct, moesi});
  lhn_ref::configure(NUM_AGENTS, moesi, dct, FILTER_SETS);
endtask

task automatic reset_all(int cycles = 10);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].reset();
  latest.delete();
  errors_before_reset += lhn_ref::errors();
  lhn_ref::reset();
  lhn_ref::configure(NUM_AGENTS, cfg_moesi, cfg_dct, FILTER_SETS);
  rst_n <= 1'b1;
endtask

task automatic wait_credits(int limit = 20000);
  int waited = 0;
  forever begin
    bit all = 1;
    for (int a = 0; a < NUM_AGENTS; a++) if (agents[a].credits < REQ_CREDITS) all = 0;
    if (all) break;
    @(posedge clk);
    if (++waited > limit) begin
      report(0, "request credits not returned after reset");
      break;
    end
  end
endtask

task automatic start(bit moesi, bit dct, int policy = 0);
  cfg_moesi = moesi;
  cfg_dct   = dct;
  reset_all();
  set_mode(moesi, dct, policy);
  wait_credits();
endtask

task automatic wait_idle(int settle = 40);
  int quiet = 0;
  while (quiet < settle) begin
    @(posedge clk);
    if (!any_busy(NUM_AGENTS) && u_mesh.idle() && u_mem.idle() && u_dma.idle()) quiet++;
    else quiet = 0;
  end
endtask

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic do_request(int agent, lhn_req_op_e op, line_t line);
  agents[agent].request(op, line);
  wait_idle();
endtask

// A line held in M by one agent
task automatic make_dirty(int agent, line_t line);

  do_request(agent, REQ_READ_UNIQUE, line);
  agents[agent].do_store(line);
endtask

function automatic void expect_state(int agent, line_t line, lhn_state_e st, string what);
  lhn_state_e seen = agents[agent].state(line);
  if (seen != st)
    tb_error($sformatf(
             "%s: agent %0d holds line %h in %s, expected %s",
             what,
             agent,
             line,
             state_name(
                 seen
             ),
             state_name(
                 st
             )
             ));
endfunction

function automatic int snoop_total();
  int total = 0;
  foreach (u_mesh.snoops_seen[i]) total += int'(u_mesh.snoops_seen[i]);
  return total;
endfunction

function automatic void expect_snoops(lhn_snp_op_e op, int count, string what);
  if (u_mesh.snoops_seen[op] != count || snoop_total() != count)
    tb_error($sformatf(
             "%s: %0d snoops of opcode %0d and %0d in all, expected %0d of opcode %0d",
             what,
             u_mesh.snoops_seen[op],
             op,
             snoop_total(),
             count,
             op
             ));
endfunction

function automatic void expect_memory(line_t line, string what);
  if (u_mem.peek(line) != expected_value(line))
    tb_error($sformatf("%s: memory of line %h does not hold the last stored value", what, line));
endfunction

// END OF TEST
// Inclusion against the lines that the agents' own caches hold
task automatic check_filter(string stage);
  bit lines[line_t];
  for (int a = 0; a < NUM_AGENTS; a++) foreach (agents[a].state_of[l]) lines[l] = 1'b1;
  u_incl.check_inclusion(stage, lines);
endtask

task automatic flush_caches();

  for (int a = 0; a < NUM_AGENTS; a++) begin
    line_t lines[$];
    foreach (agents[a].state_of[l]) lines.push_back(l);
    foreach (lines[i]) agents[a].evict(lines[i]);
  end
  wait_idle();
  foreach (latest[l]) expect_memory(l, "after flush");
endtask

task automatic finish_test(bit flush = 1, bit errors_expected = 0);
  logic [31:0] status;
  logic [31:0] err_status;
  logic [31:0] err_count;
  int ref_errors;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].random_on   = 0;
    agents[a].stream_on   = 0;
    agents[a].hold_snoops = 0;
    agents[a].release_holds();
    agents[a].hold_acks = 0;
    agents[a].release_acks(agents[a].held_acks.size());
    agents[a].release_grants();
  end
  u_dma.random_on = 0;
  wait_idle();

  // Checked before the flush as well, because the flush leaves the filter empty
  if (flush) begin
    check_filter("before the flush");
    flush_caches();
  end
  for (int a = 0; a < NUM_AGENTS; a++)
    for (int p = 0; p < 2; p++)
      if (agents[a].grants_banked[p] != 0)
        tb_error(
            $sformatf(
            "agent %0d holds %0d unused CreditGrants of class %0d", a, agents[a].grants_banked[p], p
            ));

  u_dma.final_check();
  u_mon.final_check();
  if (u_mon.errors() != 0) tb_error($sformatf("port monitor: %0d errors", u_mon.errors()));
  check_filter(flush ? "after the flush" : "at the end");
  if (u_incl.misses() != 0) tb_error($sformatf("inclusion check: %0d misses", u_incl.misses()));
  lhn_ref::final_check();

  apb_read(REG_STATUS, status);
  check(status[0], "STATUS.init_done is clear");
  check(status[15:8] == 0, $sformatf("STATUS shows %0d trackers allocated at the end", status[15:8]
        ));
  apb_read(REG_ERR_STATUS, err_status);
  apb_read(REG_ERR_COUNT, err_count);
  if (!errors_expected) begin
    check(err_status == 0, $sformatf("error log not empty: ERR_STATUS %h", err_status));
    check(err_count == 0, $sformatf("ERR_COUNT is %0d", err_count));
  end

  ref_errors = errors_before_reset + lhn_ref::errors();
  if (ref_errors != 0) report(0, $sformatf("reference model: %0d errors", ref_errors));
  else if (tb_errors != 0) report(0, $sformatf("%0d errors, first: %s", tb_errors, first_error));
  else report(1, "");
endtask

// DIRECTED: READSHARED AND READUNIQUE MISS
task automatic t_miss();

  line_t  line0 = plain_line(0);
  line_t  line1 = plain_line(1);
  longint reads;
  u_mesh.clear_stats();
  reads = u_mem.ar_count;
  do_request(1, REQ_READ_SHARED, line0);
  expect_state(1, line0, ST_E, "ReadShared miss");
  do_request(2, REQ_READ_UNIQUE, line1);
  expect_state(2, line1, ST_E, "ReadUnique miss");
  agents[2].do_store(line1);
  check(snoop_total() == 0, "snoops on a miss");
  check(u_mem.ar_count - reads == 2, "two misses did not read memory twice");
endtask

// DIRECTED: READSHARED HITS
task automatic t_rs_shared();

  line_t  line = plain_line(2);
  longint reads;
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  u_mesh.clear_stats();
  reads = u_mem.ar_count;
  do_request(3, REQ_READ_SHARED, line);
  check(snoop_total() == 0, "ReadShared on a Shared entry sent snoops");
  check(u_mem.ar_count - reads == 1, "ReadShared on a Shared entry did not read memory");
  expect_state(1, line, ST_S, "Shared hit");
  expect_state(2, line, ST_S, "Shared hit");
  expect_state(3, line, ST_S, "Shared hit");
endtask

task automatic t_rs_unique(bit dirty);
  line_t line = plain_line(3);
  if (dirty) make_dirty(1, line);
  else do_request(1, REQ_READ_SHARED, line);
  u_mesh.clear_stats();
  do_request(2, REQ_READ_SHARED, line);
  expect_snoops(cfg_dct ? SNP_SHARED_FWD : SNP_SHARED, 1, "ReadShared on a Unique entry");
  check(u_mesh.snoop_to[1] == 1, "the owner was not snooped");
  check(u_mesh.last_snp.keep_dirty == cfg_moesi, "KeepDirty does not follow the mode");
  expect_state(2, line, ST_S, "ReadShared on a Unique entry");
  if (dirty && cfg_moesi) begin
    expect_state(1, line, ST_O, "dirty owner under MOESI");
  end else begin
    expect_state(1, line, ST_S, "owner after ReadShared");
    if (dirty) expect_memory(line, "dirty owner under MESI");
  end
endtask

// The Owned entry is built in MOESI. With +moesi=0 the mode is switched before the hit.
task automatic build_owned(int owner, int sharer, line_t line);

  set_mode(1, cfg_dct);
  make_dirty(owner, line);
  do_request(sharer, REQ_READ_SHARED, line);
  expect_state(owner, line, ST_O, "building Owned");
  expect_state(sharer, line, ST_S, "building Owned");
endtask

task automatic t_rs_owned();
  line_t line = plain_line(4);
  bit moesi = cfg_moesi;
  build_owned(1, 2, line);
  if (!moesi) set_mode(0, cfg_dct);
  u_mesh.clear_stats();
  do_request(3, REQ_READ_SHARED, line);
  expect_snoops(cfg_dct ? SNP_SHARED_FWD : SNP_SHARED, 1, "ReadShared on an Owned entry");
  check(u_mesh.snoop_to[1] == 1, "the owner was not snooped");
  expect_state(3, line, ST_S, "ReadShared on an Owned entry");
  expect_state(2, line, ST_S, "sharer of an Owned entry");
  if (moesi) begin
    expect_state(1, line, ST_O, "owner keeps O");
  end else begin
    expect_state(1, line, ST_S, "owner under MESI");
    expect_memory(line, "Owned entry read under MESI");
  end
endtask

// DIRECTED: READUNIQUE HITS
task automatic t_ru_shared();

  line_t line = plain_line(5);
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  u_mesh.clear_stats();
  do_request(3, REQ_READ_UNIQUE, line);
  expect_snoops(SNP_UNIQUE, 2, "ReadUnique on a Shared entry");
  expect_state(3, line, ST_E, "ReadUnique on a Shared entry");
  expect_state(1, line, ST_I, "sharer after ReadUnique");
  expect_state(2, line, ST_I, "sharer after ReadUnique");
  agents[3].do_store(line);
endtask

task automatic t_ru_unique(bit dirty);
  line_t line = plain_line(6);
  if (dirty) make_dirty(1, line);
  else do_request(1, REQ_READ_SHARED, line);
  u_mesh.clear_stats();
  do_request(2, REQ_READ_UNIQUE, line);
  expect_snoops(cfg_dct ? SNP_UNIQUE_FWD : SNP_UNIQUE, 1, "ReadUnique on a Unique entry");
  expect_state(2, line, dirty ? ST_M : ST_E, "ReadUnique on a Unique entry");
  expect_state(1, line, ST_I, "owner after ReadUnique");
  agents[2].do_store(line);
endtask

// An Owned line with sharers: the requester must not get data before every sharer answered
task automatic t_ru_owned_sharers();

  line_t line = plain_line(7);
  bit moesi = cfg_moesi;
  longint answers;
  build_owned(1, 2, line);
  do_request(3, REQ_READ_SHARED, line);
  if (!moesi) set_mode(0, cfg_dct);
  u_mesh.clear_stats();
  agents[2].hold_snoops = 1;
  agents[3].hold_snoops = 1;
  answers = agents[1].answered_snoops;
  agents[4].request(REQ_READ_UNIQUE, line);
  wait_cycles(400);
  check(agents[1].answered_snoops == answers + 1, "the owner was not snooped");
  check(agents[4].state(line) == ST_I, "requester filled before the sharers answered");
  agents[2].hold_snoops = 0;
  wait_cycles(300);
  check(agents[4].state(line) == ST_I, "requester filled before the last sharer answered");
  agents[3].hold_snoops = 0;
  wait_idle();
  expect_snoops(SNP_UNIQUE, 3, "ReadUnique on an Owned entry with sharers");
  expect_state(4, line, ST_M, "ReadUnique on an Owned entry with sharers");
  for (int a = 1; a <= 3; a++) expect_state(a, line, ST_I, "holder after ReadUnique");
  check(agents[4].last_fill > agents[3].last_snoop_answer, "fill before the last answer");
  agents[4].do_store(line);
endtask

// DIRECTED: UPGRADE
task automatic t_upgrade();

  line_t line = plain_line(8);
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  u_mesh.clear_stats();
  do_request(1, REQ_UPGRADE, line);
  expect_snoops(SNP_INVALIDATE, 1, "Upgrade with one other sharer");
  check(u_mesh.snoop_to[2] == 1, "the other sharer was not snooped");
  expect_state(1, line, ST_M, "Upgrade");
  expect_state(2, line, ST_I, "sharer after Upgrade");
  agents[1].do_store(line);
endtask

task automatic t_upgrade_owned();
  line_t line = plain_line(9);
  bit moesi = cfg_moesi;
  build_owned(1, 2, line);
  do_request(3, REQ_READ_SHARED, line);
  if (!moesi) set_mode(0, cfg_dct);

  // owner upgrades
  u_mesh.clear_stats();
  do_request(1, REQ_UPGRADE, line);
  expect_snoops(SNP_INVALIDATE, 2, "Upgrade by the O owner");
  expect_state(1, line, ST_M, "Upgrade by the O owner");
  agents[1].do_store(line);

  // a sharer upgrades under a dirty owner
  set_mode(1, cfg_dct);
  do_request(2, REQ_READ_SHARED, line);
  expect_state(1, line, ST_O, "owner after ReadShared");
  if (!moesi) set_mode(0, cfg_dct);
  u_mesh.clear_stats();
  do_request(2, REQ_UPGRADE, line);
  expect_snoops(SNP_INVALIDATE, 1, "Upgrade by a sharer of an Owned entry");
  expect_state(2, line, ST_M, "Upgrade by a sharer of an Owned entry");
  expect_state(1, line, ST_I, "owner after a sharer's Upgrade");
  agents[2].do_store(line);
endtask

// The Upgrade is held in the mesh while another agent invalidates the copy
task automatic t_upgrade_lost();

  line_t line = plain_line(10);
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  u_mesh.req_delay_extra[1]  = 400;
  agents[3].store_after_fill = 1;
  agents[1].request(REQ_UPGRADE, line);
  wait_cycles(20);
  agents[3].request(REQ_READ_UNIQUE, line);
  wait_idle();
  u_mesh.req_delay_extra[1]  = 0;
  agents[3].store_after_fill = 0;
  expect_state(1, line, ST_M, "Upgrade after losing the copy");
  expect_state(3, line, ST_I, "earlier ReadUnique requester");
  expect_state(2, line, ST_I, "sharer");
  agents[1].do_store(line);
endtask

// DIRECTED: WRITEBACK AND EVICT
task automatic t_writeback();

  line_t  line0 = plain_line(11);
  line_t  line1 = plain_line(12);
  longint writes;
  make_dirty(1, line0);
  writes = u_mem.aw_count;
  agents[1].evict(line0);
  wait_idle();
  expect_state(1, line0, ST_I, "after WriteBack");
  check(u_mem.aw_count - writes == 1, "WriteBack of an M line did not write memory");
  expect_memory(line0, "WriteBack of an M line");

  // WriteBack of an Owned line leaves the sharer
  set_mode(1, cfg_dct);
  make_dirty(1, line1);
  do_request(2, REQ_READ_SHARED, line1);
  expect_state(1, line1, ST_O, "owner before WriteBack");
  if (!cfg_moesi) set_mode(0, cfg_dct);
  agents[1].evict(line1);
  wait_idle();
  expect_memory(line1, "WriteBack of an O line");
  u_mesh.clear_stats();
  do_request(3, REQ_READ_UNIQUE, line1);
  expect_snoops(SNP_UNIQUE, 1, "ReadUnique after the owner wrote back");
  check(u_mesh.snoop_to[2] == 1, "the remaining sharer was not snooped");
endtask

// The WriteBack is held in the mesh while another agent's snoop takes the line
task automatic t_writeback_stale(lhn_req_op_e reader);

  line_t line = plain_line(13);
  make_dirty(1, line);
  u_mesh.req_delay_extra[1] = 300;
  agents[1].evict(line);
  wait_cycles(10);
  agents[2].request(reader, line);
  wait_idle();
  u_mesh.req_delay_extra[1] = 0;
  check(agents[1].answered_snoops != 0, "the WriteBack did not cross a snoop");
  if (reader == REQ_READ_SHARED) begin
    expect_state(2, line, ST_S, "ReadShared crossing a WriteBack");
    expect_memory(line, "ReadShared crossing a WriteBack");
  end else begin
    expect_state(2, line, ST_M, "ReadUnique crossing a WriteBack");
    agents[2].do_store(line);
  end
endtask

task automatic t_evict();
  line_t line = plain_line(14);
  do_request(1, REQ_READ_SHARED, line);
  agents[1].evict(line);
  wait_idle();
  u_mesh.clear_stats();
  do_request(2, REQ_READ_SHARED, line);
  check(snoop_total() == 0, "the evicted holder was snooped");
  expect_state(2, line, ST_E, "ReadShared after Evict");
endtask

task automatic t_evict_stale();
  line_t line = plain_line(15);
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  u_mesh.req_delay_extra[1] = 300;
  agents[1].evict(line);
  wait_cycles(10);
  do_request(3, REQ_READ_UNIQUE, line);
  u_mesh.req_delay_extra[1] = 0;
  expect_state(3, line, ST_E, "ReadUnique crossing an Evict");
  agents[3].do_store(line);
  u_mesh.clear_stats();
  do_request(4, REQ_READ_SHARED, line);
  check(u_mesh.snoop_to[1] == 0 && u_mesh.snoop_to[2] == 0, "stale holders still snooped");
endtask

// DIRECTED: FILTER VICTIMS
// Sixteen lines fill one set. A seventeenth line picks a victim while requests for
// every resident line arrive around the same cycle.
task automatic t_victim_wait();

  line_t held[16];
  line_t incoming = set_line(0, 16);
  int offset = $urandom_range(12);
  int reader = 16;  // a variable, so the smaller builds compile the index without a warning
  if (NUM_AGENTS < 32) begin
    tb_error($sformatf("victim_wait needs 32 agents, built with %0d", NUM_AGENTS));
    return;
  end
  for (int k = 0; k < 16; k++) held[k] = set_line(0, k);
  for (int k = 0; k < 16; k++) agents[k].request(REQ_READ_SHARED, held[k]);
  wait_idle();
  u_mesh.clear_stats();
  agents[reader].request(REQ_READ_SHARED, incoming);
  wait_cycles(offset);
  for (int k = 0; k < 15; k++) agents[17+k].request(REQ_READ_SHARED, held[k]);
  agents[0].request(REQ_READ_SHARED, held[15]);
  wait_idle();
  $display(
      "victim_wait: requests for resident lines sent %0d cycles after the new line, %0d snoops to its reader",
      offset, u_mesh.snoop_to[reader]);

  // The re-read of the first victim may in turn pick the new line as its victim,
  // so the line may have left its reader by a back-invalidation.
  check(agents[reader].outstanding() == 0, "the read of the new line did not complete");
  check(agents[reader].state(incoming) != ST_I || u_mesh.snoop_to[reader] != 0,
        "the new line was not filled");
  check(u_mesh.snoops_seen[SNP_UNIQUE] != 0, "no back-invalidation snoop seen");
endtask

// The victim's holder writes back or evicts while the new line waits for the way
task automatic t_victim_handover();

  line_t held[16];
  line_t incoming = set_line(1, 16);
  int offset = $urandom_range(10);
  for (int k = 0; k < 16; k++) held[k] = set_line(1, k);
  for (int k = 0; k < 16; k++) begin
    if (k % 2 == 0) agents[k].request(REQ_READ_UNIQUE, held[k]);
    else agents[k].request(REQ_READ_SHARED, held[k]);
  end
  wait_idle();
  for (int k = 0; k < 16; k += 2) agents[k].do_store(held[k]);
  agents[16].request(REQ_READ_SHARED, incoming);
  wait_cycles(offset);
  for (int k = 0; k < 16; k++) agents[k].evict(held[k]);
  wait_idle();
  $display("victim_handover: evictions sent %0d cycles after the new line", offset);
  expect_state(16, incoming, ST_E, "new line after the victim's holder left");
  for (int k = 0; k < 16; k += 2) expect_memory(held[k], "WriteBack during hand-over");
endtask

// TARGET: SNOOP LATENCY ON AN IDLE SLICE
task automatic t_snoop_latency();

  line_t line0 = plain_line(16);
  line_t line1 = plain_line(17);
  longint latency[2];
  make_dirty(1, line0);
  make_dirty(1, line1);
  for (int i = 0; i < 2; i++) begin
    wait_cycles(200);
    u_mesh.clear_stats();
    agents[2].request(i == 0 ? REQ_READ_SHARED : REQ_READ_UNIQUE, i == 0 ? line0 : line1);
    wait_idle();
    latency[i] = u_mesh.first_snp_after_req - u_mesh.last_req_port;
    if (u_mesh.first_snp_after_req < 0) tb_error("no snoop seen");
  end
  $display(
      "snoop latency: ReadShared %0d cycles, ReadUnique %0d cycles, REQ port to SNP port, port monitor worst %0d (target <= 8)",
      latency[0], latency[1], u_mon.snoop_latency_max());
  check(latency[0] <= 8 && latency[1] <= 8, "snoop latency target missed");
endtask

// TARGET: READ BANDWIDTH
task automatic t_bandwidth();

  longint beats0;
  longint cycle0;
  int warmup = 3000;
  int window = 8000;
  real fill;
  u_mesh.in_delay_max  = 1;
  u_mesh.out_delay_max = 1;
  u_mesh.lcrd_hold_pct = 0;
  u_mem.read_latency   = 120;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].capacity = 8;
    agents[a].stream_next = line_t'(42'h0_0100_0000 + a);
    agents[a].stream_stride = NUM_AGENTS;
    agents[a].stream_on = 1;
  end
  wait_cycles(warmup);
  beats0 = u_mem.r_beats;
  cycle0 = cycle;
  wait_cycles(window);
  fill = real'(u_mem.r_beats - beats0) / real'(cycle - cycle0);
  $display(
      "read bandwidth: R channel fill %0.1f%% over %0d cycles, %0.3f lines a cycle, at most %0d reads outstanding (target >= 90%%)",
      fill * 100.0, cycle - cycle0, fill / 2.0, u_mem.max_reads_outstanding);
  check(fill >= 0.90, $sformatf("read bandwidth target missed: %0.1f%%", fill * 100.0));
endtask

// TARGET: FAIRNESS
task automatic t_fairness();

  line_t hot = plain_line(18);
  int rounds = 8;
  u_mon.check_admission_order(1);
  watch_valid = 1;
  watch_line = hot;
  watch_grants = 0;
  watch_max_transfers = 0;
  watch_requests = 0;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pool.delete();
    agents[a].pool.push_back(hot);
    agents[a].activity = 100;
    agents[a].pct_read_unique = 100;
    agents[a].pct_evict = 0;
    agents[a].pct_store = 60;
    agents[a].capacity = 2;
    agents[a].pct_prio = 0;
    agents[a].random_on = 1;
  end
  while (watch_grants < NUM_AGENTS * rounds) @(posedge clk);
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].random_on = 0;
    agents[a].stream_on = 0;
  end
  wait_idle();
  $display(
      "fairness: worst of %0d requests saw %0d ownership transfers before its grant, port monitor %0d (target <= 31)",
      watch_requests, watch_max_transfers, u_mon.max_ownership_wait());
  check(watch_max_transfers <= 31, "fairness target missed");
  check(u_mon.max_ownership_wait() <= 31, "fairness target missed at the ports");
  watch_valid = 0;
endtask

// REGISTERS
task automatic t_registers();

  logic [31:0] value;
  bit error;
  apb_read(REG_ID, value);
  check(value == 32'h4C48_4E01, $sformatf("ID reads %h", value));
  apb_write(REG_MODE, 32'h0000_0007);
  apb_read(REG_MODE, value);
  check(value[3:0] == 4'h7, $sformatf("MODE reads %h after writing 7", value));
  apb_write(REG_MODE, 32'h0);
  apb_read(REG_AGENT_EN, value);
  check(value == 32'hFFFF_FFFF, $sformatf("AGENT_EN reads %h", value));
  apb_read(REG_STATUS, value);
  check(value[0], "init_done clear after the sweep");
  apb_access(1, REG_ID, 32'h1234, value, error);
  check(error, "write to ID without PSLVERR");
  apb_access(0, 12'h100, 0, value, error);
  check(error, "read of an unmapped offset without PSLVERR");
  apb_access(1, 12'hFFC, 0, value, error);
  check(error, "write to an unmapped offset without PSLVERR");
  apb_write(REG_IRQ_EN, 32'h1);
  apb_read(REG_IRQ_EN, value);
  check(value[0], "IRQ_EN does not read back");
  check(!irq, "irq asserted with an empty error log");
  apb_read(REG_ID, value);
  check(value == 32'h4C48_4E01, "ID changed by a write");
  do_request(1, REQ_READ_SHARED, plain_line(19));
endtask

// MEMORY ERROR RESPONSES
task automatic t_axi_error();

  line_t line0 = plain_line(20);
  line_t line1 = plain_line(21);
  logic [31:0] value;
  apb_write(REG_IRQ_EN, 32'h1);
  u_mem.read_error[line0] = 1;
  expect_poison = 1;
  do_request(1, REQ_READ_SHARED, line0);
  expect_poison = 0;
  check(agents[1].last_poison != 0, "read error did not poison the fill");
  apb_read(REG_ERR_STATUS, value);
  check(value[0], "read error not logged");
  check(irq, "irq not asserted for a logged error");
  apb_read(REG_ERR_INFO0, value);
  check(value[3:0] == ERR_AXI_RD, $sformatf("ERR_INFO0 code %0d after a read error", value[3:0]));
  check(value[15:9] == u_mem.read_error_id, $sformatf(
        "ERR_INFO0 tracker %0d, the failed read had ID %0d", value[15:9], u_mem.read_error_id));

  // the memory port keeps no line address, so the line fields read zero
  apb_read(REG_ERR_LINE_LO, value);
  check(value == 0, $sformatf("ERR_LINE_LO reads %h after a memory port error", value));
  apb_read(REG_ERR_LINE_HI, value);
  check(value == 0, $sformatf("ERR_LINE_HI reads %h after a memory port error", value));
  apb_write(REG_ERR_STATUS, 32'h3);
  apb_read(REG_ERR_STATUS, value);
  check(value[1:0] == 0, "ERR_STATUS not cleared by writing ones");
  wait_cycles(2);
  check(!irq, "irq still asserted after clearing");
  agents[1].evict(line0);
  wait_idle();

  u_mem.write_error[line1] = 1;
  make_dirty(2, line1);
  agents[2].evict(line1);
  wait_idle();
  apb_read(REG_ERR_INFO0, value);
  check(value[3:0] == ERR_AXI_WR, $sformatf("ERR_INFO0 code %0d after a write error", value[3:0]));
  check(value[15:9] == u_mem.write_error_id, $sformatf(
        "ERR_INFO0 tracker %0d, the failed write had ID %0d", value[15:9], u_mem.write_error_id));
  apb_read(REG_ERR_COUNT, value);
  check(value == 2, $sformatf("ERR_COUNT %0d after two errors", value));
  u_mem.read_error.delete();
  u_mem.write_error.delete();
  latest.delete(line0);
  end_errors_expected = 1;
endtask

// RANDOM
task automatic randomize_agents(ref line_t pool[$]);

  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pool = pool;
    agents[a].activity = $urandom_range(40, 5);
    agents[a].capacity = $urandom_range(10, 3);
    agents[a].pct_read_unique = $urandom_range(60, 20);
    agents[a].pct_upgrade = $urandom_range(40, 10);
    agents[a].pct_store = $urandom_range(50, 20);
    agents[a].pct_evict = $urandom_range(25, 5);
    agents[a].pct_prio = $urandom_range(50);
    agents[a].pct_e_data = $urandom_range(100);
    agents[a].snoop_delay_min = 0;
    agents[a].snoop_delay_max = $urandom_range(30);
    agents[a].random_on = 1;
  end
  u_mesh.in_delay_max = $urandom_range(10, 1);
  u_mesh.out_delay_max = $urandom_range(10, 1);
  u_mesh.lcrd_hold_pct = $urandom_range(50);
  u_mem.read_latency = $urandom_range(120, 10);
  u_mem.ready_pct = $urandom_range(100, 50);
  u_mem.rvalid_pct = $urandom_range(100, 50);
  u_mem.b_delay_max = $urandom_range(20, 1);
  u_mem.interleave = $urandom_range(1);
endtask

task automatic t_random();
  line_t pool[$];
  int cycles;
  int groups;
  int mid_reset;
  int short_trackers;
  longint retries0 = total_retries;
  longint fresh0 = total_fresh;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("short_trackers=%d", short_trackers)) short_trackers = 0;
  if (!$value$plusargs("groups=%d", groups)) groups = 3;
  if (!$value$plusargs("mid_reset=%d", mid_reset)) mid_reset = 0;

  // a few crowded sets and some lines spread over the rest
  for (int g = 0; g < groups; g++) for (int k = 0; k < 24; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 16; k++) pool.push_back(plain_line(100 + k));
  randomize_agents(pool);
  dma_random_start(pool);
  if (short_trackers) shorten_tracker_pool();
  $display("random: %0d lines, mesh delay %0d/%0d, memory latency %0d, ready %0d%%", pool.size(),
           u_mesh.in_delay_max, u_mesh.out_delay_max, u_mem.read_latency, u_mem.ready_pct);

  if (mid_reset) begin
    longint reset_cycle;
    int hold = u_mesh.in_delay_max;
    wait_cycles($urandom_range(cycles / 2, cycles / 4));
    $display("random: reset at cycle %0d with %0d requests completed", cycle, completions);
    u_mesh.in_delay_min = 0;
    u_mesh.in_delay_max = 0;
    reset_all($urandom_range(20, 2));
    reset_cycle = cycle;
    agents[0].request(REQ_READ_UNIQUE, pool[0]);
    set_mode(cfg_moesi, cfg_dct, cfg_policy);
    while (u_mesh.first_req_after_reset < 0) @(posedge clk);
    $display("random: first request credit at cycle %0d, first request on the port at cycle %0d",
             u_mesh.first_crd_after_reset, u_mesh.first_req_after_reset);
    check(u_mesh.first_req_after_reset == u_mesh.first_crd_after_reset + 1,
          "the first request after reset was not sent in the first allowed cycle");
    u_mesh.in_delay_max = hold;
  end

  if (short_trackers) sample_trackers(cycles);
  else wait_cycles(cycles);
  $display("random: %0d requests completed by cycle %0d", completions, cycle);
  if (short_trackers) begin
    $display(
        "retries: %0d Retry in %0d requests, %0d grants before their Retry, trackers allocated at most %0d, mean %0.1f, longest wait from REQ flit to a first home message or memory read %0d cycles",
        total_retries - retries0, total_fresh - fresh0, early_grants, busy_max, busy_mean,
        u_mon.admission_wait_max());
    check(total_retries != retries0, "no Retry with the tracker pool short");
  end
endtask

`include "lhn_tests_hazard.sv"
`include "lhn_tests_retry.sv"
`include "lhn_tests_admission.sv"
`include "lhn_tests_stress.sv"

`include "lhn_tests_atomic.sv"
`include "lhn_tests_atomic_rate.sv"
`include "lhn_tests_dma.sv"
`include "lhn_tests_dma_stress.sv"
`include "lhn_tests_maint.sv"
`include "lhn_tests_reduced.sv"
`include "lhn_tests_errors.sv"
`include "lhn_tests_stray.sv"
`include "lhn_tests_stray2.sv"
`include "lhn_tests_walker.sv"
`include "lhn_tests_walk_mix.sv"
`include "lhn_tests_victim.sv"
`include "lhn_tests_config.sv"
`include "lhn_tests_candidates.sv"
`include "lhn_tests_removal.sv"
`include "lhn_tests_removal_rand.sv"
`include "lhn_tests_cex.sv"

// DISPATCH
task automatic run_test(string name);

  int sets;
  int count;
  read_mode_args();
  if ($value$plusargs("sets=%d", sets) && sets != FILTER_SETS)
    report(0, $sformatf("built with %0d filter sets, test wants %0d", FILTER_SETS, sets));
  if ($value$plusargs("agents=%d", count) && count != NUM_AGENTS)
    report(0, $sformatf("built with %0d agents, test wants %0d", NUM_AGENTS, count));
  else if (!$test$plusargs("agents=") && NUM_AGENTS != 32)
    report(0, $sformatf("built with %0d agents, test names none", NUM_AGENTS));
  if ($value$plusargs("trackers=%d", count) && count != NUM_TRACKERS)
    report(0, $sformatf("built with %0d trackers, test wants %0d", NUM_TRACKERS, count));
  else if (!$test$plusargs("trackers=") && NUM_TRACKERS != 128)
    report(0, $sformatf("built with %0d trackers, test names none", NUM_TRACKERS));
  errors_before_reset = 0;
  end_errors_expected = 0;
  lhn_ref::configure(NUM_AGENTS, cfg_moesi, cfg_dct, FILTER_SETS);
  start(cfg_moesi, cfg_dct, cfg_policy);
  case (name)
    "miss": t_miss();
    "rs_shared": t_rs_shared();
    "rs_unique_clean": t_rs_unique(0);
    "rs_unique_dirty": t_rs_unique(1);
    "rs_owned": t_rs_owned();
    "ru_shared": t_ru_shared();
    "ru_unique_clean": t_ru_unique(0);
    "ru_unique_dirty": t_ru_unique(1);
    "ru_owned_sharers": t_ru_owned_sharers();
    "upgrade": t_upgrade();
    "upgrade_owned": t_upgrade_owned();
    "upgrade_lost": t_upgrade_lost();
    "writeback": t_writeback();
    "writeback_stale": t_writeback_stale(REQ_READ_UNIQUE);
    "writeback_read_shared": t_writeback_stale(REQ_READ_SHARED);
    "evict": t_evict();
    "evict_stale": t_evict_stale();
    "victim_wait": t_victim_wait();
    "victim_handover": t_victim_handover();
    "victim_policy": t_victim_policy();
    "victim_policy_switch": t_victim_policy_switch();
    "snoop_latency": t_snoop_latency();
    "bandwidth": t_bandwidth();
    "fairness": t_fairness();
    "fairness_background": t_fairness_retry(4, 0);
    "fairness_retry": t_fairness_retry(8, 1);
    "fairness_headroom": t_fairness_headroom();
    "retry_bandwidth": t_retry_bandwidth();
    "retry_grant_in_flight": t_retry_grant_in_flight();
    "retry_headroom": t_retry_headroom();
    "retry_bad_resend": t_retry_bad_resend();
    "retry_grant_first": t_retry_grant_first();
    "retry_reset": t_retry_reset();
    "retry_grant_hold": t_retry_grant_hold();
    "adm_high_behind_low": t_adm_high_behind_low();
    "adm_ask_again": t_adm_ask_again();
    "adm_two_lines_one_set": t_adm_two_lines_one_set();
    "adm_age_reset": t_adm_age_reset();
    "ao1_retry_age": t_ao1_retry_age();
    "ao2_second_slot": t_ao2_second_slot();
    "ao3_pair_queued": t_ao3_pair_queued();
    "ao4_resend_order": t_ao4_resend_order();
    "ao5_high_oldest": t_ao5_high_oldest();
    "bandwidth_retry": t_bandwidth_retry();
    "retry_recovery": t_retry_recovery();
    "adm_stress": t_adm_stress();
    "adm_two_resends": t_adm_two_resends();
    "adm_grant_sweep": t_adm_grant_sweep();
    "registers": t_registers();
    "config_registers": t_config_registers();
    "axi_error": t_axi_error();
    "random": t_random();
    "random_quiet": t_random_quiet();
    "victim_flag_view": t_victim_flag_view();
    "victim_reserved_wait": t_victim_reserved_wait();
    "hr1_request": t_hr1_request();
    "hr1_backinval": t_hr1_backinval();
    "hr1_backinval_wait": t_hr1_backinval_wait();
    "atomic_cas": t_atomic_cas();
    "atomic_holders": t_atomic_holders();
    "atomic_counter": t_atomic_counter();
    "atomic_bad": t_atomic_bad();
    "atomic_poison": t_atomic_poison();
    "atomic_reset": t_atomic_reset();
    "atomic_random": t_atomic_random();
    "atomic_full_set": t_atomic_full_set();
    "atomic_writeback_crossing": t_atomic_writeback_crossing();
    "atomic_victim": t_atomic_victim();
    "atomic_comp_err_fields": t_atomic_comp_err_fields();
    "atomic_dat_out_starved": t_atomic_out_starved(1, 0);
    "atomic_rsp_out_starved": t_atomic_out_starved(0, 1);
    "atomic_both_out_starved": t_atomic_out_starved(1, 1);
    "atomic_credits_out": t_atomic_credits_out();
    "atomic_random_dat_hold": t_atomic_random_dat_hold();
    "atomic_throughput": t_atomic_throughput();
    "pass_rate_evict": t_pass_rate_evict();
    "dma_same_id_held": t_dma_same_id_held();
    "last_tracker_resend": t_last_tracker_resend();
    "removal_late_evict": t_removal_late_evict();
    "removal_evict_held": t_removal_evict_held();
    "removal_prompt_out": t_removal_prompt_out();
    "cex_resend_fresh": t_cex_resend(0);
    "cex_resend_held": t_cex_resend(1);
    "cex_same_id_evict": t_cex_same_id();
    "cex_removal_grant": t_cex_removal_grant();
    "stray_writedata_compdata": t_stray_compdata(DAT_WRITE_DATA);
    "stray_snpdata_compdata": t_stray_compdata(DAT_SNP_RESP_DATA);
    "stray_writedata_writeback": t_stray_writeback();
    "error_count_rsp_dat_burst": t_error_count_rsp_dat_burst();
    "stray_writedata_atomic": t_stray_writedata_atomic();
    "stray_snpdata_dma_merge": t_stray_snpdata_dma_merge();
    "stray_writedata_own": t_stray_writedata_own();
    "stray_writedata_lone_idx0": t_stray_writedata_lone_idx0();
    "stray_writedata_atomic_pair": t_stray_writedata_atomic_pair();
    "stray_snpdata_lone_idx0": t_stray_snpdata_lone_idx0();
    "stray_writedata_split": t_stray_writedata_split();
    default:
    if (is_walk_mix_test(name)) run_walk_mix_test(name);
    else if (is_dma_test(name)) run_dma_test(name);
    else if (is_reduced_test(name)) run_reduced_test(name);
    else if (is_error_test(name)) run_error_test(name);
    else if (is_stray2_test(name)) run_stray2_test(name);
    else if (is_walker_test(name)) run_walker_test(name);
    else run_maint_test(name);
  endcase
  finish_test(1, end_errors_expected);
endtask
