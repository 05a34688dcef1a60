// ATOMIC HELPERS
function automatic int atomic_bytes(int size);
  return 1 << size;
endfunction

function automatic logic [127:0] line_bytes(line_data_t value, int offset, int count);
  logic [127:0] bytes = '0;
  for (int b = 0; b < count; b++) bytes[b*8+:8] = value[(offset+b)*8+:8];
  return bytes;
endfunction

// Operand at byte 0 and compare value at byte 16, random above the size
function automatic logic [FLIT_DATA_W-1:0] atomic_flit(int size, logic [127:0] operand,
                                                       logic [127:0] compare = '0);
  logic [FLIT_DATA_W-1:0] flit = agents[0].random_flit();
  for (int b = 0; b < atomic_bytes(size); b++) begin
    flit[b*8+:8] = operand[b*8+:8];
    flit[(16+b)*8+:8] = compare[b*8+:8];
  end
  return flit;
endfunction

function automatic logic [127:0] random128();
  return {$urandom(), $urandom(), $urandom(), $urandom()};
endfunction

// Run one atomic to completion and check the old value the agent received
task automatic run_atomic(int agent, line_t line, lhn_atomic_op_e op, int size, int offset,
                          logic [FLIT_DATA_W-1:0] operand, string what,
                          logic [WORDS_PER_FLIT-1:0] poison = '0);
  longint done = agents[agent].atomics_done;
  logic [127:0] previous = line_bytes(expected_value(line), offset, atomic_bytes(size));
  agents[agent].atomic(line, op, size, offset, operand, poison);
  wait_idle();
  check(agents[agent].atomics_done == done + 1, $sformatf("%s: no atomic result", what));
  if (agents[agent].last_atomic_poison == 0) begin
    logic [FLIT_DATA_W-1:0] old = agents[agent].last_atomic_old;
    check(old[127:0] == previous && (atomic_bytes(size) == 16 || old >> (8 * atomic_bytes(size
          )) == 0), $sformatf("%s: old value %h, the line held %h", what, old, previous));
  end
endtask

function automatic void expect_target(line_t line, int offset, int size, logic [127:0] value,
                                      string what);
  logic [127:0] seen = line_bytes(u_mem.peek(line), offset, atomic_bytes(size));
  check(seen == value, $sformatf(
        "%s: memory holds %h at byte %0d, expected %h", what, seen, offset, value));
endfunction

// The entry was cleared, so a ReadShared misses and gets E without snoops
task automatic expect_no_entry(int agent, line_t line, string what);
  u_mesh.clear_stats();
  do_request(agent, REQ_READ_SHARED, line);
  check(snoop_total() == 0, $sformatf("%s: a ReadShared after the atomic sent snoops", what));
  expect_state(agent, line, ST_E, what);
  agents[agent].evict(line);
  wait_idle();
endtask

// CAS AT EVERY SIZE, MATCHING AND NOT
task automatic t_atomic_cas();
  for (int size = 0; size <= 4; size++) begin
    line_t line = plain_line(40 + size);
    int bytes = atomic_bytes(size);
    for (int half = 0; half < 2; half++) begin
      for (int hit = 1; hit >= 0; hit--) begin
        int offset = half * 32 + $urandom_range(32 / bytes - 1) * bytes;
        logic [127:0] old = line_bytes(expected_value(line), offset, bytes);
        logic [127:0] mask = bytes == 16 ? '1 : (128'd1 << (8 * bytes)) - 1;
        logic [127:0] operand = random128() & mask;
        logic [127:0] compare = hit ? old : old ^ (128'd1 << $urandom_range(8 * bytes - 1));
        line_data_t others = u_mem.peek(line);
        line_data_t after;
        longint writes = u_mem.aw_count;
        string what = $sformatf(
            "CAS %0d bytes at %0d %s", bytes, offset, hit ? "matching" : "not matching"
        );
        u_mesh.clear_stats();
        run_atomic(1 + size, line, AOP_CAS, size, offset, atomic_flit(size, operand, compare),
                   what);
        check(snoop_total() == 0, $sformatf("%s: snoops for an uncached line", what));
        check(u_mem.aw_count - writes == 1, $sformatf("%s: the line was not written to memory", what
              ));
        expect_target(line, offset, size, hit ? operand : old, what);
        after = u_mem.peek(line);
        for (int b = 0; b < 64; b++)
        if ((b < offset || b >= offset + bytes) && after[b*8+:8] != others[b*8+:8])
          tb_error($sformatf("%s: byte %0d outside the target changed", what, b));
      end
    end
    if (size == 0) expect_no_entry(10, line, "CAS on an uncached line");
  end
endtask

// LINE HELD BY OTHERS OR BY THE REQUESTER
task automatic holders_case(int requester, line_t line, int holders, string what);
  int offset = $urandom_range(7) * 8;
  line_data_t previous = expected_value(line);
  u_mesh.clear_stats();
  run_atomic(requester, line, AOP_ADD, 3, offset, atomic_flit(3, random128()), what);
  expect_snoops(SNP_UNIQUE, holders, what);
  for (int a = 0; a < NUM_AGENTS; a++) expect_state(a, line, ST_I, what);
  check(expected_value(line) != previous, $sformatf("%s: the reference did not store", what));
  expect_memory(line, what);
endtask

task automatic t_atomic_holders();
  line_t line;
  bit moesi = cfg_moesi;
  int owner = 14;  // variables, so the smaller builds compile the indices without a warning
  int sharer = 15;
  if (NUM_AGENTS < 20) begin
    tb_error($sformatf("atomic_holders needs 20 agents, built with %0d", NUM_AGENTS));
    return;
  end

  // M in another agent, with direct transfer as configured
  line = plain_line(50);
  make_dirty(1, line);
  holders_case(2, line, 1, "atomic on a line held M elsewhere");
  check(u_mesh.snoop_to[1] == 1, "the M owner was not snooped");
  expect_no_entry(3, line, "atomic on a line held M elsewhere");

  // E in another agent, answering with and without the clean data
  for (int with_data = 0; with_data < 2; with_data++) begin
    line = plain_line(54 + with_data);
    agents[18].pct_e_data = with_data ? 100 : 0;
    do_request(18, REQ_READ_SHARED, line);
    expect_state(18, line, ST_E, "building an E copy");
    holders_case(19, line, 1,
                 with_data ? "atomic on an E line answered with data" :
                     "atomic on an E line answered without data");
  end

  // O with sharers, built in MOESI
  line = plain_line(51);
  build_owned(4, 5, line);
  do_request(6, REQ_READ_SHARED, line);
  if (!moesi) set_mode(0, cfg_dct);
  holders_case(7, line, 3, "atomic on an Owned line with sharers");
  expect_no_entry(8, line, "atomic on an Owned line with sharers");

  // S in several agents
  line = plain_line(52);
  for (int a = 9; a < 13; a++) do_request(a, REQ_READ_SHARED, line);
  holders_case(13, line, 4, "atomic on a line shared by four agents");

  // the requester's own copy, M and then S with another sharer
  line = plain_line(53);
  make_dirty(owner, line);
  holders_case(owner, line, 1, "atomic from the M owner");
  check(u_mesh.snoop_to[owner] == 1, "the requester's own M copy was not snooped");
  do_request(sharer, REQ_READ_SHARED, line);
  do_request(16, REQ_READ_SHARED, line);
  holders_case(sharer, line, 2, "atomic from a sharer");
  check(u_mesh.snoop_to[sharer] == 1, "the requester's own S copy was not snooped");
  expect_no_entry(17, line, "atomic from a sharer");
endtask

// SHARED COUNTER UNDER OWNERSHIP TRAFFIC
task automatic t_atomic_counter();
  line_t line = plain_line(60);
  int word = $urandom_range(7);
  line_data_t first = initial_line(line);
  line_data_t last;
  logic [63:0] start = first[word*64+:64];
  logic [63:0] added = '0;
  longint stores = 0;
  longint wanted = NUM_AGENTS * 8;
  longint total;
  int hold_pct;
  if ($value$plusargs("lcrd_hold=%d", hold_pct)) u_mesh.lcrd_hold_pct = hold_pct;
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pool.delete();
    agents[a].pool.push_back(line);
    agents[a].counter_offset = word * 8;
    agents[a].counter_added = 0;
    agents[a].atomics_done = 0;
    agents[a].stores = 0;
    agents[a].activity = $urandom_range(60, 20);
    agents[a].pct_atomic = $urandom_range(70, 30);
    agents[a].pct_read_unique = 100;
    agents[a].pct_store = 60;
    agents[a].pct_evict = 10;
    agents[a].capacity = 2;
    agents[a].random_on = 1;
  end
  do begin
    wait_cycles(100);
    total = 0;
    for (int a = 0; a < NUM_AGENTS; a++) total += agents[a].atomics_done;
  end while (total < wanted);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 0;
  wait_idle();
  flush_caches();

  for (int a = 0; a < NUM_AGENTS; a++) begin
    added += 64'(agents[a].counter_added);
    stores += agents[a].stores;
    check(agents[a].atomics_done != 0, $sformatf("agent %0d did not add to the counter", a));
    agents[a].counter_offset = -1;
    agents[a].pct_atomic = 0;
  end
  last = u_mem.peek(line);
  $display("atomic counter: %0d adds, %0d stores, counter %h after starting at %h", total, stores,
           last[word*64+:64], start);
  check(stores != 0, "no stores to the counter line");
  check(last[word*64+:64] == start + added, $sformatf(
        "counter holds %h, expected %h", last[word*64+:64], start + added));
endtask

// MISALIGNED AND UNSUPPORTED ENCODINGS
typedef struct {
  int op;
  int size;
  int offset;
} atomic_encoding_t;

task automatic t_atomic_bad();
  atomic_encoding_t bad[$] = '{
      '{10, 0, 0},
      '{11, 1, 2},
      '{12, 2, 4},
      '{13, 3, 8},
      '{14, 0, 5},
      '{15, 4, 16},
      '{AOP_ADD, 4, 0},
      '{AOP_SWAP, 4, 16},
      '{AOP_UMIN, 5, 0},
      '{AOP_CAS, 5, 0},
      '{AOP_CAS, 6, 0},
      '{AOP_CAS, 7, 0},
      '{AOP_ADD, 1, 1},
      '{AOP_AND, 2, 2},
      '{AOP_SMAX, 3, 4},
      '{AOP_CAS, 4, 8},
      '{AOP_CAS, 3, 60},
      '{AOP_UMAX, 2, 63},
      '{AOP_XOR, 1, 33}
  };
  line_t line = plain_line(70);
  line_data_t value;
  longint reads;
  longint writes;
  longint errors_before = lhn_ref::atomic_count(3);
  make_dirty(1, line);
  value = expected_value(line);
  u_mesh.clear_stats();
  reads  = u_mem.ar_count;
  writes = u_mem.aw_count;
  foreach (bad[i]) begin
    agents[2+i].atomic(line, 4'(bad[i].op), bad[i].size, bad[i].offset, atomic_flit(
                       bad[i].size > 4 ? 4 : bad[i].size, random128(), random128()));
  end
  wait_idle();
  foreach (bad[i])
    check(agents[2+i].atomic_errors == 1, $sformatf(
          "op %0d size %0d offset %0d: %0d CompErr",
          bad[i].op,
          bad[i].size,
          bad[i].offset,
          agents[2+i].atomic_errors
          ));
  check(lhn_ref::atomic_count(3) - errors_before == bad.size(), "CompErr count");
  check(u_mem.ar_count == reads && u_mem.aw_count == writes, "an unsupported atomic used memory");
  check(snoop_total() == 0, "an unsupported atomic sent snoops");
  check(u_mem.ar_count == reads && u_mem.aw_count == writes, "an unsupported atomic used memory");
  u_mesh.clear_stats();
  agents[1].atomic(line, 4'(12), 0, 0, atomic_flit(0, random128()));
  wait_idle();
  check(agents[1].atomic_errors == 1, "the owner's own unsupported atomic did not get CompErr");
  check(snoop_total() == 0, "the owner's own unsupported atomic sent snoops");
  expect_state(1, line, ST_M, "owner after unsupported atomics");
  check(agents[1].data(line) == value, "owner's copy changed");
  agents[1].do_load(line);

  // legal neighbours of the refused encodings
  run_atomic(2, line, AOP_UMAX, 0, 63, atomic_flit(0, random128()), "UMAX at byte 63");
  run_atomic(3, line, AOP_CAS, 4, 48, atomic_flit(4, random128(), random128()), "CAS at byte 48");
  check(agents[2].atomic_errors == 1 && agents[3].atomic_errors == 1, "legal atomic refused");
endtask

// CompErr fields: htrk, state and prio are zero, txn names the request
// A ReadUnique held by an unanswered snoop keeps tracker 0 busy, so a CompErr
// that wrongly carried its own tracker would show a nonzero htrk.
task automatic t_atomic_comp_err_fields();
  line_t line = plain_line(72);
  line_t busy = plain_line(73);
  make_dirty(10, busy);
  agents[10].hold_snoops = 1;
  agents[11].request(REQ_READ_UNIQUE, busy);
  wait_cycles(100);
  for (int i = 0; i < 4; i++) begin
    int agent = 1 + i;
    int waited = 0;
    agents[agent].atomic(line, 4'(10 + i), 0, 0, atomic_flit(0, random128()));
    while (agents[agent].atomic_errors == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(agents[agent].atomic_errors == 1, $sformatf("agent %0d: no CompErr", agent));
    check(agents[agent].last_comp_err.htrk == 0, $sformatf(
          "agent %0d: CompErr carries htrk %0d", agent, agents[agent].last_comp_err.htrk));
    check(agents[agent].last_comp_err.state == ST_I && agents[agent].last_comp_err.prio == 0,
          $sformatf(
          "agent %0d: CompErr state %0d prio %0d",
          agent,
          agents[agent].last_comp_err.state,
          agents[agent].last_comp_err.prio
          ));
  end
  agents[10].hold_snoops = 0;
  wait_idle();
  expect_state(11, busy, ST_M, "ReadUnique that held a tracker");
endtask

// POISONED LINE WORDS AND OPERANDS
task automatic t_atomic_poison();
  line_t line = plain_line(80);
  logic [7:0] poison = 8'h04;  // word 2, bytes 16 to 23
  line_data_t value = expected_value(line);
  u_mem.poisoned[line] = poison;
  lhn_ref::atomic_poison(line, poison);

  run_atomic(1, line, AOP_ADD, 3, 16, atomic_flit(3, 128'd1), "ADD on a poisoned word");
  check(agents[1].last_atomic_poison == 4'hF, "ADD on a poisoned word: CompData not poisoned");
  run_atomic(2, line, AOP_CAS, 4, 16, atomic_flit(4, random128(), line_bytes(value, 16, 16)),
             "CAS over a poisoned word");
  check(agents[2].last_atomic_poison == 4'hF, "CAS over a poisoned word: CompData not poisoned");
  check(u_mem.peek(line) == value, "a poisoned atomic changed the line");

  run_atomic(3, line, AOP_SWAP, 2, 40, atomic_flit(2, random128()), "SWAP beside a poisoned word");
  check(agents[3].last_atomic_poison == 0, "SWAP beside a poisoned word: CompData poisoned");
  check(u_mem.peek(line) != value, "SWAP beside a poisoned word did not store");

  value = expected_value(line);
  run_atomic(4, line, AOP_ADD, 3, 48, atomic_flit(3, 128'd5), "ADD with a poisoned operand", 4'h1);
  check(agents[4].last_atomic_poison == 4'hF, "ADD with a poisoned operand: CompData not poisoned");
  check(u_mem.peek(line) == value, "ADD with a poisoned operand changed the line");
  run_atomic(5, line, AOP_ADD, 3, 48, atomic_flit(3, 128'd5),
             "ADD with an unread operand word poisoned", 4'h8);
  check(agents[5].last_atomic_poison == 0, "poison on an unread operand word reached the CompData");
  check(u_mem.peek(line) != value, "ADD with an unread operand word poisoned did not store");
  check(u_mem.poisoned[line] == poison, $sformatf(
        "memory poison %h after the atomics, expected %h", u_mem.poisoned[line], poison));
endtask

// RESET WITH ATOMICS IN FLIGHT, THEN AN ATOMIC AT THE FIRST CREDIT
function automatic int atomics_pending();
  int count = 0;
  for (int a = 0; a < NUM_AGENTS; a++)
  foreach (agents[a].pend[l]) if (agents[a].pend[l].op == REQ_ATOMIC) count++;
  return count;
endfunction

task automatic t_atomic_reset();
  line_t pool[$];
  int hold;
  longint done;
  for (int k = 0; k < 24; k++) pool.push_back(set_line(0, k));
  for (int k = 0; k < 8; k++) pool.push_back(plain_line(90 + k));
  randomize_agents(pool);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].pct_atomic = 30;
  wait_cycles($urandom_range(3000, 1000));
  while (atomics_pending() < 4) @(posedge clk);
  $display("atomic reset: reset at cycle %0d with %0d atomics outstanding", cycle,
           atomics_pending());

  hold = u_mesh.in_delay_max;
  u_mesh.in_delay_min = 0;
  u_mesh.in_delay_max = 0;
  reset_all($urandom_range(20, 2));
  done = agents[0].atomics_done;
  agents[0].atomic(pool[0], AOP_ADD, 3, 8, atomic_flit(3, random128()));
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  while (u_mesh.first_req_after_reset < 0) @(posedge clk);
  check(agents[0].pend.exists(pool[0]
        ) && agents[0].pend[pool[0]].op == REQ_ATOMIC &&
            agents[0].pend[pool[0]].port_time == u_mesh.first_req_after_reset,
        "the first request after reset was not the atomic");
  $display("atomic reset: first request credit at cycle %0d, atomic on the port at cycle %0d",
           u_mesh.first_crd_after_reset, u_mesh.first_req_after_reset);
  check(u_mesh.first_req_after_reset == u_mesh.first_crd_after_reset + 1,
        "the atomic after reset was not sent in the first allowed cycle");
  u_mesh.in_delay_max = hold;
  while (agents[0].atomics_done == done) @(posedge clk);
  check(agents[0].last_atomic_poison == 0, "the atomic after reset was poisoned");
  wait_cycles(5000);
endtask

// RANDOM TRAFFIC WITH ATOMICS
task automatic t_atomic_random();
  line_t pool[$];
  int cycles;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  for (int g = 0; g < 3; g++) for (int k = 0; k < 24; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 16; k++) pool.push_back(plain_line(100 + k));
  randomize_agents(pool);
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pct_atomic = $urandom_range(40, 5);
    agents[a].pct_atomic_bad = 5;
  end
  wait_cycles(cycles);
  $display("random atomics: %0d requests completed by cycle %0d, atomics issued %0d, CompErr %0d",
           completions, cycle, lhn_ref::atomic_count(0), lhn_ref::atomic_count(3));
  check(lhn_ref::atomic_count(0) > 100, "fewer than 100 atomics performed");
endtask

// FULL FILTER SET
// An atomic miss allocates no entry, so it takes no victim in a full set.
task automatic t_atomic_full_set();
  line_t held[16];
  line_t other = set_line(2, 16);
  for (int k = 0; k < 16; k++) held[k] = set_line(2, k);
  for (int k = 0; k < 16; k++) agents[k].request(REQ_READ_SHARED, held[k]);
  wait_idle();
  u_mesh.clear_stats();
  run_atomic(20, other, AOP_XOR, 2, 12, atomic_flit(2, random128()), "atomic on a full set");
  check(snoop_total() == 0, "an atomic miss in a full set sent snoops");
  for (int k = 0; k < 16; k++) expect_state(k, held[k], ST_E, "holder in the full set");
  expect_memory(other, "atomic on a full set");

  // an atomic on a held line frees its way, which the next miss takes without a victim
  holders_case(21, held[5], 1, "atomic on a line of the full set");
  expect_no_entry(22, other, "miss after an atomic freed a way");
endtask

// WRITEBACK CROSSING
// The owner's WriteBack waits in the mesh while the atomic snoops it.
task automatic t_atomic_writeback_crossing();
  line_t line = plain_line(85);
  make_dirty(1, line);
  u_mesh.req_delay_extra[1] = 300;
  agents[1].evict(line);
  wait_cycles(10);
  u_mesh.clear_stats();
  run_atomic(2, line, AOP_SMAX, 3, 32, atomic_flit(3, random128()),
             "atomic crossing the owner's WriteBack");
  u_mesh.req_delay_extra[1] = 0;
  check(agents[1].answered_snoops != 0, "the WriteBack did not cross the atomic's snoop");
  expect_snoops(SNP_UNIQUE, 1, "atomic crossing the owner's WriteBack");
  expect_memory(line, "atomic crossing the owner's WriteBack");
  expect_no_entry(3, line, "atomic crossing the owner's WriteBack");
endtask

// VICTIM LINES
// A new line takes a victim in a full set while atomics arrive for every resident line.
task automatic t_atomic_victim();
  line_t held[16];
  line_t incoming = set_line(3, 16);
  int offset = $urandom_range(12);
  for (int k = 0; k < 16; k++) held[k] = set_line(3, k);
  for (int k = 0; k < 16; k++) begin
    if (k % 2 == 0) agents[k].request(REQ_READ_UNIQUE, held[k]);
    else agents[k].request(REQ_READ_SHARED, held[k]);
  end
  wait_idle();
  for (int k = 0; k < 16; k += 2) agents[k].do_store(held[k]);
  u_mesh.clear_stats();
  agents[16].request(REQ_READ_SHARED, incoming);
  wait_cycles(offset);
  for (int k = 0; k < 16; k++)
    agents[17+(k%15)].atomic(held[k], AOP_ADD, 3, 8 * (k % 8), atomic_flit(3, 128'(k + 1)));
  wait_idle();
  $display("atomic victim: atomics sent %0d cycles after the new line", offset);
  check(agents[16].state(incoming) != ST_I, "the new line was not filled");
  for (int k = 0; k < 16; k++) begin
    expect_state(k, held[k], ST_I, "resident line after its atomic");
    expect_memory(held[k], "resident line after its atomic");
  end
endtask

// LINK CREDITS WITHHELD UNDER ATOMICS
localparam int LINK_RSP = 1;
localparam int LINK_DAT = 2;
localparam int STARVE_CYCLES = 3000;

// A legal atomic of random kind, size and offset. Half of the CAS compare with the latest value.
function automatic void random_legal_atomic(int agent, line_t line);
  lhn_atomic_op_e op = lhn_atomic_op_e'($urandom_range(AOP_CAS));
  int size = $urandom_range(op == AOP_CAS ? 4 : 3);
  int bytes = atomic_bytes(size);
  int offset = $urandom_range(64 / bytes - 1) * bytes;
  logic [127:0] compare = random128();
  if (op == AOP_CAS && $urandom_range(1) == 1)
    compare = line_bytes(expected_value(line), offset, bytes);
  agents[agent].atomic(line, 4'(op), size, offset, atomic_flit(size, random128(), compare));
endfunction

task automatic wait_link_credits_used(int channel, string what);
  int waited = 0;
  while (u_mesh.credit_held[channel] != 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(u_mesh.credit_held[channel] == 0, $sformatf(
        "%s: the home still holds %0d link credits at cycle %0d",
        what,
        u_mesh.credit_held[channel],
        cycle
        ));
endtask

// Eight atomics on distinct lines, six WriteBacks and two reads of Modified lines meet
// withheld DAT-out credits, RSP-out credits, or both. With both, DAT out stops first, the
// WriteBacks get GoWrite, RSP out stops later, and DAT out resumes 500 cycles before RSP out.
// DAT in has no backpressure, so every WriteData that got GoWrite must reach memory while
// DAT out is withheld, and every read that needs no RSP flit completes while RSP out is.
// With RSP out alone, the GoWrites of the atomics and the WriteBacks queue up during the
// hold. DAT out then stops as well, and RSP out resumes while it stays stopped, so every
// GoWrite that the slice lets go leaves at once and its operand or WriteData arrives while
// no old value can leave.
task automatic t_atomic_out_starved(bit hold_dat, bit hold_rsp);
  string what = hold_dat && hold_rsp ? "DAT and RSP out withheld" :
      hold_dat ? "DAT out withheld" : "RSP out withheld";
  line_t atomic_lines[8];
  line_t written[6];
  line_t dirty_lines[2];
  line_t drain_reads[8];
  line_t drain_evicts[16];
  line_t miss = plain_line(1860);
  longint done[8];
  longint stop_cycle;
  longint release_cycle;
  longint issued;
  bit rsp_first = hold_rsp && !hold_dat;  // RSP out resumes while DAT out is withheld
  if (NUM_AGENTS < 32) begin
    tb_error($sformatf("atomic_out_starved needs 32 agents, built with %0d", NUM_AGENTS));
    return;
  end

  // LINES AND HOLDERS
  for (int k = 0; k < 8; k++) atomic_lines[k] = plain_line(1800 + k);
  make_dirty(16, atomic_lines[6]);
  make_dirty(17, atomic_lines[7]);
  for (int k = 0; k < 6; k++) begin
    written[k] = plain_line(1810 + k);
    make_dirty(8 + k, written[k]);
  end
  dirty_lines[0] = plain_line(1820);
  dirty_lines[1] = plain_line(1821);
  make_dirty(20, dirty_lines[0]);
  make_dirty(22, dirty_lines[1]);
  for (int k = 0; k < 8; k++) drain_reads[k] = plain_line(1850 + k);
  for (int k = 0; k < 16; k++) begin
    drain_evicts[k] = plain_line(1830 + k);
    agents[24+k/2].request(REQ_READ_SHARED, drain_evicts[k]);
  end
  wait_idle();
  for (int k = 0; k < 8; k++) done[k] = agents[k].atomics_done;
  issued = lhn_ref::atomic_count(0);
  starve_channel = hold_dat ? LINK_DAT : LINK_RSP;
  starved_cycles = 0;
  starved_dat_in = 0;
  starved_operands = 0;
  starve_watch = 1;

  // FIRST CHANNEL STOPS, ITS CREDITS USED UP
  stop_cycle = cycle;
  if (hold_dat) begin
    u_mesh.lcrd_stop[LINK_DAT] = 1;
    for (int k = 0; k < 8; k++) agents[24+k].request(REQ_READ_SHARED, drain_reads[k]);
    wait_link_credits_used(LINK_DAT, what);
  end else begin
    u_mesh.lcrd_stop[LINK_RSP] = 1;
    for (int k = 0; k < 16; k++) agents[24+k/2].evict(drain_evicts[k]);
    wait_link_credits_used(LINK_RSP, what);
  end

  // ATOMICS, THEN WRITEBACKS AND READS OF DIRTY LINES
  for (int k = 0; k < 8; k++) random_legal_atomic(k, atomic_lines[k]);
  wait_cycles(600);
  for (int k = 0; k < 6; k++) agents[8+k].evict(written[k]);
  agents[21].request(REQ_READ_SHARED, dirty_lines[0]);
  agents[23].request(REQ_READ_UNIQUE, dirty_lines[1]);
  agents[18].request(REQ_READ_SHARED, miss);
  if (hold_dat && hold_rsp) begin
    wait_cycles(400);
    u_mesh.lcrd_stop[LINK_RSP] = 1;
    for (int k = 0; k < 16; k++) agents[24+k/2].evict(drain_evicts[k]);
    wait_link_credits_used(LINK_RSP, what);
  end
  while (cycle < stop_cycle + STARVE_CYCLES) @(posedge clk);

  // WHAT MUST HAVE COMPLETED MEANWHILE
  $display(
      "%s: cycles %0d to %0d, %0d cycles without a credit at the home, %0d DAT-in flits in them (%0d atomic operands), %0d atomics got GoWrite",
      what, stop_cycle, cycle, starved_cycles, starved_dat_in, starved_operands,
      lhn_ref::atomic_count(0) - issued);
  if (hold_dat) begin
    check(starved_dat_in >= 9, $sformatf(
          "%s: only %0d DAT-in flits while the home held no DAT-out credit", what, starved_dat_in));
    for (int k = 0; k < 6; k++) begin
      check(agents[8+k].outstanding() == 0, $sformatf(
            "%s: WriteBack of agent %0d still outstanding at cycle %0d", what, 8 + k, cycle));
      check(u_mem.peek(written[k]) == expected_value(written[k]), $sformatf(
            "%s: WriteBack of agent %0d not in memory at cycle %0d", what, 8 + k, cycle));
    end
  end else begin
    check(starved_dat_in >= 4, $sformatf(
          "%s: only %0d DAT-in flits while the home held no RSP-out credit", what, starved_dat_in));
    expect_state(21, dirty_lines[0], ST_S, $sformatf("%s: ReadShared by cycle %0d", what, cycle));
    expect_state(23, dirty_lines[1], ST_M, $sformatf("%s: ReadUnique by cycle %0d", what, cycle));
    expect_state(18, miss, ST_E, $sformatf("%s: read miss by cycle %0d", what, cycle));
  end

  // DAT OUT STOPS, THEN RSP OUT RESUMES
  if (rsp_first) begin
    starve_watch = 0;
    u_mesh.lcrd_stop[LINK_DAT] = 1;
    for (int k = 0; k < 8; k++) agents[24+k].request(REQ_READ_SHARED, drain_reads[k]);
    wait_link_credits_used(LINK_DAT, what);
    starve_channel = LINK_DAT;
    starved_cycles = 0;
    starved_dat_in = 0;
    starved_operands = 0;
    starve_watch = 1;
    stop_cycle = cycle;
    u_mesh.lcrd_stop[LINK_RSP] = 0;
    while (cycle < stop_cycle + STARVE_CYCLES / 2) @(posedge clk);
    $display(
        "%s: RSP out resumed at cycle %0d with DAT out withheld until cycle %0d, %0d DAT-in flits (%0d atomic operands) while the home held no DAT-out credit",
        what, stop_cycle, cycle, starved_dat_in, starved_operands);
    check(starved_dat_in >= 9, $sformatf(
          "%s: only %0d DAT-in flits after RSP out resumed with DAT out withheld",
          what,
          starved_dat_in
          ));
    check(starved_operands >= 1, $sformatf(
          "%s: no atomic operand after RSP out resumed with DAT out withheld", what));
    for (int k = 0; k < 6; k++) begin
      check(agents[8+k].outstanding() == 0, $sformatf(
            "%s: WriteBack of agent %0d still outstanding at cycle %0d", what, 8 + k, cycle));
      check(u_mem.peek(written[k]) == expected_value(written[k]), $sformatf(
            "%s: WriteBack of agent %0d not in memory at cycle %0d", what, 8 + k, cycle));
    end
  end

  // CREDITS RESUME
  u_mesh.lcrd_stop[LINK_DAT] = 0;
  if (hold_dat && hold_rsp) wait_cycles(500);
  u_mesh.lcrd_stop[LINK_RSP] = 0;
  release_cycle = cycle;
  starve_watch = 0;
  wait_idle();
  $display("%s: credits resumed at cycle %0d, idle at cycle %0d", what, release_cycle, cycle);
  for (int k = 0; k < 8; k++) begin
    check(agents[k].atomics_done == done[k] + 1, $sformatf(
          "%s: atomic of agent %0d on line %h did not complete", what, k, atomic_lines[k]));
    expect_memory(atomic_lines[k], what);
  end
  check(lhn_ref::atomic_count(0) - issued == 8, $sformatf(
        "%s: %0d atomics performed, expected 8", what, lhn_ref::atomic_count(0) - issued));
  for (int k = 0; k < 6; k++) expect_memory(written[k], $sformatf("%s: WriteBack", what));
  expect_state(16, atomic_lines[6], ST_I, what);
  expect_state(17, atomic_lines[7], ST_I, what);
  expect_state(20, dirty_lines[0], cfg_moesi ? ST_O : ST_S, what);
  expect_state(21, dirty_lines[0], ST_S, what);
  expect_state(22, dirty_lines[1], ST_I, what);
  expect_state(23, dirty_lines[1], ST_M, what);
  expect_state(18, miss, ST_E, what);
  if (hold_dat || rsp_first)
    for (int k = 0; k < 8; k++) expect_state(24 + k, drain_reads[k], ST_E, what);
endtask

// EVERY ATOMIC CREDIT HELD
// DAT out is withheld and 32 Atomics arrive, four of them on lines held in M. Their
// GoWrites reach the agents 600 cycles late, so each GoWrite on RSP out holds its credit
// for that long before the operand can arrive. The first 13 must leave and then no further
// Atomic GoWrite until an operand is in. Six WriteBacks and eight Evicts sent while every
// credit is held must still get their GoWrite or Comp and complete. When DAT out resumes,
// every Atomic must complete with the reference model's old value.
localparam int CREDIT_ATOMIC_AGENTS = 16;  // agents 0 to 15, two Atomics each
localparam int CREDIT_GO_DELAY = 600;
localparam int CREDIT_HOLD_CYCLES = 3000;

task automatic t_atomic_credits_out();
  line_t atomic_lines[2*CREDIT_ATOMIC_AGENTS];
  line_t written[6];
  line_t evicted[8];
  line_t drain_reads[16];
  longint done[CREDIT_ATOMIC_AGENTS];
  longint issued;
  longint stop_cycle;
  longint full_at;
  longint go_writes_full;
  longint other_full;
  longint first_operand_due;
  int waited = 0;
  if (NUM_AGENTS < 32) begin
    tb_error($sformatf("atomic_credits_out needs 32 agents, built with %0d", NUM_AGENTS));
    return;
  end

  // 31 LINK CREDITS A CHANNEL
  // 13 GoWrites held in the mesh keep 13 RSP-out link credits, so the others still have 18.
  u_mesh.init_credits  = 31;
  u_mesh.lcrd_hold_pct = 0;
  reset_all();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();

  // LINES AND HOLDERS
  for (int k = 0; k < 2 * CREDIT_ATOMIC_AGENTS; k++) atomic_lines[k] = plain_line(1900 + k);
  for (int k = 0; k < 4; k++) make_dirty(16 + k, atomic_lines[4*k+1]);
  for (int k = 0; k < 6; k++) begin
    written[k] = plain_line(1940 + k);
    make_dirty(20 + k, written[k]);
  end
  for (int k = 0; k < 8; k++) begin
    evicted[k] = plain_line(1950 + k);
    agents[26+k/2].request(REQ_READ_SHARED, evicted[k]);
  end
  for (int k = 0; k < 16; k++) drain_reads[k] = plain_line(1960 + k);
  wait_idle();
  for (int a = 0; a < CREDIT_ATOMIC_AGENTS; a++) done[a] = agents[a].atomics_done;
  issued = lhn_ref::atomic_count(0);

  // DAT OUT STOPS, ITS CREDITS USED UP
  u_mesh.lcrd_stop[LINK_DAT] = 1;
  for (int k = 0; k < 16; k++) agents[16+k].request(REQ_READ_SHARED, drain_reads[k]);
  wait_link_credits_used(LINK_DAT, "atomic credits out");
  stop_cycle = cycle;

  // ATOMICS UNTIL EVERY CREDIT IS HELD
  credit_operands_due = 0;
  credit_operands_due_max = 0;
  credit_go_writes = 0;
  credit_full_cycles = 0;
  credit_other_rsp = 0;
  credit_watch_on = 1;
  for (int a = 0; a < CREDIT_ATOMIC_AGENTS; a++) u_mesh.rsp_delay_extra[a] = CREDIT_GO_DELAY;
  for (int k = 0; k < 2 * CREDIT_ATOMIC_AGENTS; k++)
    random_legal_atomic(k % CREDIT_ATOMIC_AGENTS, atomic_lines[k]);
  while (credit_operands_due < int'(ATOMIC_CREDITS)) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, $sformatf("%0d Atomic GoWrites out at once", ATOMIC_CREDITS)))
      break;
  end
  full_at = cycle;
  first_operand_due = full_at + CREDIT_GO_DELAY - 100;

  // WRITEBACKS AND EVICTS WHILE NO CREDIT IS FREE
  for (int k = 0; k < 6; k++) agents[20+k].evict(written[k]);
  for (int k = 0; k < 8; k++) agents[26+k/2].evict(evicted[k]);
  while (cycle < first_operand_due && credit_operands_due >= int'(ATOMIC_CREDITS)) @(posedge clk);
  go_writes_full = credit_go_writes;
  other_full = credit_other_rsp;
  $display(
      "atomic credits out: every credit held by a GoWrite without its operand from cycle %0d, %0d cycles counted, %0d other RSP-out flits in them, %0d Atomic GoWrites by cycle %0d",
      full_at, credit_full_cycles, other_full, go_writes_full, cycle);
  check(credit_full_cycles >= CREDIT_GO_DELAY - 200, $sformatf(
        "setup: every atomic credit was held for only %0d cycles", credit_full_cycles));
  for (int k = 0; k < 6; k++) begin
    check(!agents[20+k].pend.exists(written[k]), $sformatf(
          "WriteBack of agent %0d still outstanding with every atomic credit held", 20 + k));
    check(u_mem.peek(written[k]) == expected_value(written[k]), $sformatf(
          "WriteBack of agent %0d not in memory with every atomic credit held", 20 + k));
  end
  for (int k = 0; k < 8; k++)
    check(!agents[26+k/2].pend.exists(evicted[k]), $sformatf(
          "Evict of agent %0d still outstanding with every atomic credit held", 26 + k / 2));
  check(other_full >= 14, $sformatf(
        "only %0d other RSP-out flits while every atomic credit was held", other_full));

  // DAT OUT STAYS WITHHELD
  while (cycle < stop_cycle + CREDIT_HOLD_CYCLES) @(posedge clk);
  $display(
      "atomic credits out: DAT out withheld from cycle %0d to %0d, %0d Atomic GoWrites, at most %0d operands due at once",
      stop_cycle, cycle, credit_go_writes, credit_operands_due_max);
  for (int a = 0; a < CREDIT_ATOMIC_AGENTS; a++) u_mesh.rsp_delay_extra[a] = 0;
  u_mesh.lcrd_stop[LINK_DAT] = 0;
  wait_idle();
  credit_watch_on = 0;

  // EVERY ATOMIC COMPLETES
  for (int a = 0; a < CREDIT_ATOMIC_AGENTS; a++)
    check(agents[a].atomics_done == done[a] + 2, $sformatf(
          "agent %0d completed %0d of its two Atomics", a, agents[a].atomics_done - done[a]));
  check(lhn_ref::atomic_count(0) - issued == 2 * CREDIT_ATOMIC_AGENTS, $sformatf(
        "%0d Atomics performed, expected %0d",
        lhn_ref::atomic_count(
            0
        ) - issued,
        2 * CREDIT_ATOMIC_AGENTS
        ));
  check(credit_go_writes == 2 * CREDIT_ATOMIC_AGENTS, $sformatf(
        "%0d Atomic GoWrites for %0d Atomics", credit_go_writes, 2 * CREDIT_ATOMIC_AGENTS));
  for (int k = 0; k < 2 * CREDIT_ATOMIC_AGENTS; k++)
    expect_memory(atomic_lines[k], "atomic credits out");
  for (int k = 0; k < 4; k++) expect_state(16 + k, atomic_lines[4*k+1], ST_I, "atomic credits out");
  for (int k = 0; k < 6; k++) expect_memory(written[k], "atomic credits out: WriteBack");
  for (int k = 0; k < 16; k++) expect_state(16 + k, drain_reads[k], ST_E, "atomic credits out");
endtask

// RANDOM ATOMIC TRAFFIC WITH LONG DAT-OUT HOLDS
task automatic t_atomic_random_dat_hold();
  line_t pool[$];
  int cycles;
  int holds = 0;
  longint most = 0;
  longint end_cycle;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  for (int g = 0; g < 3; g++) for (int k = 0; k < 24; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 16; k++) pool.push_back(plain_line(100 + k));
  randomize_agents(pool);
  for (int a = 0; a < NUM_AGENTS; a++) begin
    agents[a].pct_atomic = $urandom_range(40, 10);
    agents[a].pct_atomic_bad = 5;
  end
  starve_channel = LINK_DAT;
  end_cycle = cycle + cycles;
  while (cycle < end_cycle) begin
    wait_cycles($urandom_range(1200, 200));
    starved_dat_in = 0;
    starve_watch = 1;
    u_mesh.lcrd_stop[LINK_DAT] = 1;
    wait_cycles($urandom_range(STARVE_CYCLES, 800));
    u_mesh.lcrd_stop[LINK_DAT] = 0;
    starve_watch = 0;
    if (starved_dat_in > most) most = starved_dat_in;
    holds++;
  end
  $display(
      "random atomics with DAT-out holds: %0d holds, at most %0d DAT-in flits in one hold while the home held no DAT-out credit, %0d requests completed by cycle %0d, atomics issued %0d, CompErr %0d",
      holds, most, completions, cycle, lhn_ref::atomic_count(0), lhn_ref::atomic_count(3));
  check(lhn_ref::atomic_count(0) > 100, "fewer than 100 atomics performed");
  check(most >= 9, $sformatf(
        "at most %0d DAT-in flits in one hold while the home held no DAT-out credit", most));
endtask
