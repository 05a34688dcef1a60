// MALFORMED STREAMS AND STRAY WRITEDATA UNDER LOAD
localparam int MALFORMED_AGENT = 3;
localparam int STREAM_DENSE = 400;  // consecutive cycles of malformed flits at least
localparam int STREAM_RELEASE = 100;  // DAT-out credits return this far into the stream
localparam int STREAM_MIXED = 1000;  // cycles of the stream beside random traffic
localparam int STREAM_LIMIT = 16000;  // below the 20,000-cycle watchdog
localparam int STREAM_READERS = 8;  // agents 4 to 11
localparam int STREAM_FILLERS = 4;  // agents 12 to 15
localparam int COUNTER_MAX = 'hFFFF;

function automatic int saturated(longint count);
  return count > COUNTER_MAX ? COUNTER_MAX : int'(count);
endfunction

// Random fields throughout, opcode 3 or CompData in turn
function automatic lhn_dat_flit_t malformed_flit(longint n);
  logic [319:0] bits;
  lhn_dat_flit_t flit;
  for (int w = 0; w < 10; w++) bits[w*32+:32] = $urandom();
  flit = bits[$bits(lhn_dat_flit_t)-1:0];
  flit.opcode = n % 2 == 0 ? lhn_dat_op_e'(2'd3) : DAT_COMP_DATA;
  flit.agent = AGENT_W'(MALFORMED_AGENT);
  return flit;
endfunction

// Counters of every code, ERR_COUNT included, against the events due
task automatic expect_error_counts(int due[ERR_CODES+1], string what);
  int total = 0;
  int count;
  logic [31:0] value;
  for (int code = 1; code <= ERR_CODES; code++) begin
    read_count(code, count);
    check(count == saturated(due[code]), $sformatf(
          "%s: ERR_CNT of code %0d reads %0d, %0d due", what, code, count, saturated(due[code])));
    total += due[code];
  end
  apb_read(REG_ERR_COUNT, value);
  check(int'(value) == saturated(total), $sformatf(
        "%s: ERR_COUNT reads %0d, %0d due", what, value, saturated(total)));
endtask

// ReadShared misses and Evicts of agents 24 to 31, none of which uses DAT in
function automatic void stream_agents(bit on);
  for (int a = 24; a < NUM_AGENTS; a++) begin
    agents[a].capacity = 4;
    agents[a].stream_next = line_t'(42'h0_0200_0000 + a);
    agents[a].stream_stride = NUM_AGENTS;
    agents[a].stream_on = on;
  end
endfunction

