module lhn_mesh
  import lhn_pkg::*;
  import lhn_agent_pkg::*;
  import lhn_rand_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 32
) (
    input logic clk,
    input logic rst_n,

    output logic                        req_valid,
    output lhn_req_flit_t               req_flit,
    input  logic                        req_crd_valid,
    input  logic          [AGENT_W-1:0] req_crd_agent,

    input  logic          snp_valid,
    input  lhn_snp_flit_t snp_flit,
    output logic          snp_lcrd,

    input  logic          rsp_out_valid,
    input  lhn_rsp_flit_t rsp_out_flit,
    output logic          rsp_out_lcrd,

    input  logic          dat_out_valid,
    input  lhn_dat_flit_t dat_out_flit,
    output logic          dat_out_lcrd,

    output logic           rsp_in_valid,
    output lhn_rspi_flit_t rsp_in_flit,
    output logic           dat_in_valid,
    output lhn_dat_flit_t  dat_in_flit
);

  localparam int CH_SNP = 0;
  localparam int CH_RSP = 1;
  localparam int CH_DAT = 2;

  typedef struct {
    lhn_req_flit_t flit;
    lhn_request    owner;
    longint        due;
  } req_item_t;

  typedef struct {
    lhn_snp_flit_t flit;
    longint        due;
  } snp_item_t;

  typedef struct {
    lhn_rsp_flit_t flit;
    longint        due;
  } rsp_item_t;

  typedef struct {
    lhn_rspi_flit_t flit;
    longint         due;
  } rspi_item_t;

  typedef struct {
    lhn_dat_flit_t flit;
    longint        due;
  } dat_item_t;

  // KNOBS
  int init_credits = 16;  // per channel toward the home
  int out_delay_min = 0;  // home to agent
  int out_delay_max = 6;
  int in_delay_min = 0;  // agent to home and agent to agent
  int in_delay_max = 6;
  int req_delay_extra[NUM_AGENTS];  // added to one agent's REQ flits
  int rsp_delay_extra[NUM_AGENTS];  // added to home responses to one agent
  int retry_delay_extra[NUM_AGENTS];  // Retry to one agent, later responses overtake it
  int lcrd_hold_pct = 20;  // chance a due link credit waits a cycle

  // STATE
  longint now;
  req_item_t to_home_req[NUM_AGENTS][$];
  rspi_item_t to_home_rsp[NUM_AGENTS][$];
  dat_item_t to_home_dat[NUM_AGENTS][$];
  snp_item_t to_agent_snp[NUM_AGENTS][$];
  rsp_item_t to_agent_rsp[NUM_AGENTS][$];
  dat_item_t to_agent_dat[NUM_AGENTS][$];
  dat_item_t to_agent_fwd[NUM_AGENTS][$];
  rsp_item_t to_agent_late[NUM_AGENTS][$];
  longint last_due_req[NUM_AGENTS];
  longint last_due_rsp_in[NUM_AGENTS];
  longint last_due_dat_in[NUM_AGENTS];
  longint last_due_snp[NUM_AGENTS];
  longint last_due_rsp_out[NUM_AGENTS];
  longint last_due_dat_out[NUM_AGENTS];
  longint last_due_fwd[NUM_AGENTS];
  int credit_return[3];  // credits owed to the home
  int credit_held[3];  // credits the home holds
  bit lcrd_stop[3];  // no link credit returns on the channel
  bit lcrd_in_reset;  // pulse every link credit while reset is asserted
  bit noise_in_reset;  // random REQ, RSP in and DAT in flits while reset is asserted
  logic [319:0] noise;
  bit reset_flits_on;  // drive the flits below while reset is asserted
  lhn_req_flit_t reset_req;
  lhn_rspi_flit_t reset_rsp;
  int rr_req;
  int rr_rsp;
  int rr_dat;

  // STATISTICS
  longint snoops_seen[8];
  longint snoop_to[NUM_AGENTS];
  longint last_req_port;
  longint first_snp_after_req;
  longint req_flits;
  longint dat_out_flits;
  lhn_snp_flit_t last_snp;
  longint first_crd_after_reset = -1;
  longint first_req_after_reset = -1;
  longint retry_flits;
  longint grant_flits;

  // Flits of one queue keep their order
  function automatic longint after(longint last, int lo, int hi);
    longint due = now + longint'(rand_range(hi, lo));
    return (due < last) ? last : due;
  endfunction

  function automatic void clear();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      to_home_req[a].delete();
      to_home_rsp[a].delete();
      to_home_dat[a].delete();
      to_agent_snp[a].delete();
      to_agent_rsp[a].delete();
      to_agent_dat[a].delete();
      to_agent_fwd[a].delete();
      to_agent_late[a].delete();
      last_due_req[a] = 0;
      last_due_rsp_in[a] = 0;
      last_due_dat_in[a] = 0;
      last_due_snp[a] = 0;
      last_due_rsp_out[a] = 0;
      last_due_dat_out[a] = 0;
      last_due_fwd[a] = 0;
    end
    for (int c = 0; c < 3; c++) begin
      credit_return[c] = init_credits;
      credit_held[c]   = 0;
    end
    rr_req = 0;
    rr_rsp = 0;
    rr_dat = 0;
    first_crd_after_reset = -1;
    first_req_after_reset = -1;
  endfunction

  function automatic void clear_stats();
    foreach (snoops_seen[i]) snoops_seen[i] = 0;
    foreach (snoop_to[i]) snoop_to[i] = 0;
    last_req_port = -1;
    first_snp_after_req = -1;
    req_flits = 0;
    dat_out_flits = 0;
    retry_flits = 0;
    grant_flits = 0;
  endfunction

  function automatic bit idle();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (to_home_req[a].size() != 0 || to_home_rsp[a].size() != 0 || to_home_dat[a].size() != 0 ||
          to_agent_snp[a].size() != 0 || to_agent_rsp[a].size() != 0 ||
          to_agent_dat[a].size() != 0 || to_agent_fwd[a].size() != 0 ||
          to_agent_late[a].size() != 0)
        return 0;
    end
    return 1;
  endfunction

  // Flits toward the home at a set cycle of the mesh, for tests that need exact input timing.
  // They go behind the sender's queued flits and still take their round-robin turn.
  function automatic void rsp_in_at(lhn_rspi_flit_t flit, longint due);
    rspi_item_t item;
    int a = int'(flit.src);
    item.flit = flit;
    item.due = (due < last_due_rsp_in[a]) ? last_due_rsp_in[a] : due;
    last_due_rsp_in[a] = item.due;
    to_home_rsp[a].push_back(item);
  endfunction

  function automatic void dat_in_at(lhn_dat_flit_t flit, longint due);
    dat_item_t item;
    int a = int'(flit.agent);
    item.flit = flit;
    item.due = (due < last_due_dat_in[a]) ? last_due_dat_in[a] : due;
    last_due_dat_in[a] = item.due;
    to_home_dat[a].push_back(item);
  endfunction

  function automatic void take_credit(int ch, string name);
    if (credit_held[ch] == 0)
      tb_error($sformatf("%s flit sent by the home without a link credit", name));
    else credit_held[ch]--;
  endfunction

  // PORT TRACE
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (req_valid)
        $display(
            "%0d REQ  %s agent %0d txn %0d line %h resend %0d",
            now + 1,
            op_name(
                req_flit.opcode
            ),
            req_flit.src,
            req_flit.txn,
            addr_to_line(
                req_flit.addr
            ),
            req_flit.resend
        );
      if (req_crd_valid) $display("%0d CRD  agent %0d", now + 1, req_crd_agent);
      if (snp_valid)
        $display(
            "%0d SNP  op %0d agent %0d htrk %0d line %h kd %0d fwd %0d/%0d",
            now + 1,
            snp_flit.opcode,
            snp_flit.tgt,
            snp_flit.htrk,
            snp_flit.line,
            snp_flit.keep_dirty,
            snp_flit.fwd_agent,
            snp_flit.fwd_txn
        );
      if (rsp_out_valid)
        $display(
            "%0d RSP  op %0d agent %0d txn %0d htrk %0d state %0d prio %0d",
            now + 1,
            rsp_out_flit.opcode,
            rsp_out_flit.tgt,
            rsp_out_flit.txn,
            rsp_out_flit.htrk,
            rsp_out_flit.state,
            rsp_out_flit.prio
        );
      if (dat_out_valid)
        $display(
            "%0d DAT  op %0d agent %0d txn %0d htrk %0d state %0d idx %0d poison %h",
            now + 1,
            dat_out_flit.opcode,
            dat_out_flit.agent,
            dat_out_flit.txn,
            dat_out_flit.htrk,
            dat_out_flit.state,
            dat_out_flit.idx,
            dat_out_flit.poison
        );
      if (rsp_in_valid)
        $display(
            "%0d RSPI op %0d agent %0d htrk %0d state %0d fwd_dirty %0d",
            now + 1,
            rsp_in_flit.opcode,
            rsp_in_flit.src,
            rsp_in_flit.htrk,
            rsp_in_flit.state,
            rsp_in_flit.fwd_dirty
        );
      if (dat_in_valid)
        $display(
            "%0d DATI op %0d agent %0d txn %0d htrk %0d state %0d dirty %0d fwded %0d cancel %0d idx %0d",
            now + 1,
            dat_in_flit.opcode,
            dat_in_flit.agent,
            dat_in_flit.txn,
            dat_in_flit.htrk,
            dat_in_flit.state,
            dat_in_flit.dirty,
            dat_in_flit.fwded,
            dat_in_flit.cancel,
            dat_in_flit.idx
        );
    end
  end

  initial begin
    trace = $test$plusargs("trace");
    foreach (req_delay_extra[a]) req_delay_extra[a] = 0;
    foreach (rsp_delay_extra[a]) rsp_delay_extra[a] = 0;
    foreach (retry_delay_extra[a]) retry_delay_extra[a] = 0;
    clear();
    clear_stats();
    now = 0;
  end

  lhn_rand rng = new(1);

  always @(posedge clk) begin
    active = rng;
    if (!rst_n) begin
      clear();
      req_valid <= 1'b0;
      req_flit <= '0;
      rsp_in_valid <= 1'b0;
      rsp_in_flit <= '0;
      dat_in_valid <= 1'b0;
      dat_in_flit <= '0;
      snp_lcrd <= lcrd_in_reset;
      rsp_out_lcrd <= lcrd_in_reset;
      dat_out_lcrd <= lcrd_in_reset;
      if (noise_in_reset) begin
        for (int w = 0; w < 10; w++) noise[w*32+:32] = rand32();
        req_valid <= 1'b1;
        req_flit <= noise[$bits(lhn_req_flit_t)-1:0];
        rsp_in_valid <= 1'b1;
        rsp_in_flit <= noise[$bits(lhn_rspi_flit_t)-1:0];
        dat_in_valid <= 1'b1;
        dat_in_flit <= noise[$bits(lhn_dat_flit_t)-1:0];
      end
      if (reset_flits_on) begin
        req_valid <= 1'b1;
        req_flit <= reset_req;
        rsp_in_valid <= 1'b1;
        rsp_in_flit <= reset_rsp;
      end
      now = now + 1;
    end else begin
      now = now + 1;

      // REQUEST FLIT ON THE PORT THIS EDGE
      if (req_valid) begin
        req_flits++;
        last_req_port = now;
        first_snp_after_req = -1;
        if (first_req_after_reset < 0) first_req_after_reset = now;
      end

      // FROM THE HOME
      if (req_crd_valid) begin
        if (first_crd_after_reset < 0) first_crd_after_reset = now;
        if (int'(req_crd_agent) >= NUM_AGENTS)
          tb_error($sformatf("request credit for agent %0d", req_crd_agent));
        else agents[req_crd_agent].credits++;
      end
      if (snp_valid) begin
        snp_item_t item;
        take_credit(CH_SNP, "SNP");
        snoops_seen[snp_flit.opcode]++;
        last_snp = snp_flit;
        if (first_snp_after_req < 0 && last_req_port >= 0) first_snp_after_req = now;
        if (int'(snp_flit.tgt) >= NUM_AGENTS) begin
          tb_error($sformatf("snoop to agent %0d", snp_flit.tgt));
        end else begin
          snoop_to[snp_flit.tgt]++;
          item.flit = snp_flit;
          item.due = after(last_due_snp[snp_flit.tgt], out_delay_min, out_delay_max);
          last_due_snp[snp_flit.tgt] = item.due;
          to_agent_snp[snp_flit.tgt].push_back(item);
        end
      end
      if (rsp_out_valid) begin
        rsp_item_t item;
        take_credit(CH_RSP, "RSP");
        if (rsp_out_flit.opcode == RSP_RETRY) retry_flits++;
        if (rsp_out_flit.opcode == RSP_CREDIT_GRANT) grant_flits++;
        if (int'(rsp_out_flit.tgt) >= NUM_AGENTS) begin
          tb_error($sformatf("response to agent %0d", rsp_out_flit.tgt));
        end else if (rsp_out_flit.opcode == RSP_RETRY && retry_delay_extra[rsp_out_flit.tgt] != 0) begin
          item.flit = rsp_out_flit;
          item.due  = now + longint'(retry_delay_extra[rsp_out_flit.tgt]);
          to_agent_late[rsp_out_flit.tgt].push_back(item);
        end else begin
          automatic int extra = rsp_delay_extra[rsp_out_flit.tgt];
          item.flit = rsp_out_flit;
          item.due = after(last_due_rsp_out[rsp_out_flit.tgt], out_delay_min + extra,
                           out_delay_max + extra);
          last_due_rsp_out[rsp_out_flit.tgt] = item.due;
          to_agent_rsp[rsp_out_flit.tgt].push_back(item);
        end
      end
      if (dat_out_valid) begin
        dat_item_t item;
        take_credit(CH_DAT, "DAT");
        dat_out_flits++;
        if (int'(dat_out_flit.agent) >= NUM_AGENTS) begin
          tb_error($sformatf("data to agent %0d", dat_out_flit.agent));
        end else begin
          item.flit = dat_out_flit;
          item.due = after(last_due_dat_out[dat_out_flit.agent], out_delay_min, out_delay_max);
          last_due_dat_out[dat_out_flit.agent] = item.due;
          to_agent_dat[dat_out_flit.agent].push_back(item);
        end
      end

      // DELIVERY TO THE AGENTS
      for (int a = 0; a < NUM_AGENTS; a++) begin
        agents[a].now = now;
        while (to_agent_snp[a].size() != 0 && to_agent_snp[a][0].due <= now) begin
          begin
            automatic snp_item_t item = to_agent_snp[a].pop_front();
            agents[a].recv_snp(item.flit);
          end
          credit_return[CH_SNP]++;
        end
        while (to_agent_rsp[a].size() != 0 && to_agent_rsp[a][0].due <= now) begin
          begin
            automatic rsp_item_t item = to_agent_rsp[a].pop_front();
            agents[a].recv_rsp(item.flit);
          end
          credit_return[CH_RSP]++;
        end
        while (to_agent_dat[a].size() != 0 && to_agent_dat[a][0].due <= now) begin
          begin
            automatic dat_item_t item = to_agent_dat[a].pop_front();
            agents[a].recv_dat(item.flit);
          end
          credit_return[CH_DAT]++;
        end
        while (to_agent_fwd[a].size() != 0 && to_agent_fwd[a][0].due <= now) begin
          automatic dat_item_t item = to_agent_fwd[a].pop_front();
          agents[a].recv_dat(item.flit);
        end
        while (to_agent_late[a].size() != 0 && to_agent_late[a][0].due <= now) begin
          begin
            automatic rsp_item_t item = to_agent_late[a].pop_front();
            agents[a].recv_rsp(item.flit);
          end
          credit_return[CH_RSP]++;
        end
      end

      // AGENTS
      for (int a = 0; a < NUM_AGENTS; a++) begin
        agents[a].step(now);
        while (agents[a].req_out.size() != 0) begin
          req_item_t item;
          item.flit = agents[a].req_out.pop_front();
          item.owner = agents[a].req_out_owner.pop_front();
          item.due = after(last_due_req[a], in_delay_min + req_delay_extra[a],
                           in_delay_max + req_delay_extra[a]);
          last_due_req[a] = item.due;
          to_home_req[a].push_back(item);
        end
        while (agents[a].rsp_out.size() != 0) begin
          rspi_item_t item;
          item.flit = agents[a].rsp_out.pop_front();
          item.due = after(last_due_rsp_in[a], in_delay_min, in_delay_max);
          last_due_rsp_in[a] = item.due;
          to_home_rsp[a].push_back(item);
        end
        while (agents[a].dat_out.size() != 0) begin
          automatic dat_msg_t msg = agents[a].dat_out.pop_front();
          dat_item_t item;
          item.flit = msg.flit;
          if (msg.to_agent) begin
            automatic int target = int'(msg.flit.agent);
            if (target >= NUM_AGENTS) begin
              tb_error($sformatf("agent %0d forwards to agent %0d", a, target));
            end else begin
              item.due = after(last_due_fwd[target], in_delay_min, in_delay_max);
              last_due_fwd[target] = item.due;
              to_agent_fwd[target].push_back(item);
            end
          end else begin
            item.due = after(last_due_dat_in[a], in_delay_min, in_delay_max);
            last_due_dat_in[a] = item.due;
            to_home_dat[a].push_back(item);
          end
        end
      end

      // TOWARD THE HOME, ONE FLIT A CYCLE ON EACH CHANNEL
      req_valid <= 1'b0;
      for (int k = 0; k < NUM_AGENTS; k++) begin
        automatic int a = (rr_req + k) % NUM_AGENTS;
        if (to_home_req[a].size() != 0 && to_home_req[a][0].due <= now) begin
          automatic req_item_t item = to_home_req[a].pop_front();
          req_valid <= 1'b1;
          req_flit  <= item.flit;
          agents[a].at_port(item.owner, now + 1);
          rr_req = (a + 1) % NUM_AGENTS;
          break;
        end
      end
      rsp_in_valid <= 1'b0;
      for (int k = 0; k < NUM_AGENTS; k++) begin
        automatic int a = (rr_rsp + k) % NUM_AGENTS;
        if (to_home_rsp[a].size() != 0 && to_home_rsp[a][0].due <= now) begin
          rsp_in_valid <= 1'b1;
          begin
            automatic rspi_item_t item = to_home_rsp[a].pop_front();
            rsp_in_flit <= item.flit;
            if (item.flit.opcode == RSPI_COMP_ACK) agents[a].last_message_sent();
          end
          rr_rsp = (a + 1) % NUM_AGENTS;
          break;
        end
      end
      dat_in_valid <= 1'b0;
      for (int k = 0; k < NUM_AGENTS; k++) begin
        automatic int a = (rr_dat + k) % NUM_AGENTS;
        if (to_home_dat[a].size() != 0 && to_home_dat[a][0].due <= now) begin
          dat_in_valid <= 1'b1;
          begin
            automatic dat_item_t item = to_home_dat[a].pop_front();
            dat_in_flit <= item.flit;
            // An atomic operand (dirty and cancel clear) is not the end of its request
            if (item.flit.opcode == DAT_WRITE_DATA && item.flit.idx &&
                (item.flit.dirty || item.flit.cancel))
              agents[a].last_message_sent();
          end
          rr_dat = (a + 1) % NUM_AGENTS;
          break;
        end
      end

      // LINK CREDITS
      snp_lcrd <= 1'b0;
      rsp_out_lcrd <= 1'b0;
      dat_out_lcrd <= 1'b0;
      if (credit_return[CH_SNP] != 0 && !lcrd_stop[CH_SNP] && rand_range(99) >= lcrd_hold_pct) begin
        credit_return[CH_SNP]--;
        credit_held[CH_SNP]++;
        snp_lcrd <= 1'b1;
      end
      if (credit_return[CH_RSP] != 0 && !lcrd_stop[CH_RSP] && rand_range(99) >= lcrd_hold_pct) begin
        credit_return[CH_RSP]--;
        credit_held[CH_RSP]++;
        rsp_out_lcrd <= 1'b1;
      end
      if (credit_return[CH_DAT] != 0 && !lcrd_stop[CH_DAT] && rand_range(99) >= lcrd_hold_pct) begin
        credit_return[CH_DAT]--;
        credit_held[CH_DAT]++;
        dat_out_lcrd <= 1'b1;
      end
    end
    active = null;
  end

endmodule
