// Unit testbench of the snoop unit: flit order and timing, link credits, answers, data verdicts and error events.
module tb_snoop;
  import lhn_pkg::*;

  localparam int unsigned NUM_TRACKERS = 128;
  localparam int unsigned JOB_TRACKERS = 120;  // 120..127 never get a job
  localparam int unsigned NUM_JOBS = 4000;
  localparam int unsigned WATCHDOG = 400000;

  logic           clk;
  logic           rst_n;
  logic           snp_valid;
  lhn_snp_flit_t  snp_flit;
  logic           snp_lcrd;
  logic           rsp_in_valid;
  lhn_rspi_flit_t rsp_in_flit;
  logic           dat_in_valid;
  lhn_dat_flit_t  dat_in_flit;

  lhn_snoop_if snp ();
  lhn_csr_if csr ();
  lhn_datin_if datin ();

  lhn_snoop #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .snp         (snp.snoop),
      .snp_valid   (snp_valid),
      .snp_flit    (snp_flit),
      .snp_lcrd    (snp_lcrd),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit (rsp_in_flit),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit (dat_in_flit),
      .datin       (datin.snoop),
      .csr         (csr.snoop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  typedef struct {
    logic                  busy;
    logic [2:0]            op;
    logic [LINE_W-1:0]     line;
    logic                  keep_dirty;
    logic [AGENT_W-1:0]    fwd_agent;
    logic [TXN_W-1:0]      fwd_txn;
    logic [MAX_AGENTS-1:0] targets;
    logic [MAX_AGENTS-1:0] unsent;
    logic [MAX_AGENTS-1:0] unanswered;    // answer not yet driven
    logic                  all_answered;
    logic                  owner_given;   // one answer O at most
    logic                  data_given;    // one data answer at most, as in the protocol
    logic [MAX_AGENTS-1:0] keep;
    logic                  owner_valid;
    logic [AGENT_W-1:0]    owner;
    logic                  data;
    logic                  dirty;
    logic                  fwded;
    logic                  fwd_dirty;
  } job_model_t;

  typedef struct {
    int unsigned    due;
    logic           on_dat;
    lhn_rspi_flit_t rsp;
    lhn_dat_flit_t  dat;
  } answer_t;

  // An error event is due two cycles after its flit, on the port of its channel.
  localparam int unsigned EVENT_DELAY = 2;

  typedef struct {
    int unsigned  due;
    lhn_err_evt_t evt;
  } event_due_t;

  job_model_t jobs[NUM_TRACKERS];
  answer_t answers[$];
  answer_t dat_second[$];  // idx 1 flits waiting their turn
  lhn_dat_flit_t stray_second[$];  // idx 1 flits of answers nobody waits for
  int unsigned credit_due[$];
  event_due_t rsp_events[$];
  event_due_t dat_events[$];
  int unsigned events_seen;
  int dut_credits;
  int unsigned cycle;
  int unsigned errors;
  int unsigned jobs_started;
  int unsigned jobs_done;
  int unsigned flits_seen;
  int unsigned first_checked;
  int unsigned unexpected_sent;
  int unsigned both_cycles;  // cycles with an event due on both ports
  int unsigned verdicts_checked;
  int unsigned stray_data_sent;
  int unsigned lone_first_sent;  // stray idx 0 flits with no idx 1 to follow
  int unsigned open_first_sent;  // stray idx 0 flits to a tracker with an open answer
  int unsigned twice_sent;  // idx 0 flits beside a SnpResp of the same agent and tracker
  int unsigned dat_events_due;
  logic stray_held[NUM_TRACKERS];  // stray idx 0 logged, by tracker number
  logic [AGENT_W-1:0] stray_agent[NUM_TRACKERS];
  logic verdict_due;  // a SnpRespData or WriteData flit was driven in the cycle before
  logic verdict_expected;
  logic lcrd_driven;
  logic expect_first;
  logic [AGENT_W-1:0] expect_tgt;
  logic [TRK_W-1:0] expect_trk;
  int unsigned credit_limit;
  int unsigned credits_out;  // given to the DUT and not returned by a flit

  function automatic logic [AGENT_W-1:0] lowest(input logic [MAX_AGENTS-1:0] vec);
    for (int i = 0; i < MAX_AGENTS; i++) if (vec[i]) return AGENT_W'(i);
    return '0;
  endfunction

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // Random target vector: mostly one or a few agents, sometimes all of them.
  function automatic logic [MAX_AGENTS-1:0] random_targets();
    logic [MAX_AGENTS-1:0] vec;
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 5) vec = MAX_AGENTS'(1) << $urandom_range(0, MAX_AGENTS - 1);
    else if (pick < 9) vec = $urandom() & $urandom() & $urandom();
    else vec = '1;
    if (vec == '0) vec = MAX_AGENTS'(1) << $urandom_range(0, MAX_AGENTS - 1);
    return vec;
  endfunction

  // Answer of one agent to one snoop, folded into the model when driven.
  function automatic answer_t random_answer(input logic [TRK_W-1:0] trk,
                                            input logic [AGENT_W-1:0] agent, input logic may_own,
                                            input logic may_send_data);
    answer_t ans;
    int unsigned kind;
    lhn_state_e state;
    kind = $urandom_range(0, may_send_data ? 2 : 1);
    case ($urandom_range(
        0, 2
    ))
      0: state = ST_I;
      1: state = ST_S;
      default: state = may_own ? ST_O : ST_S;
    endcase
    ans = '{default: '0};
    ans.due = cycle + $urandom_range(1, 24);
    ans.on_dat = kind == 2;
    ans.rsp.opcode = kind == 1 ? RSPI_SNP_RESP_FWDED : RSPI_SNP_RESP;
    ans.rsp.src = agent;
    ans.rsp.htrk = trk;
    ans.rsp.state = state;
    ans.rsp.fwd_dirty = kind == 1 && $urandom_range(0, 1) == 1;
    ans.dat.opcode = DAT_SNP_RESP_DATA;
    ans.dat.agent = agent;
    ans.dat.htrk = trk;
    ans.dat.state = state;
    ans.dat.dirty = $urandom_range(0, 1) == 1;
    ans.dat.fwded = $urandom_range(0, 3) == 0;
    ans.dat.idx = 1'b0;
    ans.dat.data = {8{$urandom()}};
    return ans;
  endfunction

  task automatic fold_answer(input answer_t ans);
    logic [TRK_W-1:0] trk;
    logic [AGENT_W-1:0] agent;
    lhn_state_e state;
    trk = ans.on_dat ? ans.dat.htrk : ans.rsp.htrk;
    agent = ans.on_dat ? ans.dat.agent : ans.rsp.src;
    state = ans.on_dat ? ans.dat.state : ans.rsp.state;
    jobs[trk].unanswered[agent] = 1'b0;
    if (state != ST_I) jobs[trk].keep[agent] = 1'b1;
    if (state == ST_O) begin
      jobs[trk].owner_valid = 1'b1;
      jobs[trk].owner = agent;
    end
    if (ans.on_dat) begin
      jobs[trk].data = 1'b1;
      if (ans.dat.dirty) jobs[trk].dirty = 1'b1;
      if (ans.dat.fwded) jobs[trk].fwded = 1'b1;
    end else if (ans.rsp.opcode == RSPI_SNP_RESP_FWDED) begin
      jobs[trk].fwded = 1'b1;
      if (ans.rsp.fwd_dirty) jobs[trk].fwd_dirty = 1'b1;
    end
    if (jobs[trk].unanswered == '0) jobs[trk].all_answered = 1'b1;
  endtask

  // ERROR EVENTS
  task automatic expect_event(ref event_due_t events[$], input lhn_err_code_e code,
                              input logic [AGENT_W-1:0] agent, input logic [TRK_W-1:0] trk);
    event_due_t entry;
    entry.due = cycle + EVENT_DELAY;
    entry.evt = '0;
    entry.evt.valid = 1'b1;
    entry.evt.code = code;
    entry.evt.agent = agent;
    entry.evt.trk = trk;
    events.push_back(entry);
    unexpected_sent++;
  endtask

  task automatic check_event(input lhn_err_evt_t evt, ref event_due_t events[$], input string port);
    if (events.size() != 0 && events[0].due < cycle) begin
      fail($sformatf("%s error event for tracker %0d not reported", port, events[0].evt.trk));
      void'(events.pop_front());
    end
    if (evt.valid) begin
      events_seen++;
      if (events.size() == 0 || events[0].due != cycle) begin
        fail($sformatf("%s error event for tracker %0d not expected", port, evt.trk));
      end else begin
        if (evt != events[0].evt)
          fail($sformatf(
               "%s error event code %0d agent %0d tracker %0d, expected %0d %0d %0d",
               port,
               evt.code,
               evt.agent,
               evt.trk,
               events[0].evt.code,
               events[0].evt.agent,
               events[0].evt.trk
               ));
        void'(events.pop_front());
      end
    end
  endtask

  // STRAY SNPRESPDATA COUNT
  // A stray message is one event, raised at its idx 0 flit. The sender is noted
  // for the tracker number, and its next idx 1 flit there raises none. Any
  // other flit of the noted sender to that number, an expected one included,
  // takes the note away. A stray idx 1 flit without the note raises an event.
  task automatic judge_data(input lhn_dat_flit_t flit, input logic expected);
    logic noted;
    noted = stray_held[flit.htrk] && stray_agent[flit.htrk] == flit.agent;
    if (!expected && !flit.idx) begin
      expect_event(dat_events, ERR_UNEXPECTED, flit.agent, flit.htrk);
      dat_events_due++;
      stray_held[flit.htrk]  = 1'b1;
      stray_agent[flit.htrk] = flit.agent;
    end else begin
      if (!expected && !noted) begin
        expect_event(dat_events, ERR_UNEXPECTED, flit.agent, flit.htrk);
        dat_events_due++;
      end
      if (noted) stray_held[flit.htrk] = 1'b0;
    end
  endtask

  task automatic send_stray_first(input logic [TRK_W-1:0] trk, input logic [AGENT_W-1:0] agent);
    dat_in_valid = 1'b1;
    dat_in_flit = '0;
    dat_in_flit.opcode = DAT_SNP_RESP_DATA;
    dat_in_flit.agent = agent;
    dat_in_flit.htrk = trk;
    dat_in_flit.state = ST_I;
    dat_in_flit.dirty = 1'b1;
    dat_in_flit.data = {8{$urandom()}};
  endtask

  // CHECKS OF THE DUT OUTPUTS
  task automatic check_outputs();
    dut_credits = dut_credits + int'(lcrd_driven) - int'(snp_valid);
    if (dut_credits < 0) fail("snoop flit sent without a link credit");

    if (expect_first) begin
      first_checked++;
      if (!snp_valid)
        fail($sformatf("first snoop of tracker %0d not sent in the next cycle", expect_trk));
      else if (snp_flit.htrk != expect_trk || snp_flit.tgt != expect_tgt)
        fail($sformatf(
             "first snoop went to %0d/%0d, expected %0d/%0d",
             snp_flit.htrk,
             snp_flit.tgt,
             expect_trk,
             expect_tgt
             ));
    end

    if (snp_valid) begin
      logic [TRK_W-1:0] trk;
      trk = snp_flit.htrk;
      flits_seen++;
      credit_due.push_back(cycle + $urandom_range(1, 12));
      if (!jobs[trk].busy || !jobs[trk].unsent[snp_flit.tgt]) begin
        fail($sformatf("snoop to %0d for tracker %0d not expected", snp_flit.tgt, trk));
      end else begin
        if (snp_flit.tgt != lowest(jobs[trk].unsent))
          fail($sformatf(
               "tracker %0d sent agent %0d before %0d", trk, snp_flit.tgt, lowest(jobs[trk].unsent)
               ));
        if (snp_flit.opcode != jobs[trk].op || snp_flit.line != jobs[trk].line ||
            snp_flit.keep_dirty != jobs[trk].keep_dirty ||
            snp_flit.fwd_agent != jobs[trk].fwd_agent || snp_flit.fwd_txn != jobs[trk].fwd_txn)
          fail($sformatf("snoop fields of tracker %0d differ", trk));
        jobs[trk].unsent[snp_flit.tgt] = 1'b0;
        answers.push_back(random_answer(
                          trk, snp_flit.tgt, !jobs[trk].owner_given, !jobs[trk].data_given));
        if (answers[$].rsp.state == ST_O) jobs[trk].owner_given = 1'b1;
        if (answers[$].on_dat) jobs[trk].data_given = 1'b1;
      end
    end

    if (snp.done_valid) begin
      logic [TRK_W-1:0] trk;
      trk = snp.done_trk;
      if (!jobs[trk].busy || !jobs[trk].all_answered) begin
        fail($sformatf("done for tracker %0d before its last answer", trk));
      end else begin
        if (snp.done_keep != jobs[trk].keep) fail($sformatf("done_keep of tracker %0d", trk));
        if (snp.done_owner_valid != jobs[trk].owner_valid ||
            (jobs[trk].owner_valid && snp.done_owner != jobs[trk].owner))
          fail($sformatf("done_owner of tracker %0d", trk));
        if (snp.done_data != jobs[trk].data || snp.done_dirty != jobs[trk].dirty ||
            snp.done_fwded != jobs[trk].fwded || snp.done_fwd_dirty != jobs[trk].fwd_dirty)
          fail($sformatf("done flags of tracker %0d", trk));
        jobs[trk].busy = 1'b0;
        jobs_done++;
      end
    end

    // The verdict on the DAT-in flit of the cycle before, for the data buffer
    if (verdict_due) begin
      verdicts_checked++;
      if (datin.sdata_expected != verdict_expected)
        fail($sformatf(
             "verdict %0d on a DAT-in flit, %0d expected", datin.sdata_expected, verdict_expected));
    end else if (datin.sdata_expected) begin
      fail("verdict without a DAT-in flit");
    end

    check_event(csr.err_snoop_rsp, rsp_events, "RSP in");
    check_event(csr.err_snoop_dat, dat_events, "DAT in");
  endtask

  // STIMULUS FOR THE NEXT CYCLE
  task automatic drive_inputs(input logic allow_jobs);
    // link credits, one pulse a cycle
    lcrd_driven = 1'b0;
    if (credits_out < credit_limit) begin
      lcrd_driven = 1'b1;
      credits_out++;
    end else if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      lcrd_driven = 1'b1;
    end
    snp_lcrd = lcrd_driven;

    // new job
    snp.job_valid = 1'b0;
    expect_first = 1'b0;
    if (allow_jobs && jobs_started < NUM_JOBS && $urandom_range(0, 3) != 0) begin
      int unsigned trk;
      trk = $urandom_range(0, JOB_TRACKERS - 1);
      if (!jobs[trk].busy) begin
        jobs[trk] = '{default: '0};
        jobs[trk].busy = 1'b1;
        jobs[trk].op = 3'($urandom_range(0, 5));
        jobs[trk].line = LINE_W'({$urandom(), $urandom()});
        jobs[trk].keep_dirty = $urandom_range(0, 1) == 1;
        jobs[trk].fwd_agent = AGENT_W'($urandom());
        jobs[trk].fwd_txn = TXN_W'($urandom());
        jobs[trk].targets = random_targets();
        jobs[trk].unsent = jobs[trk].targets;
        jobs[trk].unanswered = jobs[trk].targets;
        snp.job_valid = 1'b1;
        snp.job_trk = TRK_W'(trk);
        snp.job_op = lhn_snp_op_e'(jobs[trk].op);
        snp.job_targets = jobs[trk].targets;
        snp.job_line = jobs[trk].line;
        snp.job_keep_dirty = jobs[trk].keep_dirty;
        snp.job_fwd_agent = jobs[trk].fwd_agent;
        snp.job_fwd_txn = jobs[trk].fwd_txn;
        expect_first = dut_credits > 0;
        expect_trk = TRK_W'(trk);
        expect_tgt = lowest(jobs[trk].targets);
        jobs_started++;
      end
    end

    // answers, one RSP and one DAT flit a cycle
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    verdict_expected = 1'b0;
    if (dat_second.size() != 0 && $urandom_range(0, 1) == 1) begin
      answer_t ans;
      ans = dat_second.pop_front();
      dat_in_valid = 1'b1;
      dat_in_flit = ans.dat;
      verdict_expected = 1'b1;
      fold_answer(ans);
    end else if (dat_second.size() != 0 && $urandom_range(0, 49) == 0) begin
      // A SnpResp from an agent whose data answer is open does not count.
      rsp_in_valid = 1'b1;
      rsp_in_flit = dat_second[0].rsp;
      rsp_in_flit.opcode = RSPI_SNP_RESP;
      expect_event(rsp_events, ERR_UNEXPECTED, dat_second[0].dat.agent, dat_second[0].dat.htrk);
    end
    for (int i = 0; i < answers.size(); i++) begin
      if (answers[i].due <= cycle && answers[i].on_dat && !dat_in_valid) begin
        answer_t ans;
        ans = answers[i];
        dat_in_valid = 1'b1;
        dat_in_flit = ans.dat;
        verdict_expected = 1'b1;
        ans.dat.idx = 1'b1;
        ans.dat.data = ~ans.dat.data;
        dat_second.push_back(ans);
        answers.delete(i);
        break;
      end
    end
    for (int i = 0; i < answers.size(); i++) begin
      if (answers[i].due <= cycle && !answers[i].on_dat && !rsp_in_valid) begin
        rsp_in_valid = 1'b1;
        rsp_in_flit  = answers[i].rsp;
        fold_answer(answers[i]);
        answers.delete(i);
        break;
      end
    end

    // An idx 0 flit beside a SnpResp of the same agent for the same tracker
    // is stray, because the answer counts on RSP in.
    if (rsp_in_valid && !dat_in_valid && $urandom_range(0, 29) == 0) begin
      send_stray_first(rsp_in_flit.htrk, rsp_in_flit.src);
      twice_sent++;
    end

    // An idx 0 flit to a tracker whose answer is open is stray, from the open
    // agent or another one.
    if (!dat_in_valid && dat_second.size() != 0 && $urandom_range(0, 29) == 0) begin
      send_stray_first(dat_second[0].dat.htrk, $urandom_range(0, 1
                       ) == 0 ? dat_second[0].dat.agent : AGENT_W'($urandom()));
      open_first_sent++;
    end

    // answers nobody waits for, now and then, on either channel or both
    if (!rsp_in_valid && $urandom_range(0, 49) == 0) begin
      int unsigned trk;
      logic [AGENT_W-1:0] agent;
      trk   = $urandom_range(0, NUM_TRACKERS - 1);
      agent = AGENT_W'($urandom());
      if (trk < JOB_TRACKERS && (!jobs[trk].busy || jobs[trk].targets[agent])) begin
        trk = JOB_TRACKERS + trk % (NUM_TRACKERS - JOB_TRACKERS);
      end
      rsp_in_valid = 1'b1;
      rsp_in_flit = '0;
      rsp_in_flit.opcode = ($urandom_range(0, 3) == 0) ? RSPI_SNP_RESP_FWDED : RSPI_SNP_RESP;
      rsp_in_flit.src = agent;
      rsp_in_flit.htrk = TRK_W'(trk);
      rsp_in_flit.state = ST_S;
      expect_event(rsp_events, ERR_UNEXPECTED, agent, TRK_W'(trk));
    end
    if (!rsp_in_valid && $urandom_range(0, 99) == 0) begin
      rsp_in_valid = 1'b1;
      rsp_in_flit = '0;
      rsp_in_flit.opcode = lhn_rspi_op_e'(2'd3);
      rsp_in_flit.src = AGENT_W'($urandom());
      rsp_in_flit.htrk = TRK_W'($urandom());
      expect_event(rsp_events, ERR_BAD_OPCODE, rsp_in_flit.src, rsp_in_flit.htrk);
    end
    if (!dat_in_valid && $urandom_range(0, 49) == 0) begin
      int unsigned trk;
      logic [AGENT_W-1:0] agent;
      trk = JOB_TRACKERS + $urandom_range(0, NUM_TRACKERS - JOB_TRACKERS - 1);
      agent = AGENT_W'($urandom());
      dat_in_valid = 1'b1;
      dat_in_flit = '0;
      dat_in_flit.opcode = DAT_SNP_RESP_DATA;
      dat_in_flit.agent = agent;
      dat_in_flit.htrk = TRK_W'(trk);
      dat_in_flit.idx = 1'b1;
    end

    // lone idx 0 flits nobody waits for, to a tracker without a job or from an
    // agent that its job did not snoop
    if (!dat_in_valid && $urandom_range(0, 59) == 0) begin
      int unsigned trk;
      logic [AGENT_W-1:0] agent;
      trk   = $urandom_range(0, NUM_TRACKERS - 1);
      agent = AGENT_W'($urandom());
      if (trk >= JOB_TRACKERS || (jobs[trk].busy && !jobs[trk].targets[agent])) begin
        send_stray_first(TRK_W'(trk), agent);
        lone_first_sent++;
      end
    end

    // CompAck and WriteData are for other units and must be ignored
    if (!rsp_in_valid && $urandom_range(0, 19) == 0) begin
      rsp_in_valid = 1'b1;
      rsp_in_flit = '0;
      rsp_in_flit.opcode = RSPI_COMP_ACK;
      rsp_in_flit.htrk = TRK_W'($urandom());
    end
    if (!dat_in_valid && $urandom_range(0, 19) == 0) begin
      dat_in_valid = 1'b1;
      dat_in_flit = '0;
      dat_in_flit.opcode = DAT_WRITE_DATA;
      dat_in_flit.htrk = TRK_W'($urandom());
      dat_in_flit.idx = 1'b1;
    end

    // A whole SnpRespData from an agent that a busy job did not snoop: neither
    // flit is stored, and the message is logged once. Its idx 0 flit goes in
    // between the flits of the job's own answers.
    // A stray idx 1 flit is dropped unsent once a new job on its tracker has
    // snooped its agent, because that agent's own answer would take it.
    if (stray_second.size() != 0 && jobs[stray_second[0].htrk].busy &&
        jobs[stray_second[0].htrk].targets[stray_second[0].agent]) begin
      void'(stray_second.pop_front());
    end
    if (!dat_in_valid && stray_second.size() != 0 && $urandom_range(0, 3) == 0) begin
      dat_in_valid = 1'b1;
      dat_in_flit  = stray_second.pop_front();
    end else if (!dat_in_valid && $urandom_range(0, 59) == 0) begin
      int unsigned trk;
      logic [AGENT_W-1:0] agent;
      trk   = $urandom_range(0, JOB_TRACKERS - 1);
      agent = AGENT_W'($urandom());
      if (jobs[trk].busy && !jobs[trk].targets[agent]) begin
        dat_in_valid = 1'b1;
        dat_in_flit = '0;
        dat_in_flit.opcode = DAT_SNP_RESP_DATA;
        dat_in_flit.agent = agent;
        dat_in_flit.htrk = TRK_W'(trk);
        dat_in_flit.state = ST_I;
        dat_in_flit.dirty = 1'b1;
        dat_in_flit.data = {8{$urandom()}};
        stray_second.push_back(dat_in_flit);
        stray_second[$].idx = 1'b1;
        stray_data_sent++;
      end
    end
    if (dat_in_valid && dat_in_flit.opcode == DAT_SNP_RESP_DATA)
      judge_data(dat_in_flit, verdict_expected);
    verdict_due = dat_in_valid;
    count_both();
  endtask

  // Cycles in which both ports owe an event, the case a single port would lose.
  task automatic count_both();
    if (rsp_events.size() != 0 && dat_events.size() != 0 &&
        rsp_events[$].due == cycle + EVENT_DELAY && dat_events[$].due == cycle + EVENT_DELAY)
      both_cycles++;
  endtask

  // UNEXPECTED ANSWERS IN CONSECUTIVE CYCLES
  // Agent 4 sends SnpResp to idle trackers 7 to 10 in 14 cycles in a row. From
  // the fourth cycle DAT in carries four SnpRespData messages of agent 5, two
  // at a time with their flits interleaved. Every one of the 18 answers is
  // reported once, and no flit of the four messages is judged expected.
  task automatic burst_case();
    logic [TRK_W-1:0] dat_trk[8] = '{12, 13, 12, 13, 14, 15, 14, 15};
    logic dat_idx[8] = '{0, 0, 1, 1, 0, 0, 1, 1};
    int unsigned seen_before;
    int unsigned sent_before;

    seen_before = events_seen;
    sent_before = unexpected_sent;
    for (int n = 0; n < 14 + int'(EVENT_DELAY) + 1; n++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      snp.job_valid = 1'b0;
      snp_lcrd = 1'b0;
      lcrd_driven = 1'b0;
      expect_first = 1'b0;
      rsp_in_valid = 1'b0;
      dat_in_valid = 1'b0;
      if (n < 14) begin
        rsp_in_valid = 1'b1;
        rsp_in_flit = '0;
        rsp_in_flit.opcode = RSPI_SNP_RESP;
        rsp_in_flit.src = AGENT_W'(4);
        rsp_in_flit.htrk = TRK_W'(7 + n % 4);
        rsp_in_flit.state = ST_I;
        expect_event(rsp_events, ERR_UNEXPECTED, AGENT_W'(4), TRK_W'(7 + n % 4));
      end
      if (n >= 3 && n < 11) begin
        dat_in_valid = 1'b1;
        dat_in_flit = '0;
        dat_in_flit.opcode = DAT_SNP_RESP_DATA;
        dat_in_flit.agent = AGENT_W'(5);
        dat_in_flit.htrk = dat_trk[n-3];
        dat_in_flit.state = ST_I;
        dat_in_flit.idx = dat_idx[n-3];
      end
      verdict_expected = 1'b0;
      if (dat_in_valid) judge_data(dat_in_flit, 1'b0);
      verdict_due = dat_in_valid;
      count_both();
    end
    if (unexpected_sent - sent_before != 18)
      fail($sformatf("case sent %0d answers, expected 18", unexpected_sent - sent_before));
    if (events_seen - seen_before != 18)
      fail($sformatf("case gave %0d error events, expected 18", events_seen - seen_before));
  endtask

  // STRAY MESSAGES AND LONE FLITS
  // Agents 6 and 7 send nine SnpRespData flits to idle trackers 20 to 23, one
  // every third cycle: a whole message to 20, a lone idx 0 flit to 21, an idx 0
  // flit of agent 7 to 22 followed by an idx 1 flit of agent 6 and then of
  // agent 7, and a whole message to 23 followed by a lone idx 1 flit. Each
  // starts a number afresh with an idx 0 flit, so the six events do not depend
  // on earlier flits. A lone idx 0 flit is reported although no idx 1 follows.
  task automatic stray_case();
    logic [TRK_W-1:0] trk[9] = '{20, 20, 21, 22, 22, 22, 23, 23, 23};
    logic [AGENT_W-1:0] agent[9] = '{6, 6, 6, 7, 6, 7, 6, 6, 6};
    logic idx[9] = '{0, 1, 0, 0, 1, 1, 0, 1, 1};
    int unsigned seen_before;
    int unsigned due_before;

    seen_before = events_seen;
    due_before  = dat_events_due;
    for (int n = 0; n < 3 * 9 + 20; n++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      snp.job_valid = 1'b0;
      snp_lcrd = 1'b0;
      lcrd_driven = 1'b0;
      expect_first = 1'b0;
      rsp_in_valid = 1'b0;
      dat_in_valid = 1'b0;
      if (n % 3 == 0 && n / 3 < 9) begin
        send_stray_first(trk[n/3], agent[n/3]);
        dat_in_flit.idx = idx[n/3];
        judge_data(dat_in_flit, 1'b0);
      end
      verdict_expected = 1'b0;
      verdict_due = dat_in_valid;
      count_both();
    end
    if (dat_events_due - due_before != 6)
      fail($sformatf("model gave %0d stray events, expected 6", dat_events_due - due_before));
    if (events_seen - seen_before != 6)
      fail($sformatf("nine stray flits gave %0d error events, expected 6", events_seen - seen_before
           ));
  endtask

  // Both channels bring an event in every cycle of a long run, with opcode 3
  // and SnpRespFwded on RSP in.
  task automatic burst_both(input int unsigned length);
    int unsigned seen_before;
    int unsigned sent_before;

    seen_before = events_seen;
    sent_before = unexpected_sent;
    for (int n = 0; n < int'(length + EVENT_DELAY) + 1; n++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      snp.job_valid = 1'b0;
      snp_lcrd = 1'b0;
      lcrd_driven = 1'b0;
      expect_first = 1'b0;
      rsp_in_valid = 1'b0;
      dat_in_valid = 1'b0;
      if (n < int'(length)) begin
        rsp_in_valid = 1'b1;
        rsp_in_flit = '0;
        rsp_in_flit.src = AGENT_W'($urandom());
        rsp_in_flit.htrk = TRK_W'($urandom_range(0, NUM_TRACKERS - 1));
        case ($urandom_range(
            0, 2
        ))
          0: rsp_in_flit.opcode = lhn_rspi_op_e'(2'd3);
          1: rsp_in_flit.opcode = RSPI_SNP_RESP_FWDED;
          default: rsp_in_flit.opcode = RSPI_SNP_RESP;
        endcase
        expect_event(rsp_events,
                     rsp_in_flit.opcode == lhn_rspi_op_e'(2'd3) ? ERR_BAD_OPCODE : ERR_UNEXPECTED,
                     rsp_in_flit.src, rsp_in_flit.htrk);
        dat_in_valid = 1'b1;
        dat_in_flit = '0;
        dat_in_flit.opcode = DAT_SNP_RESP_DATA;
        dat_in_flit.agent = AGENT_W'($urandom());
        dat_in_flit.htrk = TRK_W'($urandom_range(0, NUM_TRACKERS - 1));
        dat_in_flit.idx = 1'b1;
      end
      verdict_expected = 1'b0;
      if (dat_in_valid) judge_data(dat_in_flit, 1'b0);
      verdict_due = dat_in_valid;
      count_both();
    end
    if (events_seen - seen_before != unexpected_sent - sent_before)
      fail($sformatf(
           "%0d cycles of two answers gave %0d error events, expected %0d",
           length,
           events_seen - seen_before,
           unexpected_sent - sent_before
           ));
  endtask

  task automatic run_phase(input int unsigned limit, input int unsigned target_jobs);
    credit_limit = limit;
    while (jobs_started < target_jobs) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_inputs(1'b1);
      if (cycle > WATCHDOG) begin
        fail("watchdog");
        return;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    dut_credits = 0;
    csr.agent_out = '0;
    credits_out = 0;
    lcrd_driven = 1'b0;
    expect_first = 1'b0;
    events_seen = 0;
    both_cycles = 0;
    verdict_due = 1'b0;
    verdict_expected = 1'b0;
    verdicts_checked = 0;
    stray_data_sent = 0;
    lone_first_sent = 0;
    open_first_sent = 0;
    twice_sent = 0;
    dat_events_due = 0;
    for (int t = 0; t < NUM_TRACKERS; t++) stray_held[t] = 1'b0;
    for (int t = 0; t < NUM_TRACKERS; t++) jobs[t] = '{default: '0};
    rst_n = 1'b0;
    snp_lcrd = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    rsp_in_flit = '0;
    dat_in_flit = '0;
    snp.job_valid = 1'b0;
    snp.job_trk = '0;
    snp.job_op = SNP_SHARED;
    snp.job_targets = '0;
    snp.job_line = '0;
    snp.job_keep_dirty = 1'b0;
    snp.job_fwd_agent = '0;
    snp.job_fwd_txn = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // few credits: most flits wait in the queue
    run_phase(2, NUM_JOBS / 2);
    // full credits: the first flit goes at once
    run_phase(31, NUM_JOBS);

    // drain
    while ((jobs_done < jobs_started || rsp_events.size() != 0 || dat_events.size() != 0 ||
            stray_second.size() != 0) &&
           cycle < WATCHDOG) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      drive_inputs(1'b0);
    end
    if (jobs_done != jobs_started) fail($sformatf("%0d of %0d jobs done", jobs_done, jobs_started));
    if (first_checked < NUM_JOBS / 4) fail("too few first-flit timing checks");
    if (stray_data_sent < 20) fail($sformatf("%0d stray data answers, too few", stray_data_sent));
    if (lone_first_sent < 20) fail($sformatf("%0d lone idx 0 flits, too few", lone_first_sent));
    if (open_first_sent < 20)
      fail($sformatf("%0d idx 0 flits to open answers, too few", open_first_sent));
    if (twice_sent < 20) fail($sformatf("%0d idx 0 flits beside a SnpResp, too few", twice_sent));

    // every tracker is idle now
    burst_case();
    stray_case();
    burst_both(200);
    if (rsp_events.size() != 0 || dat_events.size() != 0)
      fail($sformatf("%0d error events missing", rsp_events.size() + dat_events.size()));
    if (events_seen != unexpected_sent)
      fail($sformatf("%0d error events for %0d answers", events_seen, unexpected_sent));
    if (both_cycles < 200) fail("too few cycles with events on both ports");

    $display(
        "jobs %0d, flits %0d, first-flit timing checks %0d, unexpected answers %0d (%0d whole stray data answers, %0d lone idx 0, %0d idx 0 to open answers, %0d idx 0 beside SnpResp, %0d DAT-in events), events %0d, cycles with two %0d, verdicts %0d, cycles %0d",
        jobs_started, flits_seen, first_checked, unexpected_sent, stray_data_sent, lone_first_sent,
        open_first_sent, twice_sent, dat_events_due, events_seen, both_cycles, verdicts_checked,
        cycle);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule
