// Request ingress: credits, per-agent buffers, admission order, Retry and resends, and the P1 candidate.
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
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned FRESH = NUM_AGENTS * SLOTS;
  localparam int unsigned CNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned RESEND_SLOTS = MAX_OUTSTANDING;  // an agent holds no more grants
  localparam int unsigned RS_PTR_W = $clog2(RESEND_SLOTS);
  localparam int unsigned RS_CNT_W = $clog2(RESEND_SLOTS + 1);
  localparam int unsigned RESENDS = NUM_AGENTS * RESEND_SLOTS;
  localparam int unsigned ROWS = FRESH + RESENDS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned FRESH_W = $clog2(FRESH);
  localparam int unsigned RESEND_W = $clog2(RESENDS);
  localparam int unsigned HEAD_WAIT = 64;  // refused cycles at the head before Retry
  localparam int unsigned WAIT_W = $clog2(HEAD_WAIT + 1);

  typedef logic [NUM_AGENTS-1:0] agent_vec_t;

  // Request fields that only P1 reads, kept in the register file.
  typedef struct packed {
    logic [PA_W-1:0] addr;
    lhn_req_op_e     opcode;
    lhn_atomic_op_e  atomic_op;
    logic [2:0]      atomic_size;
  } payload_t;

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

  // SLOT STATE
  // Only what eligibility, age and the retry decision read every cycle is
  // kept in flops. Fresh slot f of agent a is a*SLOTS+s, and resend slot r is
  // a*RESEND_SLOTS+i. Both index the payload rows.
  logic [FRESH-1:0] fresh_valid_q;
  logic [FRESH-1:0] fresh_prio_q;
  logic [FRESH-1:0] fresh_refuse_q;  // refused while the agent is in removal
  logic [FRESH-1:0][SET_W_MAX-1:0] fresh_set_q;
  logic [FRESH-1:0][TXN_W-1:0] fresh_txn_q;
  logic [FRESH-1:0][LATER_W-1:0] fresh_later_q;  // set equals P3..P6
  logic [NUM_AGENTS-1:0][SLOT_W-1:0] head_slot_q;
  logic [CNT_W-1:0] count_q[NUM_AGENTS];
  logic [RESENDS-1:0] rs_prio_q;
  logic [RESENDS-1:0] rs_refuse_q;
  logic [RESENDS-1:0][SET_W_MAX-1:0] rs_set_q;
  logic [RESENDS-1:0][TXN_W-1:0] rs_txn_q;
  logic [RESENDS-1:0][LATER_W-1:0] rs_later_q;
  logic [NUM_AGENTS-1:0][RS_PTR_W-1:0] rs_head_q;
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
  logic [SET_W_MAX-1:0] retry_set;
  logic [NUM_AGENTS-1:0][1:0] pair_queued;
  logic resend_granted;
  logic resend_use;
  logic resend_void;
  logic resend_take;
  logic [SET_W_MAX-1:0] resend_take_set;
  logic reject_resend;
  logic [SET_W_MAX-1:0] reject_resend_set;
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
  logic [NUM_AGENTS-1:0][RS_PTR_W-1:0] rs_tail;  // next free resend slot, wrapping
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

  // HEADS
  logic [NUM_AGENTS-1:0][SLOT_W-1:0] second_slot;
  logic [NUM_AGENTS-1:0][FRESH_W-1:0] head_fresh;  // fresh slot of the buffer head
  logic [NUM_AGENTS-1:0][ROW_W-1:0] head_row;
  logic [NUM_AGENTS-1:0][ROW_W-1:0] rs_head_row;
  logic [NUM_AGENTS-1:0][SET_W_MAX-1:0] head_set;
  logic [NUM_AGENTS-1:0][SET_W_MAX-1:0] rs_head_set;
  agent_vec_t head_prio;
  agent_vec_t head_refuse;
  agent_vec_t rs_head_refuse;
  logic [NUM_AGENTS-1:0][TXN_W-1:0] head_txn;
  logic [NUM_AGENTS-1:0][TXN_W-1:0] rs_txn;
  logic [FRESH-1:0] fresh_oldest;
  agent_vec_t head_oldest;  // no older waiting fresh request on the head's set
  logic [NUM_AGENTS-1:0][LATER_W-1:0] head_later;
  logic [NUM_AGENTS-1:0][LATER_W-1:0] rs_head_later;
  logic [FRESH-1:0] fresh_p2_hit;
  logic [RESENDS-1:0] rs_p2_hit;

  always_comb begin
    for (int f = 0; f < int'(FRESH); f++) begin
      fresh_p2_hit[f] = fresh_set_q[f] == p1.blk_set[0];
    end
    for (int r = 0; r < int'(RESENDS); r++) begin
      rs_p2_hit[r] = rs_set_q[r] == p1.blk_set[0];
    end
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      logic [ FRESH_W-1:0] fresh_row;
      logic [RESEND_W-1:0] resend_row;
      fresh_row = FRESH_W'(a * int'(SLOTS)) + FRESH_W'(head_slot_q[a]);
      resend_row = RESEND_W'(a * int'(RESEND_SLOTS)) + RESEND_W'(rs_head_q[a]);
      second_slot[a] = head_slot_q[a] + SLOT_W'(1);
      head_fresh[a] = fresh_row;
      head_row[a] = ROW_W'(head_fresh[a]);
      rs_head_row[a] = ROW_W'(FRESH) + ROW_W'(resend_row);
      head_set[a] = fresh_set_q[fresh_row];
      head_prio[a] = fresh_prio_q[fresh_row];
      head_refuse[a] = fresh_refuse_q[fresh_row];
      head_txn[a] = fresh_txn_q[fresh_row];
      head_later[a] = {fresh_later_q[fresh_row][LATER_W-2:0], fresh_p2_hit[fresh_row]};
      head_oldest[a] = fresh_oldest[fresh_row];
      rs_head_set[a] = rs_set_q[resend_row];
      rs_head_refuse[a] = rs_refuse_q[resend_row];
      rs_txn[a] = rs_txn_q[resend_row];
      rs_head_later[a] = {rs_later_q[resend_row][LATER_W-2:0], rs_p2_hit[resend_row]};
    end
  end

  // ELIGIBILITY FOR THE NEXT CYCLE
  // The candidate is chosen a cycle ahead, while its payload is read. Passes
  // in P2..P5 now are in P3..P6 next cycle, and the pass now in P5 writes its
  // bank next cycle. The pass that P1 takes now is checked when the candidate
  // is offered.
  logic [BANKS-1:0] bank_next;
  agent_vec_t head_free_next;
  agent_vec_t rs_free_next;
  agent_vec_t head_admit;
  agent_vec_t expired;
  agent_vec_t retry_ok;  // oldest on its set and its pair not queued
  agent_vec_t head_reject;  // buffer head refused with CompErr
  agent_vec_t rs_reject;  // resend refused with CompErr
  agent_vec_t fresh_req;
  agent_vec_t rs_req;
  agent_vec_t head_req;

  always_comb begin
    bank_next = p1.blk_set_valid[LATER_W-1] ? (BANKS'(1) << set_bank(p1.blk_set[LATER_W-1])) : '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      head_free_next[a] = !(|(head_later[a] & p1.blk_set_valid[LATER_W-1:0]))
          && !bank_next[set_bank(head_set[a])];
      rs_free_next[a] = !(|(rs_head_later[a] & p1.blk_set_valid[LATER_W-1:0]))
          && !bank_next[set_bank(rs_head_set[a])];
      head_admit[a] = head_prio[a] ? admit_high : admit_low;
      expired[a] = wait_q[a] == WAIT_W'(HEAD_WAIT);
      retry_ok[a] = !buf_empty[a] && expired[a] && head_oldest[a] && !pair_queued[a][head_prio[a]];

      // A removing agent's requests that would take ownership or data are
      // refused at the head. A head that already waits for Retry is retried.
      head_reject[a] = removing[a] && !buf_empty[a] && head_refuse[a] && !expired[a];
      rs_reject[a] = removing[a] && !rs_empty[a] && rs_head_refuse[a];
    end
    fresh_req = ~buf_empty & head_free_next & head_admit & head_oldest & ~expired & ~head_reject;
    rs_req = ~rs_empty & rs_free_next & ~rs_reject;
  end

  // CANDIDATE REGISTER
  // An agent offers its oldest resend, or else its buffer head when that is
  // the oldest waiting fresh request on its set and the admission rule lets
  // it in. The choice is registered with the payload read, held while P1
  // does not take it, and checked again against this cycle's interlock and
  // admission before it is offered.
  logic cand_valid_q;
  agent_vec_t cand_agent_q;
  logic cand_resend_q;
  logic cand_lock_q;  // chosen by the starved-agent lock
  logic [ROW_W-1:0] cand_row_q;
  lhn_ingress_req_t cand_req;
  logic cand_live;  // registered candidate offered to P1
  logic cand_load;
  agent_vec_t pick;
  logic pick_lock;
  logic pick_resend;
  logic [ROW_W-1:0] pick_row;
  agent_vec_t pick_mask;
  agent_vec_t lock_q;  // starved agent that goes first, empty when none
  payload_t payload_rd;
  logic [$bits(payload_t)-1:0] payload_rdata;
  logic [BLK_STAGES-1:0] cand_hit;
  logic cand_expired;
  logic cand_admit;
  logic cand_refused;
  logic [FRESH_W-1:0] cand_fresh;
  logic [RESEND_W-1:0] cand_rs;

  always_comb begin
    cand_req = '0;
    payload_rd = payload_t'(payload_rdata);
    cand_req.flit.opcode = payload_rd.opcode;
    cand_req.flit.src = encode(cand_agent_q);
    cand_req.flit.addr = payload_rd.addr;
    cand_req.flit.atomic_op = payload_rd.atomic_op;
    cand_req.flit.atomic_size = payload_rd.atomic_size;
    cand_req.flit.resend = cand_resend_q;
    cand_expired = |(cand_agent_q & expired);
    cand_fresh = FRESH_W'(cand_row_q);
    cand_rs = RESEND_W'(cand_row_q - ROW_W'(FRESH));
    if (cand_resend_q) begin
      cand_req.flit.txn  = rs_txn_q[cand_rs];
      cand_req.flit.prio = rs_prio_q[cand_rs];
      cand_req.set       = rs_set_q[cand_rs];
      cand_refused       = |(cand_agent_q & rs_reject);
    end else begin
      cand_req.flit.txn  = fresh_txn_q[cand_fresh];
      cand_req.flit.prio = fresh_prio_q[cand_fresh];
      cand_req.set       = fresh_set_q[cand_fresh];
      cand_refused       = |(cand_agent_q & removing) && fresh_refuse_q[cand_fresh];
    end
    cand_req.bank = set_bank(cand_req.set);
    for (int stage = 0; stage < int'(BLK_STAGES); stage++) begin
      cand_hit[stage] = cand_req.set == p1.blk_set[stage];
    end
    cand_admit = cand_resend_q || (cand_req.flit.prio ? admit_high : admit_low);
    cand_live = cand_valid_q && !(|(cand_hit & p1.blk_set_valid)) && !p1.blk_bank[cand_req.bank]
        && cand_admit && !cand_refused && !(cand_expired && !cand_resend_q);
  end

  assign cand_load = !cand_live || p1.cand_take;

  always_comb begin
    // The live candidate is assumed taken: its agent is left out and the
    // pointer moves past it.
    head_req = (rs_req | fresh_req) & ~(cand_live ? cand_agent_q : '0);
    pick_mask = (cand_live && !cand_lock_q) ? lower_any(cand_agent_q) : rr_mask_q;
    pick_lock = |(lock_q & head_req);
    pick = pick_lock ? lock_q : rr_pick(head_req, pick_mask);
    pick_resend = |(pick & rs_req);
    pick_row = '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (pick[a]) pick_row = pick_row | (pick_resend ? rs_head_row[a] : head_row[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else if (cand_load) begin
      cand_valid_q <= |pick;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_load) begin
      cand_agent_q  <= pick;
      cand_resend_q <= pick_resend;
      cand_lock_q   <= pick_lock;
      cand_row_q    <= pick_row;
    end
  end

  // PAYLOAD REGISTER FILE
  // The read address follows the candidate register, so the data is valid in
  // every cycle the candidate waits at P1. A row is written only while its
  // slot is empty, so it is never read and written in one cycle.
  logic                 payload_wen;
  logic     [ROW_W-1:0] payload_waddr;
  payload_t             payload_wr;

  always_comb begin
    payload_wr.addr        = in_req_q.flit.addr;
    payload_wr.opcode      = in_req_q.flit.opcode;
    payload_wr.atomic_op   = in_req_q.flit.atomic_op;
    payload_wr.atomic_size = in_req_q.flit.atomic_size;
  end

  lhn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .clk  (clk),
      .wen  (payload_wen),
      .waddr(payload_waddr),
      .wdata(payload_wr),
      .ren  (cand_load ? (|pick) : cand_valid_q),
      .raddr(cand_load ? pick_row : cand_row_q),
      .rdata(payload_rdata)
  );

  // BYPASS
  // A request for an agent with an empty buffer meets P1 in the cycle after
  // it arrives, when no registered candidate is offered and no fresh request
  // on its set waits.
  logic [BLK_STAGES-1:0] in_hit;
  logic in_eligible;
  logic in_reject;
  logic in_set_busy;  // a waiting fresh request is on the set
  logic in_admit;
  logic bypass_ok;

  always_comb begin
    for (int stage = 0; stage < int'(BLK_STAGES); stage++) begin
      in_hit[stage] = in_req_q.set == p1.blk_set[stage];
    end
    in_eligible = !(|(in_hit & p1.blk_set_valid)) && !p1.blk_bank[in_req_q.bank];
    in_reject = refused_op(in_req_q.flit.opcode);
    in_admit = in_req_q.flit.prio ? admit_high : admit_low;
    bypass_ok = !cand_live && |(in_accept & buf_empty) && !(|(in_accept & removing) && in_reject)
        && in_eligible && in_admit && !in_set_busy;
  end

  assign p1.cand_valid = cand_live || bypass_ok;
  assign p1.cand       = cand_live ? cand_req : in_req_q;

  // TAKES
  agent_vec_t taken;
  agent_vec_t taken_resend;
  agent_vec_t taken_credit;

  always_comb begin
    taken           = p1.cand_take ? (cand_live ? cand_agent_q : in_agent_q) : '0;
    taken_resend    = (p1.cand_take && cand_live && cand_resend_q) ? cand_agent_q : '0;
    taken_credit    = taken & ~taken_resend;
    resend_take     = |taken_resend;
    resend_take_set = cand_req.set;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_mask_q <= '0;
    end else if (p1.cand_take && !(cand_live && cand_lock_q)) begin
      rr_mask_q <= lower_any(taken);
    end
  end

  // STARVED AGENTS
  // Round-robin does not bound the wait of an agent whose head is eligible
  // only now and then, because other agents on its set may win each of those
  // cycles. An agent passed over PASS_LIMIT times is starved. One starved agent
  // at a time holds the lock and is chosen in every cycle in which it has a
  // candidate, and the lock goes round-robin over the starved agents. A lock
  // take leaves the round-robin pointer where it was, so that no agent loses
  // its turn to it.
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
      end else if ((fresh_req[a] || rs_req[a]) && p1.cand_take && !starved[a]) begin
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
  // One head gets Retry a cycle, round-robin over the expired agents whose
  // head is the oldest waiting fresh request on its set and whose pair is
  // not queued. An expired head is no longer offered to P1.
  agent_vec_t retry_pick;
  agent_vec_t retried;

  always_comb begin
    retry_pick  = rr_pick(retry_ok, retry_mask_q);
    retry_valid = |retry_ok;
    retried     = retry_room ? retry_pick : '0;
    retry_agent = encode(retry_pick);
    retry_prio  = 1'b0;
    retry_txn   = '0;
    retry_set   = '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (retry_pick[a]) begin
        retry_prio = retry_prio | head_prio[a];
        retry_txn  = retry_txn | head_txn[a];
        retry_set  = retry_set | head_set[a];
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
      .clk            (clk),
      .rst_n          (rst_n),
      .free_count     (p1.free_count),
      .cand_take      (p1.cand_take),
      .resend_take    (resend_take),
      .dma_wait       (p1.dma_wait),
      .dma_took       (p1.dma_took),
      .dma_admit      (p1.dma_admit),
      .resend_drop    (reject_resend),
      .resend_take_set(resend_take_set),
      .resend_drop_set(reject_resend_set),
      .admit_high     (admit_high),
      .admit_low      (admit_low),
      .short_high     (short_high),
      .short_low      (short_low),
      .retry_room     (retry_room),
      .retry_valid    (retry_valid),
      .retry_agent    (retry_agent),
      .retry_prio     (retry_prio),
      .retry_txn      (retry_txn),
      .retry_set      (retry_set),
      .pair_queued    (pair_queued),
      .resend_agent   (in_req_q.flit.src),
      .resend_prio    (in_req_q.flit.prio),
      .resend_granted (resend_granted),
      .resend_use     (resend_use),
      .resend_void    (resend_void),
      .resend_set     (in_req_q.set),
      .msg_valid      (retry_msg_valid),
      .msg            (retry_msg),
      .msg_take       (retry_msg_take),
      .agent_pending  (retry_pending)
  );

  // COMPERR FOR REFUSED REQUESTS
  agent_vec_t reject_head;  // buffer head leaves with CompErr
  agent_vec_t reject_rs;  // resend leaves with CompErr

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

  always_comb begin
    reject_resend = |reject_rs;
    reject_resend_set = '0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (reject_rs[a]) reject_resend_set = reject_resend_set | rs_head_set[a];
    end
  end

  // FRESH SLOTS
  logic [LATER_W-1:0] in_later_next;
  logic [FRESH-1:0] fresh_leave;
  logic [FRESH-1:0] fresh_push;
  logic push_any;
  agent_vec_t head_present;
  agent_vec_t queue_refused;  // refused only because the queue or a grant goes first
  agent_vec_t turn_q;  // the refused head that counts this cycle
  agent_vec_t leave;  // the buffer head is taken, retried or refused

  assign in_later_next = in_hit[LATER_W-1:0];

  always_comb begin
    leave = taken_credit | retried | reject_head;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      for (int s = 0; s < int'(SLOTS); s++) begin
        fresh_leave[a*int'(SLOTS)+s] = leave[a] && !buf_empty[a] && (head_slot_q[a] == SLOT_W'(s));
      end
    end
  end

  assign push_any     = |fresh_push;
  assign head_present = ~buf_empty | in_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) turn_q <= '0;
    else turn_q <= rr_pick(queue_refused, lower_any(turn_q));
  end

  for (genvar a = 0; a < int'(NUM_AGENTS); a++) begin : g_agent
    logic pop;
    logic push;
    logic [SLOT_W-1:0] head_next;
    logic [CNT_W-1:0] kept;  // entries left after the pop
    logic [SLOT_W-1:0] write_slot;

    always_comb begin
      pop        = leave[a] && !buf_empty[a];
      push       = in_accept[a] && !(taken_credit[a] && buf_empty[a]);
      kept       = count_q[a] - CNT_W'(pop);
      head_next  = pop ? second_slot[a] : head_slot_q[a];
      write_slot = head_next + SLOT_W'(kept);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q[a]     <= '0;
        head_slot_q[a] <= '0;
      end else begin
        count_q[a]     <= kept + CNT_W'(push);
        head_slot_q[a] <= head_next;
      end
    end

    for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
      localparam int unsigned F = a * SLOTS + s;

      assign fresh_push[F] = push && (write_slot == SLOT_W'(s));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          fresh_valid_q[F] <= 1'b0;
        end else if (fresh_push[F]) begin
          fresh_valid_q[F] <= 1'b1;
        end else if (fresh_leave[F]) begin
          fresh_valid_q[F] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (fresh_push[F]) begin
          fresh_prio_q[F]   <= in_req_q.flit.prio;
          fresh_refuse_q[F] <= in_reject;
          fresh_set_q[F]    <= in_req_q.set;
          fresh_txn_q[F]    <= in_req_q.flit.txn;
          fresh_later_q[F]  <= in_later_next;
        end else begin
          fresh_later_q[F] <= {fresh_later_q[F][LATER_W-2:0], fresh_p2_hit[F]};
        end
      end
    end

    // HEAD TIMER
    // Counts the cycles in which too few trackers are unallocated for the
    // head's class, and the cycles of a head held back by an older request
    // on its set while the low class is short. A head refused only because
    // the queue or a grant goes first counts in its turn, one such head a
    // cycle, so it is bounded without the waiting heads refilling a draining
    // queue together. Cycles lost to the interlock or to other agents do not
    // count.
    logic held_by_age;
    logic short_own;
    logic counts;

    always_comb begin
      held_by_age = buf_empty[a] ? in_set_busy : !head_oldest[a];
      short_own = (buf_empty[a] ? in_req_q.flit.prio : head_prio[a]) ? short_high : short_low;
      queue_refused[a] = head_present[a] && !expired[a] && !head_reject[a] && !short_own &&
          !(buf_empty[a] ? in_admit : head_admit[a]);
      counts = head_present[a] && !expired[a] && !head_reject[a] &&
          (short_own || (held_by_age && short_low) || (queue_refused[a] && turn_q[a]));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q[a] <= '0;
      end else if (leave[a]) begin
        wait_q[a] <= '0;
      end else if (counts) begin
        wait_q[a] <= wait_q[a] + WAIT_W'(1);
      end
    end

    // RESEND SLOTS
    logic rs_pop;
    logic rs_push;
    logic [RS_CNT_W-1:0] rs_kept;
    logic [RS_PTR_W-1:0] rs_write;

    always_comb begin
      rs_pop   = taken_resend[a] || reject_rs[a];
      rs_push  = rs_accept[a];
      rs_kept  = rs_count_q[a] - RS_CNT_W'(rs_pop);
      rs_write = rs_head_q[a] + RS_PTR_W'(rs_count_q[a]);
    end

    assign rs_tail[a] = rs_write;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rs_count_q[a] <= '0;
        rs_head_q[a]  <= '0;
      end else begin
        rs_count_q[a] <= rs_kept + RS_CNT_W'(rs_push);
        rs_head_q[a]  <= rs_head_q[a] + RS_PTR_W'(rs_pop);
      end
    end

    for (genvar s = 0; s < int'(RESEND_SLOTS); s++) begin : g_resend
      localparam int unsigned R = a * RESEND_SLOTS + s;

      logic write_in;

      assign write_in = rs_push && (rs_write == RS_PTR_W'(s));

      always_ff @(posedge clk) begin
        if (write_in) begin
          rs_prio_q[R]   <= in_req_q.flit.prio;
          rs_refuse_q[R] <= in_reject;
          rs_set_q[R]    <= in_req_q.set;
          rs_txn_q[R]    <= in_req_q.flit.txn;
          rs_later_q[R]  <= in_later_next;
        end else begin
          rs_later_q[R] <= {rs_later_q[R][LATER_W-2:0], rs_p2_hit[R]};
        end
      end
    end
  end

  // PAYLOAD WRITE
  always_comb begin
    payload_wen   = 1'b0;
    payload_waddr = '0;
    for (int f = 0; f < int'(FRESH); f++) begin
      if (fresh_push[f]) begin
        payload_wen   = 1'b1;
        payload_waddr = ROW_W'(f);
      end
    end
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (rs_accept[a]) begin
        payload_wen   = 1'b1;
        payload_waddr = ROW_W'(FRESH) + ROW_W'(a * int'(RESEND_SLOTS)) + ROW_W'(rs_tail[a]);
      end
    end
  end

  // AGE ORDER
  lhn_ingress_age #(
      .SLOTS(FRESH)
  ) u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_valid   (fresh_valid_q),
      .slot_set     (fresh_set_q),
      .slot_leave   (fresh_leave),
      .push         (push_any),
      .push_slot    (fresh_push),
      .push_set     (in_req_q.set),
      .push_set_busy(in_set_busy),
      .oldest       (fresh_oldest)
  );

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
