// Binds the assertions of the buffer's atomic path.
bind lhn_databuf_atomic lhn_databuf_atomic_chk #(
    .NUM_TRACKERS(NUM_TRACKERS)
) u_databuf_atomic_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .operand_push      (operand_push),
    .operand_push_ready(operand_push_ready),
    .operand_trk       (operand_trk),
    .flit_write_slot   (flit_write_slot),
    .flit_read_slot    (flit_read_slot),
    .fifo_write_ptr    (u_operand_fifo.write_ptr),
    .fifo_read_ptr     (u_operand_fifo.read_ptr),
    .issue_slot        (issue_slot),
    .issue_trk         (issue_trk),
    .issue_head_trk    (operand_head.trk),
    .rd_req            (rd_req),
    .space             (space),
    .issue_start       (issue_start),
    .issue_valid       (issue_valid),
    .out_valid         (out_valid),
    .wb_push_ready     (wb_push_ready),
    .old_push_ready    (old_push_ready),
    .wb_valid          (wb_valid),
    .wb_grant          (wb_grant),
    .old_valid         (old_valid),
    .old_pop           (old_pop),
    .done_valid        (done_valid)
);
