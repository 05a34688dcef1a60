// MERGES WITH SEVERAL PARTIAL WRITES WAITING
localparam int STREAM_READ_MASTERS = 2;
localparam int STREAM_IDS_PER_MASTER = 8;
localparam int STREAM_MERGE_SLOTS = 6;
localparam int STREAM_FIRST_OWNER = 24;  // owners of the merge lines, one per slot
localparam int STREAM_FIRST_HOLDER = 16;  // holders of lines that the reads snoop

// Words that a strobe pattern writes whole
function automatic logic [7:0] dma_whole_words(logic [63:0] mask);
  logic [7:0] words;
  for (int w = 0; w < 8; w++) words[w] = mask[w*8+:8] == 8'hFF;
  return words;
endfunction

// Strobes that write some words whole and leave others partly written or untouched
function automatic logic [63:0] dma_word_mask();
  logic [63:0] mask;
  do begin
    for (int w = 0; w < 8; w++)
    case ($urandom_range(
        3
    ))
      0: mask[w*8+:8] = 8'hFF;
      1: mask[w*8+:8] = 8'(1 << $urandom_range(7));
      2: mask[w*8+:8] = 8'h00;
      default: mask[w*8+:8] = 8'($urandom_range(254, 1));
    endcase
  end while (mask == '0 || mask == '1);
  return mask;
endfunction

// The owner holds the line M and answers its snoop with the given poison, and several partial
// writes of different IDs are issued to the line at once.
function automatic lhn_dma_merge_group merge_group_start(line_t line, int owner, int writes,
                                                         bit poisoned);
  lhn_dma_merge_group group = new();
  group.line   = line;
  group.owner  = owner;
  group.poison = poisoned ? 8'($urandom_range(255, 1)) : 8'h00;
  group.whole  = '0;
  if (poisoned) agents[owner].snoop_poison[line] = group.poison;
  for (int k = 0; k < writes; k++) begin
    int master = 2 + k % 2;
    logic [63:0] mask = dma_word_mask();
    group.whole |= dma_whole_words(mask);
    group.bursts.push_back(
        u_dma.write_line(master, 8'(master * 32 + $urandom_range(7)), line, dma_random_value(), mask
        ));
  end
  return group;
endfunction

// Memory keeps the poison of a word of the dirty data unless some write of the group wrote all
// its bytes, whatever order the writes were served in.
function automatic void merge_group_check(lhn_dma_merge_group group, string what);
  logic [7:0] held = u_mem.poisoned.exists(group.line) ? u_mem.poisoned[group.line] : '0;
  logic [7:0] due = group.poison & ~group.whole;
  if (!group.done()) begin
    tb_error($sformatf("%s: the writes of line %h did not finish", what, group.line));
    return;
  end
  foreach (group.bursts[k])
  check(group.bursts[k].bresp == RESP_OKAY, $sformatf(
        "%s: %s answered %0d", what, group.bursts[k].describe(), group.bursts[k].bresp));
  check(held == due, $sformatf(
        "%s: line %h holds poison %h in memory, %h due (snoop data %h, words written whole %h)",
        what,
        group.line,
        held,
        due,
        group.poison,
        group.whole
        ));
  expect_state(group.owner, group.line, ST_I, what);
  expect_memory(group.line, what);
  agents[group.owner].snoop_poison.delete(group.line);
endfunction

// Beats of a line read that cover a word memory holds poisoned, each answered SLVERR
function automatic int dma_poisoned_beats(lhn_dma_burst b);
  return int'(b.poisoned_words[3:0] != 0) + int'(b.poisoned_words[7:4] != 0);
endfunction

