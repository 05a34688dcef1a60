// SECDED check and single-bit correction of a data word.
module lhn_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = lhn_pkg::secded_chk_w(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    input  logic [ CHK_W-1:0] chk,
    output logic [DATA_W-1:0] data_out,
    output logic              ce,
    output logic              ue
);

  localparam int unsigned HAM_W = CHK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + HAM_W;

  function automatic int unsigned data_position(input int unsigned data_index);
    int unsigned position;
    position = 2;
    for (int unsigned j = 0; j <= data_index; j++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] syndrome_mask(input int unsigned check_index);
    int unsigned position;
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      position = data_position(j);
      mask[j]  = ((position >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HAM_W-1:0] syndrome;
  logic             parity_error;
  logic             known_position;

  // SYNDROME
  for (genvar i = 0; i < HAM_W; i++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = syndrome_mask(i);
    assign syndrome[i] = chk[i] ^ (^(data & MASK));
  end

  assign parity_error   = ^{data, chk};
  assign known_position = (syndrome <= HAM_W'(LAST_POSITION));

  // CORRECTION
  for (genvar j = 0; j < DATA_W; j++) begin : g_correct
    localparam logic [HAM_W-1:0] POSITION = HAM_W'(data_position(j));
    assign data_out[j] = data[j] ^ (parity_error && (syndrome == POSITION));
  end

  // A syndrome past the last position can only come from three or more flips.
  assign ce = parity_error && known_position;
  assign ue = (!parity_error && (syndrome != '0)) || (parity_error && !known_position);

endmodule
