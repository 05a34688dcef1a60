// DIRECTED: PREDECESSOR RELEASE DURING A WAITER'S PASS

localparam longint HOLD_ALWAYS = 64'h7FFF_FFFF_FFFF_FFFF;

function automatic void hr1_arm(int waiter, line_t req_line, int releaser, line_t line);
  hr1_waiter = waiter;
  hr1_req_line = req_line;
  hr1_releaser = releaser;
  hr1_line = line;
  hr1_req_at = -1;
  hr1_release_at = -1;
  hr1_data_flits = 0;
  hr1_comps = 0;
  hr1_snoops = 0;
  hr1_waiter_snoops = 0;
  hr1_releaser_snoops = 0;
  hr1_snoop_at = -1;
  hr1_data_at = -1;
  hr1_received_base = agents[waiter].data_flits;
  hr1_on = 1;
endfunction

// HELPERS
task automatic hr1_wait_fill(int agent, line_t line, string what);
  int waited = 0;
  while (agents[agent].state(
      line
  ) == ST_I) begin
    @(posedge clk);
    if (++waited > 5000) begin
      tb_error($sformatf("%s: agent %0d never filled line %h", what, agent, line));
      return;
    end
  end
endtask

// Quiet mesh and memory, with only the held messages left in the agents
task automatic hr1_wait_quiet();
  int quiet = 0;
  while (quiet < 20) begin
    @(posedge clk);
    if (u_mesh.idle() && u_mem.idle()) quiet++;
    else quiet = 0;
  end
endtask

// The waiter's request leaves at cycle start and the release at start + offset, so both
// reach their ports one cycle later with the mesh delays at zero.
task automatic hr1_launch(int waiter, lhn_req_op_e op, line_t line, int releaser, bit by_answer,
                          int offset);
  longint start = u_mesh.now + 4 + ((offset < 0) ? -offset : 0);
  agents[waiter].request_hold_until = start;
  if (by_answer) agents[releaser].answer_hold_until = start + offset;
  else agents[releaser].ack_hold_until = start + offset;
  agents[waiter].request(op, line);
endtask

function automatic void hr1_check_case(string what, int offset, int snoops, int releaser_snoops);
  if (hr1_req_at < 0 || hr1_release_at < 0)
    tb_error($sformatf("%s: request or release not seen at the ports", what));
  else if (hr1_release_at - hr1_req_at != offset)
    tb_error($sformatf(
             "%s: release %0d cycles after the REQ flit, the case needs %0d",
             what,
             hr1_release_at - hr1_req_at,
             offset
             ));
  // a forwarded CompData does not cross the ports
  if (agents[hr1_waiter].data_flits - hr1_received_base != 2 || hr1_comps != 0)
    tb_error($sformatf(
             "%s: the waiter got %0d CompData flits and %0d Comp, expected one CompData",
             what,
             agents[hr1_waiter].data_flits - hr1_received_base,
             hr1_comps
             ));
  if (hr1_data_flits != 0 && hr1_data_flits != 2)
    tb_error($sformatf("%s: %0d CompData flits from the home", what, hr1_data_flits));
  if (hr1_waiter_snoops != 0)
    tb_error($sformatf("%s: %0d snoops to the requester itself", what, hr1_waiter_snoops));
  if (hr1_snoops != snoops || hr1_releaser_snoops != releaser_snoops)
    tb_error($sformatf(
             "%s: %0d snoops on line %h, %0d of them to agent %0d, expected %0d and %0d",
             what,
             hr1_snoops,
             hr1_line,
             hr1_releaser_snoops,
             hr1_releaser,
             snoops,
             releaser_snoops
             ));
endfunction

// Port cycles after the REQ flit, which show whether the decision came from a re-pass
function automatic string hr1_note();
  string text;
  if (hr1_req_at < 0) return "no REQ flit";
  if (hr1_snoop_at < 0) text = "no snoop on the line";
  else text = $sformatf("first snoop on the line at %0d", hr1_snoop_at - hr1_req_at);
  if (hr1_data_at >= 0) text = {text, $sformatf(", CompData at %0d", hr1_data_at - hr1_req_at)};
  return text;
endfunction

task automatic hr1_setup_mesh();
  u_mesh.in_delay_min = 0;
  u_mesh.in_delay_max = 0;
  u_mem.read_latency  = 20;
