// Snoop jobs from P6 and answer collection back to the tracker.
interface lhn_snoop_if;
  import lhn_pkg::*;

  // JOB, PRESENTED DURING P6 AND ALWAYS ACCEPTED
  logic                         job_valid;
  logic        [     TRK_W-1:0] job_trk;
  lhn_snp_op_e                  job_op;
  logic        [MAX_AGENTS-1:0] job_targets;
  logic        [    LINE_W-1:0] job_line;
  logic                         job_keep_dirty;
  logic        [   AGENT_W-1:0] job_fwd_agent;
  logic        [     TXN_W-1:0] job_fwd_txn;

  // LAST ANSWER OF A JOB, ALWAYS ACCEPTED
  logic                         done_valid;
  logic        [     TRK_W-1:0] done_trk;
  logic        [MAX_AGENTS-1:0] done_keep;  // answered S or O
  logic                         done_owner_valid;  // one answered O
  logic        [   AGENT_W-1:0] done_owner;
  logic                         done_data;  // SnpRespData came
  logic                         done_dirty;  // the data hands dirty ownership to the home
  logic                         done_fwded;  // CompData went to the requester
  logic                         done_fwd_dirty;

  modport snoop(
      input job_valid,
      input job_trk,
      input job_op,
      input job_targets,
      input job_line,
      input job_keep_dirty,
      input job_fwd_agent,
      input job_fwd_txn,
      output done_valid,
      output done_trk,
      output done_keep,
      output done_owner_valid,
      output done_owner,
      output done_data,
      output done_dirty,
      output done_fwded,
      output done_fwd_dirty
  );

  modport tracker(
      output job_valid,
      output job_trk,
      output job_op,
      output job_targets,
      output job_line,
      output job_keep_dirty,
      output job_fwd_agent,
      output job_fwd_txn,
      input done_valid,
      input done_trk,
      input done_keep,
      input done_owner_valid,
      input done_owner,
      input done_data,
      input done_dirty,
      input done_fwded,
      input done_fwd_dirty
  );
endinterface
