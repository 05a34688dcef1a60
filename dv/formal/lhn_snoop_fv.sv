// Proof harness for lhn_snoop: each answer counted once, data answers whole, done after the last answer and within its bound, stray answers logged once, and an agent owed while its answer is expected.
module lhn_snoop_fv
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 4,
    parameter int unsigned AGENTS       = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_valid,
    input logic           [     TRK_W-1:0] job_trk,
    input lhn_snp_op_e                     job_op,
    input logic           [MAX_AGENTS-1:0] job_targets,
    input logic           [    LINE_W-1:0] job_line,
    input logic                            job_keep_dirty,
    input logic           [   AGENT_W-1:0] job_fwd_agent,
    input logic           [     TXN_W-1:0] job_fwd_txn,
    input logic                            snp_lcrd,
    input logic                            rsp_in_valid,
    input lhn_rspi_flit_t                  rsp_in_flit,
    input logic                            dat_in_valid,
    input lhn_dat_flit_t                   dat_in_flit,
    input lhn_mode_t                       mode,
    input logic           [MAX_AGENTS-1:0] agent_out
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned AGE_W = $clog2(N + 3);
  localparam int unsigned DONE_BOUND = N + 1;  // cycles from the last answer to done

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [MAX_AGENTS-1:0] agents_t;

  lhn_snoop_if snp ();
  lhn_csr_if csr ();
  lhn_datin_if datin ();

  logic          snp_valid;
  lhn_snp_flit_t snp_flit;

  assign snp.job_valid      = job_valid;
  assign snp.job_trk        = job_trk;
  assign snp.job_op         = job_op;
  assign snp.job_targets    = job_targets;
  assign snp.job_line       = job_line;
  assign snp.job_keep_dirty = job_keep_dirty;
  assign snp.job_fwd_agent  = job_fwd_agent;
  assign snp.job_fwd_txn    = job_fwd_txn;
  assign csr.mode           = mode;
  assign csr.agent_out      = agent_out;

  lhn_snoop #(
      .NUM_TRACKERS(N)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .snp         (snp),
      .snp_valid   (snp_valid),
      .snp_flit    (snp_flit),
      .snp_lcrd    (snp_lcrd),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit (rsp_in_flit),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit (dat_in_flit),
      .datin       (datin),
      .csr         (csr)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // ANSWERS AS THE UNIT SEES THEM
  // SnpResp and SnpRespFwded count on RSP, the second flit of SnpRespData on DAT.
  logic               rsp_seen;
  logic               rsp_bad_seen;
  logic [AGENT_W-1:0] rsp_src;
  idx_t               rsp_trk;
  logic               dat_first_seen;
  logic               dat_seen;
  logic [AGENT_W-1:0] dat_src;
  idx_t               dat_trk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen <= 1'b0;
      rsp_bad_seen <= 1'b0;
      dat_first_seen <= 1'b0;
      dat_seen <= 1'b0;
    end else begin
      dat_first_seen <= dat_in_valid && dat_in_flit.opcode == DAT_SNP_RESP_DATA && !dat_in_flit.idx;
      rsp_seen <= rsp_in_valid && (rsp_in_flit.opcode == RSPI_SNP_RESP ||
                                   rsp_in_flit.opcode == RSPI_SNP_RESP_FWDED);
      rsp_bad_seen <= rsp_in_valid && rsp_in_flit.opcode == lhn_rspi_op_e'(2'd3);
      dat_seen <= dat_in_valid && dat_in_flit.opcode == DAT_SNP_RESP_DATA && dat_in_flit.idx;
    end
    rsp_src <= rsp_in_flit.src;
    rsp_trk <= rsp_in_flit.htrk[IDX_W-1:0];
    dat_src <= dat_in_flit.agent;
    dat_trk <= dat_in_flit.htrk[IDX_W-1:0];
  end

  // REFERENCE COLLECTION
  // An answer counts when its agent is still expected. The idx 0 flit of a
  // SnpRespData from an expected agent opens the tracker's data answer when
  // none is open, and only that agent's idx 1 flit closes it and counts. A
  // SnpResp from the open agent does not count, and an idx 0 flit beside a
  // SnpResp of the same agent and tracker does not open.
  agents_t               ref_wait                                       [N];
  logic    [      N-1:0] ref_open;
  logic    [AGENT_W-1:0] ref_open_agent                                 [N];
  logic                  dat_opens;
  logic    [      N-1:0] ref_owed;  // last answer in, done not seen yet
  logic    [  AGE_W-1:0] age                                            [N];
  logic                  rsp_counts;
  logic                  dat_counts;
  agents_t               counted                                        [N];
  logic    [      N-1:0] finish;
  logic    [      N-1:0] start;

  always_comb begin
    rsp_counts = rsp_seen && ref_wait[rsp_trk][rsp_src] &&
        !(ref_open[rsp_trk] && ref_open_agent[rsp_trk] == rsp_src);
    dat_opens = dat_first_seen && ref_wait[dat_trk][dat_src] && !ref_open[dat_trk] &&
        !(rsp_seen && rsp_trk == dat_trk && rsp_src == dat_src);
    dat_counts = dat_seen && ref_open[dat_trk] && ref_open_agent[dat_trk] == dat_src;
    for (int t = 0; t < int'(N); t++) begin
      counted[t] = '0;
      if (rsp_counts && rsp_trk == idx_t'(t)) counted[t][rsp_src] = 1'b1;
      if (dat_counts && dat_trk == idx_t'(t)) counted[t][dat_src] = 1'b1;
      finish[t] = (counted[t] != '0) && ((ref_wait[t] & ~counted[t]) == '0);
      start[t]  = job_valid && job_trk[IDX_W-1:0] == idx_t'(t);
    end
  end

  for (genvar t = 0; t < int'(N); t++) begin : g_trk
    logic done_here;

    assign done_here = snp.done_valid && snp.done_trk == TRK_W'(t);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ref_wait[t] <= '0;
        ref_open[t] <= 1'b0;
        ref_owed[t] <= 1'b0;
        age[t]      <= '0;
      end else begin
        ref_wait[t] <= start[t] ? job_targets : (ref_wait[t] & ~counted[t]);
        if (dat_opens && dat_trk == idx_t'(t)) begin
          ref_open[t] <= 1'b1;
          ref_open_agent[t] <= dat_src;
        end
        if (dat_counts && dat_trk == idx_t'(t)) ref_open[t] <= 1'b0;
        ref_owed[t] <= (ref_owed[t] || finish[t]) && !done_here;
        if (!ref_owed[t] || done_here) age[t] <= '0;
        else if (age[t] != AGE_W'(DONE_BOUND + 1)) age[t] <= age[t] + 1'b1;
      end
    end

    // PROPERTIES PER TRACKER
    always_comb begin
      if (started && rst_n) begin
        a_wait : assert (dut.waiting[t] == ref_wait[t]);
        a_open : assert (dut.open[t] == ref_open[t]);
        if (ref_open[t]) a_open_agent : assert (dut.open_agent[t] == ref_open_agent[t]);
        if (done_here) a_done_after_last : assert (ref_owed[t] && ref_wait[t] == '0);
        a_done_bound : assert (age[t] <= AGE_W'(DONE_BOUND));
      end
    end
  end

  // LEGAL ENVIRONMENT
  // The tracker starts a job only on a tracker whose last job reported done,
  // with targets among AGENTS agents. Agents answer with tracker numbers below
  // NUM_TRACKERS, as at full size every number is a tracker. Any agent below
  // AGENTS may answer at any time, unexpected answers included.
  always_comb begin
    if (started && rst_n) begin
      if (job_valid) begin
        assume (32'(job_trk) < N);
        assume (job_targets != '0);
        assume ((job_targets >> AGENTS) == '0);
        assume (ref_wait[job_trk[IDX_W-1:0]] == '0 && !ref_owed[job_trk[IDX_W-1:0]]);
      end
      assume (32'(rsp_in_flit.htrk) < N && 32'(rsp_in_flit.src) < AGENTS);
      assume (32'(dat_in_flit.htrk) < N && 32'(dat_in_flit.agent) < AGENTS);
    end
  end

  // REFERENCE ERROR EVENTS
  // A SnpResp that does not count and opcode 3 are logged on RSP. A stray
  // SnpRespData is logged at its idx 0 flit, which notes the sender for the
  // tracker number. The noted sender's next idx 1 flit there is not logged, and
  // any other flit of that sender to the number takes the note away.
  logic [      N-1:0] ref_noted;
  logic [AGENT_W-1:0] ref_noted_agent[N];
  logic               noted;
  logic               first_stray;
  logic               dat_logged;
  logic               rsp_logged_q;
  logic               rsp_bad_q;
  logic [AGENT_W-1:0] rsp_src_q;
  idx_t               rsp_trk_q;
  logic               dat_logged_q;
  logic [AGENT_W-1:0] dat_src_q;
  idx_t               dat_trk_q;

  always_comb begin
    noted = ref_noted[dat_trk] && ref_noted_agent[dat_trk] == dat_src;
    first_stray = dat_first_seen && !dat_opens;
    dat_logged = first_stray || (dat_seen && !dat_counts && !noted);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_noted    <= '0;
      rsp_logged_q <= 1'b0;
      dat_logged_q <= 1'b0;
    end else begin
      if (first_stray) begin
        ref_noted[dat_trk] <= 1'b1;
        ref_noted_agent[dat_trk] <= dat_src;
      end else if ((dat_first_seen || dat_seen) && noted) begin
        ref_noted[dat_trk] <= 1'b0;
      end
      rsp_logged_q <= (rsp_seen && !rsp_counts) || rsp_bad_seen;
      dat_logged_q <= dat_logged;
    end
    rsp_bad_q <= rsp_bad_seen;
    rsp_src_q <= rsp_src;
    rsp_trk_q <= rsp_trk;
    dat_src_q <= dat_src;
    dat_trk_q <= dat_trk;
  end

  always_comb begin
    if (started && rst_n) begin
      a_rsp_event : assert (csr.err_snoop_rsp.valid == rsp_logged_q);
      if (rsp_logged_q) begin
        a_rsp_event_fields :
        assert (csr.err_snoop_rsp.code == (rsp_bad_q ? ERR_BAD_OPCODE : ERR_UNEXPECTED) &&
                csr.err_snoop_rsp.agent == rsp_src_q && csr.err_snoop_rsp.trk == TRK_W'(rsp_trk_q));
      end
      a_dat_event : assert (csr.err_snoop_dat.valid == dat_logged_q);
      if (dat_logged_q) begin
        a_dat_event_fields :
        assert (csr.err_snoop_dat.code == ERR_UNEXPECTED && csr.err_snoop_dat.agent == dat_src_q &&
                csr.err_snoop_dat.trk == TRK_W'(dat_trk_q));
      end
    end
  end

  // AGENTS OWED WHILE AN ANSWER IS EXPECTED
  agents_t ref_expected;

  always_comb begin
    ref_expected = '0;
    for (int t = 0; t < int'(N); t++) ref_expected |= ref_wait[t];
    if (started && rst_n) begin
      a_expected_owed : assert ((ref_expected & ~csr.agent_snp_owed) == '0);
    end
  end

  // PROPERTIES OF THE ANSWER STREAM
  always_comb begin
    if (started && rst_n) begin
      a_rsp_stage : assert (dut.rsp_valid == rsp_seen);
      a_dat_stage : assert (dut.dat_valid == dat_seen);
      a_rsp_hit : assert (dut.rsp_hit == rsp_counts);
      a_dat_hit : assert (dut.dat_hit == dat_counts);
      a_dat_open : assert (dut.dat_open == dat_opens);
      a_verdict : assert (datin.sdata_expected == (dat_opens || dat_counts));
    end
  end

endmodule
