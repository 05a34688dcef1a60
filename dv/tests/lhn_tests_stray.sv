// STRAY DATA FLITS AT LIVE TRACKERS
// A DAT-in flit that no tracker waits for from its agent is logged as ERR_UNEXPECTED
// and has no other effect, also when it names a tracker that is live and waits for
// a flit of another agent, or of its own agent on another channel.
localparam int STRAY_TXN = 77;
localparam int STRAY_OPERAND_DELAY = 300;  // GoWrite to the Atomic's requester held in the mesh
localparam int STRAY_ANSWER_HOLD = 300;  // snoop answer held by the owner
localparam int STRAY_SETTLE = 60;  // cycles for a stray flit to reach the home and be judged

// Raw DAT-in flits of one message, idx from first to last, with random data. A
// WriteData flit that the mesh counts as the end of a request (idx 1, dirty or cancel
// set) takes a slot of its own, so the agent's count stays balanced.
task automatic send_stray_data(int agent, lhn_dat_op_e op, int txn, int htrk, int first, int last,
                               lhn_state_e state = ST_I, bit dirty = 0);
  for (int idx = first; idx <= last; idx++) begin
    dat_msg_t msg;
    msg.flit = '0;
    msg.flit.opcode = op;
    msg.flit.agent = AGENT_W'(agent);
    msg.flit.txn = TXN_W'(txn);
    msg.flit.htrk = TRK_W'(htrk);
    msg.flit.state = state;
    msg.flit.dirty = dirty;
    msg.flit.idx = idx[0];
    msg.flit.data = agents[agent].random_flit();
    msg.to_agent = 0;
    if (op == DAT_WRITE_DATA && idx == 1 && dirty) agents[agent].slots_draining++;
    agents[agent].dat_out.push_back(msg);
  end
endtask

task automatic wait_go_write(int agent, longint after, string what);
  int waited = 0;
  while (go_write_at[agent] <= after) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, what)) return;
  end
endtask

// The log holds no event before a stray flit is sent
task automatic expect_log_empty(string what);
  expect_reg(REG_ERR_STATUS, 32'h1, 32'h0, what);
  expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'h0, what);
endtask

