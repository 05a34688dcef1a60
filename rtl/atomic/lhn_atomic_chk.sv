// Assertions for the atomic unit.
module lhn_atomic_chk
  import lhn_pkg::*;
#(
    localparam int unsigned OFFSET_W = $clog2(FLIT_BYTES),
    localparam int unsigned SIZE_W   = 3
) (
    input logic clk,
    input logic rst_n,

    // ISSUE
    input logic                                in_valid,
    input logic           [         TRK_W-1:0] in_trk,
    input lhn_atomic_op_e                      in_op,
    input logic           [        SIZE_W-1:0] in_size,
    input logic           [      OFFSET_W-1:0] in_offset,
    input logic           [   FLIT_DATA_W-1:0] in_target,
    input logic           [WORDS_PER_FLIT-1:0] in_target_poison,
    input logic           [   FLIT_DATA_W-1:0] in_operand,
    input logic           [WORDS_PER_FLIT-1:0] in_operand_poison,

    // RESULT
    input logic                      out_valid,
    input logic [         TRK_W-1:0] out_trk,
    input logic [   FLIT_DATA_W-1:0] out_line,
    input logic [WORDS_PER_FLIT-1:0] out_line_poison,
    input logic [   FLIT_DATA_W-1:0] out_old,
    input logic [WORDS_PER_FLIT-1:0] out_old_poison,
    input logic                      out_applied
);

  localparam int unsigned LATENCY = 3;

  logic [ FLIT_BYTES-1:0] target_bytes;
  logic [FLIT_DATA_W-1:0] keep_bits;

  always_comb begin
    target_bytes = '0;
    for (int b = 0; b < FLIT_BYTES; b++) begin
      target_bytes[b] = b >= int'(in_offset) && b < int'(in_offset) + (1 << in_size);
    end
    for (int b = 0; b < FLIT_BYTES; b++) keep_bits[8*b+:8] = {8{!target_bytes[b]}};
  end

  // ISSUE
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_in_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_trk, in_op, in_size, in_offset, in_target_poison, in_operand_poison}
  ));

  // The tracker answers a misaligned or unsupported Atomic with CompErr, so
  // none reaches the unit.
  a_in_legal :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_op <= AOP_CAS) && (in_size <= (in_op == AOP_CAS ? SIZE_W'(4) : SIZE_W'(3))) && ((int'(
      in_offset
  ) % (1 << in_size)) == 0));

  // RESULT TIMING
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
  a_out_only_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));
  a_out_trk :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_trk == $past(
      in_trk, LATENCY
  ));

  // RESULT CONTENT
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_trk, out_line_poison, out_old_poison, out_applied}
  ));
  a_line_poison_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_line_poison == $past(
      in_target_poison, LATENCY
  ));
  a_other_bytes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY(out_line & $past(
      keep_bits, LATENCY
  )) == ($past(
      in_target & keep_bits, LATENCY
  )));
  a_old_poison_whole :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_old_poison == '0 || out_old_poison == '1);
  a_poisoned_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_old_poison != '0 |-> !out_applied);
  a_unapplied_line_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid ##LATENCY !out_applied |-> out_line == $past(
      in_target, LATENCY
  ));
  a_old_zero_above :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY(out_old & $past(
      keep_bits >> (8 * in_offset), LATENCY
  )) == '0);

  // The operand is checked by the unit testbench against its own model.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_operand;
  assign unused_operand = ^in_operand;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