// DIRECTED: MALFORMED DAT-IN STREAM BESIDE DATA BUFFER ERRORS
// The mesh returns no DAT-out link credit from reset on, and eight read misses wait with
// their lines in the data buffer behind four others, where single and double bit errors
// are planted. Agent 3 then sends a malformed flit every cycle, the credits return 100
// cycles later, and the stream runs alone until every broken fill has arrived, then
// beside random traffic. With +malformed=0 the same runs without the malformed flits,
// and with +plant=0 without the broken words. +stream_cycles sets the shortest run of
// the stream alone, 400 cycles by default.
task automatic t_error_malformed_stream();
  string what = "malformed DAT-in stream";
  line_t lines[STREAM_READERS];
  line_t fillers[STREAM_FILLERS];
  int trks[STREAM_READERS];
  logic [2*WORDS_PER_FLIT-1:0] poison[STREAM_READERS];
  longint filled_at[STREAM_READERS];
  int due[ERR_CODES+1];
  int waited = 0;
  bit pending;
  bit readers_done = 0;
  longint sent = 0;
  longint started;
  longint dense_end = -1;
  longint released_at = -1;
  longint completed_alone = -1;  // requests completed while the stream ran alone
  logic [31:0] value;
  int plusarg;
  bit stream_on = $value$plusargs("malformed=%d", plusarg) ? plusarg != 0 : 1;
  bit plant = $value$plusargs("plant=%d", plusarg) ? plusarg != 0 : 1;
  int alone = $value$plusargs("stream_cycles=%d", plusarg) ? plusarg : STREAM_DENSE;
  if (!stream_on) what = "data buffer errors without a malformed stream";
  else if (!plant) what = "malformed DAT-in stream without buffer errors";

  // NO DAT-OUT CREDIT FROM RESET ON
  u_mesh.lcrd_stop[LINK_DAT] = 1;
  reset_all();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  u_mesh.clear_stats();
  apb_write(REG_IRQ_EN, 32'h1);
  expect_log_empty("before the stream");
  foreach (due[code]) due[code] = 0;

  // READ MISSES WAITING IN THE DATA BUFFER
  // DAT out may read the lines at the head of its queue before their credits come, so
  // four unbroken reads go first.
  fill_watch.delete();
  fill_watch_trk.delete();
  fill_watch_beats.delete();
  for (int k = 0; k < STREAM_FILLERS; k++) begin
    fillers[k] = plain_line(2210 + k);
    fill_watch[fillers[k]] = 1'b1;
    agents[12+k].request(REQ_READ_SHARED, fillers[k]);
  end
  do begin
    @(posedge clk);
    pending = 0;
    foreach (fillers[k])
    if (!fill_watch_beats.exists(fillers[k]) || fill_watch_beats[fillers[k]] < FLITS_PER_LINE)
      pending = 1;
    if (waited_too_long(waited, 4000, $sformatf("%s: memory data of the first reads", what)))
      return;
  end while (pending);
  waited = 0;
  for (int k = 0; k < STREAM_READERS; k++) begin
    lines[k] = plain_line(2200 + k);
    fill_watch[lines[k]] = 1'b1;
    filled_at[k] = -1;
    poison[k] = '0;
    agents[4+k].request(k % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, lines[k]);
  end
  do begin
    @(posedge clk);
    pending = 0;
    foreach (lines[k])
    if (!fill_watch_beats.exists(lines[k]) || fill_watch_beats[lines[k]] < FLITS_PER_LINE)
      pending = 1;
    if (waited_too_long(waited, 4000, $sformatf("%s: memory data of the reads", what))) return;
  end while (pending);
  wait_cycles(20);
  check(u_mesh.dat_out_flits == 0, $sformatf("%s: CompData left without a DAT-out credit", what));
  foreach (lines[k]) trks[k] = fill_watch_trk[lines[k]];

  // PLANTED ERRORS
  // A data bit for a correctable word, two check bits for an uncorrectable one
  foreach (lines[k]) begin
    int word = $urandom_range(WORDS_PER_FLIT - 1);
    int other = (word + 1 + $urandom_range(WORDS_PER_FLIT - 2)) % WORDS_PER_FLIT;
    int check_bit = $urandom_range(6);
    line_data_t value = expected_value(lines[k]);
    string where = $sformatf("%s: read of agent %0d", what, 4 + k);
    if (!plant) break;
    case (k % 4)
      0: begin
        buffer_flip(trks[k], 0, word, value, $urandom_range(63), -1, where);
        buffer_flip(trks[k], 1, other, value, $urandom_range(63), -1, where);
        due[ERR_BUF_CE] += 2;
      end
      1: begin
        buffer_flip(trks[k], 1, word, value, BUF_CHECK_BIT + check_bit, BUF_CHECK_BIT + 7, where);
        poison[k][WORDS_PER_FLIT+word] = 1'b1;
        due[ERR_BUF_UE] += 1;
      end
      2: begin
        buffer_flip(trks[k], 0, word, value, $urandom_range(63), -1, where);
        buffer_flip(trks[k], 0, other, value, $urandom_range(63), -1, where);
        due[ERR_BUF_CE] += 2;
      end
      default: begin
        buffer_flip(trks[k], 0, word, value, BUF_CHECK_BIT + check_bit, BUF_CHECK_BIT + 7, where);
        buffer_flip(trks[k], 1, other, value, $urandom_range(63), -1, where);
        poison[k][word] = 1'b1;
        due[ERR_BUF_UE] += 1;
        due[ERR_BUF_CE] += 1;
      end
    endcase
    $display("%s: agent %0d line %h on tracker %0d, poison %b due", what, 4 + k, lines[k], trks[k],
             poison[k]);
  end

  // STREAM ALONE, THEN BESIDE RANDOM TRAFFIC
  // The queue of agent 3 is kept three flits ahead, so the mesh offers one every cycle.
  malformed_flits = 0;
  malformed_run = 0;
  malformed_run_max = 0;
  malformed_other_flits = 0;
  malformed_agent = MALFORMED_AGENT;
  expect_poison = plant;
  u_mon.allow_input_errors(1);
  started = cycle;
  forever begin
    longint elapsed = cycle - started;
    if (elapsed == STREAM_RELEASE) begin
      u_mesh.lcrd_stop[LINK_DAT] = 0;
      released_at = cycle;
      completed_alone = completions;
      stream_agents(1);
    end
    if (!readers_done) begin
      readers_done = 1;
      foreach (lines[k]) begin
        if (filled_at[k] < 0 && agents[4+k].state(lines[k]) != ST_I) filled_at[k] = cycle;
        if (filled_at[k] < 0) readers_done = 0;
      end
    end
    if (readers_done && dense_end < 0 && elapsed >= alone) begin
      expect_poison = 0;
      dense_end = cycle;
      stream_agents(0);
      completed_alone = completions - completed_alone;
      background_on(32'h0, 2300, 48);
    end
    if (dense_end >= 0 && cycle - dense_end >= STREAM_MIXED) break;
    if (elapsed >= alone - STREAM_DENSE + STREAM_LIMIT) break;
    while (stream_on && sent - malformed_flits < 3) begin
      u_mesh.dat_in_at(malformed_flit(sent), u_mesh.now + 1);
      sent++;
    end
    @(posedge clk);
  end
  if (dense_end < 0) begin
    stream_agents(0);
    completed_alone = completions - completed_alone;
  end
  background_off();
  waited = 0;
  while (malformed_flits < sent) begin
    @(posedge clk);
    if (waited_too_long(waited, 200, $sformatf("%s: last malformed flits", what))) break;
  end
  $display(
      "%s: %0d malformed flits from cycle %0d to %0d, longest run %0d cycles, %0d other DAT-in flits, credits back at cycle %0d",
      what, malformed_flits, started, cycle, malformed_run_max, malformed_other_flits, released_at);
  $display(
      "%s: %0d requests completed from the credit return to the end of the stream alone, streaming reads and Evicts of agents 24 to 31 included",
      what, completed_alone);
  foreach (lines[k])
    $display(
        "%s: read of agent %0d filled %0d cycles after the credits returned",
        what,
        4 + k,
        filled_at[k] < 0 ? -1 : filled_at[k] - released_at
    );

  // EVERY BROKEN FILL WHILE THE STREAM RAN
  if (stream_on)
    check(malformed_run_max >= alone, $sformatf(
          "%s: malformed flits in %0d consecutive cycles at most, %0d wanted",
          what,
          malformed_run_max,
          alone
          ));
  check(malformed_flits == sent, $sformatf(
        "%s: %0d malformed flits on the port, %0d sent", what, malformed_flits, sent));
  foreach (lines[k])
    check(filled_at[k] >= 0, $sformatf(
          "%s: read of agent %0d with buffer errors not filled after %0d cycles of the stream",
          what,
          4 + k,
          cycle - started
          ));
  wait_idle();
  malformed_agent = -1;
  u_mon.allow_input_errors(0);
  expect_poison = 0;
  foreach (lines[k]) begin
    expect_state(4 + k, lines[k], ST_E, what);
    check(agents[4+k].last_poison == poison[k], $sformatf(
          "%s: fill of agent %0d has poison %b, %b due",
          what,
          4 + k,
          agents[4+k].last_poison,
          poison[k]
          ));
  end

  // ONE EVENT EACH
  due[ERR_BAD_OPCODE] = int'(malformed_flits);
  expect_error_counts(due, what);
  expect_reg(REG_ERR_STATUS, 32'h3, 32'h3, what);
  apb_read(REG_ERR_INFO0, value);
  if (stream_on)
    check(value[3:0] == ERR_BAD_OPCODE && int'(value[8:4]) == MALFORMED_AGENT, $sformatf(
          "%s: ERR_INFO0 code %0d agent %0d, the first malformed flit due",
          what,
          value[3:0],
          value[8:4]
          ));
  else
    check(value[3:0] inside {ERR_BUF_CE, ERR_BUF_UE}, $sformatf(
          "%s: ERR_INFO0 code %0d, a data buffer error due", what, value[3:0]));
  expect_reg(REG_IRQ_STATUS, 32'h1, 32'h1, what);
  check(irq, $sformatf("%s: irq low with IRQ_EN.err set", what));
  clear_error_log();
  wait_cycles(2);
  expect_log_empty("after the stream");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: STRAY WRITEDATA ACROSS THE REUSE OF ITS TRACKER
// Agent 3 sends idx 0 of a WriteData to the tracker T of a ReadShared whose CompAck
// agent 5 holds, or of an Atomic of agent 5 whose GoWrite reaches it 300 cycles late.
// T is then released, and WriteBacks, whose GoWrite reaches their agents late, are
// started one at a time until one gets T. Failing that, held ReadShared misses follow.
// Only then does idx 1 of the stray message reach T.
localparam int REUSE_WRITEBACKS = 8;  // agents 6 to 13
localparam int REUSE_READS = 64;  // held reads of agents 14 to 31 after the WriteBacks
localparam int REUSE_GO_DELAY = 800;

function automatic lhn_dat_flit_t stray_write_flit(int agent, int txn, int htrk, bit idx);
  lhn_dat_flit_t flit = '0;
  flit.opcode = DAT_WRITE_DATA;
  flit.agent = AGENT_W'(agent);
  flit.txn = TXN_W'(txn);
  flit.htrk = TRK_W'(htrk);
  flit.dirty = 1'b1;
  flit.idx = idx;
  flit.data = agents[agent].random_flit();
  return flit;
endfunction

// The mesh counts a dirty idx 1 WriteData as the end of a request of its agent
function automatic void send_stray_flit(lhn_dat_flit_t flit, longint due);
  if (flit.idx) agents[int'(flit.agent)].slots_draining++;
  u_mesh.dat_in_at(flit, due);
endfunction

function automatic longint seen_at(int agent, int htrk, bit idx);
  foreach (stray_seen[i])
  if (stray_seen[i].agent == agent && stray_seen[i].htrk == htrk && stray_seen[i].idx == idx)
    return stray_seen[i].at;
  return -1;
endfunction

task automatic t_stray_writedata_reuse(bit atomic_first);
  string first_kind = atomic_first ? string'("an Atomic's") : string'("a ReadShared's");
  string what = {"stray WriteData across the reuse of ", first_kind, " tracker"};
  int reader = 5;
  int offset = 8 * $urandom_range(7);
  longint done = agents[reader].atomics_done;
  line_t read_line = plain_line(2240);
  line_t written[REUSE_WRITEBACKS];
  int trk;
  int owner = -1;  // agent of the new transaction on T
  bit owner_writes = 0;
  longint reused_at = -1;
  longint first_at;
  longint second_at;
  longint released_at;
  longint since;
  int tries = 0;
  int writebacks = 0;  // WriteBacks started, the first ones of written[]
  int waited = 0;
  apb_write(REG_IRQ_EN, 32'h1);
  for (int k = 0; k < REUSE_WRITEBACKS; k++) begin
    written[k] = plain_line(2241 + k);
    make_dirty(6 + k, written[k]);
  end
  expect_log_empty("before the stray message");
  stray_seen.delete();
  ack_seen_at.delete();
  b_seen_at.delete();
  stray_log_agents = '0;
  stray_log_agents[STRAY_AGENT] = 1'b1;
  for (int k = 0; k < REUSE_WRITEBACKS; k++) stray_log_agents[6+k] = 1'b1;
  stray_log_on = 1;

  // READSHARED WITH ITS COMPACK HELD, OR ATOMIC WAITING FOR ITS OPERAND, ON T
  if (atomic_first) begin
    u_mesh.rsp_delay_extra[reader] = STRAY_OPERAND_DELAY;
    since = cycle;
    agents[reader].atomic(read_line, AOP_ADD, 3, offset, atomic_flit(3, random128()));
    wait_go_write(reader, since, $sformatf("%s: GoWrite of the Atomic", what));
    trk = int'(go_write_htrk[reader]);
  end else begin
    agents[reader].hold_acks = 1;
    agents[reader].request(REQ_READ_SHARED, read_line);
    while (agents[reader].held_acks.size() == 0) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, $sformatf("%s: CompData of the ReadShared", what))) return;
    end
    trk = int'(agents[reader].held_acks[0].htrk);
  end
  wait_cycles(10);

  // IDX 0 OF THE STRAY MESSAGE
  u_mon.allow_input_errors(1);
  send_stray_flit(stray_write_flit(STRAY_AGENT, STRAY_TXN, trk, 0), u_mesh.now + 2);
  wait_cycles(STRAY_SETTLE);

  // T RELEASED
  // An Atomic ends with the B of its memory write and the CompData of its old value.
  waited = 0;
  if (atomic_first) begin
    u_mesh.rsp_delay_extra[reader] = 0;
    while (agents[reader].atomics_done == done || !b_seen_at.exists(
        trk
    )) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, $sformatf("%s: old value of the Atomic", what))) return;
    end
    released_at = cycle;
  end else begin
    agents[reader].hold_acks = 0;
    agents[reader].release_acks(1);
    while (!ack_seen_at.exists(
        reader * 256 + trk
    )) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, $sformatf("%s: CompAck of the ReadShared", what))) return;
    end
    released_at = ack_seen_at[reader*256+trk];
  end
  wait_cycles(10);

  // NEW TRANSACTIONS UNTIL ONE HOLDS T
  for (int k = 0; k < REUSE_WRITEBACKS && owner < 0; k++) begin
    u_mesh.rsp_delay_extra[6+k] = REUSE_GO_DELAY;
    since = cycle;
    agents[6+k].evict(written[k]);
    wait_go_write(6 + k, since, $sformatf("%s: GoWrite of agent %0d", what, 6 + k));
    tries++;
    writebacks++;
    if (int'(go_write_htrk[6+k]) == trk) begin
      owner = 6 + k;
      owner_writes = 1;
      reused_at = go_write_at[6+k];
    end
  end
  fill_watch.delete();
  fill_watch_trk.delete();
  for (int k = 0; k < REUSE_READS && owner < 0; k++) begin
    int agent = 14 + k % (NUM_AGENTS - 14);
    line_t line = plain_line(2260 + k);
    fill_watch[line] = 1'b1;
    agents[agent].hold_acks = 1;
    agents[agent].request(REQ_READ_SHARED, line);
    waited = 0;
    while (!fill_watch_trk.exists(
        line
    )) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, $sformatf("%s: memory read of a held read", what))) break;
    end
    tries++;
    if (fill_watch_trk.exists(line) && fill_watch_trk[line] == trk) begin
      owner = agent;
      reused_at = cycle;
    end
  end
  if (owner < 0)
    $display(
        "%s: tracker %0d, none of %0d transactions started after its release on it",
        what,
        trk,
        tries
    );
  else
    $display(
        "%s: tracker %0d, %0d transactions started after its release, the last by agent %0d (%s)",
        what,
        trk,
        tries,
        owner,
        owner_writes ? string'("WriteBack") : string'("ReadShared")
    );
  check(owner >= 0, $sformatf("%s: no new transaction on tracker %0d in %0d tries", what, trk, tries
        ));

  // IDX 1 OF THE STRAY MESSAGE
  send_stray_flit(stray_write_flit(STRAY_AGENT, STRAY_TXN, trk, 1), u_mesh.now + 2);
  wait_cycles(STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  first_at  = seen_at(STRAY_AGENT, trk, 0);
  second_at = seen_at(STRAY_AGENT, trk, 1);
  $display(
      "%s: idx 0 at cycle %0d, tracker %0d released by %0d, new transaction on it by %0d, idx 1 at %0d",
      what, first_at, trk, released_at, reused_at, second_at);
  check(first_at >= 0 && first_at < released_at, $sformatf(
        "%s: idx 0 did not reach the port before the tracker was released", what));
  check(second_at > reused_at && reused_at > released_at, $sformatf(
        "%s: idx 1 did not reach the port after the tracker was taken again", what));
  if (owner_writes)
    check(seen_at(owner, trk, 0) < 0, $sformatf(
          "%s: WriteData of agent %0d reached the port before idx 1", what, owner));
  expect_logged(ERR_UNEXPECTED, STRAY_AGENT, trk, '0, 1, what);

  // EVERYTHING COMPLETES
  for (int k = 0; k < REUSE_WRITEBACKS; k++) u_mesh.rsp_delay_extra[6+k] = 0;
  for (int a = 14; a < NUM_AGENTS; a++) begin
    agents[a].hold_acks = 0;
    agents[a].release_acks(agents[a].held_acks.size());
  end
  wait_idle();
  stray_log_on = 0;
  if (atomic_first) begin
    check(agents[reader].atomics_done == done + 1, $sformatf(
          "%s: %0d old values for one Atomic", what, agents[reader].atomics_done - done));
    expect_memory(read_line, what);
  end else begin
    expect_state(reader, read_line, ST_E, what);
    check(agents[reader].data(read_line) == expected_value(read_line), $sformatf(
          "%s: the ReadShared on tracker %0d does not hold the memory value", what, trk));
  end
  for (int k = 0; k < writebacks; k++) expect_memory(written[k], what);
  for (int k = writebacks; k < REUSE_WRITEBACKS; k++) expect_state(6 + k, written[k], ST_M, what);
  if (owner_writes) begin
    line_t line = written[owner-6];
    do_request(4, REQ_READ_SHARED, line);
    check(agents[4].data(line) == expected_value(line), $sformatf(
          "%s: read after the WriteBack on tracker %0d does not return agent %0d's data",
          what,
          trk,
          owner
          ));
  end
  expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'h0, what);
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: INTERLEAVED STRAY WRITEDATA OF TWO AGENTS
// Each round starts four WriteBacks and four Atomics whose GoWrites reach their agents
// 300 cycles late, then agents 3 and 4 send eight two-flit WriteData messages. Rounds 0
// and 3 send the flits in pairs (idx 0 of A, idx 0 of B, idx 1 of A, idx 1 of B), rounds 1
// and 2 in fours. The targets are free trackers in round 0, the WriteBacks' in round 1,
// the Atomics' in round 2, and in round 3 two WriteBacks', two Atomics' and four free ones.
localparam int BURST_ROUNDS = 4;
localparam int BURST_MESSAGES = 8;
localparam int BURST_WRITERS = 4;  // agents 8 to 11
localparam int BURST_ATOMICS = 4;  // agents 12 to 15
localparam int BURST_GO_DELAY = 300;

task automatic t_stray_writedata_burst();
  string what;
  int seen[$];
  int counts[BURST_ROUNDS];
  apb_write(REG_IRQ_EN, 32'h1);
  expect_log_empty("before the stray messages");
  for (int round = 0; round < BURST_ROUNDS; round++) begin
    line_t written[BURST_WRITERS];
    line_t atomic_lines[BURST_ATOMICS];
    int writer_trk[BURST_WRITERS];
    int atomic_trk[BURST_ATOMICS];
    longint atomics_done[BURST_ATOMICS];
    bit live[int];
    int targets[BURST_MESSAGES];
    int senders[BURST_MESSAGES];
    int group = (round == 1 || round == 2) ? 4 : 2;
    int order_faults = 0;
    longint since;
    longint base;
    int count;
    what = $sformatf("stray WriteData burst, round %0d", round);

    // WRITEBACKS AND ATOMICS WAITING FOR THEIR DATA
    for (int k = 0; k < BURST_WRITERS; k++) begin
      written[k] = plain_line(2400 + 16 * round + k);
      make_dirty(8 + k, written[k]);
    end
    for (int k = 0; k < BURST_ATOMICS; k++) begin
      atomic_lines[k] = plain_line(2408 + 16 * round + k);
      atomics_done[k] = agents[12+k].atomics_done;
    end
    for (int a = 8; a < 16; a++) u_mesh.rsp_delay_extra[a] = BURST_GO_DELAY;
    since = cycle;
    for (int k = 0; k < BURST_WRITERS; k++) agents[8+k].evict(written[k]);
    for (int k = 0; k < BURST_ATOMICS; k++) random_legal_atomic(12 + k, atomic_lines[k]);
    for (int a = 8; a < 16; a++)
    wait_go_write(a, since, $sformatf("%s: GoWrite of agent %0d", what, a));
    for (int k = 0; k < BURST_WRITERS; k++) begin
      writer_trk[k] = int'(go_write_htrk[8+k]);
      live[writer_trk[k]] = 1'b1;
    end
    for (int k = 0; k < BURST_ATOMICS; k++) begin
      atomic_trk[k] = int'(go_write_htrk[12+k]);
      live[atomic_trk[k]] = 1'b1;
    end
    check(cycle - since < BURST_GO_DELAY - 100, $sformatf(
          "%s: the GoWrites took %0d cycles, too late for the stray messages", what, cycle - since
          ));

    // TARGETS
    for (int m = 0; m < BURST_MESSAGES; m++) begin
      int kind = round == 3 ? m % 3 : round;  // 0 free, 1 WriteBack, 2 Atomic
      if (round == 3 && m >= 6) kind = 0;
      case (kind)
        1: targets[m] = writer_trk[m%BURST_WRITERS];
        2: targets[m] = atomic_trk[m%BURST_ATOMICS];
        default: begin
          int htrk;
          do htrk = $urandom_range(NUM_TRACKERS - 1); while (live.exists(htrk));
          live[htrk] = 1'b1;
          targets[m] = htrk;
        end
      endcase
      senders[m] = m % 2 ? 4 : STRAY_AGENT;
    end

    // INTERLEAVED FLITS, ONE A CYCLE
    stray_seen.delete();
    stray_log_agents = '0;
    stray_log_agents[3] = 1'b1;
    stray_log_agents[4] = 1'b1;
    stray_log_on = 1;
    u_mon.allow_input_errors(1);
    base = u_mesh.now + 4;
    for (int m0 = 0; m0 < BURST_MESSAGES; m0 += group)
    for (int idx = 0; idx < FLITS_PER_LINE; idx++)
    for (int m = m0; m < m0 + group; m++)
    send_stray_flit(stray_write_flit(senders[m], STRAY_TXN + m, targets[m], idx[0]),
                    base + 2 * m0 + idx * group + (m - m0));
    wait_cycles(2 * BURST_MESSAGES + STRAY_SETTLE);
    u_mon.allow_input_errors(0);
    stray_log_on = 0;

    // THE FLITS TOOK THE ORDER ASKED FOR
    seen.delete();
    for (int m0 = 0; m0 < BURST_MESSAGES; m0 += group)
    for (int idx = 0; idx < FLITS_PER_LINE; idx++)
    for (int m = m0; m < m0 + group; m++) seen.push_back(m * 2 + idx);
    check(stray_seen.size() == 2 * BURST_MESSAGES, $sformatf(
          "%s: %0d stray flits on the port, %0d sent", what, stray_seen.size(), 2 * BURST_MESSAGES
          ));
    foreach (stray_seen[i]) begin
      int m;
      if (i >= seen.size()) break;
      m = seen[i] / 2;
      if (stray_seen[i].agent != senders[m] || stray_seen[i].htrk != targets[m] ||
          stray_seen[i].idx != seen[i][0] || (i > 0 && stray_seen[i].at != stray_seen[i-1].at + 1))
        order_faults++;
    end
    check(order_faults == 0, $sformatf(
          "%s: %0d stray flits out of the order or cycles asked for", what, order_faults));
    $display("%s: targets %p, WriteBacks on %p, Atomics on %p", what, targets, writer_trk,
             atomic_trk);

    // ONE EVENT A MESSAGE
    read_count(ERR_UNEXPECTED, count);
    counts[round] = count;
    $display("%s: %0d ERR_UNEXPECTED events for %0d messages", what, count, BURST_MESSAGES);
    expect_logged(ERR_UNEXPECTED, -1, 0, '0, BURST_MESSAGES, what, 0);

    // THE WRITEBACKS AND ATOMICS COMPLETE
    for (int a = 8; a < 16; a++) u_mesh.rsp_delay_extra[a] = 0;
    wait_idle();
    for (int k = 0; k < BURST_WRITERS; k++) expect_memory(written[k], what);
    for (int k = 0; k < BURST_ATOMICS; k++) begin
      check(agents[12+k].atomics_done == atomics_done[k] + 1, $sformatf(
            "%s: Atomic of agent %0d on tracker %0d did not return its old value",
            what,
            12 + k,
            atomic_trk[k]
            ));
      expect_memory(atomic_lines[k], what);
    end
    expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'h0, what);
  end
  $display("stray WriteData burst: ERR_UNEXPECTED per round %p, %0d due in each", counts,
           BURST_MESSAGES);
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: LONE IDX 0 FLIT TO A READ WAITING FOR DAT-OUT CREDITS
// As stray_snpdata_compdata, but agent 3 sends only idx 0 of the stray message and
// never its idx 1. The event must show in ERR_COUNT, ERR_CNT_UNEXPECTED and
// ERR_STATUS within 20 cycles of the flit crossing DAT in. The SnpRespData round runs
// first, then a WriteData round from a second reset as a control.
localparam int LONE_READERS = 8;  // agents 5 to 12
localparam int LONE_READER = 12;
localparam int LONE_WINDOW = 20;  // cycles from the flit to the event in the registers

task automatic stray_lone_to_read(lhn_dat_op_e op, int first_line);
  string what = $sformatf(
      "lone idx 0 %s to a read waiting for DAT-out credits",
      op == DAT_WRITE_DATA ? string'("WriteData") : string'("SnpRespData")
  );
  string names[3] = '{"ERR_COUNT", "ERR_CNT_UNEXPECTED", "ERR_STATUS.valid"};
  logic [11:0] polled[3] = '{REG_ERR_COUNT, reg_err_count(ERR_UNEXPECTED), REG_ERR_STATUS};
  longint seen[3] = '{-1, -1, -1};
  line_t lines[LONE_READERS];
  longint flits0;
  longint crossed;
  longint started;
  logic [31:0] value;
  int trk;
  int waited = 0;

  // NO DAT-OUT CREDIT FROM RESET ON
  u_mesh.lcrd_stop[LINK_DAT] = 1;
  reset_all();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  apb_write(REG_IRQ_EN, 32'h1);
  u_mesh.clear_stats();
  flits0 = agents[LONE_READER].data_flits;
  expect_log_empty({what, ": before the reads"});

  // EIGHT READ MISSES, THE LAST ONE WATCHED
  for (int k = 0; k < LONE_READERS; k++) lines[k] = plain_line(first_line + k);
  read_watch_line = lines[LONE_READERS-1];
  read_watch_trk = -1;
  started = cycle - rst_release_at;
  for (int k = 0; k < LONE_READERS; k++) begin
    agents[LONE_READER-LONE_READERS+1+k].request(REQ_READ_SHARED, lines[k]);
    wait_cycles(2);
  end
  while (read_watch_trk < 0 || read_watch_beats < FLITS_PER_LINE) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, $sformatf("%s: memory data of the read", what))) return;
  end
  trk = read_watch_trk;
  wait_cycles(20);
  $display("%s: reads from cycle %0d after reset, agent %0d on tracker %0d, memory data in by %0d",
           what, started, LONE_READER, trk, cycle - rst_release_at);
  check(u_mesh.dat_out_flits == 0 && agents[LONE_READER].data_flits == flits0, $sformatf(
        "%s: CompData left without a DAT-out credit", what));

  // IDX 0 ONLY
  stray_dat_in_at.delete();
  stray_window = 1;
  u_mon.allow_input_errors(1);
  u_mesh.dat_in_at(stray_flit(STRAY_AGENT, op, op == DAT_WRITE_DATA ? STRAY_TXN : 0, trk, 0),
                   u_mesh.now + 2);
  waited = 0;
  while (stray_dat_in_at.size() == 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 200, $sformatf("%s: the flit on DAT in", what))) return;
  end
  crossed = stray_dat_in_at[0];

  // THE EVENT IN THE REGISTERS
  // A register counts as showing the event at the cycle its read returns, which is
  // never before the read was sampled.
  while (cycle <= crossed + LONE_WINDOW && (seen[0] < 0 || seen[1] < 0 || seen[2] < 0)) begin
    foreach (polled[r]) begin
      apb_read(polled[r], value);
      if (seen[r] < 0 && (r == 2 ? value[0] : value == 32'd1)) seen[r] = cycle;
    end
  end
  $display(
      "%s: flit at cycle %0d after reset, ERR_COUNT, ERR_CNT_UNEXPECTED, ERR_STATUS seen %0d, %0d, %0d cycles later (-1 none within %0d)",
      what, crossed - rst_release_at, seen[0] < 0 ? -1 : seen[0] - crossed,
      seen[1] < 0 ? -1 : seen[1] - crossed, seen[2] < 0 ? -1 : seen[2] - crossed, LONE_WINDOW);
  foreach (polled[r])
    check(seen[r] >= 0 && seen[r] <= crossed + LONE_WINDOW, $sformatf(
          "%s: %s does not show the event within %0d cycles of the flit at cycle %0d after reset",
          what,
          names[r],
          LONE_WINDOW,
          crossed - rst_release_at
          ));
  while (cycle < crossed + STRAY_SETTLE) @(posedge clk);
  stray_window = 0;
  u_mon.allow_input_errors(0);
  check(stray_dat_in_at.size() == 1, $sformatf(
        "%s: %0d flits crossed DAT in, one sent", what, stray_dat_in_at.size()));
  expect_logged(ERR_UNEXPECTED, STRAY_AGENT, trk, '0, 1, what);
  check(u_mesh.dat_out_flits == 0 && agents[LONE_READER].state(lines[LONE_READERS-1]) == ST_I,
        $sformatf("%s: the read filled without a DAT-out credit", what));

  // CREDITS RETURN
  u_mesh.lcrd_stop[LINK_DAT] = 0;
  wait_idle();
  for (int k = 0; k < LONE_READERS; k++)
    expect_state(LONE_READER - LONE_READERS + 1 + k, lines[k], ST_E, what);
  check(agents[LONE_READER].data(lines[LONE_READERS-1]) == expected_value(lines[LONE_READERS-1]),
        $sformatf("%s: the CompData of tracker %0d does not carry the memory value", what, trk));
  expect_log_empty({what, ": after the fills"});
  apb_write(REG_IRQ_EN, 32'h0);
endtask

task automatic t_stray_snpdata_no_idx1();
  stray_lone_to_read(DAT_SNP_RESP_DATA, 1960);
  stray_lone_to_read(DAT_WRITE_DATA, 1970);
endtask

// DIRECTED: STRAY SNPRESPDATA FLITS SPLIT APART
// The same six cases first at idle trackers, then at the tracker of a MESI ReadShared
// whose Modified owner holds its answer. Each case has agents of its own, so no open
// message of one case can take a flit of another. The owner's answer then comes amid
// whole stray messages of one agent, which interleave with no other stray message and
// so count one event each.
localparam int SPLIT_CASES = 6;
localparam int SPLIT_OWNER = 23;
localparam int SPLIT_READER = 22;
localparam int SPLIT_GAP = 200;  // cycles between idx 0 and idx 1 of one message
localparam int AROUND_AGENT = 21;
localparam int AROUND_MESSAGES = 8;

typedef struct {
  int agent;
  bit idx;
  int at;  // cycles after the first flit
} split_flit_t;

// Flits at the cycles given, checked on the port, then the settle time
task automatic send_split_flits(split_flit_t flits[$], int htrk, string what);
  longint base = u_mesh.now + 4;
  int faults = 0;
  stray_seen.delete();
  stray_log_agents = '0;
  foreach (flits[i]) stray_log_agents[flits[i].agent] = 1'b1;
  stray_log_on = 1;
  u_mon.allow_input_errors(1);
  foreach (flits[i])
    u_mesh.dat_in_at(stray_flit(flits[i].agent, DAT_SNP_RESP_DATA, 0, htrk, flits[i].idx),
                     base + flits[i].at);
  wait_cycles(4 + flits[flits.size()-1].at + STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  stray_log_on = 0;
  check(stray_seen.size() == flits.size(), $sformatf(
        "%s: %0d stray flits on the port, %0d sent", what, stray_seen.size(), flits.size()));
  foreach (stray_seen[i]) begin
    if (i >= flits.size()) break;
    if (stray_seen[i].agent != flits[i].agent || stray_seen[i].htrk != htrk ||
        stray_seen[i].idx != flits[i].idx ||
        stray_seen[i].at - stray_seen[0].at != flits[i].at - flits[0].at)
      faults++;
  end
  check(faults == 0, $sformatf(
        "%s: %0d stray flits out of the order or cycles asked for", what, faults));
endtask

// Interleaved messages of two agents: one or two events each
task automatic expect_split_bound(int first, int second, int htrk, string what);
  logic [31:0] info;
  int count;
  read_count(ERR_UNEXPECTED, count);
  apb_read(REG_ERR_INFO0, info);
  $display("%s: %0d ERR_UNEXPECTED events, first logged of agent %0d", what, count, info[8:4]);
  check(count >= 2 && count <= 4, $sformatf(
        "%s: ERR_CNT_UNEXPECTED %0d, two to four due", what, count));
  check(int'(info[8:4]) inside {first, second}, $sformatf(
        "%s: ERR_INFO0 agent %0d, %0d or %0d due", what, info[8:4], first, second));
  expect_logged(ERR_UNEXPECTED, -1, htrk, '0, -1, what);
endtask

// The six cases at one tracker each, agents from the first given
task automatic snpdata_split_cases(int trks[SPLIT_CASES], int first_agent, string where);
  int a = first_agent;
  string what;
  int count;

  // WHOLE MESSAGE
  what = $sformatf("whole stray SnpRespData at %s", where);
  send_split_flits('{'{a, 0, 0}, '{a, 1, 1}}, trks[0], what);
  expect_logged(ERR_UNEXPECTED, a, trks[0], '0, 1, what);

  // LONE IDX 0
  what = $sformatf("lone idx 0 SnpRespData at %s", where);
  send_split_flits('{'{a + 1, 0, 0}}, trks[1], what);
  expect_logged(ERR_UNEXPECTED, a + 1, trks[1], '0, 1, what);

  // LONE IDX 1
  what = $sformatf("lone idx 1 SnpRespData at %s", where);
  send_split_flits('{'{a + 2, 1, 0}}, trks[2], what);
  expect_logged(ERR_UNEXPECTED, a + 2, trks[2], '0, 1, what);

  // IDX 0, THEN IDX 1 LATER
  what = $sformatf("SnpRespData split %0d cycles apart at %s", SPLIT_GAP, where);
  send_split_flits('{'{a + 3, 0, 0}}, trks[3], what);
  read_count(ERR_UNEXPECTED, count);
  $display("%s: %0d ERR_UNEXPECTED events after idx 0", what, count);
  wait_cycles(SPLIT_GAP - STRAY_SETTLE);
  send_split_flits('{'{a + 3, 1, 0}}, trks[3], what);
  expect_logged(ERR_UNEXPECTED, a + 3, trks[3], '0, 1, what);

  // TWO AGENTS INTERLEAVED, ONE FLIT A CYCLE
  what =
      $sformatf("stray SnpRespData of agents %0d and %0d interleaved at %s", a + 4, a + 5, where);
  send_split_flits('{'{a + 4, 0, 0}, '{a + 5, 0, 1}, '{a + 4, 1, 2}, '{a + 5, 1, 3}}, trks[4],
                   what);
  expect_split_bound(a + 4, a + 5, trks[4], what);

  // TWO AGENTS NESTED, WITH GAPS
  what = $sformatf("stray SnpRespData of agents %0d and %0d nested at %s", a + 6, a + 7, where);
  send_split_flits('{'{a + 6, 0, 0}, '{a + 7, 0, 3}, '{a + 7, 1, 5}, '{a + 6, 1, 9}}, trks[5],
                   what);
  expect_split_bound(a + 6, a + 7, trks[5], what);
endtask

task automatic t_stray_snpdata_split();
  line_t line = plain_line(1980);
  int idle_trks[SPLIT_CASES];
  int snooped[SPLIT_CASES];
  bit taken[int];
  longint flits;
  longint writes0;
  longint base;
  longint owner_first = -1;
  longint owner_last = -1;
  int stray_flits = 0;
  int between = 0;  // stray flits between the two flits of the owner's answer
  int htrk;
  int waited = 0;
  apb_write(REG_IRQ_EN, 32'h1);
  make_dirty(SPLIT_OWNER, line);
  expect_log_empty("before the split SnpRespData");

  // IDLE TRACKERS, AGENTS 3 TO 10
  expect_trackers_free("before the split SnpRespData at idle trackers");
  foreach (idle_trks[c]) begin
    do idle_trks[c] = $urandom_range(NUM_TRACKERS - 1); while (taken.exists(idle_trks[c]));
    taken[idle_trks[c]] = 1'b1;
  end
  $display("split SnpRespData: idle trackers %p", idle_trks);
  snpdata_split_cases(idle_trks, 3, "idle trackers");
  expect_trackers_free("after the split SnpRespData at idle trackers");

  // READSHARED SNOOPS THE OWNER, WHO HOLDS ITS ANSWER
  agents[SPLIT_OWNER].hold_snoops = 1;
  u_mesh.clear_stats();
  flits   = agents[SPLIT_READER].data_flits;
  writes0 = u_mem.aw_count;
  agents[SPLIT_READER].request(REQ_READ_SHARED, line);
  while (u_mesh.snoop_to[SPLIT_OWNER] == 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, "SnpShared of the ReadShared")) break;
  end
  htrk = int'(u_mesh.last_snp.htrk);
  check(u_mesh.last_snp.opcode == SNP_SHARED && u_mesh.last_snp.line == line,
        "split SnpRespData: the ReadShared did not snoop the owner with SnpShared");
  $display("split SnpRespData: ReadShared of agent %0d snoops agent %0d on tracker %0d",
           SPLIT_READER, SPLIT_OWNER, htrk);

  // THE SAME CASES AT THE SNOOPED TRACKER, AGENTS 13 TO 20
  foreach (snooped[c]) snooped[c] = htrk;
  snpdata_split_cases(snooped, 13, "a tracker with a snoop outstanding");
  check(agents[SPLIT_READER].data_flits == flits,
        "split SnpRespData: the reader got CompData before the owner answered");
  check(u_mem.aw_count == writes0, "split SnpRespData: memory written before the owner answered");

  // THE OWNER ANSWERS AMID STRAY MESSAGES OF AGENT 21
  // The mesh takes DAT in round robin, so the answer's flits fall between the stray
  // flits, which come one a cycle.
  stray_seen.delete();
  stray_log_agents = '0;
  stray_log_agents[AROUND_AGENT] = 1'b1;
  stray_log_agents[SPLIT_OWNER] = 1'b1;
  stray_log_on = 1;
  u_mon.allow_input_errors(1);
  base = u_mesh.now + 2;
  for (int m = 0; m < AROUND_MESSAGES; m++)
    for (int idx = 0; idx < FLITS_PER_LINE; idx++)
      u_mesh.dat_in_at(stray_flit(AROUND_AGENT, DAT_SNP_RESP_DATA, 0, htrk, idx[0]),
                       base + FLITS_PER_LINE * m + idx);
  agents[SPLIT_OWNER].hold_snoops = 0;
  wait_cycles(FLITS_PER_LINE * AROUND_MESSAGES + STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  stray_log_on = 0;
  foreach (stray_seen[i]) begin
    if (stray_seen[i].agent == SPLIT_OWNER) begin
      if (stray_seen[i].idx) owner_last = stray_seen[i].at;
      else owner_first = stray_seen[i].at;
    end else begin
      stray_flits++;
      if (owner_first >= 0 && owner_last < 0) between++;
    end
  end
  $display("split SnpRespData: owner's answer at cycles %0d and %0d, %0d stray flits between",
           owner_first, owner_last, between);
  check(stray_flits == FLITS_PER_LINE * AROUND_MESSAGES, $sformatf(
        "split SnpRespData: %0d stray flits of agent %0d on the port, %0d sent",
        stray_flits,
        AROUND_AGENT,
        FLITS_PER_LINE * AROUND_MESSAGES
        ));
  check(owner_first >= 0 && owner_last > owner_first && between > 0, $sformatf(
        "split SnpRespData: the owner's answer did not interleave with the stray flits"));
  expect_logged(ERR_UNEXPECTED, AROUND_AGENT, htrk, '0, AROUND_MESSAGES,
                "stray SnpRespData messages around the owner's answer");

  // THE OWNER'S DATA REACHES THE READER
  wait_idle();
  expect_state(SPLIT_READER, line, ST_S, "reader after the split SnpRespData");
  expect_state(SPLIT_OWNER, line, ST_S, "owner after the split SnpRespData");
  check(agents[SPLIT_READER].data(line) == expected_value(line),
        "split SnpRespData: the reader does not hold the owner's data");
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "split SnpRespData: %0d memory writes, one due", u_mem.aw_count - writes0));
  expect_memory(line, "owner's dirty data after the split SnpRespData");
  expect_log_empty("after the owner's answer");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

function automatic bit is_stray2_test(string name);
  return name inside {"error_malformed_stream", "stray_writedata_reuse",
                      "stray_writedata_reuse_atomic", "stray_writedata_burst",
                      "stray_snpdata_no_idx1", "stray_snpdata_split"};
endfunction

task automatic run_stray2_test(string name);
  case (name)
    "error_malformed_stream": t_error_malformed_stream();
    "stray_writedata_reuse": t_stray_writedata_reuse(0);
    "stray_writedata_reuse_atomic": t_stray_writedata_reuse(1);
    "stray_snpdata_no_idx1": t_stray_snpdata_no_idx1();
    "stray_snpdata_split": t_stray_snpdata_split();
    default: t_stray_writedata_burst();
  endcase
endtask
