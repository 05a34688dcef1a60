// Binds the bank arbiter assertions.
bind lhn_databuf_arb lhn_databuf_arb_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_BANKS  (NUM_BANKS),
    .PORT_DAT_IN(PORT_DAT_IN)
) u_databuf_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_req   (port_req),
    .port_hold  (port_hold),
    .port_bank  (port_bank),
    .din_urgent (din_urgent),
    .bank_grant (bank_grant),
    .bank_enable(bank_enable),
    .port_grant (port_grant)
);