endtask

// REQUEST BEHIND A REQUEST
// A reads line L and holds its CompAck. X asks for L, and A's CompAck reaches the RSP port
// a set number of cycles after X's REQ flit.
task automatic t_hr1_request();
  int releaser = 3;
  int waiter = 7;
  int first, last;
  int cases = 0;
  lhn_req_op_e ops[2] = '{REQ_READ_SHARED, REQ_READ_UNIQUE};
  if (!$value$plusargs("first=%d", first)) first = -6;
  if (!$value$plusargs("last=%d", last)) last = 12;
  hr1_setup_mesh();

  foreach (ops[i]) begin
    foreach (ops[j]) begin
      for (int offset = first; offset <= last; offset++) begin
        lhn_req_op_e op_a = ops[i];
        lhn_req_op_e op_x = ops[j];
        bit dirty = op_a == REQ_READ_UNIQUE;
        line_t line = plain_line(300 + cases);
        string what = $sformatf(
            "%s after %s, CompAck at %0d", op_name(op_x), op_name(op_a), offset
        );

        // predecessor active on the line, CompAck held
        agents[releaser].ack_hold_until = HOLD_ALWAYS;
        agents[releaser].request(op_a, line);
        hr1_wait_fill(releaser, line, what);
        if (dirty) agents[releaser].do_store(line);
        hr1_wait_quiet();

        hr1_arm(waiter, line, releaser, line);
        hr1_launch(waiter, op_x, line, releaser, 0, offset);
        wait_idle();
        hr1_on = 0;
        $display("hr1_request: %s, %s", what, hr1_note());

        // one snoop to the holder, and the grant of the decision tables
        hr1_check_case(what, offset, 1, 1);
        if (op_x == REQ_READ_SHARED) begin
          check(hr1_snoop_op == (cfg_dct ? SNP_SHARED_FWD : SNP_SHARED), $sformatf(
                "%s: snoop opcode %0d", what, hr1_snoop_op));
          expect_state(waiter, line, ST_S, what);
          expect_state(releaser, line, (dirty && cfg_moesi) ? ST_O : ST_S, what);
        end else begin
          check(hr1_snoop_op == (cfg_dct ? SNP_UNIQUE_FWD : SNP_UNIQUE), $sformatf(
                "%s: snoop opcode %0d", what, hr1_snoop_op));
          expect_state(waiter, line, dirty ? ST_M : ST_E, what);
          expect_state(releaser, line, ST_I, what);
        end

        agents[releaser].release_holds();
        agents[waiter].release_holds();
        if (agents[releaser].state(line) != ST_I) agents[releaser].evict(line);
        if (agents[waiter].state(line) != ST_I) agents[waiter].evict(line);
        wait_idle();
        cases++;
      end
    end
  end
  $display("hr1_request: %0d cases, CompAck offsets %0d to %0d", cases, first, last);
endtask

// FULL FILTER SET
// Fifteen lines of one set have two sharers each, so that the line with one holder is the
// victim of the next miss in the set under victim policy 0.
task automatic hr1_fill_set(int group);
  for (int k = 0; k < WAYS - 1; k++) agents[k%14].request(REQ_READ_SHARED, set_line(group, k));
  wait_idle();
  for (int k = 0; k < WAYS - 1; k++) agents[14+k%14].request(REQ_READ_SHARED, set_line(group, k));
  wait_idle();
endtask

