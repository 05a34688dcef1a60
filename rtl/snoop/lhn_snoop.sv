// Snoop multicast to the agents and collection of their answers.
module lhn_snoop
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    lhn_snoop_if.snoop snp,

    // SNP OUT
    output logic          snp_valid,
    output lhn_snp_flit_t snp_flit,
    input  logic          snp_lcrd,

    // ANSWERS
    input logic           rsp_in_valid,
    input lhn_rspi_flit_t rsp_in_flit,
    input logic           dat_in_valid,
    // The data buffer takes the payload, only the header is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_dat_flit_t  dat_in_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    lhn_datin_if.snoop datin,

    lhn_csr_if.snoop csr
);

  localparam int unsigned TRK_IDX_W = $clog2(NUM_TRACKERS);
  localparam logic [LINK_CRD_W-1:0] CREDIT_MAX = '1;
  localparam int unsigned OWED_W = $clog2(NUM_TRACKERS + 1);

  // Job fields kept for the flits that cannot go in the P6 cycle.
  typedef struct packed {
    lhn_snp_op_e        opcode;
    logic [LINE_W-1:0]  line;
    logic               keep_dirty;
    logic [AGENT_W-1:0] fwd_agent;
    logic [TXN_W-1:0]   fwd_txn;
  } job_head_t;

  typedef struct packed {
    job_head_t             head;
    logic [MAX_AGENTS-1:0] targets;  // not sent yet
  } job_t;

  localparam int unsigned JOB_W = $bits(job_t);

  function automatic lhn_snp_flit_t make_flit(input job_head_t job, input logic [AGENT_W-1:0] tgt,
                                              input logic [TRK_W-1:0] trk);
    lhn_snp_flit_t flit;
    flit.opcode     = job.opcode;
    flit.tgt        = tgt;
    flit.htrk       = trk;
    flit.line       = job.line;
    flit.keep_dirty = job.keep_dirty;
    flit.fwd_agent  = job.fwd_agent;
    flit.fwd_txn    = job.fwd_txn;
    return flit;
  endfunction

  // LINK CREDITS
  logic [LINK_CRD_W-1:0] credits;
  logic                  credit_ok;
  logic                  send;

  assign credit_ok = credits != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else if (snp_lcrd && !send) begin
      if (credits != CREDIT_MAX) credits <= credits + 1'b1;
    end else if (!snp_lcrd && send) begin
      credits <= credits - 1'b1;
    end
  end

  // FIRST FLIT IN THE P6 CYCLE
  job_t                              new_job;
  logic [               AGENT_W-1:0] new_tgt;
  logic                              new_send;
  logic [            MAX_AGENTS-1:0] new_rest;
  logic                              queue_push;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              queue_push_ready;
  logic [$clog2(NUM_TRACKERS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    new_job.head.opcode     = snp.job_op;
    new_job.head.line       = snp.job_line;
    new_job.head.keep_dirty = snp.job_keep_dirty;
    new_job.head.fwd_agent  = snp.job_fwd_agent;
    new_job.head.fwd_txn    = snp.job_fwd_txn;
    new_job.targets         = snp.job_targets;
  end

  assign new_tgt = lowest_agent(snp.job_targets);
  assign new_send = snp.job_valid && credit_ok;
  assign new_rest = new_send ? (snp.job_targets & ~(MAX_AGENTS'(1) << new_tgt)) : snp.job_targets;
  assign queue_push = snp.job_valid && (new_rest != '0);

  // JOB TABLE AND SEND QUEUE
  job_t             job_wdata;
  job_t             job_rdata;
  logic [TRK_W-1:0] queue_head;
  logic             queue_head_valid;
  logic             fetch;
  logic             fetched;
  logic [TRK_W-1:0] fetched_trk;

  always_comb begin
    job_wdata         = new_job;
    job_wdata.targets = new_rest;
  end

  lhn_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(JOB_W)
  ) u_job_ram (
      .clk  (clk),
      .wen  (queue_push),
      .waddr(snp.job_trk[TRK_IDX_W-1:0]),
      .wdata(job_wdata),
      .ren  (fetch),
      .raddr(queue_head[TRK_IDX_W-1:0]),
      .rdata(job_rdata)
  );

  // Holds at most one entry per tracker, so it never fills.
  lhn_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(NUM_TRACKERS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (snp.job_trk),
      .pop_valid (queue_head_valid),
      .pop_ready (fetch),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // QUEUED FLITS
  // The job read from the table is sent straight from the RAM output when the
  // work register is empty, so back-to-back jobs keep one flit a cycle.
  logic                  work_valid;
  job_t                  work_job;
  logic [     TRK_W-1:0] work_trk;
  logic                  cand_valid;
  job_t                  cand_job;
  logic [     TRK_W-1:0] cand_trk;
  logic [   AGENT_W-1:0] cand_tgt;
  logic                  cand_send;
  logic [MAX_AGENTS-1:0] cand_rest;
  logic                  work_next_valid;

  assign cand_valid = work_valid || fetched;
  assign cand_job = work_valid ? work_job : job_rdata;
  assign cand_trk = work_valid ? work_trk : fetched_trk;
  assign cand_tgt = lowest_agent(cand_job.targets);
  assign cand_send = cand_valid && credit_ok && !snp.job_valid;
  assign cand_rest = cand_send ? (cand_job.targets & ~(MAX_AGENTS'(1) << cand_tgt)) :
      cand_job.targets;
  assign work_next_valid = cand_valid && (cand_rest != '0);
  assign fetch = queue_head_valid && !work_next_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_valid <= 1'b0;
      fetched    <= 1'b0;
    end else begin
      work_valid <= work_next_valid;
      fetched    <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      work_job         <= cand_job;
      work_job.targets <= cand_rest;
      work_trk         <= cand_trk;
    end
    if (fetch) fetched_trk <= queue_head;
  end

  // SNP OUTPUT REGISTER
  logic [AGENT_W-1:0] send_tgt;

  assign send = new_send || cand_send;
  assign send_tgt = new_send ? new_tgt : cand_tgt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_valid <= 1'b0;
    end else begin
      snp_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (new_send) begin
      snp_flit <= make_flit(new_job.head, new_tgt, snp.job_trk);
    end else if (cand_send) begin
      snp_flit <= make_flit(cand_job.head, cand_tgt, cand_trk);
    end
  end

  // FLITS AND ANSWERS OWED TO EACH AGENT
  // The walker holds an agent back from out while it has flits queued here or
  // in the job offered this cycle, or while a tracker still expects its
  // answer. A job has at most one flit per agent and a tracker has one job at
  // a time, so a count stays at or below NUM_TRACKERS.
  logic [    OWED_W-1:0] owed     [MAX_AGENTS];
  logic [MAX_AGENTS-1:0] owed_add;
  logic [MAX_AGENTS-1:0] owed_sub;
  logic [MAX_AGENTS-1:0] expected;

  assign owed_add = snp.job_valid ? snp.job_targets : '0;
  assign owed_sub = send ? (MAX_AGENTS'(1) << send_tgt) : '0;

  for (genvar a = 0; a < int'(MAX_AGENTS); a++) begin : g_owed
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed[a] <= '0;
      end else if (owed_add[a] && !owed_sub[a]) begin
        owed[a] <= owed[a] + OWED_W'(1);
      end else if (!owed_add[a] && owed_sub[a]) begin
        owed[a] <= owed[a] - OWED_W'(1);
      end
    end

    assign csr.agent_snp_owed[a] = owed[a] != '0 || owed_add[a] || expected[a];
  end

  // ANSWER REGISTERS
  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    logic [TRK_W-1:0]   htrk;
    lhn_state_e         state;
    logic               dirty;
    logic               fwded;
  } snp_data_t;

  logic           rsp_valid;
  logic           rsp_bad;  // opcode 3
  lhn_rspi_flit_t rsp;
  logic           dat_first;  // idx 0 flit
  logic           dat_valid;  // idx 1 flit, which counts the answer
  snp_data_t      dat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_bad   <= 1'b0;
      dat_first <= 1'b0;
      dat_valid <= 1'b0;
    end else begin
      rsp_valid <= rsp_in_valid && (rsp_in_flit.opcode == RSPI_SNP_RESP ||
                                    rsp_in_flit.opcode == RSPI_SNP_RESP_FWDED);
      rsp_bad <= rsp_in_valid && rsp_in_flit.opcode == lhn_rspi_op_e'(2'd3);
      dat_first <= dat_in_valid && dat_in_flit.opcode == DAT_SNP_RESP_DATA && !dat_in_flit.idx;
      dat_valid <= dat_in_valid && dat_in_flit.opcode == DAT_SNP_RESP_DATA && dat_in_flit.idx;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_in_valid) rsp <= rsp_in_flit;
    if (dat_in_valid) begin
      dat.agent <= dat_in_flit.agent;
      dat.htrk  <= dat_in_flit.htrk;
      dat.state <= dat_in_flit.state;
      dat.dirty <= dat_in_flit.dirty;
      dat.fwded <= dat_in_flit.fwded;
    end
  end

  // ANSWER CHECK
  // A SnpRespData is one answer of two flits. Its idx 0 flit opens the
  // tracker's data answer for its sender, which must be expected, and only
  // that sender's idx 1 flit closes it and counts. While it is open, every
  // other flit and a SnpResp from the same agent are unexpected, so the
  // buffer stores both flits of an answer or neither. One open answer a
  // tracker is enough, because a transaction gets at most one data answer.
  logic [MAX_AGENTS-1:0] waiting[NUM_TRACKERS];  // answers still expected
  logic [NUM_TRACKERS-1:0] open;  // idx 0 flit of a data answer taken
  logic [AGENT_W-1:0] open_agent[NUM_TRACKERS];
  logic [TRK_IDX_W-1:0] rsp_trk;
  logic [TRK_IDX_W-1:0] dat_trk;
  logic [MAX_AGENTS-1:0] rsp_agent;
  logic [MAX_AGENTS-1:0] dat_agent;
  logic rsp_in_range;
  logic dat_in_range;
  logic rsp_data_open;
  logic dat_data_open;
  logic dat_twice;
  logic rsp_hit;
  logic dat_open;
  logic dat_hit;
  logic rsp_unexpected;
  logic rsp_error;
  logic dat_unexpected;

  assign rsp_trk = rsp.htrk[TRK_IDX_W-1:0];
  assign dat_trk = dat.htrk[TRK_IDX_W-1:0];
  assign rsp_agent = MAX_AGENTS'(1) << rsp.src;
  assign dat_agent = MAX_AGENTS'(1) << dat.agent;

  // A reduced slice keeps the 7-bit tracker field, so a number past the last
  // tracker must not alias onto a live one.
  assign rsp_in_range = 32'(rsp.htrk) < NUM_TRACKERS;
  assign dat_in_range = 32'(dat.htrk) < NUM_TRACKERS;
  assign rsp_data_open = open[rsp_trk] && open_agent[rsp_trk] == rsp.src;
  assign dat_data_open = open[dat_trk] && open_agent[dat_trk] == dat.agent;

  // An agent that starts a data answer and answers on RSP in the same cycle
  // counts only on RSP.
  assign dat_twice = rsp_valid && rsp.htrk == dat.htrk && rsp.src == dat.agent;

  assign rsp_hit = rsp_valid && rsp_in_range && waiting[rsp_trk][rsp.src] && !rsp_data_open;
  assign dat_open = dat_first && dat_in_range && waiting[dat_trk][dat.agent] && !open[dat_trk] &&
      !dat_twice;
  assign dat_hit = dat_valid && dat_in_range && dat_data_open;
  assign rsp_unexpected = rsp_valid && !rsp_hit;
  assign rsp_error = rsp_unexpected || rsp_bad;

  // The buffer stores the flit in its input register only on this verdict.
  assign datin.sdata_expected = dat_open || dat_hit;

  // STRAY RECORDS
  // The idx 0 flit of a stray message raises its event, and the sender goes
  // into the record of its tracker number, so the sender's next idx 1 flit to
  // that number passes without a second event. Records are kept across jobs
  // because a tracker can take a new job between the two flits of a stray
  // message. Only the error event reads them, to keep the verdict path short.
  localparam int unsigned RECORDS = 1 << TRK_IDX_W;
  localparam int unsigned TAG_W = AGENT_W + TRK_W - TRK_IDX_W;

  typedef logic [RECORDS-1:0] rec_vec_t;

  rec_vec_t                          stray_open;  // stray idx 0 logged, idx 1 not seen
  logic     [RECORDS-1:0][TAG_W-1:0] stray_tag;  // sender, and tracker bits above the index
  logic     [  TAG_W-1:0]            dat_tag;
  logic                              dat_recorded;
  logic                              stray_first;

  if (TRK_W > TRK_IDX_W) begin : g_tag_high
    assign dat_tag = {dat.htrk[TRK_W-1:TRK_IDX_W], dat.agent};
  end else begin : g_tag_agent
    assign dat_tag = dat.agent;
  end

  assign dat_recorded = (dat_first || dat_valid) && stray_open[dat_trk] &&
      stray_tag[dat_trk] == dat_tag;
  assign stray_first = dat_first && !dat_open;
  assign dat_unexpected = stray_first || (dat_valid && !dat_hit && !dat_recorded);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_open <= '0;
    end else begin
      stray_open <= (stray_open & ~(rec_vec_t'(dat_recorded) << dat_trk)) |
          (rec_vec_t'(stray_first) << dat_trk);
    end
  end

  always_ff @(posedge clk) begin
    if (stray_first) stray_tag[dat_trk] <= dat_tag;
  end

  // PER-TRACKER COLLECTION
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TRACKERS-1:0] active;  // a job not yet reported, read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TRACKERS-1:0] finish;
  logic [NUM_TRACKERS-1:0] done_pending;
  logic [NUM_TRACKERS-1:0] report;
  logic [MAX_AGENTS-1:0] keep[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] owner_valid;
  logic [AGENT_W-1:0] owner[NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] got_data;
  logic [NUM_TRACKERS-1:0] got_dirty;
  logic [NUM_TRACKERS-1:0] fwded;
  logic [NUM_TRACKERS-1:0] fwd_dirty;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_trk
    logic                  start;
    logic                  rsp_here;
    logic                  dat_here;
    logic [MAX_AGENTS-1:0] answered;
    logic [MAX_AGENTS-1:0] kept;
    logic [MAX_AGENTS-1:0] waiting_next;
    logic                  open_here;

    assign start = snp.job_valid && snp.job_trk[TRK_IDX_W-1:0] == TRK_IDX_W'(t);
    assign open_here = dat_open && dat_trk == TRK_IDX_W'(t);
    assign rsp_here = rsp_hit && rsp_trk == TRK_IDX_W'(t);
    assign dat_here = dat_hit && dat_trk == TRK_IDX_W'(t);
    assign answered = (rsp_here ? rsp_agent : '0) | (dat_here ? dat_agent : '0);
    assign kept = (rsp_here && rsp.state != ST_I ? rsp_agent : '0) |
        (dat_here && dat.state != ST_I ? dat_agent : '0);
    assign waiting_next = waiting[t] & ~answered;
    assign finish[t] = (rsp_here || dat_here) && waiting_next == '0;
    assign active[t] = waiting[t] != '0 || done_pending[t];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting[t]      <= '0;
        done_pending[t] <= 1'b0;
      end else begin
        waiting[t]      <= start ? snp.job_targets : waiting_next;
        done_pending[t] <= (done_pending[t] || finish[t]) && !report[t];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open[t] <= 1'b0;
      end else begin
        open[t] <= (open[t] || open_here) && !dat_here;
      end
    end

    always_ff @(posedge clk) begin
      if (open_here) open_agent[t] <= dat.agent;
    end

    always_ff @(posedge clk) begin
      if (start) begin
        keep[t]        <= '0;
        owner_valid[t] <= 1'b0;
        got_data[t]    <= 1'b0;
        got_dirty[t]   <= 1'b0;
        fwded[t]       <= 1'b0;
        fwd_dirty[t]   <= 1'b0;
      end else begin
        keep[t] <= keep[t] | kept;
        if (rsp_here && rsp.state == ST_O) begin
          owner_valid[t] <= 1'b1;
          owner[t]       <= rsp.src;
        end else if (dat_here && dat.state == ST_O) begin
          owner_valid[t] <= 1'b1;
          owner[t]       <= dat.agent;
        end
        if (dat_here) begin
          got_data[t] <= 1'b1;
          if (dat.dirty) got_dirty[t] <= 1'b1;
          if (dat.fwded) fwded[t] <= 1'b1;
        end
        if (rsp_here && rsp.opcode == RSPI_SNP_RESP_FWDED) begin
          fwded[t] <= 1'b1;
          if (rsp.fwd_dirty) fwd_dirty[t] <= 1'b1;
        end
      end
    end
  end

  // ANSWERS EXPECTED PER AGENT
  // The OR over the trackers is registered for timing. The offered job's
  // targets are registered with it, because its first flit is sent in the
  // offer cycle and leaves no count for that agent while the answer table is
  // loading. The view clears one cycle after the last answer, which only
  // delays out.
  logic [MAX_AGENTS-1:0] expected_any;

  always_comb begin
    expected_any = '0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) expected_any |= waiting[t];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else begin
      expected <= expected_any | owed_add;
    end
  end

  // DONE REPORT
  logic [TRK_IDX_W-1:0] report_idx;
  logic                 report_valid;

  lhn_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done_pending),
      .advance    (report_valid),
      .grant      (report),
      .grant_idx  (report_idx),
      .grant_valid(report_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp.done_valid <= 1'b0;
    end else begin
      snp.done_valid <= report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      snp.done_trk         <= TRK_W'(report_idx);
      snp.done_keep        <= keep[report_idx];
      snp.done_owner_valid <= owner_valid[report_idx];
      snp.done_owner       <= owner[report_idx];
      snp.done_data        <= got_data[report_idx];
      snp.done_dirty       <= got_dirty[report_idx];
      snp.done_fwded       <= fwded[report_idx];
      snp.done_fwd_dirty   <= fwd_dirty[report_idx];
    end
  end

  // UNEXPECTED ANSWERS AND BAD RSP OPCODES
  // RSP in and DAT in report on ports of their own.
  lhn_err_evt_t rsp_evt;
  lhn_err_evt_t dat_evt;

  always_comb begin
    rsp_evt       = '0;
    rsp_evt.valid = rsp_error;
    rsp_evt.code  = rsp_bad ? ERR_BAD_OPCODE : ERR_UNEXPECTED;
    rsp_evt.agent = rsp.src;
    rsp_evt.trk   = rsp.htrk;
    dat_evt       = '0;
    dat_evt.valid = dat_unexpected;
    dat_evt.code  = ERR_UNEXPECTED;
    dat_evt.agent = dat.agent;
    dat_evt.trk   = dat.htrk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.err_snoop_rsp <= '0;
      csr.err_snoop_dat <= '0;
    end else begin
      csr.err_snoop_rsp <= rsp_evt;
      csr.err_snoop_dat <= dat_evt;
    end
  end

endmodule
