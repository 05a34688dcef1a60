// SECDED check bits of a data word (Hamming code plus overall parity).
module lhn_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = lhn_pkg::secded_chk_w(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [ CHK_W-1:0] chk
);

  localparam int unsigned HAM_W = CHK_W - 1;

  // Data bit j sits at the j-th Hamming position that is not a power of two.
  function automatic logic [DATA_W-1:0] cover_mask(input int unsigned check_index);
    int unsigned position;
    logic [DATA_W-1:0] mask;
    mask = '0;
    position = 2;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      mask[j] = ((position >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  // HAMMING BITS
  for (genvar i = 0; i < HAM_W; i++) begin : g_ham
    localparam logic [DATA_W-1:0] MASK = cover_mask(i);
    assign chk[i] = ^(data & MASK);
  end

  // OVERALL PARITY
  assign chk[HAM_W] = ^{data, chk[HAM_W-1:0]};

endmodule
