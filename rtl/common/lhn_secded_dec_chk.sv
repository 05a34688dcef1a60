// Assertions for lhn_secded_dec, bound to every instance.
module lhn_secded_dec_chk #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CHK_W  = lhn_pkg::secded_chk_w(DATA_W)
) (
    input logic [DATA_W-1:0] data,
    input logic [ CHK_W-1:0] chk,
    input logic [DATA_W-1:0] data_out,
    input logic              ce,
    input logic              ue
);

  logic [DATA_W-1:0] flipped;
  assign flipped = data ^ data_out;

  // These are combinational blocks without a clock, so the checks are deferred immediate ones.
  always_comb begin
    if (!$isunknown({data, chk})) begin
      a_flags_exclusive : assert final (!(ce && ue));
      a_clean_passes : assert final (ce || ue || flipped == '0);
      a_at_most_one_flip : assert final ($onehot0(flipped));
      a_flip_only_on_ce : assert final (ce || flipped == '0);
    end
  end

endmodule
