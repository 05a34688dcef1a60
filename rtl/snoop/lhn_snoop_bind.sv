// Binds the snoop unit assertions.
bind lhn_snoop lhn_snoop_chk #(
    .NUM_TRACKERS(NUM_TRACKERS)
) u_snoop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (snp.job_valid),
    .job_trk         (snp.job_trk),
    .job_targets     (snp.job_targets),
    .active          (active),
    .credits         (credits),
    .snp_lcrd        (snp_lcrd),
    .send            (send),
    .queue_push      (queue_push),
    .queue_push_ready(queue_push_ready),
    .cand_valid      (cand_valid),
    .cand_targets    (cand_job.targets),
    .done_valid      (snp.done_valid),
    .done_trk        (snp.done_trk),
    .snp_valid       (snp_valid),
    .snp_tgt         (snp_flit.tgt),
    .agent_out       (csr.agent_out),
    .owed_add        (owed_add),
    .owed_sub        (owed_sub),
    .owed            (owed),
    .rsp_in_valid    (rsp_in_valid),
    .rsp_in_op       (rsp_in_flit.opcode),
    .err_valid       (csr.err_snoop.valid),
    .err_code        (csr.err_snoop.code)
);
