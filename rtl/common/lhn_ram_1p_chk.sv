// Assertions for lhn_ram_1p, bound to every instance.
module lhn_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // The wrapper has no reset, so these hold from the second clock on, in
  // reset too. The first edge samples the caller's flops before any reset has
  // reached them, and they start from arbitrary values.
  logic clocked;  // past the first edge

  initial clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  a_enable_known :
  assert property (@(posedge clk) clocked |-> !$isunknown(en));
  a_read_or_write :
  assert property (@(posedge clk) clocked && en |-> !$isunknown(we));
  a_address_known :
  assert property (@(posedge clk) clocked && en |-> !$isunknown(addr));
  a_address_in_range :
  assert property (@(posedge clk) clocked && en |-> 32'(addr) < DEPTH);

endmodule
