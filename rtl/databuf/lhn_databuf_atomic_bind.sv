// Binds the assertions of the buffer's atomic path.
bind lhn_databuf_atomic lhn_databuf_atomic_chk #(
    .NUM_TRACKERS(NUM_TRACKERS)
) u_databuf_atomic_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .arm_valid     (arm_valid),
    .arm_trk       (arm_trk),
    .armed         (armed),
    .space         (space),
    .issue_start   (issue_start),
    .issue_valid   (issue_valid),
    .out_valid     (out_valid),
    .wb_push_ready (wb_push_ready),
    .old_push_ready(old_push_ready),
    .wb_valid      (wb_valid),
    .wb_grant      (wb_grant),
    .old_valid     (old_valid),
    .old_pop       (old_pop),
    .done_valid    (done_valid)
);
