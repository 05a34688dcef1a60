bind lhn_ram_1p lhn_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
