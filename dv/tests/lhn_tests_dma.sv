// HELPERS FOR THE I/O-COHERENT PORT
localparam int DMA_SWEEP_CYCLES = FILTER_SETS / BANKS;

function automatic line_data_t dma_random_value();
  line_data_t value;
  for (int w = 0; w < 16; w++) value[w*32+:32] = $urandom();
  return value;
endfunction

// Some bytes of the line, never none and never all
function automatic logic [63:0] dma_partial_mask();
  logic [63:0] mask;
  do begin
    for (int b = 0; b < 64; b++) mask[b] = $urandom_range(1);
  end while (mask == '0 || mask == '1);
  return mask;
endfunction

function automatic line_data_t dma_merge(line_data_t base, line_data_t value, logic [63:0] mask);
  for (int b = 0; b < 64; b++) if (mask[b]) base[b*8+:8] = value[b*8+:8];
  return base;
endfunction

// Set index and bank of the interface specification
function automatic int dma_set_of(line_t line);
  line_t mask = line_t'(FILTER_SETS - 1);
  line_t fold = (line >> SET_W) & mask;
  return int'((line ^ fold ^ (fold << 1)) & mask);
endfunction

function automatic int dma_bank_of(line_t line);
  return dma_set_of(line) % BANKS;
endfunction

task automatic dma_wait(lhn_dma_burst b, string what, int limit = 20000);
  int waited = 0;
  while (b.done_cycle < 0) begin
    @(posedge clk);
    if (++waited > limit) begin
      tb_error($sformatf("%s: %s not answered within %0d cycles", what, b.describe(), limit));
      return;
    end
  end
endtask

function automatic void expect_dma_data(lhn_dma_burst b, line_data_t value, string what);
  for (int k = 0; k < 64; k++)
  if (b.read_mask[k] && b.read_data[k*8+:8] != value[k*8+:8]) begin
    tb_error($sformatf(
             "%s: DMA read of line %h byte %0d is %h, %h due",
             what,
             b.line,
             k,
             b.read_data[k*8+:8],
             value[k*8+:8]
             ));
    return;
  end
  if (b.read_mask != b.covered()) tb_error($sformatf("%s: DMA read returned no data", what));
endfunction

function automatic void expect_counts(longint reads0, longint writes0, int reads, int writes,
                                      string what);
  if (u_mem.ar_count - reads0 != reads || u_mem.aw_count - writes0 != writes)
    tb_error($sformatf(
             "%s: %0d memory reads and %0d writes, %0d and %0d due",
             what,
             u_mem.ar_count - reads0,
             u_mem.aw_count - writes0,
             reads,
             writes
             ));
endfunction

// RANDOM DMA BESIDE THE AGENTS
task automatic dma_random_start(ref line_t pool[$]);
  int on;
  if (!$value$plusargs("dma=%d", on) || on == 0) return;
  u_dma.pool = pool;
  u_dma.masters = $urandom_range(4, 2);
  u_dma.activity = $urandom_range(30, 5);
  u_dma.max_outstanding = $urandom_range(16, 2);
  u_dma.ids_per_master = $urandom_range(4, 1);
  u_dma.pct_write = $urandom_range(70, 30);
  u_dma.pct_full = $urandom_range(40, 10);
  u_dma.pct_wrap = $urandom_range(50, 10);
  u_dma.pct_strobe = $urandom_range(100, 30);
  u_dma.pct_illegal = $urandom_range(4);
  u_dma.valid_pct = $urandom_range(100, 40);
  u_dma.bready_pct = $urandom_range(100, 30);
  u_dma.rready_pct = $urandom_range(100, 30);
  u_dma.w_early = $urandom_range(1);
  u_dma.random_on = 1;
  $display("random: %0d DMA masters, %0d IDs each, at most %0d bursts each, %0d%% illegal",
           u_dma.masters, u_dma.ids_per_master, u_dma.max_outstanding, u_dma.pct_illegal);
endtask

