bind lhn_secded_dec lhn_secded_dec_chk #(
    .DATA_W(DATA_W)
) u_secded_dec_chk (
    .data    (data),
    .chk     (chk),
    .data_out(data_out),
    .ce      (ce),
    .ue      (ue)
);
