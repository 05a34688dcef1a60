// ERROR LOG CHECKS
// One event of a code: the log, the counters and the interrupt, then cleared.
// A count of -1 accepts one or more events of the code and no other code, and an
// agent of -1 is not compared.
task automatic expect_logged(int code, int agent, int trk, line_t line, int count, string what,
                             bit check_place = 1);
  logic [31:0] info;
  logic [31:0] value;
  int total;
  apb_read(REG_ERR_STATUS, value);
  check(value[1:0] == ((count == 1) ? 2'b01 : value[1:0]) && value[0], $sformatf(
        "%s: ERR_STATUS %h", what, value));
  apb_read(REG_ERR_INFO0, info);
  check(info[3:0] == 4'(code) && (agent < 0 || int'(info[8:4]) == agent), $sformatf(
        "%s: ERR_INFO0 code %0d agent %0d, code %0d agent %0d due",
        what,
        info[3:0],
        info[8:4],
        code,
        agent
        ));
  if (check_place) begin
    check(int'(info[15:9]) == trk, $sformatf(
          "%s: ERR_INFO0 tracker %0d, %0d due", what, info[15:9], trk));
    apb_read(REG_ERR_LINE_LO, value);
    check(value == line[31:0], $sformatf("%s: ERR_LINE_LO %h, %h due", what, value, line[31:0]));
    apb_read(REG_ERR_LINE_HI, value);
    check(value == 32'(line[LINE_W-1:32]), $sformatf(
          "%s: ERR_LINE_HI %h, %h due", what, value, line[LINE_W-1:32]));
  end else begin
    logic [31:0] line_lo;
    apb_read(REG_ERR_LINE_LO, line_lo);
    $display("%s: logged tracker %0d, line bits 31:0 %h", what, info[15:9], line_lo);
  end
  apb_read(REG_ERR_COUNT, value);
  total = int'(value);
  apb_read(reg_err_count(code), value);
  if (count >= 0)
    check(total == count && int'(value) == count, $sformatf(
          "%s: ERR_COUNT %0d and ERR_CNT of code %0d %0d, %0d due", what, total, code, value, count
          ));
  else
    check(total >= 1 && int'(value) == total, $sformatf(
          "%s: ERR_COUNT %0d and ERR_CNT of code %0d %0d", what, total, code, value));
  expect_reg(REG_IRQ_STATUS, 32'h1, 32'h1, what);
  check(irq, $sformatf("%s: irq low with IRQ_EN.err set", what));
  clear_error_log();
  wait_cycles(2);
  check(!irq, $sformatf("%s: irq still high after the log was cleared", what));
  expect_reg(REG_ERR_STATUS, 32'h3, 32'h0, what);
  expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'h0, what);
endtask

task automatic send_response(int agent, lhn_rspi_op_e op, int htrk);
  lhn_rspi_flit_t flit = '0;
  flit.opcode = op;
  flit.src = AGENT_W'(agent);
  flit.htrk = TRK_W'(htrk);
  if (op == RSPI_COMP_ACK) agents[agent].slots_draining++;
  agents[agent].rsp_out.push_back(flit);
endtask

