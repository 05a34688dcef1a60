// Binds the unknown-presence checker into every lhn_tracker_p5 instance.
bind lhn_tracker_p5 lhn_tracker_unknown_chk #(
    .NUM_AGENTS(NUM_AGENTS)
) u_unknown_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pass          (p5),
    .lk_valid      (lk_valid),
    .lk_unknown    (lk_unknown),
    .lk_hit        (lk_hit),
    .lk_ue_tag     (lk_ue_tag),
    .unknown_agents(unknown_agents),
    .take          (unknown_take),
    .act_unknown   (act_unknown),
    .act           (act)
);
