bind lhn_filter lhn_filter_chk #(
    .FILTER_SETS(FILTER_SETS)
) u_filter_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (csr.init_done),
    .rd_valid          (flt.rd_valid),
    .rd_set            (flt.rd_set),
    .rd_line           (flt.rd_line),
    .wr_valid          (flt.wr_valid),
    .wr_set            (flt.wr_set),
    .wr_a_valid        (flt.wr_a_valid),
    .wr_a_way          (flt.wr_a_way),
    .wr_a_line         (flt.wr_a_line),
    .wr_b_valid        (flt.wr_b_valid),
    .wr_b_way          (flt.wr_b_way),
    .lk_valid          (flt.lk_valid),
    .lk_hit            (flt.lk_hit),
    .lk_hit_way        (flt.lk_hit_way),
    .lk_free_valid     (flt.lk_free_valid),
    .lk_free_way       (flt.lk_free_way),
    .lk_victim_valid   (flt.lk_victim_valid),
    .lk_victim_evicting(flt.lk_victim_word.evicting),
    .lk_victim_fstate  (flt.lk_victim_word.fstate),
    .lk_victim_way     (flt.lk_victim_way),
    .lk_ue_tag         (flt.lk_ue_tag),
    .lk_ue_state       (flt.lk_ue_state),
    .err_valid         (csr.err_filter.valid)
);