task automatic send_data(int agent, lhn_dat_op_e op, int htrk, int flits = 1);
  dat_msg_t msg;
  for (int idx = 0; idx < flits; idx++) begin
    msg.flit = '0;
    msg.flit.opcode = op;
    msg.flit.agent = AGENT_W'(agent);
    msg.flit.htrk = TRK_W'(htrk);
    msg.flit.idx = idx[0];
    msg.flit.data = {8{32'h5A5A_0F0F}};
    msg.to_agent = 0;
    agents[agent].dat_out.push_back(msg);
  end
endtask

function automatic lhn_req_flit_t raw_request(int agent, logic [2:0] opcode, int txn, line_t line);
  lhn_req_flit_t flit = '0;
  flit.opcode = lhn_req_op_e'(opcode);
  flit.src = AGENT_W'(agent);
  flit.txn = TXN_W'(txn);
  flit.prio = 1'b1;
  flit.addr = {line, 6'd0};
  return flit;
endfunction

task automatic wait_snoops(int count, string what);
  int waited = 0;
  while (snoop_total() < count) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, what)) return;
  end
endtask

// DIRECTED: EVERY ERROR CODE
// One test per group of codes, so that a failing group leaves the others running.
// BUF_CE, BUF_UE, AXI_WR with SLVERR and AGENT_OFF have directed tests of their own
// (buffer_*, axi_error, dma_write_error, removal_modified) and are not repeated.

// NO_CREDIT for a fresh REQ flit while both credits wait at the ingress head, and
// BAD_OPCODE for request opcodes 6 and 7, which return their credit and get no answer
task automatic t_error_request_codes();
  lhn_request req;
  lhn_request second;
  longint dat0;
  apb_write(REG_IRQ_EN, 32'h1);
  hold_trackers(GENERAL_TRACKERS);
  req = issue(1, REQ_READ_SHARED, plain_line(1300), 1);
  second = issue(1, REQ_READ_SHARED, plain_line(1301), 1);
  while (second.port_time < 0) @(posedge clk);
  wait_cycles(10);
  check(agents[1].credits == 0 && req.retries == 0,
        "the agent holds a credit or was retried before the extra flit");
  u_mon.allow_input_errors(1);
  agents[1].inject(raw_request(1, REQ_READ_SHARED, 240, plain_line(1302)));
  wait_cycles(20);
  u_mon.allow_input_errors(0);
  expect_logged(ERR_NO_CREDIT, 1, 0, plain_line(1302), 1, "REQ flit without a credit");
  free_all_trackers();
  wait_idle();
  expect_state(1, plain_line(1300), ST_E, "request ahead of the flit without a credit");
  expect_state(1, plain_line(1301), ST_E, "request ahead of the flit without a credit");
  check(agents[1].state(plain_line(1302)) == ST_I, "the flit without a credit was served");

  for (int op = 6; op <= 7; op++) begin
    u_mesh.clear_stats();
    dat0 = u_mesh.dat_out_flits;
    agents[2].credits--;
    u_mon.allow_input_errors(1);
    agents[2].inject(raw_request(2, 3'(op), 241 + op, plain_line(1303 + op)));
    wait_cycles(60);
    u_mon.allow_input_errors(0);
    check(agents[2].credits == REQ_CREDITS, $sformatf(
          "REQ opcode %0d: the agent holds %0d credits", op, agents[2].credits));
    check(snoop_total() == 0 && u_mesh.retry_flits == 0 && u_mesh.dat_out_flits == dat0, $sformatf(
          "REQ opcode %0d got an answer", op));
    expect_logged(ERR_BAD_OPCODE, 2, 0, plain_line(1303 + op), 1, $sformatf("REQ opcode %0d", op));
  end
  do_request(2, REQ_READ_SHARED, plain_line(1309));
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// BAD_OPCODE for RSP in opcode 3, DAT in opcode 3 and CompData on DAT in. The
// specification names no tracker or line for these, so only code and agent are compared.
task automatic t_error_malformed_inputs();
  apb_write(REG_IRQ_EN, 32'h1);
  u_mon.allow_input_errors(1);
  send_response(4, lhn_rspi_op_e'(2'd3), 5);
  wait_cycles(40);
  expect_logged(ERR_BAD_OPCODE, 4, 5, '0, 1, "RSP in opcode 3", 0);
  send_data(4, lhn_dat_op_e'(2'd3), 6);
  wait_cycles(40);
  expect_logged(ERR_BAD_OPCODE, 4, 6, '0, 1, "DAT in opcode 3", 0);
  send_data(4, DAT_COMP_DATA, 7);
  wait_cycles(40);
  expect_logged(ERR_BAD_OPCODE, 4, 7, '0, 1, "CompData on DAT in", 0);
  u_mon.allow_input_errors(0);
  do_request(4, REQ_READ_SHARED, plain_line(1308));
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// UNEXPECTED for messages to idle trackers, with the agent and tracker and a zero
// line, and for an answer from an agent that was not snooped, which must not count
// as the owner's answer. A data message is sent whole (two flits), and one or two
// events are accepted.
task automatic t_error_unexpected();
  line_t line = plain_line(1310);
  int htrk;
  apb_write(REG_IRQ_EN, 32'h1);
  u_mon.allow_input_errors(1);
  send_response(5, RSPI_SNP_RESP, 9);
  wait_cycles(40);
  expect_logged(ERR_UNEXPECTED, 5, 9, '0, 1, "SnpResp to an idle tracker");
  send_response(5, RSPI_COMP_ACK, 10);
  wait_cycles(40);
  expect_logged(ERR_UNEXPECTED, 5, 10, '0, 1, "CompAck to an idle tracker");
  send_data(6, DAT_WRITE_DATA, 11, 2);
  wait_cycles(40);
  expect_logged(ERR_UNEXPECTED, 6, 11, '0, -1, "WriteData to an idle tracker");
  send_data(6, DAT_SNP_RESP_DATA, 12, 2);
  wait_cycles(40);
  expect_logged(ERR_UNEXPECTED, 6, 12, '0, -1, "SnpRespData to an idle tracker");
  u_mon.allow_input_errors(0);

  make_dirty(1, line);
  u_mesh.clear_stats();
  agents[1].hold_snoops = 1;
  agents[2].request(REQ_READ_SHARED, line);
  wait_snoops(1, "snoop to the owner");
  htrk = int'(u_mesh.last_snp.htrk);
  u_mon.allow_input_errors(1);
  send_response(3, RSPI_SNP_RESP, htrk);
  wait_cycles(60);
  u_mon.allow_input_errors(0);
  check(agents[2].state(line) == ST_I, "the requester was served on an answer from another agent");
  expect_logged(ERR_UNEXPECTED, 3, htrk, '0, 1, "SnpResp from an agent that was not snooped");
  agents[1].hold_snoops = 0;
  wait_idle();
  expect_state(2, line, ST_S, "ReadShared after the stray answer");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// UNEXPECTED for a CompAck from another agent while the requester holds its own. The
// line stays active until the requester's CompAck, so a later ReadUnique waits.
task automatic t_error_stray_comp_ack();
  line_t line = plain_line(1311);
  int htrk;
  apb_write(REG_IRQ_EN, 32'h1);
  agents[4].hold_acks = 1;
  agents[4].request(REQ_READ_SHARED, line);
  while (agents[4].held_acks.size() == 0) @(posedge clk);
  htrk = int'(agents[4].held_acks[0].htrk);
  u_mon.allow_input_errors(1);
  send_response(5, RSPI_COMP_ACK, htrk);
  wait_cycles(40);
  u_mon.allow_input_errors(0);
  expect_logged(ERR_UNEXPECTED, 5, htrk, '0, 1, "CompAck from another agent");
  agents[6].request(REQ_READ_UNIQUE, line);
  wait_cycles(300);
  check(agents[6].state(line) == ST_I, "a later request finished before the line's CompAck");
  agents[4].hold_acks = 0;
  agents[4].release_acks(1);
  wait_idle();
  expect_state(6, line, ST_E, "ReadUnique after the CompAck");
  expect_state(4, line, ST_I, "reader after the ReadUnique");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// AXI_RD and AXI_WR for DECERR. The memory port keeps no line and names the AXI ID.
task automatic t_error_axi_decerr();
  line_t line = plain_line(1312);
  apb_write(REG_IRQ_EN, 32'h1);
  u_mem.decerr = 1;
  u_mem.read_error[line] = 1;
  expect_poison = 1;
  do_request(1, REQ_READ_SHARED, line);
  expect_poison = 0;
  check(agents[1].last_poison == 8'h0F, $sformatf(
        "DECERR on the first beat poisoned words %b of the fill, words 0 to 3 due",
        agents[1].last_poison
        ));
  expect_logged(ERR_AXI_RD, -1, int'(u_mem.read_error_id), '0, 1, "memory read DECERR");
  agents[1].evict(line);
  wait_idle();
  u_mem.read_error.delete();
  line = plain_line(1313);
  u_mem.write_error[line] = 1;
  make_dirty(2, line);
  agents[2].evict(line);
  wait_idle();
  expect_memory(line, "WriteBack answered with DECERR");
  expect_logged(ERR_AXI_WR, -1, int'(u_mem.write_error_id), '0, 1, "memory write DECERR");
  u_mem.write_error.delete();
  u_mem.decerr = 0;
  do_request(2, REQ_READ_SHARED, line);
  check(agents[2].data(line) == expected_value(line), "read after the write DECERR");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// FLT_CE, FLT_UE_STATE and FLT_UE_TAG met by a request: the requester, the tracker
// of its pass and the line are logged.
task automatic t_error_filter_codes();
  line_t line = plain_line(1320);
  lhn_request req;
  int way;
  apb_write(REG_IRQ_EN, 32'h1);

  // one flipped check bit of a Shared entry
  do_request(1, REQ_READ_SHARED, line);
  do_request(2, REQ_READ_SHARED, line);
  way = way_of(line);
  check(way >= 0, "no filter entry for the Shared line");
  flip_state(set_of(line), way, FWORD_W);
  req = issue(3, REQ_READ_SHARED, line, 1);
  wait_idle();
  expect_logged(ERR_FLT_CE, 3, int'(req.htrk), line, 1, "corrected state word");
  expect_state(3, line, ST_S, "ReadShared over a corrected entry");

  // an uncorrectable state word, rewritten by the transaction
  line = plain_line(1321);
  make_dirty(1, line);
  break_state(line);
  req = issue(3, REQ_READ_SHARED, line, 1);
  wait_idle();
  expect_logged(ERR_FLT_UE_STATE, 3, int'(req.htrk), line, -1, "uncorrectable state word");
  expect_state(3, line, ST_E, "ReadShared under unknown presence");
  expect_state(1, line, ST_I, "owner under unknown presence");

  // an uncorrectable tag word: the line looked up is logged, and the way stays quarantined
  line = plain_line(1322);
  do_request(5, REQ_READ_SHARED, line);
  quarantine_line(line);
  req = issue(4, REQ_READ_SHARED, line, 1);
  wait_idle();
  expect_logged(ERR_FLT_UE_TAG, 4, int'(req.htrk), line, -1, "uncorrectable tag word");
  expect_state(4, line, ST_E, "ReadShared in a quarantined set");
  expect_state(5, line, ST_I, "holder of a lost line");
  apb_write(REG_IRQ_EN, 32'h0);
  end_errors_expected = 1;
endtask

// DIRECTED: MEMORY ERROR RESPONSES ON DMA TRAFFIC
// An error on the first R beat poisons the words of that beat, so the DMA read gets
// SLVERR on its first beat only. The DMA master keeps the data of OKAY beats only.
task automatic t_dma_axi_errors();
  line_t line;
  lhn_dma_burst b;
  apb_write(REG_IRQ_EN, 32'h1);
  for (int kind = 0; kind < 2; kind++) begin
    line = plain_line(1330 + kind);
    u_mem.decerr = kind[0];
    u_mem.read_error[line] = 1;
    u_dma.poisoned_lines[line] = 8'h0F;
    b = u_dma.read_line(0, 8'h40, line);
    wait_idle();
    dma_wait(b, "DMA read with a memory read error");
    check(b.read_mask == {32'hFFFF_FFFF, 32'h0} && b.read_data[511:256] == expected_value(line
          ) [511:256],
          "DMA read with a memory read error: the OKAY beat does not hold bytes 32 to 63");
    check(b.error_beats == 1, $sformatf(
          "DMA read with %s on memory: %0d SLVERR beats, 1 due",
          kind ? "DECERR" : "SLVERR",
          b.error_beats
          ));
    expect_logged(ERR_AXI_RD, -1, int'(u_mem.read_error_id), '0, 1, $sformatf(
                  "DMA read, memory %s", kind ? "DECERR" : "SLVERR"));
    u_mem.read_error.delete();
    u_dma.poisoned_lines.delete();
    b = u_dma.read_line(1, 8'h41, line);
    wait_idle();
    dma_wait(b, "DMA read after the error");
    check(b.error_beats == 0, "memory read error left the line poisoned");
  end

  // DECERR on the memory write of a DMA write
  line = plain_line(1332);
  u_mem.decerr = 1;
  u_mem.write_error[line] = 1;
  u_dma.write_error_lines[line] = 1;
  b = u_dma.write_line(2, 8'h42, line, dma_random_value());
  wait_idle();
  dma_wait(b, "DMA write with a memory write DECERR");
  check(b.bresp == 2'b10, $sformatf("DMA write: BRESP %0d after a memory DECERR", b.bresp));
  expect_logged(ERR_AXI_WR, -1, int'(u_mem.write_error_id), '0, 1, "DMA write, memory DECERR");
  u_mem.write_error.delete();
  u_dma.write_error_lines.delete();
  u_mem.decerr = 0;
  b = u_dma.write_line(2, 8'h42, line, dma_random_value());
  wait_idle();
  dma_wait(b, "DMA write after the error");
  check(b.bresp == 2'b00, "DMA write after the error not OKAY");
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: COMPERR DURING REMOVAL FOR READSHARED
// Both classes, with the fields of CompErr and the request credits returned. The
// walk may already snoop the agent's one line while the requests are refused.
task automatic t_comp_err_removal();
  int victim = 5;
  line_t held = plain_line(1340);
  longint reads0;
  do_request(victim, REQ_READ_SHARED, held);
  remove_agents(32'h1 << victim);
  wait_cycles(4);
  u_mesh.clear_stats();
  reads0 = u_mem.ar_count;
  for (int p = 1; p >= 0; p--) begin
    int waited = 0;
    longint errors0 = agents[victim].removal_errors;
    agents[victim].force_prio = p;
    agents[victim].request(REQ_READ_SHARED, plain_line(1341 + p));
    while (agents[victim].removal_errors == errors0) begin
      @(posedge clk);
      if (waited_too_long(waited, 2000, "CompErr for a ReadShared in removal")) break;
    end
    check(
        agents[victim].last_comp_err.htrk == 0 && agents[victim].last_comp_err.state == ST_I &&
            agents[victim].last_comp_err.prio == 0,
        $sformatf(
        "CompErr of class %0d: htrk %0d state %0d prio %0d",
        p,
        agents[victim].last_comp_err.htrk,
        agents[victim].last_comp_err.state,
        agents[victim].last_comp_err.prio
        ));
  end
  agents[victim].force_prio = -1;
  wait_cycles(20);
  check(agents[victim].credits == REQ_CREDITS, $sformatf(
        "agent in removal holds %0d request credits after two CompErr", agents[victim].credits));
  check(u_mesh.snoop_to[victim] <= 1 && u_mem.ar_count == reads0,
        "a refused ReadShared sent a snoop or read memory");
  agents[victim].evict(held);
  wait_agent_idle(victim);
  wait_agent_out(victim);
  expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'd0, "CompErr during removal");
  enable_agents(32'h1 << victim);
  wait_returned_credits(victim);
  do_request(victim, REQ_READ_SHARED, plain_line(1341));
  expect_state(victim, plain_line(1341), ST_E, "ReadShared after the agent was enabled again");
endtask

// DIRECTED: RESET IN MID-TRAFFIC AT EVERY PORT
// Agents, DMA masters and memory are busy when reset is asserted. While it is, the
// mesh drives random flits and link-credit pulses, which must be ignored, and every
// valid and ready output must be low. In cycle 0 a REQ flit and a SnpResp arrive:
// ingress logs ERR_NO_CREDIT ahead of the other unit's ERR_UNEXPECTED. A DAT in flit
// during the sweep is ERR_UNEXPECTED too.
task automatic t_reset_ports();
  line_t pool[$];
  line_t first = plain_line(1350);
  line_t stray = plain_line(1351);
  logic [31:0] value;
  bit error;
  int count;
  longint release_cycle;
  lhn_dma_burst w;
  lhn_dma_burst r;
  lhn_request req;
  for (int k = 0; k < 24; k++) pool.push_back(plain_line(1360 + k));
  randomize_agents(pool);
  u_dma.pool = pool;
  u_dma.masters = 4;
  u_dma.activity = 30;
  u_dma.random_on = 1;
  u_mem.read_latency = 60;
  reset_watch_on = 1;
  wait_cycles($urandom_range(3000, 1500));
  $display("reset_ports: reset at cycle %0d, %0d DMA bursts open, memory idle %0d", cycle,
           u_dma.open_count(), u_mem.idle());
  check(!u_mem.idle() && u_dma.open_count() != 0, "no traffic at the reset");
  u_dma.random_on = 0;
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].random_on = 0;

  // reset, with noise and credit pulses on the inputs
  u_mesh.init_credits = 2;
  @(negedge clk);
  rst_n = 1'b0;
  u_mesh.noise_in_reset = 1;
  u_mesh.lcrd_in_reset = 1;
  u_mon.allow_input_errors(1);
  repeat (12) @(negedge clk);
  u_mesh.noise_in_reset = 0;
  u_mesh.lcrd_in_reset = 0;
  u_mesh.reset_flits_on = 1;
  u_mesh.reset_req = raw_request(1, REQ_READ_UNIQUE, 3, stray);
  u_mesh.reset_rsp = '0;
  u_mesh.reset_rsp.opcode = RSPI_SNP_RESP;
  u_mesh.reset_rsp.src = AGENT_W'(2);
  u_mesh.reset_rsp.htrk = TRK_W'(7);
  @(negedge clk);
  for (int a = 0; a < NUM_AGENTS; a++) agents[a].reset();
  latest.delete();
  errors_before_reset += lhn_ref::errors();
  lhn_ref::reset();
  lhn_ref::configure(NUM_AGENTS, cfg_moesi, cfg_dct, FILTER_SETS);
  u_mesh.in_delay_min = 0;
  u_mesh.in_delay_max = 0;
  rst_n = 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  @(negedge clk);
  u_mesh.reset_flits_on = 0;

  // the first accesses: APB, a request at its first credit, DMA bursts, and DAT in
  req = issue(0, REQ_READ_UNIQUE, first, 1);
  u_dma.valid_pct = 100;
  w = u_dma.write_line(0, 8'h50, pool[0], dma_random_value(), dma_partial_mask());
  r = u_dma.read_line(1, 8'h51, pool[1]);
  send_data(3, DAT_WRITE_DATA, 9, 2);
  apb_access(0, REG_STATUS, '0, value, error);
  check(!error && value[0] == 1'b0, $sformatf(
        "STATUS %h (PSLVERR %0d) during the filter sweep", value, error));
  wait_cycles(40);
  u_mon.allow_input_errors(0);
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  wait_idle();
  dma_wait(w, "write offered from cycle 0");
  dma_wait(r, "read offered from cycle 0");
  check(req.port_time == u_mesh.first_crd_after_reset + 1, $sformatf(
        "the first request after reset reached the port in cycle %0d, the first credit in %0d",
        req.port_time,
        u_mesh.first_crd_after_reset
        ));
  expect_state(0, first, ST_E, "request at the first credit after reset");
  check(agents[1].state(stray) == ST_I, "the REQ flit of cycle 0 was served");
  check(reset_output_faults == 0, $sformatf(
        "%0d cycles with an output high after a reset edge", reset_output_faults));
  check(apb_wait_faults == 0, $sformatf("%0d APB wait states after reset", apb_wait_faults));
  $display("reset_ports: first credit %0d cycles after reset, AW %0d and AR %0d",
           u_mesh.first_crd_after_reset - release_cycle, w.addr_cycle - release_cycle,
           r.addr_cycle - release_cycle);

  // the log of cycle 0 and of the sweep
  expect_reg(REG_ERR_STATUS, 32'h3, 32'h3, "after reset");
  expect_reg(REG_ERR_INFO0, 32'hFFFF, {16'd0, 7'd0, 5'd1, 4'(ERR_NO_CREDIT)}, "after reset");
  expect_reg(REG_ERR_LINE_LO, 32'hFFFF_FFFF, stray[31:0], "after reset");
  read_count(ERR_NO_CREDIT, count);
  check(count == 1, $sformatf("ERR_CNT_NO_CREDIT %0d after reset, 1 due", count));
  read_count(ERR_UNEXPECTED, count);
  check(count == 2 || count == 3, $sformatf(
        "ERR_CNT_UNEXPECTED %0d after reset, one for the SnpResp and one or two for the WriteData",
        count
        ));
  expect_reg(REG_ERR_COUNT, 32'hFFFF_FFFF, 32'(count + 1), "after reset");
  clear_error_log();

  // traffic again, with two link credits a channel
  randomize_agents(pool);
  u_dma.random_on = 1;
  wait_cycles(3000);
  u_mesh.init_credits = 16;
endtask

// DIRECTED: MODE CHANGES UNDER TRAFFIC
// Agents 16 to 31 run random traffic while the modes change. A transaction decided
// before a MODE write keeps its snoops and finishes from the answers, and a request
// sent after the write's access cycle is decided in the new modes. The slice is never
// idle, so the steps wait for their own lines.
task automatic wait_line_filled(int agent, line_t line, string what);
  int waited = 0;
  while (agents[agent].state(
      line
  ) == ST_I) begin
    @(posedge clk);
    if (waited_too_long(waited, 5000, what)) return;
  end
  wait_cycles(100);
endtask

task automatic wait_memory(line_t line, string what);
  int waited = 0;
  while (u_mem.peek(
      line
  ) != expected_value(
      line
  )) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, what)) return;
  end
endtask

task automatic wait_snooped(int agent, string what);
  int waited = 0;
  while (u_mesh.snoop_to[agent] == 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, what)) return;
  end
endtask

task automatic t_mode_change_directed();
  line_t  line = plain_line(1400);
  line_t  fwd_line = plain_line(1401);
  line_t  after = plain_line(1402);
  longint writes0;
  longint done0;
  longint dat0;
  set_mode(1, 0, cfg_policy);
  make_dirty(1, line);
  make_dirty(4, fwd_line);
  make_dirty(6, after);
  background_on(32'h0, 2400, 48);
  done0 = completions;
  wait_cycles(500);

  // MOESI to MESI while a KeepDirty SnpShared waits for its answer
  agents[1].hold_snoops = 1;
  u_mesh.clear_stats();
  snoop_watch_line = line;
  agents[2].request(REQ_READ_SHARED, line);
  wait_snooped(1, "SnpShared to the owner");
  check(snoop_watch_last.opcode == SNP_SHARED && snoop_watch_last.keep_dirty,
        "MOESI ReadShared of an M line: no SnpShared with KeepDirty");
  set_mode(0, 0, cfg_policy);
  agents[1].hold_snoops = 0;
  wait_line_filled(2, line, "reader decided in MOESI");
  expect_state(1, line, ST_O, "owner answering KeepDirty after the change to MESI");
  expect_state(2, line, ST_S, "reader decided in MOESI");

  // the Owned entry is served by its rows in MESI: KeepDirty clear, dirty data to memory
  u_mesh.clear_stats();
  writes0 = u_mem.aw_count;
  agents[3].request(REQ_READ_SHARED, line);
  wait_line_filled(3, line, "reader of an Owned line in MESI");
  check(
      u_mesh.snoop_to[1] == 1 && snoop_watch_last.opcode == SNP_SHARED &&
          !snoop_watch_last.keep_dirty,
      "MESI ReadShared of an Owned line: no SnpShared without KeepDirty");
  expect_state(1, line, ST_S, "owner in MESI");
  wait_memory(line, "dirty data of the Owned line in memory");
  check(u_mem.aw_count > writes0, "no memory write for the Owned line read in MESI");

  // direct transfer on to off while a SnpSharedFwd waits
  set_mode(0, 1, cfg_policy);
  agents[4].hold_snoops = 1;
  u_mesh.clear_stats();
  snoop_watch_line = fwd_line;
  dat0 = agents[5].data_flits;
  agents[5].request(REQ_READ_SHARED, fwd_line);
  wait_snooped(4, "SnpSharedFwd to the owner");
  check(snoop_watch_last.opcode == SNP_SHARED_FWD,
        "ReadShared with direct transfer: no SnpSharedFwd");
  set_mode(0, 0, cfg_policy);
  agents[4].hold_snoops = 0;
  wait_line_filled(5, fwd_line, "reader of a forwarding owner");
  expect_state(5, fwd_line, ST_S, "reader of a forwarding owner");
  expect_state(4, fwd_line, ST_S, "owner that forwarded in MESI");
  check(agents[5].data_flits - dat0 == 2, $sformatf(
        "the forwarded reader got %0d CompData flits, the owner's two due",
        agents[5].data_flits - dat0
        ));
  wait_memory(fwd_line, "dirty data forwarded in MESI");

  // a request sent right after the write is decided in the new modes
  set_mode(1, 1, cfg_policy);
  u_mesh.clear_stats();
  snoop_watch_line = after;
  agents[7].request(REQ_READ_SHARED, after);
  wait_line_filled(7, after, "reader after the MODE write");
  check(
      u_mesh.snoop_to[6] == 1 && snoop_watch_last.opcode == SNP_SHARED_FWD &&
          snoop_watch_last.keep_dirty,
      "request after the MODE write not decided in MOESI with DCT");
  expect_state(6, after, ST_O, "owner after the change to MOESI");
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  background_off();
  wait_idle();
  check(completions - done0 > 100, $sformatf(
        "%0d requests completed under the mode changes", completions - done0));
  $display("mode changes: %0d requests completed", completions - done0);
endtask

// DIRECTED: BACKPRESSURE ON EVERY MEMORY CHANNEL
// One channel is held while read misses, WriteBacks and a read of a line whose
// write waits run. Reads and writes go to memory on their own paths, so a held
// channel stops only the jobs that need it. The jobs of the held direction go
// first and wait in the memory port and in the slice. The 40 WriteBacks are
// more than the 32 writes that memory may have outstanding, so with B held
// some of them wait in the slice as well. The other direction follows 100
// cycles later and must get past them.
localparam int STALL_CYCLES = 600;
localparam int STALL_WRITEBACKS = 40;
localparam int STALL_READS = 16;
localparam int STALL_MAX_WRITES = 32;
// A WriteBack needs no memory read, so it reaches memory well within the
// 150-cycle life of a read miss with 120 cycles of memory, and W takes one
// beat a cycle, two a line.
localparam int WRITEBACK_BOUND = 150 + 2 * STALL_WRITEBACKS;

function automatic void set_stall(int channel, bit on);
  case (channel)
    0: u_mem.stall_ar = on;
    1: u_mem.stall_r = on;
    2: u_mem.stall_aw = on;
    3: u_mem.stall_w = on;
    default: u_mem.stall_b = on;
  endcase
endfunction

function automatic string channel_name(int channel);
  case (channel)
    0: return "AR";
    1: return "R";
    2: return "AW";
    3: return "W";
    default: return "B";
  endcase
endfunction

task automatic t_backpressure_memory();
  for (int channel = 0; channel < 5; channel++) begin
    line_t dirty[STALL_WRITEBACKS];
    line_t reads[STALL_READS];
    string name = channel_name(channel);
    bit reads_stall = channel <= 1;
    int filled = 0;
    int written = 0;
    int reader = 8 + 4 * channel;  // four agents, each with four reads outstanding at most
    longint writes_sent = 0;
    longint latest_write = 0;

    // DIRTY LINES
    for (int a = 3; a < reader + 4; a++) agents[a].capacity = 32;
    for (int i = 0; i < STALL_WRITEBACKS; i++) begin
      dirty[i] = plain_line(2000 + 100 * channel + i);
      agents[4+i%4].request(REQ_READ_UNIQUE, dirty[i]);
    end
    for (int i = 0; i < STALL_READS; i++) reads[i] = plain_line(2050 + 100 * channel + i);
    wait_idle();
    for (int i = 0; i < STALL_WRITEBACKS; i++) agents[4+i%4].do_store(dirty[i]);

    // HELD DIRECTION FIRST, THE OTHER 100 CYCLES LATER
    @(negedge clk);
    set_stall(channel, 1);
    for (int pass = 0; pass < 2; pass++) begin
      if (reads_stall == (pass == 0)) begin
        for (int i = 0; i < STALL_READS; i++) agents[reader+i%4].request(REQ_READ_SHARED, reads[i]);
      end else begin
        writes_sent = u_mem.now;
        for (int i = 0; i < STALL_WRITEBACKS; i++) agents[4+i%4].evict(dirty[i]);
      end
      wait_cycles(100);
    end
    agents[3].request(REQ_READ_SHARED, dirty[0]);
    wait_cycles(STALL_CYCLES - 100);

    // WHAT WENT ON
    for (int i = 0; i < STALL_READS; i++) if (agents[reader+i%4].state(reads[i]) != ST_I) filled++;
    for (int i = 0; i < STALL_WRITEBACKS; i++) begin
      if (u_mem.written_at.exists(dirty[i])) begin
        written++;
        if (u_mem.written_at[dirty[i]] - writes_sent > latest_write)
          latest_write = u_mem.written_at[dirty[i]] - writes_sent;
      end
    end
    $display("%s held: %0d of %0d reads filled, %0d of %0d WriteBacks in memory%s", name, filled,
             STALL_READS, written, STALL_WRITEBACKS, written == 0 ? "" : $sformatf
             (", the last %0d cycles after the WriteBacks were sent", latest_write));
    check(filled == (reads_stall ? 0 : STALL_READS), $sformatf(
          "%s held: %0d of %0d reads filled", name, filled, STALL_READS));
    case (channel)
      0, 1: begin
        check(written == STALL_WRITEBACKS, $sformatf(
              "%s held: %0d of %0d WriteBacks in memory", name, written, STALL_WRITEBACKS));
        check(latest_write <= WRITEBACK_BOUND, $sformatf(
              "%s held: a WriteBack reached memory %0d cycles after it was sent, bound %0d",
              name,
              latest_write,
              WRITEBACK_BOUND
              ));
      end
      2, 3: check(written == 0, $sformatf("%s held: %0d WriteBacks in memory", name, written));
      default: begin
        check(written == STALL_MAX_WRITES, $sformatf(
              "B held: %0d WriteBacks in memory, %0d writes may be outstanding",
              written,
              STALL_MAX_WRITES
              ));
        check(agents[3].state(dirty[0]) == ST_I, "B held: a read passed a write waiting for B");
      end
    endcase

    // RELEASE
    @(negedge clk);
    set_stall(channel, 0);
    wait_idle();
    for (int i = 0; i < STALL_READS; i++)
    expect_state(reader + i % 4, reads[i], ST_E, $sformatf("read after %s was released", name));
    for (int i = 0; i < STALL_WRITEBACKS; i++)
    expect_memory(dirty[i], $sformatf("WriteBack after %s was released", name));
    check(agents[3].data(dirty[0]) == expected_value(dirty[0]), $sformatf(
          "read of a written line after %s was released", name));
  end
endtask

// DIRECTED: RREADY AND BREADY HELD BY THE DMA MASTER
task automatic t_backpressure_dma();
  line_t read_line = plain_line(1600);
  line_t write_line = plain_line(1601);
  line_data_t value = dma_random_value();
  lhn_dma_burst b;
  longint done0;

  // RREADY low: agent reads and DMA writes go on
  u_dma.rready_pct = 0;
  b = u_dma.read_line(0, 8'h60, read_line);
  wait_cycles(200);
  done0 = completions;
  for (int i = 0; i < 4; i++) agents[2].request(REQ_READ_SHARED, plain_line(1610 + i));
  begin
    lhn_dma_burst wb = u_dma.write_line(1, 8'h61, write_line, value);
    wait_cycles(STALL_CYCLES);
    check(b.done_cycle < 0 && b.r_beats == 0, "DMA read finished with RREADY low");
    check(wb.done_cycle >= 0, "DMA write held up by RREADY low on a read");
    check(completions - done0 >= 4, "agent reads held up by RREADY low on a DMA read");
  end
  u_dma.rready_pct = 100;
  dma_wait(b, "DMA read after RREADY");
  expect_dma_data(b, expected_value(read_line), "DMA read held by RREADY");

  // BREADY low: agent reads and DMA reads go on, memory takes the write
  value = dma_random_value();
  u_dma.bready_pct = 0;
  b = u_dma.write_line(2, 8'h62, write_line, value);
  wait_cycles(200);
  done0 = completions;
  for (int i = 0; i < 4; i++) agents[3].request(REQ_READ_SHARED, plain_line(1620 + i));
  begin
    lhn_dma_burst rb = u_dma.read_line(3, 8'h63, plain_line(1630));
    wait_cycles(STALL_CYCLES);
    check(b.done_cycle < 0, "DMA write finished with BREADY low");
    check(u_mem.peek(write_line) == value, "DMA write not in memory while its B waits");
    check(rb.done_cycle >= 0, "DMA read held up by BREADY low on a write");
    check(completions - done0 >= 4, "agent reads held up by BREADY low on a DMA write");
  end
  u_dma.bready_pct = 100;
  dma_wait(b, "DMA write after BREADY");
  check(b.bresp == 2'b00, "DMA write held by BREADY not OKAY");
endtask

// DIRECTED: LINK CREDITS WITHHELD
// The mesh hands out two credits a channel and then returns none on one channel.
// The home may not send past them, and traffic that needs no flit of that channel
// goes on.
task automatic t_backpressure_credits();
  line_t owned[3];
  line_t clean[3];
  line_t misses[2];
  line_t dirty = plain_line(1700);
  int filled;
  u_mesh.init_credits = 2;
  reset_all();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  for (int i = 0; i < 3; i++) begin
    owned[i] = plain_line(1701 + i);
    clean[i] = plain_line(1705 + i);
    make_dirty(1, owned[i]);
    do_request(6, REQ_READ_SHARED, clean[i]);
  end
  make_dirty(10, dirty);

  // SNP: three reads of owned lines need three snoops, a miss needs none
  u_mesh.clear_stats();
  u_mesh.lcrd_stop[0] = 1;
  for (int i = 0; i < 3; i++) agents[2+i].request(REQ_READ_SHARED, owned[i]);
  agents[5].request(REQ_READ_SHARED, plain_line(1710));
  wait_cycles(STALL_CYCLES);
  filled = 0;
  for (int i = 0; i < 3; i++) if (agents[2+i].state(owned[i]) != ST_I) filled++;
  check(snoop_total() <= 2 && filled < 3, $sformatf(
        "SNP credits held: %0d snoops sent and %0d of 3 reads filled on two credits",
        snoop_total(),
        filled
        ));
  check(agents[5].state(plain_line(1710)) == ST_E, "SNP credits held: a read miss waited");
  u_mesh.lcrd_stop[0] = 0;
  wait_idle();
  for (int i = 0; i < 3; i++) check(agents[2+i].state(owned[i]) != ST_I, "read after SNP credits");

  // RSP: three Evicts need three Comp, a read miss needs none
  u_mesh.lcrd_stop[1] = 1;
  for (int i = 0; i < 3; i++) agents[6].evict(clean[i]);
  agents[7].request(REQ_READ_SHARED, plain_line(1711));
  wait_cycles(STALL_CYCLES);
  check(agents[6].outstanding() >= 1, "RSP credits held: three Evicts finished on two credits");
  check(agents[7].state(plain_line(1711)) == ST_E, "RSP credits held: a read miss waited");
  u_mesh.lcrd_stop[1] = 0;
  wait_idle();
  check(agents[6].outstanding() == 0, "Evicts after RSP credits");

  // DAT: two read misses need four flits, a WriteBack and an Evict need none
  misses[0] = plain_line(1712);
  misses[1] = plain_line(1713);
  u_mesh.lcrd_stop[2] = 1;
  agents[8].request(REQ_READ_SHARED, misses[0]);
  agents[9].request(REQ_READ_SHARED, misses[1]);
  agents[10].evict(dirty);
  wait_cycles(STALL_CYCLES);
  filled = int'(agents[8].state(misses[0]) != ST_I) + int'(agents[9].state(misses[1]) != ST_I);
  check(filled <= 1, $sformatf("DAT credits held: %0d of 2 reads filled on two credits", filled));
  check(agents[10].outstanding() == 0, "DAT credits held: a WriteBack waited");
  expect_memory(dirty, "WriteBack while DAT credits are held");
  u_mesh.lcrd_stop[2] = 0;
  wait_idle();
  expect_state(8, misses[0], ST_E, "read after DAT credits");
  expect_state(9, misses[1], ST_E, "read after DAT credits");
  u_mesh.init_credits = 16;
endtask

function automatic bit is_error_test(string name);
  return name inside {"error_request_codes", "error_malformed_inputs", "error_unexpected",
                      "error_stray_comp_ack", "error_axi_decerr", "error_filter_codes",
                      "dma_axi_errors", "comp_err_removal", "reset_ports",
                      "mode_change_directed", "backpressure_memory", "backpressure_dma",
                      "backpressure_credits"};
endfunction

task automatic run_error_test(string name);
  case (name)
    "error_request_codes": t_error_request_codes();
    "error_malformed_inputs": t_error_malformed_inputs();
    "error_unexpected": t_error_unexpected();
    "error_stray_comp_ack": t_error_stray_comp_ack();
    "error_axi_decerr": t_error_axi_decerr();
    "error_filter_codes": t_error_filter_codes();
    "dma_axi_errors": t_dma_axi_errors();
    "comp_err_removal": t_comp_err_removal();
    "reset_ports": t_reset_ports();
    "mode_change_directed": t_mode_change_directed();
    "backpressure_memory": t_backpressure_memory();
    "backpressure_dma": t_backpressure_dma();
    default: t_backpressure_credits();
  endcase
endtask