// BACK-INVALIDATION BEHIND A REQUEST
// Y holds the CompAck of its ReadUnique of victim line V. R misses in the full set and
// takes V as victim, and Y's CompAck reaches the port a set number of cycles after R's
// REQ flit, around the back-invalidation's own pass. W asks for V once the
// back-invalidation has snooped, and Y answers 40 cycles later. W must wait for that
// answer, because the back-invalidation holds V until its snoops are answered.
task automatic t_hr1_backinval();
  int holder = 28;
  int reader = 29;
  int follower = 30;
  int first, last;
  int cases = 0;
  if (!$value$plusargs("first=%d", first)) first = -4;
  if (!$value$plusargs("last=%d", last)) last = 20;
  hr1_setup_mesh();

  for (int offset = first; offset <= last; offset++) begin
    int group = cases % 4;
    line_t victim = set_line(group, WAYS - 1);
    line_t incoming = set_line(group, WAYS);
    lhn_req_op_e op_r = (cases % 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
    string what = $sformatf("back-invalidation, %s miss, CompAck at %0d", op_name(op_r), offset);
    int waited = 0;
    longint follower_flits;
    hr1_fill_set(group);

    agents[holder].ack_hold_until = HOLD_ALWAYS;
    agents[holder].request(REQ_READ_UNIQUE, victim);
    hr1_wait_fill(holder, victim, what);
    hr1_wait_quiet();

    hr1_arm(reader, incoming, holder, victim);
    agents[holder].answer_hold_until = HOLD_ALWAYS;
    hr1_launch(reader, op_r, incoming, holder, 0, offset);
    while (hr1_snoop_at < 0 && waited++ < 5000) @(posedge clk);
    follower_flits = agents[follower].data_flits;
    agents[follower].request(REQ_READ_SHARED, victim);
    agents[holder].answer_hold_until = u_mesh.now + 40;
    wait_idle();
    hr1_on = 0;
    $display("hr1_backinval: %s, %s", what, hr1_note());

    hr1_check_case(what, offset, 1, 1);
    check(hr1_snoop_op == SNP_UNIQUE, $sformatf(
          "%s: victim snooped with opcode %0d", what, hr1_snoop_op));
    // W's miss in the full set may take R's line as its victim
    expect_state(holder, victim, ST_I, what);
    expect_state(follower, victim, ST_E, what);
    check(agents[follower].data_flits - follower_flits == 2, $sformatf(
          "%s: the request behind it got %0d CompData flits",
          what,
          agents[follower].data_flits - follower_flits
          ));
    check(agents[follower].last_fill > agents[holder].last_snoop_answer, $sformatf(
          "%s: the request behind it filled before the victim's holder answered", what));
    check_filter(what);

    agents[holder].release_holds();
    agents[reader].release_holds();
    flush_caches();
    cases++;
  end
  $display("hr1_backinval: %0d cases, CompAck offsets %0d to %0d", cases, first, last);
endtask

// REQUEST BEHIND A BACK-INVALIDATION
// R's miss takes V as victim, and V's only holder Z holds its answer to the
// back-invalidation. X then asks for V, and Z's answer, which releases V, reaches the
// port a set number of cycles after X's REQ flit.
task automatic t_hr1_backinval_wait();
  int holder = 28;
  int reader = 29;
  int waiter = 30;
  int first, last;
  int cases = 0;
  if (!$value$plusargs("first=%d", first)) first = -6;
  if (!$value$plusargs("last=%d", last)) last = 12;
  hr1_setup_mesh();

  for (int offset = first; offset <= last; offset++) begin
    int group = cases % 4;
    line_t victim = set_line(group, WAYS - 1);
    line_t incoming = set_line(group, WAYS);
    lhn_req_op_e op_x = (cases % 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
    string what = $sformatf("%s behind a back-invalidation, answer at %0d", op_name(op_x), offset);
    int waited = 0;
    hr1_fill_set(group);
    do_request(holder, REQ_READ_SHARED, victim);

    // back-invalidation active on V, its answer held
    agents[holder].pct_e_data = 0;
    agents[holder].answer_hold_until = HOLD_ALWAYS;
    agents[reader].request(REQ_READ_SHARED, incoming);
    while (agents[holder].snoop_q.size() == 0 || agents[reader].busy()) begin
      @(posedge clk);
      if (++waited > 5000) begin
        tb_error($sformatf("%s: no back-invalidation snoop to agent %0d", what, holder));
        break;
      end
    end
    hr1_wait_quiet();

    hr1_arm(waiter, victim, holder, victim);
    hr1_launch(waiter, op_x, victim, holder, 1, offset);
    wait_idle();
    hr1_on = 0;
    $display("hr1_backinval_wait: %s, %s", what, hr1_note());

    // V lost its entry to the back-invalidation, so the waiter misses
    hr1_check_case(what, offset, 0, 0);
    expect_state(waiter, victim, ST_E, what);
    expect_state(holder, victim, ST_I, what);
    check_filter(what);

    agents[holder].release_holds();
    agents[waiter].release_holds();
    agents[holder].pct_e_data = 50;
    flush_caches();
    cases++;
  end
  $display("hr1_backinval_wait: %0d cases, answer offsets %0d to %0d", cases, first, last);
endtask
