// STRAY MESSAGES TO LIVE TRACKERS
// A data message that no tracker waits for is logged as ERR_UNEXPECTED and must leave
// the buffer line of its tracker alone, also while that tracker is live and waits for
// something from another agent. The interface specification counts an unexpected answer
// or WriteData, and the register map an unexpected data flit, so a two-flit message may
// count as one event or two.
localparam int STRAY_AGENT = 3;
localparam int STRAY_TXN = 77;

function automatic lhn_dat_flit_t stray_flit(int agent, lhn_dat_op_e op, int txn, int htrk,
                                             bit idx);
  lhn_dat_flit_t flit = '0;
  flit.opcode = op;
  flit.agent = AGENT_W'(agent);
  flit.txn = TXN_W'(txn);
  flit.htrk = TRK_W'(htrk);
  flit.idx = idx;
  if (op == DAT_SNP_RESP_DATA) begin
    flit.state = ST_I;
    flit.dirty = 1'b1;
  end
  for (int w = 0; w < FLIT_DATA_W / 32; w++) flit.data[w*32+:32] = $urandom();
  return flit;
endfunction

function automatic lhn_rspi_flit_t stray_response(int agent, int htrk);
  lhn_rspi_flit_t flit = '0;
  flit.opcode = RSPI_SNP_RESP;
  flit.src = AGENT_W'(agent);
  flit.htrk = TRK_W'(htrk);
  flit.state = ST_I;
  return flit;
endfunction

// Both flits in consecutive cycles, with random bytes. SnpRespData carries txn 0.
task automatic send_stray_message(lhn_dat_op_e op, int htrk);
  int txn = (op == DAT_SNP_RESP_DATA) ? 0 : STRAY_TXN;
  longint due = u_mesh.now + 2;
  for (int idx = 0; idx < FLITS_PER_LINE; idx++)
    u_mesh.dat_in_at(stray_flit(STRAY_AGENT, op, txn, htrk, idx[0]), due + idx);
endtask

