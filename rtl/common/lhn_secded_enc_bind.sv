bind lhn_secded_enc lhn_secded_enc_chk #(
    .DATA_W(DATA_W)
) u_secded_enc_chk (
    .data(data),
    .chk (chk)
);
