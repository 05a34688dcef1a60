// Binds the register block checker.
bind lhn_regs lhn_regs_chk #(
    .PORTS(PORTS),
    .CODES(CODES)
) u_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .irq_en_q       (irq_en_q),
    .irq_status     (irq_status),
    .write_err_clear(write_err_clear),
    .err_valid_q    (err_valid_q),
    .clear_valid    (clear_valid),
    .capture        (capture),
    .err_code_q     (err_code_q),
    .err_agent_q    (err_agent_q),
    .err_trk_q      (err_trk_q),
    .err_line_q     (err_line_q),
    .err_count_q    (err_count_q),
    .events         (events),
    .code_count_q   (code_count_q)
);
