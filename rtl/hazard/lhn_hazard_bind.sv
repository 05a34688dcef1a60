// Binds the hazard checker.
bind lhn_hazard lhn_hazard_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .IDX_W       (IDX_W)
) u_hazard_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ins_valid     (hzd.ins_valid),
    .ins_trk       (hzd.ins_trk),
    .ins_line      (hzd.ins_line),
    .cmp_valid     (cmp_valid),
    .cmp_idx       (cmp_idx),
    .link_valid    (link_valid),
    .link_idx      (link_idx),
    .link_behind   (link_behind),
    .line_free     (line_free),
    .ins_rsp_valid (hzd.ins_rsp_valid),
    .ins_rsp_trk   (hzd.ins_rsp_trk),
    .ins_rsp_active(hzd.ins_rsp_active),
    .ins_rsp_pred  (hzd.ins_rsp_pred),
    .rel_valid     (hzd.rel_valid),
    .rel_trk       (hzd.rel_trk),
    .unl_valid     (hzd.unl_valid),
    .unl_trk       (hzd.unl_trk),
    .wake_valid    (hzd.wake_valid),
    .wake_trk      (hzd.wake_trk),
    .valid_q       (valid_q),
    .active_q      (active_q),
    .tail_q        (tail_q),
    .next_q        (next_q),
    .prev_q        (prev_q),
    .line_q        (line_q)
);