// One stray message: one or two events, logged with its sender and tracker and no line
task automatic expect_stray_logged(int htrk, string what);
  int count;
  read_count(ERR_UNEXPECTED, count);
  check(count == 1 || count == FLITS_PER_LINE, $sformatf(
        "%s: ERR_CNT_UNEXPECTED %0d after one stray message of two flits", what, count));
  $display("%s: %0d ERR_UNEXPECTED events", what, count);
  expect_logged(ERR_UNEXPECTED, STRAY_AGENT, htrk, '0, count, what);
endtask

// DIRECTED: STRAY DATA TO A READ WAITING FOR DAT-OUT CREDITS
// The mesh returns no DAT-out link credit from reset on. Eight agents read misses, and
// once the last read's memory data is in, agent 3 sends WriteData or SnpRespData (state
// I, dirty) to that read's tracker. When the credits come, every CompData must carry
// the line's memory value.
task automatic t_stray_compdata(lhn_dat_op_e op);
  string what = $sformatf(
      "%s to a read waiting for DAT-out credits", op == DAT_WRITE_DATA ? "WriteData" : "SnpRespData"
  );
  line_t lines[8];
  int reader = 12;
  int trk;
  int waited = 0;
  longint flits0;

  // NO DAT-OUT CREDIT FROM RESET ON
  u_mesh.lcrd_stop[LINK_DAT] = 1;
  reset_all();
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  wait_credits();
  apb_write(REG_IRQ_EN, 32'h1);
  u_mesh.clear_stats();
  flits0 = agents[reader].data_flits;

  // EIGHT READ MISSES, THE LAST ONE WATCHED
  for (int k = 0; k < 8; k++) lines[k] = plain_line(1900 + k);
  read_watch_line = lines[7];
  read_watch_trk  = -1;
  for (int k = 0; k < 8; k++) begin
    agents[5+k].request(REQ_READ_SHARED, lines[k]);
    wait_cycles(2);
  end
  while (read_watch_trk < 0 || read_watch_beats < FLITS_PER_LINE) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, $sformatf("%s: memory data of the read", what))) return;
  end
  trk = read_watch_trk;
  wait_cycles(20);
  $display("%s: agent %0d read on tracker %0d, memory data in by cycle %0d", what, reader, trk,
           cycle);
  check(u_mesh.dat_out_flits == 0 && agents[reader].data_flits == flits0, $sformatf(
        "%s: CompData left without a DAT-out credit", what));

  // STRAY MESSAGE
  u_mon.allow_input_errors(1);
  send_stray_message(op, trk);
  wait_cycles(40);
  u_mon.allow_input_errors(0);
  expect_stray_logged(trk, what);
  check(agents[reader].state(lines[7]) == ST_I, $sformatf(
        "%s: the read filled without a DAT-out credit", what));

  // CREDITS RETURN
  u_mesh.lcrd_stop[LINK_DAT] = 0;
  wait_idle();
  for (int k = 0; k < 8; k++) expect_state(5 + k, lines[k], ST_E, what);
  check(agents[reader].data(lines[7]) == expected_value(lines[7]), $sformatf(
        "%s: the CompData of tracker %0d does not carry the memory value", what, trk));
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: STRAY WRITEDATA TO A WRITEBACK WAITING FOR MEMORY
// Memory holds AWREADY and WREADY low. Agents 6 to 10 write back Modified lines, and
// agent 5 writes back line L and sends its WriteData. Agent 3 then sends WriteData to
// L's tracker. When memory takes the writes, L must hold agent 5's data.
task automatic t_stray_writeback();
  string what = "WriteData to a WriteBack waiting for memory";
  line_t line = plain_line(1920);
  line_t others[5];
  int writer = 5;
  int trk;
  int waited = 0;
  bit pending;
  longint writes0;
  apb_write(REG_IRQ_EN, 32'h1);
  make_dirty(writer, line);
  for (int k = 0; k < 5; k++) begin
    others[k] = plain_line(1921 + k);
    make_dirty(6 + k, others[k]);
  end
  writes0 = u_mem.aw_count;

  // MEMORY WRITES HELD
  @(negedge clk);
  u_mem.stall_aw = 1;
  u_mem.stall_w  = 1;
  for (int k = 0; k < 5; k++) agents[6+k].evict(others[k]);
  do begin
    @(posedge clk);
    pending = 0;
    for (int k = 0; k < 5; k++) if (agents[6+k].outstanding() != 0) pending = 1;
    if (waited_too_long(waited, 2000, $sformatf("%s: WriteData of agents 6 to 10", what))) return;
  end while (pending);

  // WRITEBACK OF L
  stray_agent = writer;
  stray_go_trk = -1;
  stray_write_flits = 0;
  agents[writer].evict(line);
  waited = 0;
  while (stray_go_trk < 0 || stray_write_flits < FLITS_PER_LINE) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, $sformatf("%s: GoWrite and WriteData of L", what))) return;
  end
  trk = stray_go_trk;
  wait_cycles(10);
  $display("%s: agent %0d WriteBack on tracker %0d, WriteData in by cycle %0d", what, writer, trk,
           cycle);
  check(u_mem.aw_count == writes0 && !u_mem.written_at.exists(line), $sformatf(
        "%s: memory took a write while AW and W were held", what));

  // STRAY MESSAGE
  u_mon.allow_input_errors(1);
  send_stray_message(DAT_WRITE_DATA, trk);
  wait_cycles(40);
  u_mon.allow_input_errors(0);
  expect_stray_logged(trk, what);

  // MEMORY TAKES THE WRITES
  @(negedge clk);
  u_mem.stall_aw = 0;
  u_mem.stall_w = 0;
  stray_agent = -1;
  wait_idle();
  expect_memory(line, what);
  for (int k = 0; k < 5; k++) expect_memory(others[k], what);
  do_request(4, REQ_READ_SHARED, line);
  check(agents[4].data(line) == expected_value(line), $sformatf(
        "%s: read of L after the write does not return agent %0d's data", what, writer));
  apb_write(REG_IRQ_EN, 32'h0);
endtask

// DIRECTED: UNEXPECTED ANSWERS ON RSP IN AND DAT IN IN THE SAME CYCLES
// Agent 4 sends 14 SnpResp in consecutive cycles to idle trackers 7 to 10. From the
// fourth of these cycles agent 5 sends four SnpRespData to idle trackers 12 to 15, so
// that their second flits come in pairs of consecutive cycles. Each burst is sent alone
// first, then both together, and every event must be counted. The count of the four
// messages alone (four or eight, see above) gives the granularity for the third burst.
localparam int BURST_RESPONSES = 14;
localparam int BURST_DATA_FLITS = 8;
localparam int BURST_DATA_AFTER = 3;

task automatic send_input_burst(bit responses, bit data, string what);
  longint base = u_mesh.now + 4;
  stray_rsp_in_at.delete();
  stray_dat_in_at.delete();
  stray_window = 1;
  if (responses)
    for (int i = 0; i < BURST_RESPONSES; i++)
      u_mesh.rsp_in_at(stray_response(4, 7 + i % 4), base + i);

  // idx 0 of htrk 12, idx 0 of 13, idx 1 of 12, idx 1 of 13, then 14 and 15 the same way
  if (data)
    for (int m = 0; m < BURST_DATA_FLITS; m++) begin
      int htrk = 12 + 2 * (m / 4) + m % 2;
      bit idx = 1'((m / 2) % 2);
      u_mesh.dat_in_at(stray_flit(5, DAT_SNP_RESP_DATA, 0, htrk, idx), base + BURST_DATA_AFTER + m);
    end
  wait_cycles(60);
  stray_window = 0;

  // the flits took the cycles asked for
  check(
      stray_rsp_in_at.size() == (responses ? BURST_RESPONSES : 0) &&
            stray_dat_in_at.size() == (data ? BURST_DATA_FLITS : 0),
      $sformatf(
      "%s: %0d RSP-in and %0d DAT-in flits seen",
      what,
      stray_rsp_in_at.size(),
      stray_dat_in_at.size()
      ));
  foreach (stray_rsp_in_at[i])
    check(stray_rsp_in_at[i] == stray_rsp_in_at[0] + i, $sformatf(
          "%s: SnpResp %0d not in consecutive cycles", what, i));
  foreach (stray_dat_in_at[m])
    check(stray_dat_in_at[m] == stray_dat_in_at[0] + m, $sformatf(
          "%s: SnpRespData flit %0d not in consecutive cycles", what, m));
  if (responses && data && stray_rsp_in_at.size() != 0 && stray_dat_in_at.size() != 0)
    check(stray_dat_in_at[0] == stray_rsp_in_at[0] + BURST_DATA_AFTER, $sformatf(
          "%s: DAT in started %0d cycles after RSP in, %0d due",
          what,
          stray_dat_in_at[0] - stray_rsp_in_at[0],
          BURST_DATA_AFTER
          ));
endtask

task automatic t_error_count_rsp_dat_burst();
  int count;
  int per_message;
  apb_write(REG_IRQ_EN, 32'h1);
  u_mon.allow_input_errors(1);

  send_input_burst(1, 0, "SnpResp alone");
  expect_logged(ERR_UNEXPECTED, 4, 7, '0, BURST_RESPONSES, "14 SnpResp alone");

  send_input_burst(0, 1, "SnpRespData alone");
  read_count(ERR_UNEXPECTED, count);
  check(count == 4 || count == 8, $sformatf(
        "four SnpRespData alone: ERR_CNT_UNEXPECTED %0d, 4 or 8 due", count));
  per_message = (count == 8) ? 2 : 1;
  $display("four SnpRespData alone: %0d ERR_UNEXPECTED events", count);
  expect_logged(ERR_UNEXPECTED, 5, 12, '0, 4 * per_message, "four SnpRespData alone");

  send_input_burst(1, 1, "SnpResp and SnpRespData together");
  expect_logged(ERR_UNEXPECTED, 4, 7, '0, BURST_RESPONSES + 4 * per_message,
                "14 SnpResp and four SnpRespData together");
  u_mon.allow_input_errors(0);
  do_request(4, REQ_READ_SHARED, plain_line(1930));
  apb_write(REG_IRQ_EN, 32'h0);
endtask
