bind lhn_ram_1r1w lhn_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk  (clk),
    .wen  (wen),
    .waddr(waddr),
    .ren  (ren),
    .raddr(raddr)
);
