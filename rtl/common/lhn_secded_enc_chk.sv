// Code word check of lhn_secded_enc, bound to every instance.
module lhn_secded_enc_chk #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = lhn_pkg::secded_chk_w(DATA_W)
) (
    input logic [DATA_W-1:0] data,
    input logic [ CHK_W-1:0] chk
);

  localparam int unsigned HAM_W = CHK_W - 1;

  // Syndrome of the code word, with the Hamming layout rebuilt here: check
  // bit i sits at position 2**i, data fills the other positions in order.
  function automatic logic [CHK_W-1:0] syndrome(input logic [DATA_W-1:0] word,
                                                input logic [CHK_W-1:0] code);
    logic [CHK_W-1:0] result;
    int unsigned data_index;
    result = '0;
    data_index = 0;
    for (int unsigned position = 1; data_index < DATA_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned i = 0; i < HAM_W; i++) begin
          if (((position >> i) & 1) != 0) result[i] ^= word[data_index];
        end
        data_index++;
      end
    end
    for (int unsigned i = 0; i < HAM_W; i++) result[i] ^= code[i];
    result[HAM_W] = ^{word, code};
    return result;
  endfunction

  // These are combinational blocks without a clock, so the checks are deferred immediate ones.
  always_comb begin
    if (!$isunknown(data)) begin
      a_code_word_clean : assert final (syndrome(data, chk) == '0);
    end
  end

endmodule
