// Binds the walker checker.
bind lhn_walker lhn_walker_chk #(
    .NUM_AGENTS  (NUM_AGENTS),
    .QUIET_CYCLES(QUIET_CYCLES)
) u_walker_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cand_valid  (walk.cand_valid),
    .cand_take   (cand_take),
    .cand_ready  (walk.cand_ready),
    .cand_mask   (walk.cand_mask),
    .cand_window (walk.cand_window),
    .scrub_take  (cand_take && cand_scrub),
    .scrub_en    (maint.scrub_en),
    .res_valid   (walk.res_valid),
    .inflight_q  (inflight_q),
    .removing_q  (removing_q),
    .drained_q   (drained_q),
    .walking_q   (walking_q),
    .flush_wait_q(flush_wait_q),
    .out_wait_q  (out_wait_q),
    .make_out    (make_out),
    .snp_owed    (csr.agent_snp_owed),
    .ingress_busy(csr.agent_ingress_busy),
    .trk_busy    (csr.agent_trk_busy),
    .out_q       (out_q),
    .round_q     (round_q),
    .tail_q      (tail_q),
    .round_mask_q(round_mask_q)
);
