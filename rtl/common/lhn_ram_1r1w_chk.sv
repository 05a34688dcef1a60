// Assertions for lhn_ram_1r1w, bound to every instance.
module lhn_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic              ren,
    input logic [ADDR_W-1:0] raddr
);

  // The wrapper has no reset, so these hold from the second clock on, in
  // reset too. The first edge samples the caller's flops before any reset has
  // reached them, and they start from arbitrary values.
  logic clocked;  // past the first edge

  initial clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  a_enables_known :
  assert property (@(posedge clk) clocked |-> !$isunknown({wen, ren}));
  a_write_address_in_range :
  assert property (@(posedge clk) clocked && wen |-> !$isunknown(waddr) && 32'(waddr) < DEPTH);
  a_read_address_in_range :
  assert property (@(posedge clk) clocked && ren |-> !$isunknown(raddr) && 32'(raddr) < DEPTH);

  // The register-file macros leave the read data of a row written in the same cycle undefined.
  a_no_same_row_read_write :
  assert property (@(posedge clk) clocked && wen && ren |-> waddr != raddr);

endmodule
