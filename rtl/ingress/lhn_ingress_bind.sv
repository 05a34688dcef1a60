// Binds the ingress checker.
bind lhn_ingress lhn_ingress_chk #(
    .NUM_AGENTS (NUM_AGENTS),
    .FILTER_SETS(FILTER_SETS),
    .CNT_W      (CNT_W)
) u_ingress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_crd_valid  (req_crd_valid),
    .req_crd_agent  (req_crd_agent),
    .cand_valid     (p1.cand_valid),
    .cand           (p1.cand),
    .cand_take      (p1.cand_take),
    .blk_bank       (p1.blk_bank),
    .blk_set_valid  (p1.blk_set_valid),
    .blk_set        (p1.blk_set),
    .admit          (p1.admit),
    .credits_given_q(credits_given_q),
    .count_q        (count_q),
    .held_q         (held_q),
    .owed_q         (owed_q)
);