// DIRECTED: WRITEDATA OF ANOTHER AGENT AT AN ATOMIC
// The Atomic's GoWrite reaches its requester late, so the tracker waits for the
// operand while a WriteData flit of another agent names it. The Atomic must still
// compute on its own operand and return the old value to its requester only.
task automatic t_stray_writedata_atomic();
  int requester = 5;
  int stray = 3;
  line_t line = plain_line(1500);
  int offset = 8 * $urandom_range(7);
  logic [127:0] operand = random128();
  logic [127:0] previous = line_bytes(expected_value(line), offset, 8);
  longint done = agents[requester].atomics_done;
  longint flits = agents[stray].data_flits;
  longint writes0;
  longint sent;
  int htrk;
  int waited = 0;
  apb_write(REG_IRQ_EN, 32'h1);
  expect_log_empty("before the Atomic");

  // ATOMIC ADD WAITING FOR ITS OPERAND
  u_mesh.rsp_delay_extra[requester] = STRAY_OPERAND_DELAY;
  writes0 = u_mem.aw_count;
  sent = cycle;
  agents[requester].atomic(line, AOP_ADD, 3, offset, atomic_flit(3, operand));
  wait_go_write(requester, sent, "GoWrite of the Atomic");
  htrk = int'(go_write_htrk[requester]);

  // ONE WRITEDATA FLIT OF ANOTHER AGENT IN THE TARGET'S HALF
  u_mon.allow_input_errors(1);
  send_stray_data(stray, DAT_WRITE_DATA, STRAY_TXN, htrk, offset / 32, offset / 32);
  wait_cycles(STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  check(agents[requester].atomics_done == done, "the Atomic completed before its operand was sent");
  check(agents[stray].data_flits == flits, $sformatf(
        "agent %0d got %0d CompData flits after its stray WriteData to tracker %0d",
        stray,
        agents[stray].data_flits - flits,
        htrk
        ));
  check(u_mem.aw_count == writes0, "the Atomic wrote memory before its operand was sent");
  expect_logged(ERR_UNEXPECTED, stray, htrk, '0, 1, "WriteData of another agent at an Atomic");

  // THE OPERAND ARRIVES
  u_mesh.rsp_delay_extra[requester] = 0;
  while (agents[requester].atomics_done == done) begin
    @(posedge clk);
    if (waited_too_long(waited, 2 * STRAY_OPERAND_DELAY + 2000, "old value of the Atomic")) break;
  end
  wait_idle();
  if (agents[requester].last_atomic_poison == 0)
    check(agents[requester].last_atomic_old[127:0] == previous, $sformatf(
          "Atomic after a stray WriteData: old value %h, the line held %h",
          agents[requester].last_atomic_old[127:0],
          previous
          ));
  check(agents[stray].data_flits == flits, "the stray WriteData's agent got CompData");
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "Atomic after a stray WriteData: %0d memory writes, one due", u_mem.aw_count - writes0));
  expect_memory(line, "Atomic after a stray WriteData");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: SNPRESPDATA OF ANOTHER AGENT AT A DMA MERGE
// An 8-byte DMA write snoops the Modified owner, which holds its answer while a
// SnpRespData of another agent names the DMA's tracker. The merged line must be the
// DMA bytes over the owner's data.
task automatic t_stray_snpdata_dma_merge();
  int owner = 7;
  int stray = 3;
  line_t line = plain_line(1501);
  int offset = 8 * $urandom_range(7);
  line_data_t value = dma_random_value();
  logic [63:0] mask = 64'hFF << offset;
  line_data_t old_value;
  longint writes0;
  lhn_dma_burst b;
  longint snooped_at;
  int htrk;
  int waited = 0;
  apb_write(REG_IRQ_EN, 32'h1);
  make_dirty(owner, line);
  old_value = expected_value(line);
  expect_log_empty("before the DMA write");

  // ONE BEAT OF EIGHT BYTES, AWID 2
  agents[owner].hold_snoops = 1;
  u_mesh.clear_stats();
  writes0 = u_mem.aw_count;
  b = new();
  b.master = 0;
  b.write = 1;
  b.id = 8'h2;
  b.line = line;
  b.legal = 1;
  b.illegal = ILLEGAL_NONE;
  b.size = 3'd3;
  b.len = 8'd0;
  b.burst = BURST_INCR;
  b.addr = {line, 6'(offset)};
  b.set_line_write(value, mask);
  u_dma.queue(b);
  while (u_mesh.snoop_to[owner] == 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, "SnpUnique of the DMA write")) break;
  end
  snooped_at = cycle;
  htrk = int'(u_mesh.last_snp.htrk);
  check(u_mesh.last_snp.opcode == SNP_UNIQUE && u_mesh.last_snp.line == line,
        "the DMA partial write did not snoop the owner with SnpUnique");

  // DIRTY SNPRESPDATA OF AN AGENT THAT WAS NOT SNOOPED
  u_mon.allow_input_errors(1);
  send_stray_data(stray, DAT_SNP_RESP_DATA, 0, htrk, 0, 1, ST_I, 1);
  wait_cycles(STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  check(b.done_cycle < 0, "the DMA write finished before the owner answered");
  check(u_mem.aw_count == writes0, "the DMA write reached memory before the owner answered");
  expect_logged(ERR_UNEXPECTED, stray, htrk, '0, -1, "SnpRespData of another agent at a DMA merge");

  // THE OWNER ANSWERS
  while (cycle < snooped_at + STRAY_ANSWER_HOLD) @(posedge clk);
  agents[owner].hold_snoops = 0;
  dma_wait(b, "DMA write after the owner answered");
  wait_idle();
  check(b.bresp == 2'b00, $sformatf("DMA write after a stray SnpRespData: BRESP %0d", b.bresp));
  expect_state(owner, line, ST_I, "owner after the DMA partial write");
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "DMA merge after a stray SnpRespData: %0d memory writes, one due", u_mem.aw_count - writes0
        ));
  check(u_mem.peek(line) == dma_merge(old_value, value, mask),
        "DMA merge after a stray SnpRespData: memory is not the DMA bytes over the owner's data");
  expect_memory(line, "DMA merge after a stray SnpRespData");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: WRITEDATA FROM A TRACKER'S OWN REQUESTER THAT WAITS FOR NONE
// A ReadShared whose CompAck the requester holds, and a WriteBack whose memory write
// waits after its WriteData was taken, each get a WriteData of their own agent.
task automatic t_stray_writedata_own();
  int agent = 5;
  line_t read_line = plain_line(1502);
  line_t written = plain_line(1503);
  lhn_request req;
  longint writes0;
  longint sent;
  int htrk;
  int waited = 0;
  apb_write(REG_IRQ_EN, 32'h1);
  make_dirty(agent, written);
  expect_log_empty("before the ReadShared");

  // READSHARED WITH ITS COMPACK HELD
  agents[agent].hold_acks = 1;
  writes0 = u_mem.aw_count;
  req = agents[agent].make_request(REQ_READ_SHARED, read_line);
  while (agents[agent].held_acks.size() == 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, "CompData of the ReadShared")) break;
  end
  htrk = int'(agents[agent].held_acks[0].htrk);
  wait_cycles(10);
  u_mon.allow_input_errors(1);
  send_stray_data(agent, DAT_WRITE_DATA, int'(req.txn), htrk, 0, 1, ST_I, 1);
  wait_cycles(STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  expect_logged(ERR_UNEXPECTED, agent, htrk, '0, -1, "WriteData of the requester at a ReadShared");
  wait_cycles(200 - STRAY_SETTLE);
  agents[agent].hold_acks = 0;
  agents[agent].release_acks(1);
  wait_idle();
  expect_state(agent, read_line, ST_E, "ReadShared after its requester's stray WriteData");
  check(u_mem.aw_count == writes0, $sformatf(
        "ReadShared after its requester's stray WriteData: %0d memory writes, none due",
        u_mem.aw_count - writes0
        ));
  expect_memory(read_line, "ReadShared after its requester's stray WriteData");

  // SECOND WRITEDATA OF A WRITEBACK WHOSE MEMORY WRITE WAITS
  @(negedge clk);
  u_mem.stall_aw = 1;
  u_mem.stall_w = 1;
  writes0 = u_mem.aw_count;
  sent = cycle;
  agents[agent].evict(written);
  wait_go_write(agent, sent, "GoWrite of the WriteBack");
  htrk   = int'(go_write_htrk[agent]);
  waited = 0;
  while (agents[agent].outstanding() != 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, "WriteData of the WriteBack")) break;
  end
  wait_cycles(10);
  u_mon.allow_input_errors(1);
  send_stray_data(agent, DAT_WRITE_DATA, 0, htrk, 0, 1, ST_I, 1);
  wait_cycles(STRAY_SETTLE);
  u_mon.allow_input_errors(0);
  check(u_mem.aw_count == writes0, "a memory write was taken while AW and W were held");
  expect_logged(ERR_UNEXPECTED, agent, htrk, '0, -1, "second WriteData of a WriteBack");
  @(negedge clk);
  u_mem.stall_aw = 0;
  u_mem.stall_w  = 0;
  wait_idle();
  check(u_mem.aw_count - writes0 == 1, $sformatf(
        "WriteBack after a second WriteData: %0d memory writes, one due", u_mem.aw_count - writes0
        ));
  expect_memory(written, "WriteBack after a second WriteData");
  apb_write(REG_IRQ_EN, 32'h0);
endtask
