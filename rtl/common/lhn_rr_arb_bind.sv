bind lhn_rr_arb lhn_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
