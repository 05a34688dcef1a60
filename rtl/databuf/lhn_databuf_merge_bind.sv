// Binds the merge pipeline assertions.
bind lhn_databuf_merge lhn_databuf_merge_chk #(
    .SLOTS(SLOTS)
) u_databuf_merge_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .snp_divert       (snp_divert),
    .queue_push_ready (queue_push_ready),
    .d_valid          (d_valid),
    .merged_push_ready(merged_push_ready),
    .rd_req           (rd_req),
    .rd_grant         (rd_grant),
    .hazard           (hazard),
    .wr_req           (wr_req),
    .wr_grant         (wr_grant),
    .issue            (issue),
    .retire           (retire),
    .slot_valid       (slot_valid),
    .slot_flit        (slot_flit),
    .slot_head        (slot_head),
    .slot_count       (slot_count),
    .e_valid          (e_valid),
    .e_trk            (e_trk),
    .e_idx            (e_idx),
    .e_event_due      (e_event_due),
    .evt_valid        (evt_valid),
    .evt_pop          (evt_pop)
);
