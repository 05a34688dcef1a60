// Binds the DMA path assertions of the data buffer.
bind lhn_databuf_dma lhn_databuf_dma_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .REQ_DEPTH   (REQ_DEPTH)
) u_databuf_dma_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bw_valid       (dma.bw_valid),
    .bw_ready       (dma.bw_ready),
    .bw_trk         (dma.bw_trk),
    .bw_idx         (dma.bw_idx),
    .bw_strb        (dma.bw_strb),
    .bw_last        (dma.bw_last),
    .br_req_valid   (dma.br_req_valid),
    .br_req_ready   (dma.br_req_ready),
    .br_req_trk     (dma.br_req_trk),
    .br_req_idx     (dma.br_req_idx),
    .rd_inflight    (rd_inflight),
    .rsp_push_ready (rsp_push_ready),
    .req_count      (req_count),
    .rd_grant       (rd_grant),
    .rd_bank        (rd_bank),
    .rd_row         (rd_row),
    .rd_inflight_trk(rd_inflight_trk),
    .dma_line       (u_merge.dma_line)
);