// DIRECTED: POISONED DIRTY DATA UNDER SEVERAL PARTIAL WRITES
// The owners hold their snoops until every write of every line has been taken, so that all
// of them wait on their lines when the dirty data comes.
task automatic t_dma_merge_poison();
  lhn_dma_merge_group groups[$];
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  for (int round = 0; round < rounds; round++) begin
    line_t lines[$];
    int owners[$];
    int waited = 0;
    for (int g = 0; g < 8; g++) begin
      lines.push_back(plain_line(3000 + round * 8 + g));
      owners.push_back((round * 8 + g) % NUM_AGENTS);
      make_dirty(owners[g], lines[g]);
    end
    foreach (lines[g]) begin
      agents[owners[g]].hold_snoops = 1;
      groups.push_back(merge_group_start(lines[g], owners[g], 2 + g % 3, g != 7));
    end
    while (u_dma.aw_queue.size() != 0 || u_dma.w_queue.size() != 0) @(posedge clk);
    wait_cycles(200);
    foreach (owners[g]) agents[owners[g]].hold_snoops = 0;
    foreach (groups[g]) begin
      while (!groups[g].done() && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      merge_group_check(groups[g], $sformatf("merge poison round %0d", round));
    end
    groups.delete();
  end
endtask

// STRESS: DMA READS STREAM BESIDE MERGES, ATOMICS AND WRITEBACKS
// Each read ID keeps two bursts to different lines in flight, so a burst returned out of turn
// carries another line's data and fails its check at the master.
task automatic t_dma_stream_stress();
  int cycles;
  line_t pool[$];
  line_t held[$];  // lines held by agents that only store and answer snoops
  int holder_of[$];
  lhn_dma_merge_group slots[STREAM_MERGE_SLOTS];
  lhn_dma_burst reads[$];
  int open_reads[STREAM_READ_MASTERS*STREAM_IDS_PER_MASTER];
  longint next_read = 0;
  int next_merge = 0;
  int groups_done = 0;
  int groups_poisoned = 0;
  longint beats0;
  longint stalls0;
  longint start;
  longint reads0;
  longint window;
  longint window_reads;
  longint window_stalls;
  real rate;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

  // lines that the reads snoop, held M or S by agents that make no requests of their own
  for (int k = 0; k < 16; k++) begin
    line_t line = plain_line(2600 + k);
    int holder = STREAM_FIRST_HOLDER + k % 8;
    if (k % 3 == 2) do_request(holder, REQ_READ_SHARED, line);
    else make_dirty(holder, line);
    held.push_back(line);
    holder_of.push_back(holder);
  end

  // agents 0 to 15 run atomics, stores and WriteBacks on their own pool
  for (int g = 0; g < 2; g++) for (int k = 0; k < 12; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 24; k++) pool.push_back(plain_line(2500 + k));
  for (int a = 0; a < STREAM_FIRST_HOLDER; a++) begin
    agents[a].pool = pool;
    agents[a].activity = $urandom_range(30, 10);
    agents[a].capacity = $urandom_range(8, 3);
    agents[a].pct_read_unique = $urandom_range(70, 30);
    agents[a].pct_upgrade = $urandom_range(20, 5);
    agents[a].pct_store = $urandom_range(60, 30);
    agents[a].pct_evict = $urandom_range(40, 20);
    agents[a].pct_atomic = $urandom_range(30, 15);
    agents[a].pct_atomic_bad = 0;
    agents[a].pct_e_data = $urandom_range(100);
    agents[a].snoop_delay_min = 0;
    agents[a].snoop_delay_max = $urandom_range(20);
    agents[a].random_on = 1;
  end
  for (int s = 0; s < STREAM_MERGE_SLOTS; s++) begin
    agents[STREAM_FIRST_OWNER+s].snoop_delay_min = 20;
    agents[STREAM_FIRST_OWNER+s].snoop_delay_max = 80;
  end

  u_mesh.lcrd_hold_pct = $urandom_range(20);
  u_mem.read_latency = $urandom_range(120, 40);
  u_mem.ready_pct = $urandom_range(80, 40);
  u_mem.rvalid_pct = $urandom_range(80, 40);
  u_mem.b_delay_max = $urandom_range(30, 5);
  u_mem.interleave = $urandom_range(1);
  u_dma.valid_pct = $urandom_range(100, 60);
  u_dma.bready_pct = $urandom_range(90, 40);
  u_dma.rready_pct = $urandom_range(70, 30);
  $display(
      "dma stream stress: memory latency %0d, memory ready %0d%%, R valid %0d%%, DMA RREADY %0d%%, BREADY %0d%%",
      u_mem.read_latency, u_mem.ready_pct, u_mem.rvalid_pct, u_dma.rready_pct, u_dma.bready_pct);

  beats0  = probe_s_r_beats;
  stalls0 = probe_s_r_stalls;
  reads0  = u_dma.reads_done;
  start   = cycle;
  while (cycle - start < cycles) begin
    // reads: a fresh line, a held line or a line of the agents' pool
    for (int i = 0; i < STREAM_READ_MASTERS * STREAM_IDS_PER_MASTER; i++) begin
      int master = i / STREAM_IDS_PER_MASTER;
      int roll = $urandom_range(99);
      line_t line;
      if (open_reads[i] >= 2 || $urandom_range(99) >= 30) continue;
      if (roll < 60) line = line_t'(42'h0_0300_0000 + next_read++);
      else if (roll < 80) line = held[$urandom_range(held.size()-1)];
      else line = pool[$urandom_range(pool.size()-1)];
      reads.push_back(u_dma.read_line(master, 8'(master * 32 + i % STREAM_IDS_PER_MASTER), line));
      open_reads[i]++;
    end
    for (int r = 0; r < reads.size(); r++) begin
      if (reads[r].done_cycle < 0) continue;
      open_reads[(reads[r].master*STREAM_IDS_PER_MASTER)+int'(reads[r].id)%32]--;
      check(reads[r].r_beats == reads[r].beats() && reads[r].error_beats == dma_poisoned_beats(
            reads[r]), $sformatf(
            "stream stress: %s took %0d beats, %0d with SLVERR",
            reads[r].describe(),
            reads[r].r_beats,
            reads[r].error_beats
            ));
      reads.delete(r);
      r--;
    end

    // the holders store now and then, so that snooped reads see new versions
    if ($urandom_range(99) < 2) begin
      int k = $urandom_range(held.size() - 1);
      if (agents[holder_of[k]].state(held[k]) == ST_M) agents[holder_of[k]].do_store(held[k]);
    end

    // merges: the owner reads the line, stores, and then two to four partial writes come
    for (int s = 0; s < STREAM_MERGE_SLOTS; s++) begin
      int owner = STREAM_FIRST_OWNER + s;
      if (slots[s] == null) begin
        slots[s] = new();
        slots[s].line = plain_line(4000 + next_merge++);
        slots[s].owner = owner;
        agents[owner].request(REQ_READ_UNIQUE, slots[s].line);
      end else if (slots[s].bursts.size() == 0) begin
        if (is_unique(agents[owner].state(slots[s].line))) begin
          line_t line = slots[s].line;
          agents[owner].do_store(line);
          slots[s] = merge_group_start(line, owner, $urandom_range(4, 2), $urandom_range(1));
          if (slots[s].poison != 0) groups_poisoned++;
        end
      end else if (slots[s].done()) begin
        int id = $urandom_range(STREAM_READ_MASTERS * STREAM_IDS_PER_MASTER - 1);
        int master = id / STREAM_IDS_PER_MASTER;
        merge_group_check(slots[s], "stream stress merge");
        groups_done++;

        // read back on a stream ID, so that a reader of the writes checks their same-ID order
        u_dma.poisoned_lines[slots[s].line] = slots[s].poison & ~slots[s].whole;
        reads.push_back(u_dma.read_line(
                        master, 8'(master * 32 + id % STREAM_IDS_PER_MASTER), slots[s].line));
        open_reads[id]++;
        slots[s] = null;
      end
    end
    @(posedge clk);
  end
  window = cycle - start;
  window_reads = u_dma.reads_done - reads0;
  window_stalls = probe_s_r_stalls - stalls0;
  rate = real'(window_reads) / real'(window);

  // drain: the agents stop and every burst finishes
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 0;
  wait_idle();
  foreach (reads[r])
    check(
        reads[r].done_cycle >= 0 && reads[r].r_beats == reads[r].beats() &&
            reads[r].error_beats == dma_poisoned_beats(
        reads[r]), $sformatf(
        "stream stress: %s ended with %0d beats", reads[r].describe(), reads[r].r_beats));
  foreach (slots[s])
    if (slots[s] != null && slots[s].bursts.size() != 0) begin
      merge_group_check(slots[s], "stream stress merge");
      groups_done++;
    end
  check(probe_s_r_beats - beats0 == 2 * (u_dma.reads_done - reads0), $sformatf(
        "stream stress: %0d R beats at the port for %0d reads of two beats",
        probe_s_r_beats - beats0,
        u_dma.reads_done - reads0
        ));
  check(groups_done > 0, "stream stress: no merge group finished");
  $display(
      "dma stream stress: %0d reads in %0d cycles, %0.3f lines a cycle (%0.1f bytes), %0d cycles with RVALID held by RREADY (no target, make test)",
      window_reads, window, rate, rate * 64.0, window_stalls);
  $display(
      "dma stream stress: %0d merge lines of two to four partial writes, %0d with poisoned dirty data",
      groups_done, groups_poisoned);
endtask
