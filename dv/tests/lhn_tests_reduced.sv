// REDUCED AGENT AND TRACKER COUNTS
localparam int REDUCED_DMA_QUOTA = 32;

task automatic expect_error_entry(int code, int agent, int trk, line_t line, string what);
  logic [31:0] value;
  apb_read(REG_ERR_STATUS, value);
  check(value[0], $sformatf("%s: ERR_STATUS.valid clear", what));
  apb_read(REG_ERR_INFO0, value);
  check(value[3:0] == 4'(code) && int'(value[8:4]) == agent && int'(value[15:9]) == trk, $sformatf(
        "%s: ERR_INFO0 code %0d agent %0d tracker %0d, code %0d agent %0d tracker %0d due",
        what,
        value[3:0],
        value[8:4],
        value[15:9],
        code,
        agent,
        trk
        ));
  apb_read(REG_ERR_LINE_LO, value);
  check(value == line[31:0], $sformatf("%s: ERR_LINE_LO %h, %h due", what, value, line[31:0]));
  apb_read(REG_ERR_LINE_HI, value);
  check(value == 32'(line[LINE_W-1:32]), $sformatf(
        "%s: ERR_LINE_HI %h, %h due", what, value, line[LINE_W-1:32]));
endtask

// CONFIGURATION SEEN AT THE PORTS
// AGENT_EN holds one bit per configured agent, and a REQ flit from a higher agent
// number is dropped and logged as ERR_NO_CREDIT.
task automatic t_reduced_config();
  logic [31:0] agent_mask = (NUM_AGENTS == 32) ? 32'hFFFF_FFFF : (32'd1 << NUM_AGENTS) - 1;
  logic [31:0] value;
  lhn_req_flit_t flit;
  line_t stray = plain_line(900);
  longint rsp0 = u_mesh.dat_out_flits;
  longint reads0 = u_mem.ar_count;
  expect_reg(REG_AGENT_EN, 32'hFFFF_FFFF, agent_mask, "AGENT_EN after reset");
  apb_write(REG_AGENT_EN, 32'hFFFF_FFFF);
  expect_reg(REG_AGENT_EN, 32'hFFFF_FFFF, agent_mask, "AGENT_EN after writing all ones");
  expect_reg(REG_AGENT_OUT, 32'hFFFF_FFFF, 32'd0, "AGENT_OUT after writing all ones");
  if (NUM_AGENTS < 32) begin
    u_mesh.clear_stats();
    flit = '0;
    flit.opcode = REQ_READ_SHARED;
    flit.src = AGENT_W'(NUM_AGENTS);
    flit.txn = TXN_W'(17);
    flit.prio = 1'b1;
    flit.addr = {stray, 6'd0};
    u_mon.allow_input_errors(1);
    agents[0].inject(flit);
    wait_cycles(60);
    u_mon.allow_input_errors(0);
    expect_error_entry(ERR_NO_CREDIT, NUM_AGENTS, 0, stray, "REQ from an agent past NUM_AGENTS");
    expect_reg(reg_err_count(ERR_NO_CREDIT), 32'hFFFF_FFFF, 32'd1,
               "REQ from an agent past NUM_AGENTS");
    expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'd1, "REQ from an agent past NUM_AGENTS");
    check(snoop_total() == 0 && u_mesh.dat_out_flits == rsp0 && u_mem.ar_count == reads0,
          "the slice served a REQ flit from an agent past NUM_AGENTS");
    expect_reg(REG_STATUS, 32'h0000_FF00, 32'd0, "tracker count after the dropped flit");
    clear_error_log();
  end
  for (int a = 0; a < NUM_AGENTS; a++) do_request(a, REQ_READ_SHARED, plain_line(901));
  for (int a = 0; a < NUM_AGENTS; a++) expect_state(a, plain_line(901), ST_S, "every agent reads");
endtask

// TRACKER POOL
// Slow memory keeps every general tracker busy: DMA reads up to their quota, then
// agent read misses. A fresh request must then get Retry, and STATUS never shows
// more than NUM_TRACKERS-4 trackers.
task automatic t_reduced_trackers();
  int general = NUM_TRACKERS - RSVD_TRACKERS;
  int dma_count = (general < REDUCED_DMA_QUOTA) ? general : REDUCED_DMA_QUOTA;
  int agent_count = general - dma_count;
  int busy;
  int busy_max = 0;
  int waited = 0;
  lhn_dma_burst reads[$];
  lhn_request req;
  if (agent_count > (NUM_AGENTS - 1) * MAX_OUTSTANDING)
    agent_count = (NUM_AGENTS - 1) * MAX_OUTSTANDING;
  u_mem.read_latency = 3000;
  for (int i = 0; i < dma_count; i++)
    reads.push_back(u_dma.read_line(i % 4, 8'(i), plain_line(910 + i)));
  for (int i = 0; i < agent_count; i++) begin
    agents[1+i%(NUM_AGENTS-1)].capacity   = 16;
    agents[1+i%(NUM_AGENTS-1)].force_prio = 1;
    agents[1+i%(NUM_AGENTS-1)].request(REQ_READ_SHARED, plain_line(1000 + i));
  end
  do begin
    wait_cycles(8);
    read_trackers_busy(busy);
  end while (busy < dma_count + agent_count &&
  ++waited
  < 200);
  check(busy == dma_count + agent_count, $sformatf(
        "STATUS shows %0d trackers with %0d DMA reads and %0d agent reads waiting for memory",
        busy,
        dma_count,
        agent_count
        ));
  $display("reduced trackers: %0d general trackers, %0d DMA reads and %0d agent reads held",
           general, dma_count, agent_count);
  req = issue(0, REQ_READ_SHARED, plain_line(1200), 1);
  if (dma_count + agent_count == general) begin
    wait_retried(req, "Retry with every general tracker held", 400);
    check(req.retry_time - req.port_time >= RETRY_WAIT_CYCLES, $sformatf(
          "Retry %0d cycles after the REQ flit", req.retry_time - req.port_time));
  end else begin
    $display("reduced trackers: %0d agents cannot hold the other %0d trackers, no Retry due",
             NUM_AGENTS, general - dma_count - agent_count);
  end
  while (!u_dma.idle() || agents[0].state(
      plain_line(1200)
  ) == ST_I) begin
    read_trackers_busy(busy);
    if (busy > busy_max) busy_max = busy;
    wait_cycles(20);
    if (waited_too_long(waited, 2000, "reads behind slow memory")) break;
  end
  wait_idle();
  check(busy_max <= general, $sformatf(
        "STATUS showed %0d trackers, %0d general trackers exist", busy_max, general));
  if (dma_count + agent_count != general)
    check(req.retries == 0, "Retry while general trackers were free");
  foreach (reads[i]) expect_dma_data(reads[i], expected_value(reads[i].line), "slow DMA read");
  expect_state(0, plain_line(1200), ST_E, "request after the pool emptied");
  u_mem.read_latency = 120;
endtask

// FILTER VICTIM
// Sixteen lines of one set spread over the agents, then a seventeenth line. The
// back-invalidation must come from one of the last four trackers.
task automatic t_reduced_victim();
  line_t incoming = set_line(0, 16);
  int back_inval_first = NUM_TRACKERS - RSVD_TRACKERS;
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].capacity = 32;
  for (int k = 0; k < 16; k++) do_request(k % NUM_AGENTS, REQ_READ_SHARED, set_line(0, k));
  u_mesh.clear_stats();
  do_request(0, REQ_READ_SHARED, incoming);
  check(agents[0].state(incoming) == ST_E, "the new line of a full set was not filled");
  expect_snoops(SNP_UNIQUE, 1, "read miss in a full set");
  check(int'(u_mesh.last_snp.htrk) >= back_inval_first && int'(u_mesh.last_snp.htrk) < NUM_TRACKERS,
        $sformatf(
        "back-invalidation snoop from tracker %0d, trackers %0d to %0d due",
        u_mesh.last_snp.htrk,
        back_inval_first,
        NUM_TRACKERS - 1
        ));
  for (int k = 0; k < 16; k++)
    if (agents[k%NUM_AGENTS].state(set_line(0, k)) != ST_I)
      agents[k%NUM_AGENTS].evict(set_line(0, k));
  wait_idle();
  do_request(1 % NUM_AGENTS, REQ_READ_UNIQUE, set_line(0, 17));
  agents[1%NUM_AGENTS].do_store(set_line(0, 17));
endtask

// DMA ROWS WITH FOUR AGENTS
task automatic t_reduced_dma();
  line_t miss = plain_line(920);
  line_t modified = plain_line(921);
  line_t shared = plain_line(922);
  line_t partial = plain_line(923);
  int owner = 1 % NUM_AGENTS;
  int sharer0 = 2 % NUM_AGENTS;
  int sharer1 = 3 % NUM_AGENTS;
  line_data_t value;
  line_data_t old_value;
  logic [63:0] mask;
  longint reads0;
  longint writes0;
  lhn_dma_burst b;

  // read of a miss
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(0, 8'h21, miss);
  wait_idle();
  dma_wait(b, "DMA read miss");
  check(snoop_total() == 0, "DMA read miss sent a snoop");
  expect_counts(reads0, writes0, 1, 0, "DMA read miss");
  expect_dma_data(b, expected_value(miss), "DMA read miss");

  // read of an M line
  make_dirty(owner, modified);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.read_line(1, 8'h41, modified);
  wait_idle();
  dma_wait(b, "DMA read of an M line");
  expect_snoops(SNP_DATA, 1, "DMA read of an M line");
  expect_state(owner, modified, ST_M, "M holder after a DMA read");
  expect_counts(reads0, writes0, 0, 0, "DMA read of an M line");
  expect_dma_data(b, expected_value(modified), "DMA read of an M line");

  // full-line write to a Shared line
  do_request(sharer0, REQ_READ_SHARED, shared);
  do_request(sharer1, REQ_READ_SHARED, shared);
  value = dma_random_value();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(2, 8'h61, shared, value);
  wait_idle();
  dma_wait(b, "full-line write to a Shared line");
  expect_snoops(SNP_INVALIDATE, (sharer0 == sharer1) ? 1 : 2, "full-line write to a Shared line");
  expect_state(sharer0, shared, ST_I, "sharer after a full-line write");
  expect_state(sharer1, shared, ST_I, "sharer after a full-line write");
  expect_counts(reads0, writes0, 0, 1, "full-line write to a Shared line");
  check(u_mem.peek(shared) == value, "full-line write: memory is not the DMA line");

  // partial write to an M line
  make_dirty(owner, partial);
  old_value = expected_value(partial);
  value = dma_random_value();
  mask = dma_partial_mask();
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  writes0 = u_mem.aw_count;
  b = u_dma.write_line(3, 8'h81, partial, value, mask);
  wait_idle();
  dma_wait(b, "partial write to an M line");
  expect_snoops(SNP_UNIQUE, 1, "partial write to an M line");
  expect_state(owner, partial, ST_I, "owner after a DMA partial write");
  expect_counts(reads0, writes0, 0, 1, "partial write to an M line");
  check(u_mem.peek(partial) == dma_merge(old_value, value, mask),
        "partial write: memory is not the DMA bytes over the dirty line");
  do_request(0, REQ_READ_SHARED, partial);
  check(agents[0].data(partial) == dma_merge(old_value, value, mask),
        "read after the partial write does not see the merged line");
endtask

function automatic bit is_reduced_test(string name);
  return name inside {"reduced_config", "reduced_trackers", "reduced_victim", "reduced_dma"};
endfunction

task automatic run_reduced_test(string name);
  case (name)
    "reduced_config": t_reduced_config();
    "reduced_trackers": t_reduced_trackers();
    "reduced_victim": t_reduced_victim();
    default: t_reduced_dma();
  endcase
endtask
