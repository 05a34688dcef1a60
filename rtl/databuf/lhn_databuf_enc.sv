// SECDED encoding of one data flit into a buffer bank word.
module lhn_databuf_enc
  import lhn_pkg::*;
#(
    localparam int unsigned WORD_W = 64,
    localparam int unsigned CHK_W  = secded_chk_w(WORD_W),
    localparam int unsigned CELL_W = 1 + CHK_W + WORD_W,
    localparam int unsigned ROW_W  = WORDS_PER_FLIT * CELL_W
) (
    input  logic [   FLIT_DATA_W-1:0] data,
    input  logic [WORDS_PER_FLIT-1:0] poison,
    output logic [         ROW_W-1:0] row
);

  // Each cell is {poison, check bits, data}.
  for (genvar w = 0; w < WORDS_PER_FLIT; w++) begin : g_word
    logic [CHK_W-1:0] chk;

    lhn_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data(data[w*WORD_W+:WORD_W]),
        .chk (chk)
    );

    assign row[w*CELL_W+:CELL_W] = {poison[w], chk, data[w*WORD_W+:WORD_W]};
  end

endmodule
