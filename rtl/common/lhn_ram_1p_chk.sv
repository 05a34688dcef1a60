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

  // The wrapper has no reset, so these hold from the first clock on.
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en));
  a_read_or_write :
  assert property (@(posedge clk) en |-> !$isunknown(we));
  a_address_known :
  assert property (@(posedge clk) en |-> !$isunknown(addr));
  a_address_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH);

endmodule
