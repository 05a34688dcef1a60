// Binds the job path checker into every lhn_tracker_jobs instance.
bind lhn_tracker_jobs lhn_tracker_jobs_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .USED_W      (USED_W)
) u_jobs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mrd_go         (mrd_go),
    .mwr_go         (mwr_go),
    .rd_arb_valid   (rd_arb_valid),
    .wr_arb_valid   (wr_arb_valid),
    .rd_room        (rd_room),
    .wr_room        (wr_room),
    .rd_ok          (rd_ok),
    .wr_ok          (wr_ok),
    .rd_load        (rd_load),
    .wr_load        (wr_load),
    .rd_used        (rd_used),
    .wr_used        (wr_used),
    .fetch_valid    (fetch_valid),
    .fetch_write    (fetch_write),
    .rd_push_ready  (rd_push_ready),
    .wr_push_ready  (wr_push_ready),
    .mem_grant_valid(mem_grant_valid),
    .mem_grant_trk  (mem_grant_trk),
    .mem_grant_write(mem_grant_write)
);
