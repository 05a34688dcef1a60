// Request ingress: credits, per-agent buffers, Retry and resends, and the P1 candidate.
module lhn_ingress
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS  = 32,
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic clk,
    input logic rst_n,

    input  logic                        req_valid,
    input  lhn_req_flit_t               req_flit,
    output logic                        req_crd_valid,
    output logic          [AGENT_W-1:0] req_crd_agent,

    lhn_ingress_if.ingress p1,
    lhn_csr_if.ingress     csr
);

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned BLK_STAGES = 5;  // P2 to P6
  localparam int unsigned LATER_W = BLK_STAGES - 1;  // P3 to P6
  localparam int unsigned SLOTS = REQ_CREDITS;
  localparam int unsigned CNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned RESEND_SLOTS = MAX_OUTSTANDING;  // an agent holds no more grants
  localparam int unsigned RS_CNT_W = $clog2(RESEND_SLOTS + 1);
  localparam int unsigned HEAD_WAIT = 64;  // refused cycles at the head before Retry
  localparam int unsigned WAIT_W = $clog2(HEAD_WAIT + 1);

  typedef logic [NUM_AGENTS-1:0] agent_vec_t;

  // Bit i is set when some bit below i is set (log-depth prefix OR).
  function automatic agent_vec_t lower_any(input agent_vec_t vec);
    agent_vec_t below;
    below = vec << 1;
    for (int shift = 1; shift < int'(NUM_AGENTS); shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic agent_vec_t lowest_one(input agent_vec_t vec);
    return vec & ~lower_any(vec);
  endfunction

  function automatic agent_vec_t rr_pick(input agent_vec_t vec, input agent_vec_t mask);
    agent_vec_t upper;
    upper = vec & mask;
    return (|upper) ? lowest_one(upper) : lowest_one(vec);
  endfunction

  function automatic logic [AGENT_W-1:0] encode(input agent_vec_t onehot);
    logic [AGENT_W-1:0] idx;
    idx = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      if (onehot[a]) idx = idx | AGENT_W'(a);
    end
    return idx;
  endfunction

  // Requests that an agent in removal may no longer make.
  function automatic logic refused_op(input lhn_req_op_e opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_ATOMIC};
  endfunction

  // INPUT REGISTER (cycle 0)
  logic             in_valid_q;
  lhn_ingress_req_t in_req_q;
  agent_vec_t       in_agent_q;  // one-hot source, empty for an unknown agent
  lhn_ingress_req_t in_req_d;
  agent_vec_t       in_agent_d;

  always_comb begin
    in_req_d      = '0;
    in_req_d.flit = req_flit;
    in_req_d.set  = set_index(addr_to_line(req_flit.addr), SET_W);
    in_req_d.bank = set_bank(in_req_d.set);
    in_agent_d    = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      in_agent_d[a] = req_valid && (req_flit.src == AGENT_W'(a));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_agent_q <= '0;
    end else begin
      in_valid_q <= req_valid;
      in_agent_q <= in_agent_d;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) in_req_q <= in_req_d;
  end

  // AGENT STATE
  // Packed so synthesis keeps the slots as flops. They are all read at once,
  // and the unpacked form was inferred as a RAM.
  lhn_ingress_req_t [NUM_AGENTS-1:0][SLOTS-1:0] slot_q;
  logic [NUM_AGENTS-1:0][SLOTS-1:0][LATER_W-1:0] slot_later_q;  // set equals P3..P6
  lhn_ingress_req_t [NUM_AGENTS-1:0][RESEND_SLOTS-1:0] rs_slot_q;
  logic [NUM_AGENTS-1:0][RESEND_SLOTS-1:0][LATER_W-1:0] rs_later_q;
  logic [CNT_W-1:0] count_q[NUM_AGENTS];
  logic [RS_CNT_W-1:0] rs_count_q[NUM_AGENTS];
  logic [WAIT_W-1:0] wait_q[NUM_AGENTS];  // refused cycles of the buffer head
  agent_vec_t rr_mask_q;
  agent_vec_t retry_mask_q;

  // RETRY QUEUE AND GRANTS
  logic admit_high;
  logic admit_low;
  logic short_high;
  logic short_low;
  logic retry_room;
  logic retry_valid;
  logic [AGENT_W-1:0] retry_agent;
  logic retry_prio;
  logic [TXN_W-1:0] retry_txn;
  logic resend_granted;
  logic resend_use;
  logic resend_void;
  logic resend_take;
  logic reject_resend;
  logic retry_msg_valid;
  lhn_rsp_flit_t retry_msg;
  logic retry_msg_take;
  logic [NUM_AGENTS-1:0] retry_pending;

  // FLIT CHECKS
  agent_vec_t has_credit;
  agent_vec_t buf_empty;
  agent_vec_t rs_empty;
  logic in_opcode_ok;
  logic in_resend;
  logic in_credit;
  logic in_allowed;  // credit, or grant for a resend
  agent_vec_t in_consume;  // flit takes the agent's credit
  agent_vec_t in_accept;  // flit goes to the agent's buffer
  agent_vec_t rs_accept;  // resend goes to the agent's resend slots
  agent_vec_t removing;
  agent_vec_t out;
  logic in_out;  // flit from an agent that is out

  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      buf_empty[a] = count_q[a] == '0;
      rs_empty[a]  = rs_count_q[a] == '0;
    end
    removing     = csr.agent_removing[NUM_AGENTS-1:0];
    out          = csr.agent_out[NUM_AGENTS-1:0];
    in_out       = |(in_agent_q & out);
    in_opcode_ok = !(in_req_q.flit.opcode[2] && in_req_q.flit.opcode[1]);
    in_resend    = in_req_q.flit.resend;
    in_credit    = |(in_agent_q & has_credit);
    in_allowed   = !in_out && (in_resend ? resend_granted : in_credit);
    in_consume   = in_resend ? '0 : (in_agent_q & has_credit & ~out);
    in_accept    = in_opcode_ok ? in_consume : '0;
    rs_accept    = (in_resend && resend_granted && in_opcode_ok && !in_out) ? in_agent_q : '0;
    resend_use   = in_valid_q && in_resend && resend_granted && !in_out;
    resend_void  = resend_use && !in_opcode_ok;
  end

  // ELIGIBILITY
  // Stored requests keep their set compares against P3..P6 from the cycle
  // before, because the passes in P2..P5 move one stage on every cycle. Only
  // the compare against P2 is made live, which keeps blk_set[4:1] off the path.
  // Set upper bits are zero at every filter size and drop out in synthesis.
  logic [BLK_STAGES-1:0] in_hit;
  logic in_eligible;
  logic slot_p2_hit[NUM_AGENTS][SLOTS];
  logic rs_p2_hit[NUM_AGENTS][RESEND_SLOTS];
  agent_vec_t head_eligible;
  agent_vec_t rs_eligible;
  agent_vec_t head_admit;
  agent_vec_t head_short;  // too few trackers unallocated for the head's class
  agent_vec_t head_present;
  agent_vec_t expired;
  agent_vec_t credit_req;
  agent_vec_t head_req;
  agent_vec_t head_reject;  // buffer head refused with CompErr
  agent_vec_t rs_reject;  // resend refused with CompErr
  logic in_reject;

  always_comb begin
    for (int stage = 0; stage < int'(BLK_STAGES); stage++) begin
      in_hit[stage] = in_req_q.set == p1.blk_set[stage];
    end
    in_eligible = !(|(in_hit & p1.blk_set_valid)) && !p1.blk_bank[in_req_q.bank];

    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      for (int s = 0; s < int'(SLOTS); s++) begin
        slot_p2_hit[a][s] = slot_q[a][s].set == p1.blk_set[0];
      end
      for (int s = 0; s < int'(RESEND_SLOTS); s++) begin
        rs_p2_hit[a][s] = rs_slot_q[a][s].set == p1.blk_set[0];
      end
      head_eligible[a] = !(slot_p2_hit[a][0] && p1.blk_set_valid[0])
          && !(|(slot_later_q[a][0] & p1.blk_set_valid[BLK_STAGES-1:1]))
          && !p1.blk_bank[slot_q[a][0].bank];
      rs_eligible[a] = !rs_empty[a] && !(rs_p2_hit[a][0] && p1.blk_set_valid[0])
          && !(|(rs_later_q[a][0] & p1.blk_set_valid[BLK_STAGES-1:1]))
          && !p1.blk_bank[rs_slot_q[a][0].bank];
      head_admit[a] = (buf_empty[a] ? in_req_q.flit.prio : slot_q[a][0].flit.prio) ?
          admit_high : admit_low;
      head_short[a] = (buf_empty[a] ? in_req_q.flit.prio : slot_q[a][0].flit.prio) ?
          short_high : short_low;
      expired[a] = wait_q[a] == WAIT_W'(HEAD_WAIT);
    end

    // A removing agent's requests that would take ownership or data are
    // refused at the head. A head that already waits for Retry is retried.
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      head_reject[a] = removing[a] && !buf_empty[a] && refused_op(slot_q[a][0].flit.opcode) &&
          !expired[a];
      rs_reject[a] = removing[a] && !rs_empty[a] && refused_op(rs_slot_q[a][0].flit.opcode);
    end
    in_reject = refused_op(in_req_q.flit.opcode);

    head_present = ~buf_empty | in_accept;
    credit_req = ((~buf_empty & head_eligible & ~head_reject) |
        (buf_empty & in_accept & ~(removing & {NUM_AGENTS{in_reject}}) & {NUM_AGENTS{in_eligible}}))
        & head_admit & ~expired;
    head_req = (rs_eligible & ~rs_reject) | credit_req;
  end

  // CANDIDATE
  // An agent offers its oldest resend when that one is eligible, and its
  // buffer head otherwise.
  agent_vec_t       grant;
  agent_vec_t       lock_q;  // starved agent that goes first, empty when none
  logic             lock_win;
  agent_vec_t       taken;
  agent_vec_t       taken_resend;
  agent_vec_t       taken_credit;
  logic             grant_resend;
  logic             grant_bypass;
  lhn_ingress_req_t head_sel;
  lhn_ingress_req_t resend_sel;

  always_comb begin
    lock_win     = |(lock_q & head_req);
    grant        = lock_win ? lock_q : rr_pick(head_req, rr_mask_q);
    grant_resend = |(grant & rs_eligible & ~rs_reject);
    grant_bypass = |(grant & buf_empty);
    head_sel     = '0;
    resend_sel   = '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (grant[a]) head_sel = head_sel | slot_q[a][0];
      if (grant[a]) resend_sel = resend_sel | rs_slot_q[a][0];
    end
    taken        = p1.cand_take ? grant : '0;
    taken_resend = taken & rs_eligible & ~rs_reject;
    taken_credit = taken & ~(rs_eligible & ~rs_reject);
    resend_take  = |taken_resend;
  end

  assign p1.cand_valid = |head_req;
  assign p1.cand       = grant_resend ? resend_sel : (grant_bypass ? in_req_q : head_sel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_mask_q <= '0;
    end else if (p1.cand_take && !lock_win) begin
      rr_mask_q <= lower_any(grant);
    end
  end

  // STARVED AGENTS
  // Round-robin does not bound the wait of an agent whose head is eligible
  // only now and then, because other agents on its set may win each of those
  // cycles. An agent passed over PASS_LIMIT times is starved. One starved agent
  // at a time holds the lock and wins every cycle in which it has a candidate,
  // and the lock goes round-robin over the starved agents. A lock grant leaves
  // the round-robin pointer where it was, so that no agent loses its turn to it.
  localparam int unsigned PASS_LIMIT = NUM_AGENTS;  // never reached while round-robin serves the agent
  localparam int unsigned PASS_W = $clog2(PASS_LIMIT + 1);

  logic [PASS_W-1:0] passed_q[NUM_AGENTS];  // candidate cycles lost to another agent
  agent_vec_t starved;
  agent_vec_t lock_mask_q;
  agent_vec_t lock_pick;
  agent_vec_t idle;
  logic lock_release;

  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      starved[a] = passed_q[a] == PASS_W'(PASS_LIMIT);
    end
    idle         = buf_empty & rs_empty;
    lock_release = |(lock_q & (taken | idle));
    lock_pick    = rr_pick(starved & ~taken & ~idle, lock_mask_q);
  end

  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_passed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        passed_q[a] <= '0;
      end else if (taken[a] || idle[a]) begin
        passed_q[a] <= '0;
      end else if (head_req[a] && p1.cand_take && !starved[a]) begin
        passed_q[a] <= passed_q[a] + PASS_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_q      <= '0;
      lock_mask_q <= '0;
    end else if (lock_release) begin
      lock_q <= '0;
    end else if (lock_q == '0 && lock_pick != '0) begin
      lock_q      <= lock_pick;
      lock_mask_q <= lower_any(lock_pick);
    end
  end

  // RETRY OF EXPIRED HEADS
  // One head gets Retry a cycle, round-robin over the expired agents. An
  // expired head is no longer offered to P1.
  agent_vec_t retry_pick;
  agent_vec_t retried;

  always_comb begin
    retry_pick  = rr_pick(expired, retry_mask_q);
    retry_valid = |expired;
    retried     = retry_room ? retry_pick : '0;
    retry_agent = encode(retry_pick);
    retry_prio  = 1'b0;
    retry_txn   = '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (retry_pick[a]) begin
        retry_prio = retry_prio | slot_q[a][0].flit.prio;
        retry_txn  = retry_txn | slot_q[a][0].flit.txn;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_mask_q <= '0;
    end else if (|retried) begin
      retry_mask_q <= lower_any(retried);
    end
  end

  lhn_ingress_retry #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_retry (
      .clk           (clk),
      .rst_n         (rst_n),
      .free_count    (p1.free_count),
      .cand_take     (p1.cand_take),
      .resend_take   (resend_take),
      .dma_wait      (p1.dma_wait),
      .dma_took      (p1.dma_took),
      .dma_admit     (p1.dma_admit),
      .resend_drop   (reject_resend),
      .admit_high    (admit_high),
      .admit_low     (admit_low),
      .short_high    (short_high),
      .short_low     (short_low),
      .retry_room    (retry_room),
      .retry_valid   (retry_valid),
      .retry_agent   (retry_agent),
      .retry_prio    (retry_prio),
      .retry_txn     (retry_txn),
      .resend_agent  (in_req_q.flit.src),
      .resend_prio   (in_req_q.flit.prio),
      .resend_granted(resend_granted),
      .resend_use    (resend_use),
      .resend_void   (resend_void),
      .msg_valid     (retry_msg_valid),
      .msg           (retry_msg),
      .msg_take      (retry_msg_take),
      .agent_pending (retry_pending)
  );

  // COMPERR FOR REFUSED REQUESTS
  agent_vec_t reject_head;  // buffer head leaves with CompErr
  agent_vec_t reject_rs;  // resend leaves with CompErr
  logic [NUM_AGENTS-1:0][TXN_W-1:0] head_txn;
  logic [NUM_AGENTS-1:0][TXN_W-1:0] rs_txn;

  always_comb begin
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      head_txn[a] = slot_q[a][0].flit.txn;
      rs_txn[a]   = rs_slot_q[a][0].flit.txn;
    end
  end

  lhn_ingress_reject #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_reject (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_reject    (head_reject),
      .rs_reject      (rs_reject),
      .head_txn       (head_txn),
      .rs_txn         (rs_txn),
      .reject_head    (reject_head),
      .reject_rs      (reject_rs),
      .retry_msg_valid(retry_msg_valid),
      .retry_msg      (retry_msg),
      .retry_msg_take (retry_msg_take),
      .msg_valid      (p1.msg_valid),
      .msg            (p1.msg),
      .msg_take       (p1.msg_take)
  );

  assign reject_resend = |reject_rs;

  // BUFFERS
  logic [LATER_W-1:0] in_later_next;

  assign in_later_next = in_hit[LATER_W-1:0];

  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_agent
    logic pop;
    logic push;
    logic leave;  // the buffer head is taken or retried
    logic [CNT_W-1:0] kept;  // entries left after the pop

    assign leave = taken_credit[a] || retried[a] || reject_head[a];

    always_comb begin
      pop  = leave && !buf_empty[a];
      push = in_accept[a] && !(taken_credit[a] && buf_empty[a]);
      kept = count_q[a] - CNT_W'(pop);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[a] <= '0;
      end else begin
        count_q[a] <= kept + CNT_W'(push);
      end
    end

    for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
      localparam int unsigned SLOT = s;
      localparam int unsigned ABOVE = (SLOT + 1 < SLOTS) ? SLOT + 1 : SLOT;

      logic move_up;
      logic write_in;

      assign move_up  = pop && (SLOT + 1 < SLOTS);
      assign write_in = push && (kept == CNT_W'(SLOT));

      always_ff @(posedge clk) begin
        if (write_in) begin
          slot_q[a][SLOT]       <= in_req_q;
          slot_later_q[a][SLOT] <= in_later_next;
        end else if (move_up) begin
          slot_q[a][SLOT]       <= slot_q[a][ABOVE];
          slot_later_q[a][SLOT] <= {slot_later_q[a][ABOVE][LATER_W-2:0], slot_p2_hit[a][ABOVE]};
        end else begin
          slot_later_q[a][SLOT] <= {slot_later_q[a][SLOT][LATER_W-2:0], slot_p2_hit[a][SLOT]};
        end
      end
    end

    // HEAD TIMER
    // Counts the cycles in which the head is refused for want of trackers.
    // A head refused only because the queue or a grant goes first, or held
    // by the set interlock or by other agents, does not count.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q[a] <= '0;
      end else if (leave) begin
        wait_q[a] <= '0;
      end else if (head_present[a] && !head_admit[a] && head_short[a] && !expired[a] &&
                   !head_reject[a]) begin
        wait_q[a] <= wait_q[a] + WAIT_W'(1);
      end
    end

    // RESEND SLOTS
    logic rs_pop;
    logic rs_push;
    logic [RS_CNT_W-1:0] rs_kept;

    always_comb begin
      rs_pop  = taken_resend[a] || reject_rs[a];
      rs_push = rs_accept[a];
      rs_kept = rs_count_q[a] - RS_CNT_W'(rs_pop);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rs_count_q[a] <= '0;
      end else begin
        rs_count_q[a] <= rs_kept + RS_CNT_W'(rs_push);
      end
    end

    for (genvar s = 0; s < int'(RESEND_SLOTS); s++) begin : g_resend
      localparam int unsigned SLOT = s;
      localparam int unsigned ABOVE = (SLOT + 1 < RESEND_SLOTS) ? SLOT + 1 : SLOT;

      logic move_up;
      logic write_in;

      assign move_up  = rs_pop && (SLOT + 1 < RESEND_SLOTS);
      assign write_in = rs_push && (rs_kept == RS_CNT_W'(SLOT));

      always_ff @(posedge clk) begin
        if (write_in) begin
          rs_slot_q[a][SLOT]  <= in_req_q;
          rs_later_q[a][SLOT] <= in_later_next;
        end else if (move_up) begin
          rs_slot_q[a][SLOT]  <= rs_slot_q[a][ABOVE];
          rs_later_q[a][SLOT] <= {rs_later_q[a][ABOVE][LATER_W-2:0], rs_p2_hit[a][ABOVE]};
        end else begin
          rs_later_q[a][SLOT] <= {rs_later_q[a][SLOT][LATER_W-2:0], rs_p2_hit[a][SLOT]};
        end
      end
    end
  end

  // CREDITS
  lhn_ingress_credit #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (csr.init_done),
      .out          (out),
      .buffered     (count_q),
      .consume      (in_consume),
      .taken        (taken_credit),
      .retried      (retried),
      .refused      (reject_head),
      .malformed    (in_opcode_ok ? '0 : in_consume),
      .has_credit   (has_credit),
      .req_crd_valid(req_crd_valid),
      .req_crd_agent(req_crd_agent)
  );

  // AGENTS WITH REQUESTS HELD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.agent_ingress_busy <= '0;
    end else begin
      csr.agent_ingress_busy <= MAX_AGENTS'(~buf_empty | ~rs_empty | in_agent_q | retry_pending);
    end
  end

  // ERROR EVENTS
  // A source outside NUM_AGENTS never holds a credit or a grant and logs as a
  // flit without one.
  lhn_err_evt_t err_d;

  always_comb begin
    err_d       = '0;
    err_d.valid = in_valid_q && (!in_allowed || !in_opcode_ok);
    err_d.code  = in_out ? ERR_AGENT_OFF : (in_allowed ? ERR_BAD_OPCODE : ERR_NO_CREDIT);
    err_d.agent = in_req_q.flit.src;
    err_d.line  = addr_to_line(in_req_q.flit.addr);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.err_ingress <= '0;
    end else begin
      csr.err_ingress <= err_d;
    end
  end

endmodule