// DIRECTED: PARTIAL WRITE TO A MODIFIED LINE
// The owner's dirty data is snooped with SnpUnique and the DMA bytes go over it.
task automatic t_dma_partial_dirty();
  line_t line = plain_line(200);
  line_t owned = plain_line(201);
  line_t clean = plain_line(202);
  bit moesi = cfg_moesi;
  line_data_t old_value;
  line_data_t value = dma_random_value();
  logic [63:0] mask = dma_partial_mask();
  longint reads0;
  longint writes0;
  lhn_dma_burst b;

  // held M
  make_dirty(1, line);
  old_value = expected_value(line);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(0, 8'h11, line, value, mask);
  wait_idle();
  dma_wait(b, "partial write to an M line");
  expect_snoops(SNP_UNIQUE, 1, "partial write to an M line");
  check(u_mesh.snoop_to[1] == 1, "partial write: the owner was not snooped");
  expect_state(1, line, ST_I, "owner after a DMA partial write");
  expect_counts(reads0, writes0, 0, 1, "partial write to an M line");
  check(u_mem.peek(line) == dma_merge(old_value, value, mask),
        "partial write to an M line: memory is not the DMA bytes over the dirty line");
  do_request(3, REQ_READ_SHARED, line);
  check(agents[3].data(line) == dma_merge(old_value, value, mask),
        "read after the partial write does not see the merged line");

  // Owned with a sharer, built in MOESI and used in the test's mode
  build_owned(4, 5, owned);
  set_mode(moesi, cfg_dct);
  old_value = expected_value(owned);
  value = dma_random_value();
  mask = dma_partial_mask();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(1, 8'h31, owned, value, mask);
  wait_idle();
  dma_wait(b, "partial write to an Owned line");
  expect_snoops(SNP_UNIQUE, 2, "partial write to an Owned line");
  expect_state(4, owned, ST_I, "owner after a DMA partial write");
  expect_state(5, owned, ST_I, "sharer after a DMA partial write");
  expect_counts(reads0, writes0, 0, 1, "partial write to an Owned line");
  check(u_mem.peek(owned) == dma_merge(old_value, value, mask),
        "partial write to an Owned line: memory is not the DMA bytes over the dirty line");

  // held E, answered with or without clean data
  do_request(6, REQ_READ_SHARED, clean);
  expect_state(6, clean, ST_E, "ReadShared miss");
  old_value = expected_value(clean);
  value = dma_random_value();
  mask = dma_partial_mask();
  u_mesh.clear_stats();
  b = u_dma.write_line(2, 8'h51, clean, value, mask);
  wait_idle();
  dma_wait(b, "partial write to an E line");
  expect_snoops(SNP_UNIQUE, 1, "partial write to an E line");
  expect_state(6, clean, ST_I, "E holder after a DMA partial write");
  check(u_mem.peek(clean) == dma_merge(old_value, value, mask),
        "partial write to an E line: memory does not hold the DMA bytes over the line");
endtask

// The owner's WriteBack waits in the mesh while the DMA write snoops it
task automatic t_dma_partial_writeback();
  line_t line = plain_line(203);
  line_data_t old_value;
  line_data_t value = dma_random_value();
  logic [63:0] mask = dma_partial_mask();
  longint writes0;
  longint answered;
  lhn_dma_burst b;
  make_dirty(1, line);
  old_value = expected_value(line);
  answered = agents[1].answered_snoops;
  writes0 = u_mem.aw_count;
  u_mesh.req_delay_extra[1] = 300;
  agents[1].evict(line);
  wait_cycles(10);
  b = u_dma.write_line(0, 8'h12, line, value, mask);
  wait_idle();
  u_mesh.req_delay_extra[1] = 0;
  dma_wait(b, "partial write crossing a WriteBack");
  check(agents[1].answered_snoops == answered + 1, "the WriteBack did not cross the DMA snoop");
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "partial write crossing a WriteBack: %0d memory writes, one due (the WriteBack is stale)",
        u_mem.aw_count - writes0
        ));
  check(u_mem.peek(line) == dma_merge(old_value, value, mask),
        "partial write crossing a WriteBack: memory is not the DMA bytes over the dirty line");
endtask

// DIRECTED: DMA READS
// DR2: the owner's WriteBack waits behind the read, which must write the dirty data.
task automatic t_dr2_dmaread();
  line_t line = plain_line(210);
  line_data_t old_value;
  longint writes0;
  lhn_dma_burst b;
  make_dirty(1, line);
  old_value = expected_value(line);
  u_mesh.clear_stats();
  writes0 = u_mem.aw_count;
  u_mesh.req_delay_extra[1] = 300;
  agents[1].evict(line);
  wait_cycles(10);
  b = u_dma.read_line(0, 8'h13, line);
  wait_idle();
  u_mesh.req_delay_extra[1] = 0;
  dma_wait(b, "DMA read crossing a WriteBack");
  expect_snoops(SNP_DATA, 1, "DMA read crossing a WriteBack");
  expect_dma_data(b, old_value, "DMA read crossing a WriteBack");
  expect_state(1, line, ST_I, "owner after its WriteBack");
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "DMA read crossing a WriteBack: %0d memory writes, the read's one due",
        u_mem.aw_count - writes0
        ));
  expect_memory(line, "DMA read crossing a WriteBack");
endtask

// Every row of the DMA read table
task automatic t_dma_read_rows();
  line_t miss = plain_line(211);
  line_t shared = plain_line(212);
  line_t exclusive = plain_line(213);
  line_t modified = plain_line(214);
  line_t owned = plain_line(215);
  bit moesi = cfg_moesi;
  longint reads0;
  longint writes0;
  lhn_dma_burst b;

  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(0, 8'h14, miss);
  wait_idle();
  dma_wait(b, "DMA read miss");
  check(snoop_total() == 0, "DMA read miss sent a snoop");
  expect_counts(reads0, writes0, 1, 0, "DMA read miss");
  expect_dma_data(b, expected_value(miss), "DMA read miss");

  do_request(1, REQ_READ_SHARED, shared);
  do_request(2, REQ_READ_SHARED, shared);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(1, 8'h34, shared);
  wait_idle();
  dma_wait(b, "DMA read of a Shared line");
  check(snoop_total() == 0, "DMA read of a Shared line sent a snoop");
  expect_counts(reads0, writes0, 1, 0, "DMA read of a Shared line");
  expect_state(1, shared, ST_S, "sharer after a DMA read");
  expect_dma_data(b, expected_value(shared), "DMA read of a Shared line");

  do_request(3, REQ_READ_SHARED, exclusive);
  u_mesh.clear_stats();
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(2, 8'h54, exclusive);
  wait_idle();
  dma_wait(b, "DMA read of an E line");
  expect_snoops(SNP_DATA, 1, "DMA read of an E line");
  expect_state(3, exclusive, ST_E, "E holder after a DMA read");
  check(u_mem.aw_count == writes0, "DMA read of an E line wrote memory");
  expect_dma_data(b, expected_value(exclusive), "DMA read of an E line");

  make_dirty(4, modified);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(3, 8'h74, modified);
  wait_idle();
  dma_wait(b, "DMA read of an M line");
  expect_snoops(SNP_DATA, 1, "DMA read of an M line");
  expect_state(4, modified, ST_M, "M holder after a DMA read");
  expect_counts(reads0, writes0, 0, 0, "DMA read of an M line");
  expect_dma_data(b, expected_value(modified), "DMA read of an M line");
  agents[4].do_store(modified);

  build_owned(5, 6, owned);
  set_mode(moesi, cfg_dct);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(0, 8'h15, owned);
  wait_idle();
  dma_wait(b, "DMA read of an Owned line");
  expect_snoops(SNP_DATA, 1, "DMA read of an Owned line");
  check(u_mesh.snoop_to[5] == 1, "DMA read of an Owned line did not snoop the owner");
  expect_state(5, owned, ST_O, "owner after a DMA read");
  expect_state(6, owned, ST_S, "sharer after a DMA read");
  expect_counts(reads0, writes0, 0, 0, "DMA read of an Owned line");
  expect_dma_data(b, expected_value(owned), "DMA read of an Owned line");
endtask

// DIRECTED: DMA WRITES ON EVERY KIND OF ENTRY
task automatic t_dma_write_rows();
  line_t shared = plain_line(220);
  line_t modified = plain_line(221);
  line_t miss = plain_line(222);
  line_t partial_shared = plain_line(223);
  line_t partial_miss = plain_line(224);
  line_data_t value;
  line_data_t old_value;
  logic [63:0] mask;
  longint reads0;
  longint writes0;
  lhn_dma_burst b;

  for (int a = 1; a <= 3; a++) do_request(a, REQ_READ_SHARED, shared);
  value = dma_random_value();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(0, 8'h16, shared, value);
  wait_idle();
  dma_wait(b, "full-line write to a Shared line");
  expect_snoops(SNP_INVALIDATE, 3, "full-line write to a Shared line");
  for (int a = 1; a <= 3; a++) expect_state(a, shared, ST_I, "sharer after a full-line write");
  expect_counts(reads0, writes0, 0, 1, "full-line write to a Shared line");
  check(u_mem.peek(shared) == value,
        "full-line write to a Shared line: memory is not the DMA line");

  make_dirty(4, modified);
  value = dma_random_value();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(1, 8'h36, modified, value);
  wait_idle();
  dma_wait(b, "full-line write to an M line");
  expect_snoops(SNP_INVALIDATE, 1, "full-line write to an M line");
  expect_state(4, modified, ST_I, "owner after a full-line write");
  expect_counts(reads0, writes0, 0, 1, "full-line write to an M line");
  check(u_mem.peek(modified) == value, "full-line write to an M line: memory is not the DMA line");
  do_request(5, REQ_READ_UNIQUE, modified);
  check(agents[5].data(modified) == value, "ReadUnique after a full-line write sees another value");
  agents[5].do_store(modified);

  value = dma_random_value();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(2, 8'h56, miss, value);
  wait_idle();
  dma_wait(b, "full-line write miss");
  check(snoop_total() == 0, "full-line write miss sent a snoop");
  expect_counts(reads0, writes0, 0, 1, "full-line write miss");
  check(u_mem.peek(miss) == value, "full-line write miss: memory is not the DMA line");

  do_request(6, REQ_READ_SHARED, partial_shared);
  do_request(7, REQ_READ_SHARED, partial_shared);
  old_value = expected_value(partial_shared);
  value = dma_random_value();
  mask = dma_partial_mask();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(3, 8'h76, partial_shared, value, mask);
  wait_idle();
  dma_wait(b, "partial write to a Shared line");
  expect_snoops(SNP_UNIQUE, 2, "partial write to a Shared line");
  expect_counts(reads0, writes0, 0, 1, "partial write to a Shared line");
  check(u_mem.peek(partial_shared) == dma_merge(old_value, value, mask),
        "partial write to a Shared line: memory does not hold the DMA bytes over the line");

  old_value = expected_value(partial_miss);
  value = dma_random_value();
  mask = dma_partial_mask();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(0, 8'h17, partial_miss, value, mask);
  wait_idle();
  dma_wait(b, "partial write miss");
  check(snoop_total() == 0, "partial write miss sent a snoop");
  expect_counts(reads0, writes0, 0, 1, "partial write miss");
  check(u_mem.peek(partial_miss) == dma_merge(old_value, value, mask),
        "partial write miss: memory does not hold the DMA bytes over the line");
endtask

// DIRECTED: BURST SHAPES
// Random legal bursts of every size, length, type and offset on a few lines, one at a time,
// each checked against the line value the test keeps.
task automatic t_dma_bursts();
  line_t lines[4];
  int count = 0;
  for (int i = 0; i < 4; i++) lines[i] = plain_line(230 + i);
  u_dma.valid_pct  = 60;
  u_dma.bready_pct = 50;
  u_dma.rready_pct = 50;
  for (int i = 0; i < 160; i++) begin
    lhn_dma_burst b;
    line_t line = lines[$urandom_range(3)];
    line_data_t old_value = expected_value(line);
    b = random_burst_of(i % 4, $urandom_range(1), line);
    dma_wait(b, "burst shapes");
    wait_idle(4);
    if (b.write) begin
      check(u_mem.peek(line) == dma_merge(old_value, b.line_data, b.line_strb), $sformatf(
            "memory after %s is not the written bytes over the line", b.describe()));
    end else begin
      expect_dma_data(b, old_value, b.describe());
    end
    count++;
  end
  $display("dma bursts: %0d bursts, %0d reads, %0d writes", count, u_dma.reads_done,
           u_dma.writes_done);
endtask

function automatic lhn_dma_burst random_burst_of(int master, bit write, line_t line);
  return u_dma.random_burst(master, write, 8'(master * 16 + $urandom_range(3)), line);
endfunction

// DIRECTED: ILLEGAL BURSTS
// Each kind as a read and a write, between legal bursts of the same ID on one line
task automatic t_dma_illegal();
  line_t line = plain_line(240);
  longint reads0;
  longint writes0;
  lhn_dma_burst bursts[$];
  int legal_reads = 0;
  int legal_writes = 0;
  u_mesh.clear_stats();
  reads0  = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  for (int kind = 1; kind <= ILLEGAL_KINDS; kind++) begin
    for (int write = 0; write < 2; write++) begin
      lhn_dma_burst b;
      logic [7:0] id = 8'(kind);
      b = make_illegal(write, id, line, illegal_e'(kind));
      b.master = kind % 4;
      u_dma.queue(b);
      bursts.push_back(b);
      b = make_legal(write, id, line, 0, 50, 100);
      b.master = kind % 4;
      u_dma.queue(b);
      bursts.push_back(b);
      if (write) legal_writes++;
      else legal_reads++;
    end
  end
  wait_idle();
  foreach (bursts[i]) dma_wait(bursts[i], "illegal bursts");
  check(u_dma.slverr_reads == ILLEGAL_KINDS && u_dma.slverr_writes == ILLEGAL_KINDS, $sformatf(
        "%0d reads and %0d writes with SLVERR, %0d of each due",
        u_dma.slverr_reads,
        u_dma.slverr_writes,
        ILLEGAL_KINDS
        ));
  check(snoop_total() == 0, "illegal bursts on an uncached line sent snoops");
  check(u_mem.aw_count - writes0 == legal_writes, $sformatf(
        "%0d memory writes for %0d legal writes", u_mem.aw_count - writes0, legal_writes));
  check(u_mem.ar_count - reads0 == legal_reads, $sformatf(
        "%0d memory reads for %0d legal reads", u_mem.ar_count - reads0, legal_reads));
endtask

// DIRECTED: POISON AND MEMORY ERRORS
task automatic t_dma_poison();
  line_t line = plain_line(250);
  lhn_dma_burst b;
  line_data_t value = dma_random_value();
  // word 2 (bytes 16 to 23) is poisoned in memory
  u_mem.poisoned[line] = 8'b0000_0100;
  u_dma.poisoned_lines[line] = 8'b0000_0100;
  b = u_dma.read_line(0, 8'h18, line);
  wait_idle();
  dma_wait(b, "read of a poisoned line");
  check(b.error_beats == 1, $sformatf(
        "read of a line with one poisoned word: %0d SLVERR beats", b.error_beats));

  // narrow reads beside and on the word
  b = u_dma.random_burst(1, 0, 8'h38, line);
  wait_idle();
  dma_wait(b, "narrow read of a poisoned line");

  // all eight bytes of the word written: the poison goes
  b = u_dma.write_line(2, 8'h58, line, value, 64'h0000_0000_00FF_0000);
  wait_idle();
  dma_wait(b, "write of the poisoned word");
  u_dma.poisoned_lines.delete(line);
  check(u_mem.poisoned[line] == 8'h00, $sformatf(
        "memory poison %h after all bytes of the poisoned word were written", u_mem.poisoned[line]
        ));
  b = u_dma.read_line(3, 8'h78, line);
  wait_idle();
  dma_wait(b, "read after the poisoned word was written");
  check(b.error_beats == 0, "read after the poisoned word was written got SLVERR");
  check(b.read_data[16*8+:64] == value[16*8+:64], "the written word reads back another value");

  // four bytes of a poisoned word 5 written: the word stays poisoned
  u_mem.poisoned[line] = 8'b0010_0000;
  u_dma.poisoned_lines[line] = 8'b0010_0000;
  b = u_dma.write_line(0, 8'h18, line, dma_random_value(), 64'h0000_0F00_0000_0000);
  wait_idle();
  dma_wait(b, "write of half the poisoned word");
  check(u_mem.poisoned[line] == 8'b0010_0000, $sformatf(
        "memory poison %h after half of the poisoned word was written", u_mem.poisoned[line]));
  b = u_dma.read_line(1, 8'h38, line);
  wait_idle();
  dma_wait(b, "read after half the poisoned word was written");
  check(b.error_beats == 1, $sformatf(
        "read after half of the poisoned word was written: %0d SLVERR beats, one due", b.error_beats
        ));
endtask

task automatic t_dma_write_error();
  line_t line = plain_line(251);
  lhn_dma_burst b;
  logic [31:0] info;
  u_mem.write_error[line] = 1;
  u_dma.write_error_lines[line] = 1;
  b = u_dma.write_line(0, 8'h19, line, dma_random_value(), dma_partial_mask());
  wait_idle();
  dma_wait(b, "write with a memory error");
  check(b.bresp == RESP_SLVERR, "DMA write whose memory write failed got no SLVERR");
  apb_read(REG_ERR_INFO0, info);
  check(info[3:0] == ERR_AXI_WR, $sformatf(
        "ERR_INFO0 code %0d after a memory write error", info[3:0]));
  u_mem.write_error.delete();
  u_dma.write_error_lines.delete();
  b = u_dma.write_line(1, 8'h39, line, dma_random_value());
  wait_idle();
  dma_wait(b, "write after the memory error");
  end_errors_expected = 1;
endtask

// DIRECTED: SAME AXI ID ON DIFFERENT BANKS (HR2)
// The later burst of each pair finds no holder and would finish first.
task automatic t_hr2_same_id();
  line_t first_line = plain_line(260);
  line_t second_line;
  line_t read_first = plain_line(270);
  line_t read_second;
  line_data_t first_value = dma_random_value();
  line_data_t second_value = dma_random_value();
  logic [63:0] first_mask = dma_partial_mask();
  longint first_in_memory = -1;
  longint second_seen = -1;
  int waited = 0;
  lhn_dma_burst w1;
  lhn_dma_burst w2;
  lhn_dma_burst r1;
  lhn_dma_burst r2;
  line_data_t first_merged;
  int n = 261;
  do second_line = plain_line(n++); while (dma_bank_of(second_line) == dma_bank_of(first_line));
  n = 271;
  do read_second = plain_line(n++); while (dma_bank_of(read_second) == dma_bank_of(read_first));

  // writes
  make_dirty(1, first_line);
  first_merged = dma_merge(expected_value(first_line), first_value, first_mask);
  agents[1].answer_hold_until = cycle + 400;
  u_dma.valid_pct = 100;
  w1 = u_dma.write_line(0, 8'h40, first_line, first_value, first_mask);
  w2 = u_dma.write_line(0, 8'h40, second_line, second_value);
  while (u_mem.peek(
      second_line
  ) != second_value && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  agents[2].request(REQ_READ_SHARED, second_line);
  while ((first_in_memory < 0 || second_seen < 0) && waited < 20000) begin
    @(posedge clk);
    waited++;
    if (first_in_memory < 0 && u_mem.peek(first_line) == first_merged) first_in_memory = cycle;
    if (second_seen < 0 && agents[2].state(second_line) != ST_I) second_seen = cycle;
  end
  wait_idle();
  dma_wait(w1, "HR2 first write");
  dma_wait(w2, "HR2 second write");
  check(w1.done_cycle < w2.done_cycle, "B of the second write came first");
  check(first_in_memory >= 0 && second_seen > first_in_memory, $sformatf(
        "a reader saw the second write at cycle %0d, the first reached memory at cycle %0d",
        second_seen,
        first_in_memory
        ));
  check(agents[2].data(second_line) == second_value,
        "reader of the second line sees another value");
  $display("hr2_dma_same_id: writes accepted at cycles %0d and %0d, B at %0d and %0d",
           w1.addr_cycle, w2.addr_cycle, w1.done_cycle, w2.done_cycle);

  // reads
  make_dirty(3, read_first);
  agents[3].answer_hold_until = cycle + 400;
  r1 = u_dma.read_line(1, 8'h41, read_first);
  r2 = u_dma.read_line(1, 8'h41, read_second);
  wait_idle();
  dma_wait(r1, "HR2 first read");
  dma_wait(r2, "HR2 second read");
  check(r1.done_cycle < r2.done_cycle, "R of the second read came first");
  expect_dma_data(r1, expected_value(read_first), "HR2 first read");
  expect_dma_data(r2, expected_value(read_second), "HR2 second read");
endtask

// DIRECTED: BACK-INVALIDATIONS BEHIND SAME-ID WRITES (DR4, SR1)
// A read of a new line in a full set waits for a victim while a same-ID chain of DMA
// writes starts with that line and goes on to every resident line of the set. With held
// set, the four reserved trackers are taken first by back-invalidations whose victims'
// holders keep their snoops, and the holders answer 1,500 cycles after the chain starts.
task automatic t_dma_cycle(int held);
  int offsets[3] = '{0, 6, 20};
  line_t incoming[3];
  lhn_dma_burst chains[3][$];

  // resident lines of three full sets and of the sets whose back-invalidations are held
  foreach (offsets[i]) begin
    int group = 4 + i;
    incoming[i] = set_line(group, 16);
    for (int k = 0; k < 16; k++) begin
      if (k % 3 == 0) make_dirty(k, set_line(group, k));
      else do_request(k, REQ_READ_SHARED, set_line(group, k));
    end
  end
  for (int h = 0; h < held; h++) begin
    for (int k = 0; k < 16; k++) agents[20+h].request(REQ_READ_SHARED, set_line(20 + h, k));
    wait_idle();
  end

  foreach (offsets[i]) begin
    int group = 4 + i;
    logic [7:0] id = 8'(8'h60 + i);
    longint start;
    for (int h = 0; h < held; h++) begin
      agents[20+h].hold_snoops = 1;
      agents[24+h].hold_snoops = 1;
      agents[24+h].request(REQ_READ_SHARED, set_line(20 + h, 16 + i));
    end
    if (held != 0) wait_cycles(300);
    start = cycle;
    agents[16+i].request(REQ_READ_SHARED, incoming[i]);
    wait_cycles(offsets[i]);
    chains[i].push_back(u_dma.write_line(
                        i % 4, id, incoming[i], dma_random_value(), dma_partial_mask()));
    for (int k = 0; k < 16; k++) begin
      line_t line = set_line(group, k);
      if (k % 2 == 0) chains[i].push_back(u_dma.write_line(i % 4, id, line, dma_random_value()));
      else
        chains[i].push_back(u_dma.write_line(i % 4, id, line, dma_random_value(), dma_partial_mask()
                            ));
    end
    if (held != 0) begin
      wait_cycles(1500);
      for (int h = 0; h < held; h++) begin
        agents[20+h].hold_snoops = 0;
        agents[24+h].hold_snoops = 0;
      end
    end
    foreach (chains[i][c])
    dma_wait(
        chains[i][c], $sformatf(
        "DMA chain with the read %0d cycles ahead, %0d back-invalidations held", offsets[i], held),
        8000);
    for (int c = 1; c < chains[i].size(); c++)
    check(chains[i][c-1].done_cycle < chains[i][c].done_cycle,
          "B responses of one ID out of issue order");
    $display("dma_cycle: read sent %0d cycles ahead of a chain of %0d writes, done in %0d cycles",
             offsets[i], chains[i].size(), cycle - start);
  end
  wait_idle();
  foreach (offsets[i])
    check(agents[16+i].last_fill != 0, "the read of the new line was not filled");
endtask

// DIRECTED: DMA QUOTA
// 40 DMA reads on lines whose owners keep their snoops: 32 are accepted. Agents then hold
// every other general tracker, and a fresh agent request gets Retry. As the owners answer,
// the waiting DMA reads and the retried request take the freed trackers.
task automatic t_dma_quota();
  line_t lines[40];
  lhn_dma_burst reads[40];
  lhn_request retried;
  int busy;
  int accepted_before;
  int waited = 0;
  for (int i = 0; i < 40; i++) begin
    lines[i] = plain_line(400 + i);
    make_dirty(i % 8, lines[i]);
  end
  for (int a = 0; a < 8; a++) agents[a].hold_snoops = 1;
  for (int i = 0; i < 40; i++) reads[i] = u_dma.read_line(i % 4, 8'(i), lines[i]);
  wait_cycles(600);
  check(u_dma.ar_accepted == 32, $sformatf(
        "%0d DMA reads accepted while every one of them waits for a snoop, the quota is 32",
        u_dma.ar_accepted
        ));
  read_trackers_busy(busy);
  check(busy == 32, $sformatf("STATUS shows %0d trackers with 32 DMA reads held", busy));

  // every other general tracker
  for (int a = FILLER_FIRST; a < NUM_AGENTS; a++) begin
    agents[a].hold_acks  = 1;
    agents[a].force_prio = 1;
  end
  for (int i = 0; i < GENERAL_TRACKERS - 32; i++)
    agents[FILLER_FIRST+i%(NUM_AGENTS-FILLER_FIRST)].request(REQ_READ_SHARED, fresh_line());
  while (held_total() < GENERAL_TRACKERS - 32) begin
    @(posedge clk);
    if (waited_too_long(waited, 20000, "general trackers held")) break;
  end
  retried = issue(0, REQ_READ_SHARED, fresh_line(), 1);
  wait_retried(retried, "agent request with every general tracker held");
  check(u_dma.ar_accepted == 32, "a DMA read was accepted with every general tracker held");

  // Owners answer one agent at a time. The five trackers the first one frees go to the
  // retried request and to the waiting DMA reads in turn.
  accepted_before = int'(u_dma.ar_accepted);
  for (int a = 0; a < 8; a++) begin
    agents[a].hold_snoops = 0;
    wait_cycles(300);
    if (a == 0) begin
      check(retried.resend_time > 0, "no resend after the first five trackers were freed");
      check(u_dma.ar_accepted > 32,
            "no DMA read accepted after the first five trackers were freed");
    end
  end
  wait_filled(retried, "retried agent request", 20000);
  check(u_dma.ar_accepted == 40, $sformatf(
        "%0d of 40 DMA reads accepted after the owners answered", u_dma.ar_accepted));
  free_all_trackers();
  wait_idle();
  foreach (reads[i]) dma_wait(reads[i], "DMA read under the quota");
  foreach (reads[i])
    expect_dma_data(reads[i], expected_value(lines[i]), "DMA read under the quota");
  $display("dma_quota: 32 DMA reads held, %0d accepted later, agent request retried %0d times",
           u_dma.ar_accepted - accepted_before, retried.retries);
endtask

// DIRECTED: RESET IN DMA TRAFFIC
task automatic t_dma_reset();
  line_t pool[$];
  lhn_dma_burst w;
  lhn_dma_burst r;
  longint reset_end;
  for (int k = 0; k < 24; k++) pool.push_back(plain_line(500 + k));
  randomize_agents(pool);
  u_dma.pool = pool;
  u_dma.masters = 4;
  u_dma.activity = 30;
  u_dma.random_on = 1;
  wait_cycles($urandom_range(3000, 1000));
  $display("dma_reset: reset at cycle %0d with %0d DMA bursts open", cycle, u_dma.open_count());
  u_dma.random_on = 0;
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 0;
  reset_all($urandom_range(20, 2));
  reset_end = cycle;
  u_dma.valid_pct = 100;
  w = u_dma.write_line(0, 8'h20, pool[0], dma_random_value(), dma_partial_mask());
  r = u_dma.read_line(1, 8'h21, pool[1]);
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  wait_idle();
  dma_wait(w, "write sent in the first cycle after reset");
  dma_wait(r, "read sent in the first cycle after reset");
  check(u_dma.first_aw_ready >= DMA_SWEEP_CYCLES && u_dma.first_ar_ready >= DMA_SWEEP_CYCLES,
        $sformatf(
        "AWREADY first in cycle %0d and ARREADY in cycle %0d after reset, sweep %0d",
        u_dma.first_aw_ready,
        u_dma.first_ar_ready,
        DMA_SWEEP_CYCLES
        ));
  check(
      w.addr_cycle - reset_end >= DMA_SWEEP_CYCLES && r.addr_cycle - reset_end >= DMA_SWEEP_CYCLES,
      "a burst was accepted during the filter sweep");
  $display("dma_reset: AW accepted %0d and AR %0d cycles after reset, sweep %0d cycles",
           w.addr_cycle - reset_end, r.addr_cycle - reset_end, DMA_SWEEP_CYCLES);
endtask

// FIGURE: THROUGHPUT WITH 32 IDS
task automatic t_dma_throughput();
  int warmup = 2000;
  int window = 6000;
  real read_rate;
  real write_rate;
  longint next_line = 0;
  u_mesh.in_delay_max = 1;
  u_mesh.out_delay_max = 1;
  u_mesh.lcrd_hold_pct = 0;
  u_mem.read_latency = 120;
  u_mem.ready_pct = 100;
  u_mem.rvalid_pct = 100;
  u_dma.valid_pct = 100;
  u_dma.bready_pct = 100;
  u_dma.rready_pct = 100;
  for (int phase = 0; phase < 2; phase++) begin
    lhn_dma_burst open[32];
    longint done0;
    longint cycle0;
    for (int c = 0; c < warmup + window; c++) begin
      if (c == warmup) begin
        done0  = phase ? u_dma.writes_done : u_dma.reads_done;
        cycle0 = cycle;
      end
      for (int id = 0; id < 32; id++) begin
        if (open[id] != null && open[id].done_cycle < 0) continue;
        next_line++;
        if (phase == 0)
          open[id] = u_dma.read_line(id / 8, 8'(id), line_t'(42'h0_0200_0000 + next_line));
        else
          open[id] = u_dma.write_line(
              id / 8, 8'(id), line_t'(42'h0_0200_0000 + next_line), dma_random_value()
          );
      end
      @(posedge clk);
    end
    if (phase == 0) read_rate = real'(u_dma.reads_done - done0) / real'(cycle - cycle0);
    else write_rate = real'(u_dma.writes_done - done0) / real'(cycle - cycle0);
    wait_idle();
  end
  $display(
      "dma throughput: reads %0.3f lines a cycle (%0.1f bytes), full-line writes %0.3f lines a cycle (%0.1f bytes), 32 IDs, memory latency 120 cycles (no target, make test)",
      read_rate, read_rate * 64.0, write_rate, write_rate * 64.0);
  check(read_rate > 0.0 && write_rate > 0.0, "no DMA burst completed in the window");
endtask

// DIRECTED: DMA UNDER UNKNOWN PRESENCE
// Every enabled agent is snooped, the data comes from a dirty answer or from memory read
// after the last answer, and no agent keeps the line.
localparam int DMA_KIND_READ = 0;
localparam int DMA_KIND_FULL = 1;
localparam int DMA_KIND_PARTIAL = 2;

localparam int DMA_HOLD_MODIFIED = 0;
localparam int DMA_HOLD_OWNED = 1;
localparam int DMA_HOLD_EXCLUSIVE = 2;
localparam int DMA_HOLD_SHARED = 3;
localparam int DMA_HOLD_NONE = 4;

function automatic string dma_kind_name(int kind);
  return kind == DMA_KIND_READ ? "DMA read" : kind == DMA_KIND_FULL ? "full-line write" : "partial write";
endfunction

// The line is held as asked by agents 1 to 3, and the test mode is restored after an Owned line
task automatic dma_hold_line(int hold, line_t line);
  bit moesi = cfg_moesi;
  case (hold)
    DMA_HOLD_MODIFIED: make_dirty(1, line);
    DMA_HOLD_OWNED: begin
      build_owned(1, 2, line);
      set_mode(moesi, cfg_dct, cfg_policy);
    end
    DMA_HOLD_EXCLUSIVE: do_request(1, REQ_READ_SHARED, line);
    DMA_HOLD_SHARED: begin
      do_request(2, REQ_READ_SHARED, line);
      do_request(3, REQ_READ_SHARED, line);
    end
    default: ;
  endcase
endtask

// One DMA request on a line of unknown presence, checked against the unknown-presence rows
task automatic dma_unknown_case(int kind, int hold, line_t line, string what);
  line_data_t old_value = expected_value(line);
  line_data_t value = dma_random_value();
  logic [63:0] mask = kind == DMA_KIND_PARTIAL ? dma_partial_mask() : '1;
  bit dirty = hold == DMA_HOLD_MODIFIED || hold == DMA_HOLD_OWNED;
  bit data_answer = dirty || hold == DMA_HOLD_EXCLUSIVE;
  int reads = kind == DMA_KIND_READ && !data_answer ? 1 : 0;
  int writes = kind == DMA_KIND_READ ? int'(dirty) : 1;
  longint reads0 = u_mem.ar_count;
  longint writes0 = u_mem.aw_count;
  lhn_dma_burst b;

  // an E holder answers with its clean data, so the read needs no memory read
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].pct_e_data = 100;
  u_mesh.clear_stats();
  if (kind == DMA_KIND_READ) b = u_dma.read_line(0, 8'h21, line);
  else b = u_dma.write_line(1, 8'h41, line, value, mask);
  wait_idle();
  dma_wait(b, what);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].pct_e_data = 50;

  expect_snoops(kind == DMA_KIND_FULL ? SNP_INVALIDATE : SNP_UNIQUE, NUM_AGENTS, what);
  for (int a = 0; a < NUM_AGENTS; a++) begin
    check(u_mesh.snoop_to[a] == 1, $sformatf(
          "%s: agent %0d snooped %0d times, once due", what, a, u_mesh.snoop_to[a]));
    expect_state(a, line, ST_I, what);
  end
  expect_counts(reads0, writes0, reads, writes, what);
  case (kind)
    DMA_KIND_READ: expect_dma_data(b, old_value, what);
    DMA_KIND_FULL:
    check(u_mem.peek(line) == value, $sformatf("%s: memory is not the DMA line", what));
    default:
    check(u_mem.peek(line) == dma_merge(old_value, value, mask), $sformatf(
          "%s: memory is not the DMA bytes over the line", what));
  endcase
  if (kind == DMA_KIND_READ) expect_memory(line, what);

  // the next reader finds the line held by nobody, and known again unless its set is quarantined
  u_mesh.clear_stats();
  do_request(5, REQ_READ_SHARED, line);
  if (!lhn_home_presence_unknown(longint'(line)))
    check(snoop_total() == 0, $sformatf("%s: the next ReadShared snooped", what));
  expect_state(5, line, ST_E, $sformatf("%s, next reader", what));
  check(agents[5].data(line) == expected_value(line), $sformatf(
        "%s: the next reader does not see the latest line", what));
endtask

task automatic t_dma_unknown();
  int holds[$] = {DMA_HOLD_MODIFIED, DMA_HOLD_EXCLUSIVE, DMA_HOLD_SHARED};
  int count;
  int number = 0;
  if (cfg_moesi) holds.push_back(DMA_HOLD_OWNED);

  // a bad state word on a resident line
  foreach (holds[h]) begin
    for (int kind = DMA_KIND_READ; kind <= DMA_KIND_PARTIAL; kind++) begin
      line_t line = plain_line(1200 + number++);
      string what = $sformatf("%s, bad state word, line held %0d", dma_kind_name(kind), holds[h]);
      dma_hold_line(holds[h], line);
      break_state(line);
      dma_unknown_case(kind, holds[h], line, what);
    end
  end
  read_count(ERR_FLT_UE_STATE, count);
  check(count >= number, $sformatf(
        "ERR_CNT_FLT_UE_STATE %0d after %0d bad state words", count, number));

  // misses in a set with a quarantined way, and the lost line itself
  begin
    int group = 6;
    line_t lost = set_line(group, 0);
    make_dirty(4, lost);
    quarantine_line(lost);
    for (int kind = DMA_KIND_READ; kind <= DMA_KIND_PARTIAL; kind++)
    dma_unknown_case(kind, DMA_HOLD_NONE, set_line(group, 1 + kind), $sformatf(
                     "%s, miss in a quarantined set", dma_kind_name(kind)));
    for (int kind = DMA_KIND_READ; kind <= DMA_KIND_PARTIAL; kind++) begin
      line_t line = set_line(group, 4 + kind);
      dma_hold_line(DMA_HOLD_MODIFIED, line);
      // an entry written into the quarantined set may be found again, so lose it too
      if (way_of(line) >= 0) quarantine_line(line);
      dma_unknown_case(kind, DMA_HOLD_MODIFIED, line, $sformatf(
                       "%s of a lost M line in a quarantined set", dma_kind_name(kind)));
    end
    // the lost line is held M by agent 4, not agent 1
    begin
      lhn_dma_burst b;
      line_data_t   old_value = expected_value(lost);
      u_mesh.clear_stats();
      b = u_dma.read_line(2, 8'h22, lost);
      wait_idle();
      dma_wait(b, "DMA read of the lost line");
      expect_snoops(SNP_UNIQUE, NUM_AGENTS, "DMA read of the lost line");
      expect_state(4, lost, ST_I, "owner of the lost line after a DMA read");
      expect_dma_data(b, old_value, "DMA read of the lost line");
      expect_memory(lost, "DMA read of the lost line");
    end
  end
  end_errors_expected = 1;
endtask

// STRESS: PARTIAL WRITES OVER DIRTY LINES, ANSWERS IN BURSTS
// The owners hold their snoops until no new snoop has come for a while, and then answer all
// at once, so the dirty answers meet the DMA data of every write decided so far. The slice
// may cap the partial writes it snoops at once, so this repeats until every snoop is answered.
task automatic t_dma_merge_stress();
  int rounds;
  int ids = 32;
  int masters = 4;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
  for (int round = 0; round < rounds; round++) begin
    line_t lines[$];
    line_data_t merged[$];
    lhn_dma_burst bursts[$];
    int owners[$];
    int waited = 0;
    int snoops = ids;
    int released = 0;
    int largest = 0;

    for (int i = 0; i < ids; i++) begin
      line_t line = plain_line(1400 + round * ids + i);
      int owner = (i + round) % NUM_AGENTS;
      if (cfg_moesi && i % 2) begin
        build_owned(owner, (owner + 7) % NUM_AGENTS, line);
        set_mode(1, cfg_dct, cfg_policy);
        snoops++;
      end else make_dirty(owner, line);
      lines.push_back(line);
      owners.push_back(owner);
    end
    foreach (owners[i]) agents[owners[i]].hold_snoops = 1;
    u_mesh.clear_stats();

    // 32 IDs over four masters, every write partial
    foreach (lines[i]) begin
      line_data_t value = dma_random_value();
      logic [63:0] mask = dma_partial_mask();
      merged.push_back(dma_merge(expected_value(lines[i]), value, mask));
      bursts.push_back(u_dma.write_line(
                       i % masters, 8'((i % masters) * 32 + i / masters), lines[i], value, mask));
    end
    while (released < snoops && waited < 40000) begin
      int seen = snoop_total();
      int quiet = 0;
      foreach (owners[i]) agents[owners[i]].hold_snoops = 1;
      while (quiet < 300 && snoop_total() < snoops) begin
        @(posedge clk);
        waited++;
        if (snoop_total() != seen) begin
          seen  = snoop_total();
          quiet = 0;
        end else quiet++;
      end
      if (snoop_total() - released > largest) largest = snoop_total() - released;
      foreach (owners[i]) agents[owners[i]].hold_snoops = 0;
      wait_cycles(50);
      waited += 50;
      released = snoop_total();
    end
    check(released == snoops, $sformatf(
          "merge stress round %0d: %0d of %0d snoops sent", round, released, snoops));
    $display("merge stress round %0d: %0d snoops, at most %0d answered together", round, snoops,
             largest);
    wait_idle();

    foreach (bursts[i]) begin
      dma_wait(bursts[i], $sformatf("merge stress round %0d", round));
      check(bursts[i].bresp == 2'b00, $sformatf(
            "merge stress: %s answered %0d", bursts[i].describe(), bursts[i].bresp));
      check(u_mem.peek(lines[i]) == merged[i], $sformatf(
            "merge stress round %0d: memory of line %h is not the DMA bytes over the dirty line",
            round,
            lines[i]
            ));
      expect_state(owners[i], lines[i], ST_I, "owner after a partial write");
      expect_memory(lines[i], "merge stress");
    end
    // every line read back by an agent that did not hold it
    foreach (lines[i]) agents[(owners[i]+3)%NUM_AGENTS].request(REQ_READ_SHARED, lines[i]);
    wait_idle();
    foreach (lines[i])
    check(
        agents[(owners[i]+3)%NUM_AGENTS].data(lines[i]) == merged[i], $sformatf(
        "merge stress round %0d: a reader of line %h does not see the merged line", round, lines[i]
        ));
  end
endtask

// RANDOM: AGENTS AND DMA WITH BAD FILTER STATE WORDS
// Traffic is paused while the words are broken, because a flip under an active transaction
// is overwritten by its entry write and the model would still expect unknown presence.
task automatic t_dma_state_errors();
  line_t pool[$];
  int cycles;
  int broken = 0;
  int rounds = 0;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  for (int g = 0; g < 3; g++) for (int k = 0; k < 24; k++) pool.push_back(set_line(g, k));
  for (int k = 0; k < 16; k++) pool.push_back(plain_line(100 + k));
  randomize_agents(pool);
  u_dma.pool = pool;
  u_dma.masters = $urandom_range(4, 2);
  u_dma.activity = $urandom_range(30, 5);
  u_dma.max_outstanding = $urandom_range(16, 2);
  u_dma.ids_per_master = $urandom_range(8, 1);
  u_dma.pct_write = $urandom_range(70, 30);
  u_dma.pct_full = $urandom_range(40, 10);
  u_dma.pct_wrap = $urandom_range(50, 10);
  u_dma.pct_strobe = $urandom_range(100, 30);
  u_dma.pct_illegal = 0;
  u_dma.random_on = 1;
  $display("random: %0d lines, %0d DMA masters with %0d IDs each", pool.size(), u_dma.masters,
           u_dma.ids_per_master);

  while (cycle < cycles) begin
    int count = $urandom_range(4, 1);
    wait_cycles($urandom_range(2500, 500));
    for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 0;
    u_dma.random_on = 0;
    wait_idle();
    for (int tries = 0; tries < 40 && count > 0; tries++) begin
      line_t line = pool[$urandom_range(pool.size()-1)];
      if (way_of(line) < 0 || lhn_home_presence_unknown(longint'(line))) continue;
      break_state(line);
      request_on_broken(line);
      broken++;
      count--;
    end
    for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 1;
    u_dma.random_on = 1;
    rounds++;
  end
  $display("random: %0d state words broken in %0d pauses, %0d requests completed", broken, rounds,
           completions);
  check(broken > 0, "no state word was broken");
  end_errors_expected = 1;
endtask

// DISPATCH
function automatic bit is_dma_test(string name);
  return name inside {"dma_partial_dirty", "dma_partial_writeback", "dr2_dmaread", "dma_read_rows",
                      "dma_write_rows", "dma_bursts", "dma_illegal", "dma_poison", "dma_write_error",
                      "hr2_dma_same_id", "dr4_dma_cycle", "sr1_dma_backinval", "dma_quota",
                      "dma_reset", "dma_throughput", "dma_unknown", "dma_merge_stress",
                      "dma_state_errors", "dma_merge_poison", "dma_stream_stress"};
endfunction

task automatic run_dma_test(string name);
  case (name)
    "dma_partial_dirty": t_dma_partial_dirty();
    "dma_partial_writeback": t_dma_partial_writeback();
    "dr2_dmaread": t_dr2_dmaread();
    "dma_read_rows": t_dma_read_rows();
    "dma_write_rows": t_dma_write_rows();
    "dma_bursts": t_dma_bursts();
    "dma_illegal": t_dma_illegal();
    "dma_poison": t_dma_poison();
    "dma_write_error": t_dma_write_error();
    "hr2_dma_same_id": t_hr2_same_id();
    "dr4_dma_cycle": t_dma_cycle(0);
    "sr1_dma_backinval": t_dma_cycle(4);
    "dma_quota": t_dma_quota();
    "dma_reset": t_dma_reset();
    "dma_unknown": t_dma_unknown();
    "dma_merge_stress": t_dma_merge_stress();
    "dma_state_errors": t_dma_state_errors();
    "dma_merge_poison": t_dma_merge_poison();
    "dma_stream_stress": t_dma_stream_stress();
    default: t_dma_throughput();
  endcase
endtask
