module lhn_port_monitor
  import lhn_pkg::*;
  import lhn_ref_pkg::*;
#(
    parameter int unsigned FILTER_SETS  = 4096,
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned NUM_AGENTS   = 32,
    parameter int unsigned S_AXI_ID_W   = 8
) (
    input logic clk,
    input logic rst_n,

    // REQ IN AND REQUEST CREDIT RETURN
    input logic                        req_valid,
    input lhn_req_flit_t               req_flit,
    input logic                        req_crd_valid,
    input logic          [AGENT_W-1:0] req_crd_agent,

    // SNP OUT
    input logic          snp_valid,
    input lhn_snp_flit_t snp_flit,
    input logic          snp_lcrd,

    // RSP OUT
    input logic          rsp_out_valid,
    input lhn_rsp_flit_t rsp_out_flit,
    input logic          rsp_out_lcrd,

    // DAT OUT
    input logic          dat_out_valid,
    input lhn_dat_flit_t dat_out_flit,
    input logic          dat_out_lcrd,

    // RSP IN AND DAT IN
    input logic           rsp_in_valid,
    input lhn_rspi_flit_t rsp_in_flit,
    input logic           dat_in_valid,
    input lhn_dat_flit_t  dat_in_flit,

    // AXI4 MEMORY MASTER
    input logic [         TRK_W-1:0] m_axi_awid,
    input logic [          PA_W-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [   FLIT_DATA_W-1:0] m_axi_wdata,
    input logic [    FLIT_BYTES-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic [WORDS_PER_FLIT-1:0] m_axi_wuser,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [         TRK_W-1:0] m_axi_bid,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [         TRK_W-1:0] m_axi_arid,
    input logic [          PA_W-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic [               3:0] m_axi_arcache,
    input logic [               2:0] m_axi_arprot,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [         TRK_W-1:0] m_axi_rid,
    input logic [   FLIT_DATA_W-1:0] m_axi_rdata,
    input logic [               1:0] m_axi_rresp,
    input logic                      m_axi_rlast,
    input logic [WORDS_PER_FLIT-1:0] m_axi_ruser,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,

    // AXI4 I/O-COHERENT SLAVE
    input logic [ S_AXI_ID_W-1:0] s_axi_awid,
    input logic [       PA_W-1:0] s_axi_awaddr,
    input logic [            7:0] s_axi_awlen,
    input logic [            2:0] s_axi_awsize,
    input logic [            1:0] s_axi_awburst,
    input logic                   s_axi_awlock,
    input logic [            3:0] s_axi_awcache,
    input logic [            2:0] s_axi_awprot,
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic [FLIT_DATA_W-1:0] s_axi_wdata,
    input logic [ FLIT_BYTES-1:0] s_axi_wstrb,
    input logic                   s_axi_wlast,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [ S_AXI_ID_W-1:0] s_axi_bid,
    input logic [            1:0] s_axi_bresp,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [ S_AXI_ID_W-1:0] s_axi_arid,
    input logic [       PA_W-1:0] s_axi_araddr,
    input logic [            7:0] s_axi_arlen,
    input logic [            2:0] s_axi_arsize,
    input logic [            1:0] s_axi_arburst,
    input logic                   s_axi_arlock,
    input logic [            3:0] s_axi_arcache,
    input logic [            2:0] s_axi_arprot,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [ S_AXI_ID_W-1:0] s_axi_rid,
    input logic [FLIT_DATA_W-1:0] s_axi_rdata,
    input logic [            1:0] s_axi_rresp,
    input logic                   s_axi_rlast,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,

    // APB
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    input logic irq
);

  // LIMITS
  localparam int unsigned TXNS = 1 << TXN_W;
  localparam int unsigned LINK_CREDITS_MAX = (1 << LINK_CRD_W) - 1;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned MAX_WRITES = 32;
  localparam logic [7:0] AXI_LEN = 8'd1;  // two beats a line
  localparam logic [2:0] AXI_SIZE = 3'd5;  // 32 bytes a beat
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam int unsigned SWEEP_CYCLES = FILTER_SETS / BANKS;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam int unsigned AW_W = TRK_W + PA_W + 8 + 3 + 2 + 4 + 3;
  localparam int unsigned W_W = FLIT_DATA_W + FLIT_BYTES + 1 + WORDS_PER_FLIT;
  localparam int unsigned SB_W = S_AXI_ID_W + 2;
  localparam int unsigned SR_W = S_AXI_ID_W + FLIT_DATA_W + 3;
  localparam logic [11:0] REG_MODE = 12'h004;
  localparam logic [11:0] REG_AGENT_EN = 12'h008;
  localparam logic [11:0] REG_FLUSH_CTRL = 12'h03C;
  localparam int unsigned RETRY_WAIT = 64;  // cycles at the ingress head before Retry

  // REQUEST RECORDS
  typedef struct packed {
    logic               open;
    logic               retried;
    logic               resent;          // arrived on a CreditGrant
    logic               admitted;        // the home has shown that it took the request
    lhn_req_op_e        op;
    logic               prio;
    logic [LINE_W-1:0]  line;
    logic [63:0]        req_cycle;
    logic [63:0]        first_cycle;     // first acceptance, kept across retries
    logic [31:0]        transfer_base;   // ownership transfers on the line at the first REQ flit
    logic [TRK_W-1:0]   htrk;
    logic [1:0]         home_finals;
    logic               comp_err;
    logic               fwd_possible;
    logic               fwd_unique;
    logic               fwd_done;
    logic               fwd_answered;
    logic               acked;
    logic               ack_window;
    logic               data_half;
    lhn_state_e         data_state;
    logic               go_write;
    logic               write_half;
    logic               snooped;
    logic               owner_granted;   // its ownership transfer is counted
    logic [31:0]        seq;             // acceptance order, kept across retries
    logic [15:0]        set;
    logic [31:0]        hist;            // its row in the admission history
    logic [31:0]        grant_seq;       // order of the grant that its resend uses
    logic [63:0]        passed_cycle;    // a younger request of its set showed admission
    logic               passed_on_line;
    logic               retried_past;    // a younger request of its set got Retry
    logic [AGENT_W-1:0] passer_agent;
    logic [TXN_W-1:0]   passer_txn;
  } request_t;

  typedef struct packed {
    logic                      valid;
    lhn_snp_op_e               op;
    logic [LINE_W-1:0]         line;
    logic                      fwd;
    logic [AGENT_W-1:0]        fwd_agent;
    logic [TXN_W-1:0]          fwd_txn;
    logic                      data_half;
    logic [WORDS_PER_FLIT-1:0] half_poison;
  } snoop_t;

  request_t                requests         [  MAX_AGENTS]                        [        TXNS];
  snoop_t                  snoops           [  MAX_AGENTS]                        [MAX_TRACKERS];
  logic                    ack_valid        [  MAX_AGENTS]                        [MAX_TRACKERS];
  logic        [TXN_W-1:0] ack_txn          [  MAX_AGENTS]                        [MAX_TRACKERS];
  logic                    write_valid      [  MAX_AGENTS]                        [MAX_TRACKERS];
  logic        [TXN_W-1:0] write_txn        [  MAX_AGENTS]                        [MAX_TRACKERS];
  int                      open_count       [  MAX_AGENTS];
  longint                  out_seen_at      [  MAX_AGENTS];
  longint                  message_at       [  MAX_AGENTS];
  longint                  response_at      [  MAX_AGENTS]                        [        TXNS];
  int                      req_credits      [  MAX_AGENTS];
  int                      retry_waiting    [  MAX_AGENTS]                        [           2];
  int                      grant_waiting    [  MAX_AGENTS]                        [           2];
  int unsigned             transfers        [logic          [        LINE_W-1:0]];
  lhn_state_e              port_state       [logic          [AGENT_W+LINE_W-1:0]];

  // LINK AND AXI STATE
  int                      snp_credits;
  int                      rsp_credits;
  int                      dat_credits;
  logic                    read_busy        [MAX_TRACKERS];
  logic                    write_busy       [MAX_TRACKERS];
  logic                    read_beat        [MAX_TRACKERS];
  int                      reads_out;
  int                      writes_out;
  int                      aw_count;
  int                      w_bursts;
  logic                    w_beat;
  logic                    aw_wait;
  logic                    w_wait;
  logic                    ar_wait;
  logic                    sb_wait;
  logic                    sr_wait;
  logic        [ AW_W-1:0] aw_payload_q;
  logic        [  W_W-1:0] w_payload_q;
  logic        [ AW_W-1:0] ar_payload_q;
  logic        [ SB_W-1:0] sb_payload_q;
  logic        [ SR_W-1:0] sr_payload_q;

  // RESULTS
  longint                  cycle_count;
  int                      error_count;
  int                      dropped_requests;
  longint                  snoop_latencies  [           $];
  longint                  last_latency;
  int unsigned             worst_transfers;
  logic                    in_reset;
  longint                  since_reset;
  int                      initial_returns;
  int                      input_errors;
  logic                    inputs_may_fail;
  logic                    dma_write_seen;
  // AW IDs whose W beats are due, and the strobes and poison of finished W bursts
  int                      w_ids            [           $];
  longint                  w_done           [           $];
  longint                  w_strobes;
  int                      w_poison;

  // REPORTING
  function automatic void fail(string text);
    error_count++;
    lhn_ref::error($sformatf("port cycle %0d: %s", cycle_count, text));
  endfunction

  // Broken agent, mesh or memory input. An error test that injects these turns them into notes.
  function automatic void bad_input(string text);
    input_errors++;
    if (inputs_may_fail) $display("LHN-MON note cycle %0d: input %s", cycle_count, text);
    else fail($sformatf("input %s", text));
  endfunction

  function automatic string req_name(int agent, int txn);
    return $sformatf(
        "agent %0d txn %0d (%s line 0x%011h)",
        agent,
        txn,
        requests[agent][txn].op.name(),
        requests[agent][txn].line
    );
  endfunction

  // MESSAGES TO AN AGENT THAT IS OUT
  // Out comes only when the slice has no message left for the agent, so from the
  // test's view of AGENT_OUT until AGENT_EN is set again nothing may go to it.
  function automatic void message_to(int agent, string what);
    message_at[agent] = cycle_count;
    if (lhn_home_agent_status(agent) == 2)
      fail($sformatf(
           "%s to agent %0d, which the test saw out at cycle %0d", what, agent, out_seen_at[agent]
           ));
  endfunction

  // RETRY QUEUE SEEN AT THE PORTS
  int retry_queue[$];  // agent * 2 + class, first-retry order
  int retries_pending;
  longint last_unblocked;
  int retry_flits;
  int grant_flits;
  int resend_flits;
  longint admit_wait_max;  // REQ flit to the first sign of admission

  // ADMISSION ORDER SEEN AT THE PORTS
  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int PASS_SLACK = 16;  // Retry decision to RSP port, at most
  typedef struct {
    int agent;
    int txn;
    logic [LINE_W-1:0] line;
    logic prio;
    longint accepted;
    longint admitted;  // first sign of admission, of the request or of its resend
    longint retried;  // first Retry
  } history_t;
  bit order_checks;
  int unsigned accept_seq;
  int unsigned grant_seq;
  longint fresh_waiting[$];  // seq, agent and txn of fresh requests with no sign of admission
  longint granted_waiting[$];  // the same for granted requests whose resend is not admitted
  longint pair_retried[MAX_AGENTS*2][$];  // retried requests of a pair in Retry order
  history_t history[$];
  int order_violations;

  // STATE CLEAR
  function automatic void clear_state();
    for (int a = 0; a < MAX_AGENTS; a++) begin
      for (int t = 0; t < TXNS; t++) requests[a][t] = '0;
      for (int h = 0; h < MAX_TRACKERS; h++) begin
        snoops[a][h] = '0;
        ack_valid[a][h] = 1'b0;
        write_valid[a][h] = 1'b0;
        ack_txn[a][h] = '0;
        write_txn[a][h] = '0;
      end
      open_count[a]  = 0;
      req_credits[a] = 0;
      out_seen_at[a] = -1;
      message_at[a]  = -1;
      for (int t = 0; t < TXNS; t++) response_at[a][t] = -1;
      retry_waiting[a][0] = 0;
      retry_waiting[a][1] = 0;
      grant_waiting[a][0] = 0;
      grant_waiting[a][1] = 0;
    end
    retry_queue.delete();
    fresh_waiting.delete();
    granted_waiting.delete();
    foreach (pair_retried[p]) pair_retried[p].delete();
    retries_pending = 0;
    last_unblocked  = cycle_count;
    for (int h = 0; h < MAX_TRACKERS; h++) begin
      read_busy[h]  = 1'b0;
      write_busy[h] = 1'b0;
      read_beat[h]  = 1'b0;
    end
    transfers.delete();
    port_state.delete();
    snp_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    reads_out = 0;
    writes_out = 0;
    aw_count = 0;
    w_bursts = 0;
    w_ids.delete();
    w_done.delete();
    w_beat = 1'b0;
    aw_wait = 1'b0;
    w_wait = 1'b0;
    ar_wait = 1'b0;
    sb_wait = 1'b0;
    sr_wait = 1'b0;
    since_reset = 0;
    initial_returns = 0;
    dma_write_seen = 1'b0;
    lhn_home_reset();
  endfunction

  initial begin
    cycle_count = 0;
    error_count = 0;
    dropped_requests = 0;
    retry_flits = 0;
    grant_flits = 0;
    resend_flits = 0;
    admit_wait_max = 0;
    order_checks = $test$plusargs("admission_order");
    accept_seq = 0;
    grant_seq = 0;
    order_violations = 0;
    last_latency = -1;
    worst_transfers = 0;
    in_reset = 1'b0;
    input_errors = 0;
    inputs_may_fail = 1'b0;
    clear_state();
  end

  // OWNERSHIP SEEN AT THE PORTS
  // Agents report I as soon as a WriteBack leaves the cache, so whether a WriteBack is the
  // owner's comes from the grants and snoop answers seen here, as the filter would record them.
  function automatic void set_port_state(int agent, logic [LINE_W-1:0] line, lhn_state_e state);
    if (state == ST_I) port_state.delete({AGENT_W'(agent), line});
    else port_state[{AGENT_W'(agent), line}] = state;
  endfunction

  function automatic lhn_state_e get_port_state(int agent, logic [LINE_W-1:0] line);
    return port_state.exists({AGENT_W'(agent), line}) ? port_state[{AGENT_W'(agent), line}] : ST_I;
  endfunction

  function automatic void forwarded(int agent, int txn);
    requests[agent][txn].fwd_done = 1'b1;
    set_port_state(agent, requests[agent][txn].line, requests[agent][txn].fwd_unique ? ST_E : ST_S);
  endfunction

  // REQUEST CLOSE
  function automatic void close_request(int agent, int txn);
    requests[agent][txn] = '0;
    open_count[agent]--;
  endfunction

  // OWNERSHIP TRANSFERS
  // A transfer is the home's grant of E or M: the CompData or Comp(M) it sends, or the
  // SnpUniqueFwd that has the owner forward the line. A request counts the transfers of
  // its line from its first REQ flit, kept across retries, to its own grant.
  function automatic void ownership_granted(int agent, int txn);
    logic [LINE_W-1:0] line;
    int unsigned now_transfers;
    // An owner that does not forward leaves the grant to the home's CompData.
    if (requests[agent][txn].owner_granted) return;
    requests[agent][txn].owner_granted = 1'b1;
    line = requests[agent][txn].line;
    now_transfers = transfers.exists(line) ? transfers[line] : 0;
    if (now_transfers - requests[agent][txn].transfer_base > worst_transfers)
      worst_transfers = now_transfers - requests[agent][txn].transfer_base;
    transfers[line] = now_transfers + 1;
  endfunction

  // A read or upgrade ends after one final response, the CompAck and the answer of any Fwd snoop.
  function automatic void try_close(int agent, int txn);
    request_t r;
    r = requests[agent][txn];
    if (!r.open) return;
    if (r.comp_err) begin
      close_request(agent, txn);
      return;
    end
    if (r.op == REQ_ATOMIC) return;
    if (r.home_finals + r.fwd_done == 1 && r.acked && (!r.fwd_possible || r.fwd_answered))
      close_request(agent, txn);
  endfunction

  // Requests the agent may still count as outstanding. The port sees the end of
  // a request only later (CompAck, WriteData, the owner's answer), so a request
  // counts as finished once its last home message or a Fwd snoop naming it left.
  function automatic int unsigned unfinished_count(int agent);
    int unsigned count;
    count = 0;
    for (int txn = 0; txn < (1 << TXN_W); txn++) begin
      request_t r;
      r = requests[agent][txn];
      if (r.open && r.home_finals == 0 && !r.fwd_done && !r.fwd_possible && !r.go_write &&
          !r.comp_err)
        count++;
    end
    return count + retry_waiting[agent][0] + retry_waiting[agent][1];
  endfunction

  // ADMISSION ORDER
  // Set index of the interface specification
  function automatic int set_of(logic [LINE_W-1:0] line);
    longint unsigned value;
    int unsigned low;
    int unsigned fold;
    value = longint'(line);
    low   = int'(value & longint'(FILTER_SETS - 1));
    fold  = int'((value >> SET_W) & longint'(FILTER_SETS - 1));
    return int'((low ^ fold ^ (fold << 1)) & (FILTER_SETS - 1));
  endfunction

  function automatic longint order_key(int agent, int txn);
    return (longint'(requests[agent][txn].seq) << 16) | longint'(agent * TXNS + txn);
  endfunction

  // An entry is stale once its request was admitted, retried or closed.
  function automatic bit key_live(longint key, bit resend);
    int agent;
    int txn;
    agent = int'((key & 16'hFFFF) / TXNS);
    txn   = int'((key & 16'hFFFF) % TXNS);
    if (requests[agent][txn].seq != 32'(key >> 16) || requests[agent][txn].admitted) return 0;
    if (resend) return 1;
    return requests[agent][txn].open && !requests[agent][txn].resent;
  endfunction

  function automatic void order_fail(string text);
    order_violations++;
    fail(text);
  endfunction

  // A fresh request leaves the ingress buffer by admission or by Retry. The port shows
  // the first home message a cycle or more after admission, and a Retry only after it
  // left. An older fresh request of another agent on the same set that is retried
  // later, more than PASS_SLACK cycles after a younger one showed admission, therefore
  // still waited when the younger one was admitted. On one line the first home
  // messages follow pipeline entry, so there any later admission of the older one is
  // proof. Retry flits leave in decision order, so a younger Retry before an older one
  // on the set is proof too.
  function automatic void mark_older(int agent, int txn, bit retry);
    request_t y;
    y = requests[agent][txn];
    foreach (fresh_waiting[i]) begin
      int a;
      int t;
      if (!key_live(fresh_waiting[i], 0)) continue;
      a = int'((fresh_waiting[i] & 16'hFFFF) / TXNS);
      t = int'((fresh_waiting[i] & 16'hFFFF) % TXNS);
      if (a == agent || requests[a][t].seq >= y.seq || requests[a][t].set != y.set) continue;
      if (retry) begin
        if (!requests[a][t].retried_past) begin
          requests[a][t].retried_past = 1'b1;
          requests[a][t].passer_agent = AGENT_W'(agent);
          requests[a][t].passer_txn   = TXN_W'(txn);
        end
      end else begin
        if (requests[a][t].passed_cycle == 0) begin
          requests[a][t].passed_cycle = 64'(cycle_count);
          requests[a][t].passer_agent = AGENT_W'(agent);
          requests[a][t].passer_txn   = TXN_W'(txn);
        end
        if (requests[a][t].line == y.line) requests[a][t].passed_on_line = 1'b1;
      end
    end
  endfunction

  // Resends on one line enter the pipeline in grant order.
  function automatic void resend_admitted(int agent, int txn);
    request_t y;
    y = requests[agent][txn];
    foreach (granted_waiting[i]) begin
      int a;
      int t;
      if (!key_live(granted_waiting[i], 1)) continue;
      a = int'((granted_waiting[i] & 16'hFFFF) / TXNS);
      t = int'((granted_waiting[i] & 16'hFFFF) % TXNS);
      if (requests[a][t].grant_seq < y.grant_seq && requests[a][t].line == y.line) begin
        requests[a][t].passed_on_line = 1'b1;
        requests[a][t].passer_agent   = AGENT_W'(agent);
        requests[a][t].passer_txn     = TXN_W'(txn);
      end
    end
  endfunction

  function automatic void order_admitted(int agent, int txn);
    request_t r;
    r = requests[agent][txn];
    if (r.hist < 32'(history.size()) && history[r.hist].admitted < 0)
      history[r.hist].admitted = cycle_count;
    if (!order_checks) return;
    if (r.passed_on_line)
      order_fail($sformatf(
                 "%s entered the pipeline after agent %0d txn %0d on its line, which %s",
                 req_name(
                     agent, txn
                 ),
                 r.passer_agent,
                 r.passer_txn,
                 r.resent ? "was granted later" : "was accepted later"
                 ));
    if (r.resent) resend_admitted(agent, txn);
    else mark_older(agent, txn, 0);
    if (r.grant_seq != 0 && granted_waiting.size() > 512) begin
      longint keep[$];
      foreach (granted_waiting[i])
      if (key_live(granted_waiting[i], 1)) keep.push_back(granted_waiting[i]);
      granted_waiting = keep;
    end
  endfunction

  function automatic void order_retried(int agent, int txn);
    request_t r;
    r = requests[agent][txn];
    if (r.hist < 32'(history.size()) && history[r.hist].retried < 0)
      history[r.hist].retried = cycle_count;
    pair_retried[agent*2+int'(r.prio)].push_back(order_key(agent, txn));
    if (!order_checks) return;
    if (r.retried_past)
      order_fail($sformatf(
                 "Retry of %s after agent %0d txn %0d of its set, accepted later, got Retry",
                 req_name(
                     agent, txn
                 ),
                 r.passer_agent,
                 r.passer_txn
                 ));
    if (r.passed_cycle != 0 && cycle_count - longint'(r.passed_cycle) > PASS_SLACK)
      order_fail($sformatf(
                 "Retry of %s %0d cycles after agent %0d txn %0d of its set, accepted later, showed admission",
                 req_name(
                     agent, txn
                 ),
                 cycle_count - longint'(r.passed_cycle),
                 r.passer_agent,
                 r.passer_txn
                 ));
    mark_older(agent, txn, 1);

    // Marks of the fresh request are settled, and its resend starts clean.
    requests[agent][txn].passed_on_line = 1'b0;
    requests[agent][txn].passed_cycle   = '0;
    requests[agent][txn].retried_past   = 1'b0;
  endfunction

  // A grant goes to the oldest retried request of its pair.
  function automatic void order_granted(int agent, int prio);
    longint key;
    int a;
    int t;
    grant_seq++;
    if (pair_retried[agent*2+prio].size() == 0) return;
    key = pair_retried[agent*2+prio].pop_front();
    a   = int'((key & 16'hFFFF) / TXNS);
    t   = int'((key & 16'hFFFF) % TXNS);
    if (requests[a][t].seq != 32'(key >> 16)) return;
    requests[a][t].grant_seq = grant_seq;
    if (order_checks) granted_waiting.push_back(key);
  endfunction

  function automatic void purge_waiting();
    if (fresh_waiting.size() > 512) begin
      longint keep[$];
      foreach (fresh_waiting[i])
      if (key_live(fresh_waiting[i], 0)) keep.push_back(fresh_waiting[i]);
      fresh_waiting = keep;
    end
    while (fresh_waiting.size() != 0 && !key_live(
        fresh_waiting[0], 0
    ))
    void'(fresh_waiting.pop_front());
    while (granted_waiting.size() != 0 && !key_live(
        granted_waiting[0], 1
    ))
    void'(granted_waiting.pop_front());
  endfunction

  // RETRY ORDER
  // From the Retry flit of a request until the REQ flit of its resend arrives, the
  // home has a retry queued or a grant awaiting its resend, and may admit no fresh
  // request. A fresh request whose first sign of admission leaves the home when
  // every cycle since its REQ flit fell in such a span was admitted in one.
  // Admission takes at least a cycle, so the check cannot fire on a request
  // admitted just before.
  function automatic void admitted(int agent, int txn, string what);
    if (requests[agent][txn].admitted) return;
    order_admitted(agent, txn);
    requests[agent][txn].admitted = 1'b1;
    if (cycle_count - longint'(requests[agent][txn].req_cycle) > admit_wait_max)
      admit_wait_max = cycle_count - longint'(requests[agent][txn].req_cycle);
    if (requests[agent][txn].resent) return;
    if (last_unblocked < longint'(requests[agent][txn].req_cycle))
      fail($sformatf(
           "%s admitted (%s) with a retry queued or a grant awaiting its resend since its REQ flit at cycle %0d",
           req_name(
               agent, txn
           ),
           what,
           requests[agent][txn].req_cycle
           ));
  endfunction

  function automatic int queued_retries(int pair);
    return retry_waiting[pair/2][pair%2] - grant_waiting[pair/2][pair%2];
  endfunction

  function automatic void queue_retry(int agent, int prio);
    int pair;
    pair = agent * 2 + prio;
    if (queued_retries(pair) == 0) retry_queue.push_back(pair);
    retry_waiting[agent][prio]++;
    retries_pending++;
    retry_flits++;
  endfunction

  // Grants go to the head pair, which returns to the tail while retries remain.
  function automatic void queue_grant(int agent, int prio);
    int pair;
    int place;
    pair  = agent * 2 + prio;
    place = -1;
    foreach (retry_queue[i]) if (retry_queue[i] == pair && place < 0) place = i;
    if (place < 0) begin
      fail($sformatf("CreditGrant class %0d to agent %0d with no retry queued", prio, agent));
      return;
    end
    if (place != 0)
      fail($sformatf(
           "CreditGrant class %0d to agent %0d, but agent %0d class %0d heads the retry queue",
           prio,
           agent,
           retry_queue[0] / 2,
           retry_queue[0] % 2
           ));
    retry_queue.delete(place);
    order_granted(agent, prio);
    grant_waiting[agent][prio]++;
    grant_flits++;
    if (queued_retries(pair) > 0) retry_queue.push_back(pair);
  endfunction

  // A memory read for a line with exactly one open request belongs to that request.
  function automatic void read_issued(logic [LINE_W-1:0] line);
    int found;
    int agent;
    int txn;
    found = 0;
    agent = 0;
    txn   = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (open_count[a] == 0) continue;
      for (int t = 0; t < TXNS; t++) begin
        if (requests[a][t].open && requests[a][t].line == line) begin
          found++;
          agent = a;
          txn   = t;
        end
      end
    end
    if (found == 1) admitted(agent, txn, "memory read");
  endfunction

  function automatic void home_final(int agent, int txn, logic [TRK_W-1:0] htrk, string what);
    admitted(agent, txn, what);
    if (requests[agent][txn].home_finals != 0 || requests[agent][txn].fwd_done)
      fail($sformatf("second final response (%s) to %s", what, req_name(agent, txn)));
    requests[agent][txn].home_finals++;
    requests[agent][txn].htrk = htrk;
    requests[agent][txn].ack_window = 1'b1;
    ack_valid[agent][htrk] = 1'b1;
    ack_txn[agent][htrk] = TXN_W'(txn);
  endfunction

  // LINK CREDITS
  function automatic void link_channel(input logic valid, input logic lcrd, inout int credits,
                                       input string name);
    // The count before this cycle's pulse must be above zero.
    if (valid) begin
      if (credits == 0) fail($sformatf("%s flit without a link credit", name));
      else credits--;
    end
    if (lcrd) begin
      credits++;
      if (credits > LINK_CREDITS_MAX)
        bad_input($sformatf("%s link credits above %0d", name, LINK_CREDITS_MAX));
    end
  endfunction

  // REQ IN
  function automatic void watch_request();
    int   a;
    int   t;
    int   p;
    logic reuse;
    a = int'(req_flit.src);
    t = int'(req_flit.txn);
    p = int'(req_flit.prio);

    // An agent that is out holds no credit, and its flits are dropped (ERR_AGENT_OFF).
    // A dropped resend still returns the grant that it answers.
    if (a < NUM_AGENTS && lhn_home_agent_status(a) == 2) begin
      if (req_flit.resend && grant_waiting[a][p] != 0) begin
        grant_waiting[a][p]--;
        retry_waiting[a][p]--;
        retries_pending--;
      end
      dropped_requests++;
      return;
    end

    // Credit or grant. The slice drops a flit that has neither (ERR_NO_CREDIT).
    if (a >= NUM_AGENTS) begin
      bad_input($sformatf("REQ from agent %0d, which never holds a credit", a));
      dropped_requests++;
      return;
    end
    if (req_flit.resend) begin
      if (grant_waiting[a][p] == 0) begin
        bad_input($sformatf("resend from agent %0d class %0d without a CreditGrant", a, p));
        dropped_requests++;
        return;
      end
      grant_waiting[a][p]--;
      retry_waiting[a][p]--;
      retries_pending--;
      resend_flits++;
    end else begin
      if (req_credits[a] == 0) begin
        bad_input($sformatf("REQ from agent %0d without a request credit", a));
        dropped_requests++;
        return;
      end
      req_credits[a]--;
    end

    // Malformed requests return their credit and get no response.
    if (!(req_flit.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK,
                                  REQ_EVICT, REQ_ATOMIC})) begin
      bad_input($sformatf("REQ opcode %0d from agent %0d", req_flit.opcode, a));
      dropped_requests++;
      return;
    end

    if (requests[a][t].open) begin
      bad_input($sformatf("agent %0d reuses txn %0d while %s is outstanding", a, t, req_name(a, t)
                ));
      return;
    end

    // A retried request stays outstanding until its resend completes.
    reuse = req_flit.resend && requests[a][t].retried;
    if (req_flit.resend && !reuse)
      bad_input($sformatf("resend from agent %0d txn %0d, which was not retried", a, t));
    if (reuse && requests[a][t].prio != req_flit.prio)
      bad_input($sformatf("resend of %s in the other class", req_name(a, t)));
    if (!req_flit.resend && requests[a][t].retried)
      bad_input($sformatf("agent %0d reuses txn %0d of a retried request", a, t));
    if (!reuse && unfinished_count(a) >= MAX_OUTSTANDING)
      bad_input($sformatf("agent %0d has more than %0d requests outstanding", a, MAX_OUTSTANDING));

    begin
      request_t r;
      logic [LINE_W-1:0] line;
      line = addr_to_line(req_flit.addr);
      r = '0;
      r.open = 1'b1;
      r.op = req_flit.opcode;
      r.prio = req_flit.prio;
      r.line = line;
      r.req_cycle = 64'(cycle_count);
      r.resent = req_flit.resend;
      r.set = 16'(set_of(line));
      if (reuse) begin
        r.first_cycle    = requests[a][t].first_cycle;
        r.transfer_base  = requests[a][t].transfer_base;
        r.seq            = requests[a][t].seq;
        r.hist           = requests[a][t].hist;
        r.grant_seq      = requests[a][t].grant_seq;
        r.passed_on_line = requests[a][t].passed_on_line;
        r.passer_agent   = requests[a][t].passer_agent;
        r.passer_txn     = requests[a][t].passer_txn;
      end else begin
        r.first_cycle   = 64'(cycle_count);
        r.transfer_base = transfers.exists(line) ? transfers[line] : 0;
        accept_seq++;
        r.seq  = accept_seq;
        r.hist = 32'(history.size());
        history.push_back('{a, t, line, req_flit.prio, cycle_count, -1, -1});
      end
      open_count[a]++;
      requests[a][t] = r;
      if (!reuse && order_checks) fresh_waiting.push_back(order_key(a, t));
      lhn_home_request(a, t, int'(r.op), longint'(line));
      if (r.op == REQ_ATOMIC)
        lhn_home_atomic(a, t, int'(req_flit.atomic_op), int'(req_flit.atomic_size),
                        int'(req_flit.addr[5:0]));
    end
  endfunction

  // REQUEST CREDIT RETURN
  // The first 2N returns after reset come one a cycle from cycle S+2, agents in increasing
  // order twice over.
  function automatic void watch_credit_return();
    int a;
    a = int'(req_crd_agent);
    if (initial_returns < 2 * NUM_AGENTS) begin
      longint due;
      due = longint'(SWEEP_CYCLES) + 2 + longint'(initial_returns);
      if (since_reset != due || a != initial_returns % NUM_AGENTS)
        fail($sformatf(
             "initial request credit %0d went to agent %0d at cycle %0d, due to agent %0d at %0d",
             initial_returns,
             a,
             since_reset,
             initial_returns % NUM_AGENTS,
             due
             ));
      initial_returns++;
    end
    if (a >= NUM_AGENTS) begin
      fail($sformatf("request credit returned to agent %0d, outside the %0d agents", a, NUM_AGENTS
           ));
      return;
    end
    message_to(a, "request credit");
    if (req_credits[a] >= REQ_CREDITS)
      fail($sformatf("request credit returned to agent %0d beyond its %0d", a, REQ_CREDITS));
    else req_credits[a]++;
  endfunction

  // SNP OUT
  function automatic void watch_snoop();
    int x;
    int h;
    logic [LINE_W-1:0] line;
    logic fwd;
    x = int'(snp_flit.tgt);
    h = int'(snp_flit.htrk);
    line = snp_flit.line;
    fwd = snp_flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD};

    if (x >= NUM_AGENTS) begin
      fail($sformatf("snoop to agent %0d, outside the %0d agents", x, NUM_AGENTS));
      return;
    end
    if (h >= NUM_TRACKERS) fail($sformatf("snoop from tracker %0d", h));
    if (!(snp_flit.opcode inside {SNP_SHARED, SNP_SHARED_FWD, SNP_UNIQUE, SNP_UNIQUE_FWD, SNP_DATA,
                                  SNP_INVALIDATE}))
      fail($sformatf("snoop opcode %0d", snp_flit.opcode));
    if (snp_flit.keep_dirty && !(snp_flit.opcode inside {SNP_SHARED, SNP_SHARED_FWD}))
      fail($sformatf("KeepDirty on %s", snp_flit.opcode.name()));
    if (snp_flit.keep_dirty && !lhn_ref::moesi_seen()) fail("KeepDirty snoop in MESI mode");
    if (fwd && !lhn_ref::direct_transfer_seen()) fail("Fwd snoop with direct transfer off");

    if (snoops[x][h].valid)
      fail($sformatf("tracker %0d snoops agent %0d again before its answer", h, x));
    for (int hh = 0; hh < MAX_TRACKERS; hh++) begin
      if (hh != h && snoops[x][hh].valid && snoops[x][hh].line == line)
        fail($sformatf(
             "snoop to agent %0d line 0x%011h while tracker %0d's snoop there is unanswered",
             x,
             line,
             hh
             ));
    end
    if (open_count[x] != 0) begin
      for (int t = 0; t < TXNS; t++) begin
        if (requests[x][t].open && requests[x][t].line == line) begin
          if (requests[x][t].ack_window)
            fail($sformatf("snoop to %s before its CompAck", req_name(x, t)));
          if (requests[x][t].go_write)
            fail($sformatf("snoop to %s between GoWrite and WriteData", req_name(x, t)));
        end
      end
    end

    lhn_home_snoop(h, x, int'(snp_flit.opcode), longint'(line), int'(snp_flit.keep_dirty),
                   int'(snp_flit.fwd_agent), int'(snp_flit.fwd_txn));

    snoops[x][h] = '{
        valid: 1'b1,
        op: snp_flit.opcode,
        line: line,
        fwd: fwd,
        fwd_agent: snp_flit.fwd_agent,
        fwd_txn: snp_flit.fwd_txn,
        data_half: 1'b0,
        half_poison: '0
    };

    if (fwd) begin
      int q;
      int t;
      q = int'(snp_flit.fwd_agent);
      t = int'(snp_flit.fwd_txn);
      if (q >= NUM_AGENTS || !requests[q][t].open || requests[q][t].line != line) begin
        fail($sformatf(
             "%s names agent %0d txn %0d, which has no request on line 0x%011h",
             snp_flit.opcode.name(),
             q,
             t,
             line
             ));
        snoops[x][h].fwd = 1'b0;
        return;
      end
      if (snp_flit.opcode == SNP_SHARED_FWD && requests[q][t].op != REQ_READ_SHARED)
        fail($sformatf("SnpSharedFwd for %s", req_name(q, t)));
      if (snp_flit.opcode == SNP_UNIQUE_FWD && !(requests[q][t].op inside {REQ_READ_UNIQUE, REQ_UPGRADE}))
        fail($sformatf("SnpUniqueFwd for %s", req_name(q, t)));
      admitted(q, t, "Fwd snoop");
      if (snp_flit.opcode == SNP_UNIQUE_FWD) ownership_granted(q, t);
      requests[q][t].fwd_possible = 1'b1;
      requests[q][t].fwd_unique = snp_flit.opcode == SNP_UNIQUE_FWD;
      requests[q][t].htrk = TRK_W'(h);
      requests[q][t].ack_window = 1'b1;
      ack_valid[q][h] = 1'b1;
      ack_txn[q][h] = TXN_W'(t);
      record_latency(q, t);
    end else begin
      attribute_snoop(line);
    end
  endfunction

  // SNOOP LATENCY
  function automatic void record_latency(int agent, int txn);
    if (requests[agent][txn].snooped) return;
    requests[agent][txn].snooped = 1'b1;
    last_latency = cycle_count - longint'(requests[agent][txn].req_cycle);
    snoop_latencies.push_back(last_latency);
  endfunction

  // A plain snoop names no requester, so it goes to the oldest unsnooped read on the line.
  function automatic void attribute_snoop(logic [LINE_W-1:0] line);
    int best_agent;
    int best_txn;
    longint best_cycle;
    best_agent = -1;
    best_txn   = 0;
    best_cycle = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (open_count[a] == 0) continue;
      for (int t = 0; t < TXNS; t++) begin
        request_t r;
        r = requests[a][t];
        if (r.open && !r.snooped && r.line == line &&
            r.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_ATOMIC} &&
            (best_agent < 0 || longint'(r.req_cycle) < best_cycle)) begin
          best_agent = a;
          best_txn   = t;
          best_cycle = longint'(r.req_cycle);
        end
      end
    end
    if (best_agent >= 0) record_latency(best_agent, best_txn);
  endfunction

  // RSP OUT
  function automatic void watch_response();
    int q;
    int t;
    int p;
    request_t r;
    q = int'(rsp_out_flit.tgt);
    t = int'(rsp_out_flit.txn);
    p = int'(rsp_out_flit.prio);
    if (q >= NUM_AGENTS) begin
      fail($sformatf("response to agent %0d, outside the %0d agents", q, NUM_AGENTS));
      return;
    end
    message_to(q, rsp_out_flit.opcode.name());

    if (rsp_out_flit.opcode == RSP_CREDIT_GRANT) begin
      if (rsp_out_flit.txn != '0 || rsp_out_flit.htrk != '0 || rsp_out_flit.state != ST_I)
        fail($sformatf(
             "CreditGrant to agent %0d carries txn %0d htrk %0d state %0d",
             q,
             rsp_out_flit.txn,
             rsp_out_flit.htrk,
             rsp_out_flit.state
             ));
      queue_grant(q, p);
      lhn_home_response(q, 0, 0, int'(rsp_out_flit.opcode), 0);
      return;
    end
    if (!(rsp_out_flit.opcode inside {RSP_COMP, RSP_GO_WRITE, RSP_RETRY, RSP_COMP_ERR})) begin
      fail($sformatf("response opcode %0d", rsp_out_flit.opcode));
      return;
    end
    response_at[q][t] = cycle_count;

    r = requests[q][t];
    if (!r.open) begin
      fail($sformatf(
           "%s to agent %0d txn %0d, which has no request outstanding",
           rsp_out_flit.opcode.name(),
           q,
           t
           ));
      return;
    end
    lhn_home_response(q, t, int'(rsp_out_flit.htrk), int'(rsp_out_flit.opcode),
                      int'(rsp_out_flit.state));

    case (rsp_out_flit.opcode)
      RSP_RETRY: begin
        if (r.home_finals != 0 || r.go_write || r.fwd_possible || r.admitted)
          fail($sformatf("Retry after the home took %s", req_name(q, t)));
        if (r.resent) fail($sformatf("Retry of the resend of %s", req_name(q, t)));
        if (rsp_out_flit.prio != r.prio)
          fail($sformatf("Retry of the wrong class to %s", req_name(q, t)));
        if (rsp_out_flit.htrk != '0 || rsp_out_flit.state != ST_I)
          fail($sformatf(
               "Retry to %s carries htrk %0d state %0d",
               req_name(
                   q, t
               ),
               rsp_out_flit.htrk,
               rsp_out_flit.state
               ));
        if (cycle_count - longint'(r.req_cycle) < RETRY_WAIT)
          fail($sformatf(
               "Retry to %s %0d cycles after its REQ flit",
               req_name(
                   q, t
               ),
               cycle_count - longint'(r.req_cycle)
               ));
        // A head is retried only while its (agent, class) pair has no retry queued.
        if (order_checks && queued_retries(q * 2 + int'(r.prio)) != 0)
          order_fail($sformatf(
                     "Retry of %s while its pair already has %0d retry queued",
                     req_name(
                         q, t
                     ),
                     queued_retries(
                         q * 2 + int'(r.prio)
                     )
                     ));
        order_retried(q, t);
        queue_retry(q, int'(r.prio));
        requests[q][t].open = 1'b0;
        requests[q][t].retried = 1'b1;
        open_count[q]--;
      end
      RSP_COMP_ERR: begin
        if (r.home_finals != 0 || r.fwd_done || r.go_write)
          fail($sformatf("CompErr after another final response to %s", req_name(q, t)));
        requests[q][t].comp_err = 1'b1;
        try_close(q, t);
      end
      RSP_GO_WRITE: begin
        lhn_state_e state;
        state = get_port_state(q, r.line);
        if (!(r.op inside {REQ_WRITE_BACK, REQ_ATOMIC}))
          fail($sformatf("GoWrite answers %s", req_name(q, t)));
        // E at the ports may have become M silently, so it owns the line too.
        else if (r.op == REQ_WRITE_BACK && !(state inside {ST_E, ST_M, ST_O}))
          fail($sformatf(
               "GoWrite to %s, whose ownership ended (%s at the ports): stale WriteBack",
               req_name(
                   q, t
               ),
               state.name()
               ));
        if (r.go_write) fail($sformatf("second GoWrite to %s", req_name(q, t)));
        admitted(q, t, "GoWrite");
        requests[q][t].go_write = 1'b1;
        requests[q][t].htrk = rsp_out_flit.htrk;
        write_valid[q][rsp_out_flit.htrk] = 1'b1;
        write_txn[q][rsp_out_flit.htrk] = TXN_W'(t);
      end
      default: begin
        case (r.op)
          REQ_UPGRADE: begin
            if (rsp_out_flit.state != ST_M)
              fail($sformatf("Comp(%s) to %s", rsp_out_flit.state.name(), req_name(q, t)));
            home_final(q, t, rsp_out_flit.htrk, "Comp");
            ownership_granted(q, t);
            set_port_state(q, r.line, ST_M);
          end
          REQ_WRITE_BACK: begin
            lhn_state_e state;
            state = get_port_state(q, r.line);
            if (rsp_out_flit.state != ST_I)
              fail($sformatf("Comp(%s) to %s", rsp_out_flit.state.name(), req_name(q, t)));
            admitted(q, t, "Comp");
            if (r.go_write) fail($sformatf("Comp after GoWrite to %s", req_name(q, t)));
            else if (state inside {ST_E, ST_M, ST_O})
              fail($sformatf(
                   "Comp to the owner's %s (%s at the ports, GoWrite due)",
                   req_name(
                       q, t
                   ),
                   state.name()
                   ));
            set_port_state(q, r.line, ST_I);
            close_request(q, t);
          end
          REQ_EVICT: begin
            admitted(q, t, "Comp");
            if (rsp_out_flit.state != ST_I)
              fail($sformatf("Comp(%s) to %s", rsp_out_flit.state.name(), req_name(q, t)));
            set_port_state(q, r.line, ST_I);
            close_request(q, t);
          end
          default: fail($sformatf("Comp without data answers %s", req_name(q, t)));
        endcase
      end
    endcase
  endfunction

  // DAT OUT
  function automatic void watch_data_out();
    int q;
    int t;
    request_t r;
    q = int'(dat_out_flit.agent);
    t = int'(dat_out_flit.txn);
    if (dat_out_flit.opcode != DAT_COMP_DATA) begin
      fail($sformatf("home sends %s on DAT", dat_out_flit.opcode.name()));
      return;
    end
    if (q >= NUM_AGENTS) begin
      fail($sformatf("CompData to agent %0d, outside the %0d agents", q, NUM_AGENTS));
      return;
    end
    message_to(q, "CompData");
    r = requests[q][t];
    if (!r.open) begin
      fail($sformatf("CompData to agent %0d txn %0d, which has no request outstanding", q, t));
      return;
    end
    if (r.op == REQ_ATOMIC) begin
      lhn_home_data(q, t, int'(dat_out_flit.htrk), int'(dat_out_flit.state),
                    int'(dat_out_flit.idx));
      home_final(q, t, dat_out_flit.htrk, "CompData");
      requests[q][t].comp_err = 1'b1;  // no CompAck expected for the single-flit atomic result
      try_close(q, t);
      return;
    end
    if (!(r.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) begin
      fail($sformatf("CompData answers %s", req_name(q, t)));
      return;
    end
    // The read's own entry must be in the filter by then, also when it took a victim.
    if (dat_out_flit.idx == 1'b0) lhn_home_installed(q, t, lhn_tb.u_incl.holds(r.line, q));
    lhn_home_data(q, t, int'(dat_out_flit.htrk), int'(dat_out_flit.state), int'(dat_out_flit.idx));

    if (dat_out_flit.idx == 1'b0) begin
      admitted(q, t, "CompData");
      if (dat_out_flit.state inside {ST_E, ST_M} && !r.data_half) ownership_granted(q, t);
      if (r.data_half) fail($sformatf("two first CompData flits to %s", req_name(q, t)));
      requests[q][t].data_half  = 1'b1;
      requests[q][t].data_state = dat_out_flit.state;
      return;
    end
    if (!r.data_half)
      fail($sformatf("second CompData flit before the first to %s", req_name(q, t)));
    else if (r.data_state != dat_out_flit.state)
      fail($sformatf(
           "CompData flits to %s grant %s and %s",
           req_name(
               q, t
           ),
           r.data_state.name(),
           dat_out_flit.state.name()
           ));
    requests[q][t].data_half = 1'b0;
    if (r.op == REQ_READ_SHARED && !(dat_out_flit.state inside {ST_S, ST_E}))
      fail($sformatf("CompData(%s) answers %s", dat_out_flit.state.name(), req_name(q, t)));
    if (r.op != REQ_READ_SHARED && !(dat_out_flit.state inside {ST_E, ST_M}))
      fail($sformatf("CompData(%s) answers %s", dat_out_flit.state.name(), req_name(q, t)));
    home_final(q, t, dat_out_flit.htrk, "CompData");
    set_port_state(q, r.line, dat_out_flit.state);
  endfunction

  // SNOOP ANSWERS
  function automatic void snoop_answer(int x, int h, logic was_forwarded, lhn_state_e state,
                                       string what);
    snoop_t s;
    s = snoops[x][h];
    snoops[x][h] = '0;
    set_port_state(x, s.line, state);
    if (!s.fwd) begin
      if (was_forwarded)
        fail($sformatf(
             "agent %0d answers %s as forwarded, but tracker %0d sent no Fwd snoop", x, what, h));
      return;
    end
    begin
      int q;
      int t;
      q = int'(s.fwd_agent);
      t = int'(s.fwd_txn);
      requests[q][t].fwd_answered = 1'b1;
      if (was_forwarded && !requests[q][t].fwd_done) begin
        if (requests[q][t].home_finals != 0)
          fail($sformatf("%s both forwarded and sent by the home", req_name(q, t)));
        forwarded(q, t);
      end
      try_close(q, t);
    end
  endfunction

  // RSP IN
  function automatic void watch_response_in();
    int x;
    int h;
    x = int'(rsp_in_flit.src);
    h = int'(rsp_in_flit.htrk);
    if (x >= NUM_AGENTS) begin
      bad_input($sformatf("RSP in from agent %0d, outside the %0d agents", x, NUM_AGENTS));
      return;
    end
    case (rsp_in_flit.opcode)
      RSPI_SNP_RESP, RSPI_SNP_RESP_FWDED: begin
        if (!snoops[x][h].valid)
          bad_input($sformatf("agent %0d answers tracker %0d, which sent no snoop", x, h));
        else begin
          lhn_home_answer(
              x, h,
              rsp_in_flit.opcode == RSPI_SNP_RESP_FWDED ? HOME_ANSWER_FWDED : HOME_ANSWER_RESP,
              int'(rsp_in_flit.state), int'(rsp_in_flit.fwd_dirty), 0);
          snoop_answer(x, h, rsp_in_flit.opcode == RSPI_SNP_RESP_FWDED, rsp_in_flit.state,
                       rsp_in_flit.opcode.name());
        end
      end
      RSPI_COMP_ACK: begin
        int t;
        if (!ack_valid[x][h]) begin
          bad_input($sformatf("CompAck from agent %0d to tracker %0d with no response given", x, h
                    ));
          return;
        end
        t = int'(ack_txn[x][h]);
        ack_valid[x][h] = 1'b0;
        lhn_home_comp_ack(x, h);
        if (!requests[x][t].open) return;
        if (requests[x][t].home_finals == 0 && !requests[x][t].fwd_done) begin
          if (requests[x][t].fwd_possible) forwarded(x, t);
          else bad_input($sformatf("CompAck before any response to %s", req_name(x, t)));
        end
        requests[x][t].acked = 1'b1;
        requests[x][t].ack_window = 1'b0;
        try_close(x, t);
      end
      default: bad_input($sformatf("RSP in opcode %0d", rsp_in_flit.opcode));
    endcase
  endfunction

  // DAT IN
  function automatic void watch_data_in();
    int x;
    int h;
    x = int'(dat_in_flit.agent);
    h = int'(dat_in_flit.htrk);
    if (x >= NUM_AGENTS) begin
      bad_input($sformatf("DAT in from agent %0d, outside the %0d agents", x, NUM_AGENTS));
      return;
    end
    case (dat_in_flit.opcode)
      DAT_SNP_RESP_DATA: begin
        if (!snoops[x][h].valid) begin
          bad_input($sformatf("SnpRespData from agent %0d to tracker %0d, which sent no snoop", x, h
                    ));
          return;
        end
        if (dat_in_flit.idx == 1'b0) begin
          snoops[x][h].data_half   = 1'b1;
          snoops[x][h].half_poison = dat_in_flit.poison;
        end else if (!snoops[x][h].data_half)
          bad_input($sformatf("SnpRespData second flit first, agent %0d", x));
        else begin
          if (dat_in_flit.dirty)
            lhn_ref::dirty_data(snoops[x][h].line, {dat_in_flit.poison, snoops[x][h].half_poison});
          lhn_home_answer(x, h, HOME_ANSWER_DATA, int'(dat_in_flit.state), int'(dat_in_flit.dirty),
                          int'(dat_in_flit.fwded));
          snoop_answer(x, h, dat_in_flit.fwded, dat_in_flit.state, "SnpRespData");
        end
      end
      DAT_WRITE_DATA: begin
        int t;
        if (!write_valid[x][h]) begin
          bad_input($sformatf("WriteData from agent %0d to tracker %0d without a GoWrite", x, h));
          return;
        end
        t = int'(write_txn[x][h]);
        // An atomic operand is one flit.
        if (dat_in_flit.idx == 1'b0 && requests[x][t].op != REQ_ATOMIC) begin
          requests[x][t].write_half = 1'b1;
          return;
        end
        if (!requests[x][t].write_half && requests[x][t].op != REQ_ATOMIC)
          bad_input($sformatf("WriteData second flit first for %s", req_name(x, t)));
        write_valid[x][h] = 1'b0;
        lhn_home_write_data(x, h, int'(dat_in_flit.cancel), int'(dat_in_flit.idx));
        requests[x][t].go_write   = 1'b0;
        requests[x][t].write_half = 1'b0;
        if (requests[x][t].op == REQ_WRITE_BACK) begin
          set_port_state(x, requests[x][t].line, ST_I);
          close_request(x, t);
        end
      end
      default: bad_input($sformatf("agent %0d sends %s to the home", x, dat_in_flit.opcode.name()));
    endcase
  endfunction

  // AXI MASTER
  import "DPI-C" function int lhn_home_tracker_dma(int htrk);
  import "DPI-C" function void lhn_home_mem_data(int id);
  import "DPI-C" function void lhn_home_mem_strobes(
    int id,
    longint strb,
    int poison
  );

  function automatic void watch_axi();
    logic [AW_W-1:0] aw_payload;
    logic [ W_W-1:0] w_payload;
    logic [AW_W-1:0] ar_payload;
    aw_payload = {
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awcache,
      m_axi_awprot
    };
    w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser};
    ar_payload = {
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arcache,
      m_axi_arprot
    };

    if (aw_wait && (!m_axi_awvalid || aw_payload != aw_payload_q))
      fail("AW dropped or changed before AWREADY");
    if (w_wait && (!m_axi_wvalid || w_payload != w_payload_q))
      fail("W dropped or changed before WREADY");
    if (ar_wait && (!m_axi_arvalid || ar_payload != ar_payload_q))
      fail("AR dropped or changed before ARREADY");
    aw_wait = m_axi_awvalid && !m_axi_awready;
    w_wait = m_axi_wvalid && !m_axi_wready;
    ar_wait = m_axi_arvalid && !m_axi_arready;
    aw_payload_q = aw_payload;
    w_payload_q = w_payload;
    ar_payload_q = ar_payload;

    if (m_axi_awvalid && m_axi_awready) begin
      if (m_axi_awlen != AXI_LEN || m_axi_awsize != AXI_SIZE || m_axi_awburst != AXI_INCR ||
          m_axi_awcache != AXI_CACHE || m_axi_awprot != '0)
        fail($sformatf(
             "AW len %0d size %0d burst %0d cache %0d prot %0d",
             m_axi_awlen,
             m_axi_awsize,
             m_axi_awburst,
             m_axi_awcache,
             m_axi_awprot
             ));
      if (m_axi_awaddr[LINE_OFS_W-1:0] != '0)
        fail($sformatf("AW address 0x%012h not line aligned", m_axi_awaddr));
      if (int'(m_axi_awid) >= NUM_TRACKERS) fail($sformatf("AW ID %0d", m_axi_awid));
      else if (write_busy[m_axi_awid]) fail($sformatf("AW ID %0d reused before its B", m_axi_awid));
      if (writes_out >= MAX_WRITES) fail($sformatf("more than %0d writes outstanding", MAX_WRITES));
      write_busy[m_axi_awid] = 1'b1;
      writes_out++;
      aw_count++;
      w_ids.push_back(int'(m_axi_awid));
    end

    if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wlast != w_beat) fail($sformatf("WLAST %0d on beat %0d", m_axi_wlast, w_beat));
      // Only a DMA partial write may carry strobes other than all ones.
      if (!dma_write_seen && m_axi_wstrb != '1)
        fail($sformatf("WSTRB 0x%08h with no DMA write", m_axi_wstrb));
      w_strobes[w_beat*FLIT_BYTES+:FLIT_BYTES] = m_axi_wstrb;
      w_poison[w_beat*WORDS_PER_FLIT+:WORDS_PER_FLIT] = m_axi_wuser;
      if (w_beat) begin
        w_done.push_back(longint'(w_strobes));
        w_done.push_back(longint'(w_poison));
      end
      if (w_beat) w_bursts++;
      w_beat = !w_beat;
    end

    // W bursts follow AW order, so each completed burst belongs to the oldest AW without data
    while (w_ids.size() != 0 && w_done.size() != 0) begin
      longint strobes = w_done.pop_front();
      longint poison = w_done.pop_front();
      lhn_home_mem_strobes(w_ids.pop_front(), strobes, int'(poison));
    end

    if (m_axi_bvalid && m_axi_bready) begin
      if (!write_busy[m_axi_bid])
        bad_input($sformatf("B with ID %0d, no write outstanding (memory model)", m_axi_bid));
      else begin
        lhn_home_mem_b(int'(m_axi_bid));
        write_busy[m_axi_bid] = 1'b0;
        writes_out--;
      end
    end

    if (m_axi_arvalid && m_axi_arready) begin
      if (m_axi_arlen != AXI_LEN || m_axi_arsize != AXI_SIZE || m_axi_arburst != AXI_INCR ||
          m_axi_arcache != AXI_CACHE || m_axi_arprot != '0)
        fail($sformatf(
             "AR len %0d size %0d burst %0d cache %0d prot %0d",
             m_axi_arlen,
             m_axi_arsize,
             m_axi_arburst,
             m_axi_arcache,
             m_axi_arprot
             ));
      if (m_axi_araddr[LINE_OFS_W-1:0] != '0)
        fail($sformatf("AR address 0x%012h not line aligned", m_axi_araddr));
      if (int'(m_axi_arid) >= NUM_TRACKERS) fail($sformatf("AR ID %0d", m_axi_arid));
      else if (read_busy[m_axi_arid])
        fail($sformatf("AR ID %0d reused before its last R", m_axi_arid));
      if (reads_out >= MAX_READS) fail($sformatf("more than %0d reads outstanding", MAX_READS));
      read_busy[m_axi_arid] = 1'b1;
      read_beat[m_axi_arid] = 1'b0;
      reads_out++;
      if (!lhn_home_tracker_dma(int'(m_axi_arid))) read_issued(addr_to_line(m_axi_araddr));
    end

    if (m_axi_rvalid && m_axi_rready) begin
      if (!read_busy[m_axi_rid])
        bad_input($sformatf("R with ID %0d, no read outstanding (memory model)", m_axi_rid));
      else begin
        if (m_axi_rlast != read_beat[m_axi_rid])
          bad_input($sformatf(
                    "RLAST %0d on beat %0d of ID %0d (memory model)",
                    m_axi_rlast,
                    read_beat[m_axi_rid],
                    m_axi_rid
                    ));
        if (read_beat[m_axi_rid]) begin
          read_busy[m_axi_rid] = 1'b0;
          reads_out--;
          lhn_home_mem_data(int'(m_axi_rid));
        end
        read_beat[m_axi_rid] = !read_beat[m_axi_rid];
      end
    end
  endfunction

  // AXI SLAVE OUTPUTS
  function automatic void watch_axi_slave();
    logic [SB_W-1:0] sb_payload;
    logic [SR_W-1:0] sr_payload;
    sb_payload = {s_axi_bresp, s_axi_bid};
    sr_payload = {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast};
    if (sb_wait && (!s_axi_bvalid || sb_payload != sb_payload_q))
      fail("slave B dropped or changed before BREADY");
    if (sr_wait && (!s_axi_rvalid || sr_payload != sr_payload_q))
      fail("slave R dropped or changed before RREADY");
    if (s_axi_awvalid && s_axi_awready) dma_write_seen = 1'b1;
    sb_wait = s_axi_bvalid && !s_axi_bready;
    sr_wait = s_axi_rvalid && !s_axi_rready;
    sb_payload_q = sb_payload;
    sr_payload_q = sr_payload;
  endfunction

  // OUTPUTS DURING RESET AND X
  function automatic void watch_reset();
    if (snp_valid || rsp_out_valid || dat_out_valid || req_crd_valid || m_axi_awvalid || m_axi_wvalid ||
        m_axi_arvalid || s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid ||
        irq || pready)
      fail("valid, ready, irq or pready output high in reset");
  endfunction

  function automatic void watch_unknown();
    if ($isunknown(
            {
              snp_valid,
              rsp_out_valid,
              dat_out_valid,
              req_crd_valid,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_arvalid,
              m_axi_bready,
              m_axi_rready,
              s_axi_awready,
              s_axi_wready,
              s_axi_arready,
              s_axi_bvalid,
              s_axi_rvalid,
              pready,
              irq
            }
        ))
      fail("X on a control output");
    if (snp_valid && $isunknown(snp_flit)) fail("X in a SNP flit");
    if (rsp_out_valid && $isunknown(rsp_out_flit)) fail("X in a RSP flit");
    if (dat_out_valid && $isunknown(dat_out_flit)) fail("X in a DAT flit");
    if (req_crd_valid && $isunknown(req_crd_agent)) fail("X on req_crd_agent");
    if (m_axi_awvalid && $isunknown(
            {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
        ))
      fail("X on AW");
    if (m_axi_arvalid && $isunknown(
            {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
        ))
      fail("X on AR");
    if (m_axi_wvalid && $isunknown({m_axi_wlast, m_axi_wstrb})) fail("X on W control");
  endfunction

  // MAIN
  // Home messages are taken before the agent answers of the same cycle, because an output
  // cannot depend on an input of its own cycle. A credit return is taken before a REQ flit,
  // which may use it in the same cycle.
  // MEMORY JOBS FOR THE HOME MODEL
  // AR and AW are outputs, so they go to the model ahead of the agent answers of their cycle.
  function automatic void watch_memory_jobs();
    if (m_axi_arvalid && m_axi_arready)
      lhn_home_mem_read(int'(m_axi_arid), longint'(addr_to_line(m_axi_araddr)));
    if (m_axi_awvalid && m_axi_awready)
      lhn_home_mem_write(int'(m_axi_awid), longint'(addr_to_line(m_axi_awaddr)));
  endfunction

  // MODE WRITES
  // A mode change applies to transactions that reach P5 after the write.
  function automatic void watch_mode();
    if (psel && penable && pready && pwrite && paddr == REG_MODE && !pslverr) begin
      lhn_home_mode(int'(pwdata[0]), int'(pwdata[1]));
      lhn_home_policy(int'(pwdata[3:2]));
    end
    if (psel && penable && pready && pwrite && paddr == REG_AGENT_EN && !pslverr)
      lhn_home_agent_enable(longint'(pwdata));
    if (psel && penable && pready && pwrite && paddr == REG_FLUSH_CTRL && !pslverr && pwdata[0])
      lhn_home_flush();
  endfunction

  function automatic void sample ();
    cycle_count++;
    lhn_home_cycle(cycle_count);
    // Outputs sampled at the first edge with rst_n low still belong to the cycle before reset.
    if (!rst_n) begin
      if (in_reset) watch_reset();
      else clear_state();
      in_reset = 1'b1;
    end else begin
      if (in_reset) since_reset = 0;
      else since_reset++;
      in_reset = 1'b0;
      watch_unknown();
      link_channel(snp_valid, snp_lcrd, snp_credits, "SNP");
      link_channel(rsp_out_valid, rsp_out_lcrd, rsp_credits, "RSP");
      link_channel(dat_out_valid, dat_out_lcrd, dat_credits, "DAT");
      if (req_crd_valid) watch_credit_return();
      if (req_valid) watch_request();
      if (snp_valid) watch_snoop();
      if (rsp_out_valid) watch_response();
      if (dat_out_valid) watch_data_out();
      watch_memory_jobs();
      if (rsp_in_valid) watch_response_in();
      if (dat_in_valid) watch_data_in();
      watch_axi();
      watch_axi_slave();
      watch_mode();
      if (retries_pending == 0) last_unblocked = cycle_count;
      purge_waiting();
    end
  endfunction

  // PORT DIGEST
  // A hash over every handshake at every port with its cycle, printed when the
  // simulation ends, so that two builds can be compared on one seed.
  localparam int unsigned DIGEST_CHUNK = 64;
  localparam int unsigned DIGEST_W = 512;

  longint unsigned port_digest;
  longint          port_handshakes;
  bit              digest_trace;  // print the running digest every 1,000 cycles

  function automatic longint unsigned digest_mix(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hBF58476D1CE4E5B9;
    value = (value ^ (value >> 27)) * 64'h94D049BB133111EB;
    return value ^ (value >> 31);
  endfunction

  function automatic void digest_add(int port, logic [DIGEST_W-1:0] payload);
    port_digest = digest_mix(port_digest ^ longint'(port));
    port_digest = digest_mix(port_digest ^ longint'(cycle_count));
    for (int c = 0; c < DIGEST_W / DIGEST_CHUNK; c++)
    port_digest = digest_mix(port_digest ^ payload[c*DIGEST_CHUNK+:DIGEST_CHUNK]);
    port_handshakes++;
  endfunction

  function automatic void digest_ports();
    if (req_valid) digest_add(0, DIGEST_W'(req_flit));
    if (req_crd_valid) digest_add(1, DIGEST_W'(req_crd_agent));
    if (snp_valid) digest_add(2, DIGEST_W'(snp_flit));
    if (snp_lcrd) digest_add(3, '0);
    if (rsp_out_valid) digest_add(4, DIGEST_W'(rsp_out_flit));
    if (rsp_out_lcrd) digest_add(5, '0);
    if (dat_out_valid) digest_add(6, DIGEST_W'(dat_out_flit));
    if (dat_out_lcrd) digest_add(7, '0);
    if (rsp_in_valid) digest_add(8, DIGEST_W'(rsp_in_flit));
    if (dat_in_valid) digest_add(9, DIGEST_W'(dat_in_flit));
    if (m_axi_awvalid && m_axi_awready)
      digest_add(10, DIGEST_W'({
                 m_axi_awid,
                 m_axi_awaddr,
                 m_axi_awlen,
                 m_axi_awsize,
                 m_axi_awburst,
                 m_axi_awcache,
                 m_axi_awprot
                 }));
    if (m_axi_wvalid && m_axi_wready)
      digest_add(11, DIGEST_W'({m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser}));
    if (m_axi_bvalid && m_axi_bready) digest_add(12, DIGEST_W'({m_axi_bid, m_axi_bresp}));
    if (m_axi_arvalid && m_axi_arready)
      digest_add(13, DIGEST_W'({
                 m_axi_arid,
                 m_axi_araddr,
                 m_axi_arlen,
                 m_axi_arsize,
                 m_axi_arburst,
                 m_axi_arcache,
                 m_axi_arprot
                 }));
    if (m_axi_rvalid && m_axi_rready)
      digest_add(14, DIGEST_W'({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser}));
    if (s_axi_awvalid && s_axi_awready)
      digest_add(15, DIGEST_W'({
                 s_axi_awid,
                 s_axi_awaddr,
                 s_axi_awlen,
                 s_axi_awsize,
                 s_axi_awburst,
                 s_axi_awlock,
                 s_axi_awcache,
                 s_axi_awprot
                 }));
    if (s_axi_wvalid && s_axi_wready)
      digest_add(16, DIGEST_W'({s_axi_wdata, s_axi_wstrb, s_axi_wlast}));
    if (s_axi_bvalid && s_axi_bready) digest_add(17, DIGEST_W'({s_axi_bid, s_axi_bresp}));
    if (s_axi_arvalid && s_axi_arready)
      digest_add(18, DIGEST_W'({
                 s_axi_arid,
                 s_axi_araddr,
                 s_axi_arlen,
                 s_axi_arsize,
                 s_axi_arburst,
                 s_axi_arlock,
                 s_axi_arcache,
                 s_axi_arprot
                 }));
    if (s_axi_rvalid && s_axi_rready)
      digest_add(19, DIGEST_W'({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}));
    if (psel && penable && pready)
      digest_add(20, DIGEST_W'({paddr, pwrite, pwdata, pstrb, pprot, prdata, pslverr}));
    if (irq) digest_add(21, '0);
    if (digest_trace && cycle_count % 1000 == 0)
      $display("LHN-MON port digest at cycle %0d: %016h", cycle_count, port_digest);
  endfunction

  initial begin
    port_digest = 64'h0;
    port_handshakes = 0;
    digest_trace = $test$plusargs("digest_trace");
  end

  final
    $display(
        "LHN-MON port digest %016h over %0d handshakes in %0d cycles",
        port_digest,
        port_handshakes,
        cycle_count
    );

  always @(posedge clk) begin
    sample ();
    digest_ports();
  end

  // QUIESCENCE
  function automatic void final_check();
    int start_errors;
    start_errors = error_count;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (req_credits[a] != (lhn_home_agent_status(a) == 2 ? 0 : REQ_CREDITS))
        fail($sformatf("agent %0d holds %0d request credits at the end", a, req_credits[a]));
      for (int p = 0; p < 2; p++) begin
        if (retry_waiting[a][p] != 0)
          fail($sformatf(
               "agent %0d class %0d: %0d retried requests never resent", a, p, retry_waiting[a][p]
               ));
        if (grant_waiting[a][p] != 0)
          fail($sformatf("agent %0d class %0d: %0d CreditGrants unused", a, p, grant_waiting[a][p]
               ));
      end
      for (int t = 0; t < TXNS; t++)
      if (requests[a][t].open) fail($sformatf("%s unanswered", req_name(a, t)));
      for (int h = 0; h < MAX_TRACKERS; h++)
      if (snoops[a][h].valid)
        fail($sformatf(
             "snoop from tracker %0d to agent %0d line 0x%011h unanswered", h, a, snoops[a][h].line
             ));
    end
    if (retry_queue.size() != 0)
      fail($sformatf("%0d pairs left in the retry queue at the end", retry_queue.size()));
    if (reads_out != 0) fail($sformatf("%0d memory reads outstanding", reads_out));
    if (writes_out != 0) fail($sformatf("%0d memory writes outstanding", writes_out));
    if (w_bursts != aw_count || w_beat)
      fail($sformatf("%0d AW but %0d W bursts", aw_count, w_bursts));
    void'(lhn_home_final_check());
    lhn_home_cover_report();
    lhn_home_maint_report();
    $display(
        "LHN-MON final check: %0d errors at the ports (%0d new at quiescence), %0d broken inputs, %0d dropped requests, %0d Retry, %0d CreditGrant, %0d resends",
        error_count, error_count - start_errors, input_errors, dropped_requests, retry_flits,
        grant_flits, resend_flits);
  endfunction

  // AGENT OUT
  // The test saw AGENT_OUT. The agent's credits are gone, and two return when it is enabled.
  function automatic void agent_out(int agent);
    void'(lhn_home_agent_out(agent));
    req_credits[agent] = 0;
    out_seen_at[agent] = cycle_count;
  endfunction

  // Port cycles of the last message to an agent and of the last response to one of its
  // requests, -1 when none
  function automatic longint last_message_at(int agent);
    return message_at[agent];
  endfunction

  function automatic longint last_response_at(int agent, int txn);
    return response_at[agent][txn];
  endfunction

  function automatic longint out_seen_cycle(int agent);
    return out_seen_at[agent];
  endfunction

  // An idle agent in removal whose bit was set again: its credits go when it is out,
  // and the two that return then are counted from zero.
  function automatic void forget_credits(int agent);
    req_credits[agent] = 0;
  endfunction

  // QUERIES
  function automatic int errors();
    return error_count;
  endfunction

  // For error tests: broken inputs are counted and noted instead of failing.
  function automatic void allow_input_errors(bit allow);
    inputs_may_fail = allow;
  endfunction

  function automatic int input_error_count();
    return input_errors;
  endfunction

  function automatic int dropped_request_count();
    return dropped_requests;
  endfunction

  function automatic int retry_count();
    return retry_flits;
  endfunction

  function automatic int grant_count();
    return grant_flits;
  endfunction

  function automatic int resend_count();
    return resend_flits;
  endfunction

  // Retried requests whose resend has not arrived: queued or granted
  function automatic int retries_waiting();
    return retries_pending;
  endfunction
  function automatic longint admission_wait_max();
    return admit_wait_max;
  endfunction

  function automatic longint cycles();
    return cycle_count;
  endfunction

  function automatic int snoop_latency_count();
    return snoop_latencies.size();
  endfunction

  function automatic longint snoop_latency(int index);
    return snoop_latencies[index];
  endfunction

  function automatic longint last_snoop_latency();
    return last_latency;
  endfunction

  function automatic longint snoop_latency_max();
    longint worst;
    worst = -1;
    foreach (snoop_latencies[i]) if (snoop_latencies[i] > worst) worst = snoop_latencies[i];
    return worst;
  endfunction

  function automatic void clear_latencies();
    snoop_latencies.delete();
    last_latency = -1;
    worst_transfers = 0;
  endfunction

  // Admission history of fresh requests, for directed tests
  function automatic void check_admission_order(bit on);
    order_checks = on;
  endfunction
  function automatic int admission_order_violations();
    return order_violations;
  endfunction
  // Latest fresh request of the agent on the line, -1 when there is none
  function automatic int last_request(int agent, logic [LINE_W-1:0] line);
    for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].agent == agent && history[i].line == line) return i;
    return -1;
  endfunction
  function automatic longint accepted_at(int index);
    return index < 0 ? -1 : history[index].accepted;
  endfunction
  function automatic longint admitted_at(int index);
    return index < 0 ? -1 : history[index].admitted;
  endfunction
  function automatic longint retried_at(int index);
    return index < 0 ? -1 : history[index].retried;
  endfunction

  // Most ownership transfers that a request saw on its line before its own grant, retries included.
  function automatic int unsigned max_ownership_wait();
    return worst_transfers;
  endfunction

endmodule
