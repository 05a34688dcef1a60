// Far atomic ALU over one data flit, three stages, one operation a cycle.
module lhn_atomic
  import lhn_pkg::*;
#(
    localparam int unsigned OFFSET_W = $clog2(FLIT_BYTES),  // byte of the target in its flit
    localparam int unsigned SIZE_W   = 3
) (
    input logic clk,
    input logic rst_n,

    // ISSUE
    input logic                                in_valid,
    input logic           [         TRK_W-1:0] in_trk,
    input lhn_atomic_op_e                      in_op,
    input logic           [        SIZE_W-1:0] in_size,           // log2 of the operand bytes
    input logic           [      OFFSET_W-1:0] in_offset,         // addr[4:0]
    input logic           [   FLIT_DATA_W-1:0] in_target,         // line flit idx = addr[5]
    input logic           [WORDS_PER_FLIT-1:0] in_target_poison,
    input logic           [   FLIT_DATA_W-1:0] in_operand,        // WriteData flit
    input logic           [WORDS_PER_FLIT-1:0] in_operand_poison,

    // RESULT, THREE CYCLES AFTER ISSUE
    output logic                      out_valid,
    output logic [         TRK_W-1:0] out_trk,
    output logic [   FLIT_DATA_W-1:0] out_line,         // target flit after the operation
    output logic [WORDS_PER_FLIT-1:0] out_line_poison,
    output logic [   FLIT_DATA_W-1:0] out_old,          // old value from byte 0, zero above
    output logic [WORDS_PER_FLIT-1:0] out_old_poison,
    output logic                      out_applied       // legal and unpoisoned, result stored
);

  localparam int unsigned VALUE_W = 128;
  localparam int unsigned VALUE_BYTES = VALUE_W / 8;
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_FLIT);
  localparam logic [SIZE_W-1:0] SIZE_WIDE = SIZE_W'(3);  // 8 bytes
  localparam logic [SIZE_W-1:0] SIZE_CAS_MAX = SIZE_W'(4);  // 16 bytes

  // STAGE 1: LEGALITY, ALIGNMENT AND POISON
  logic                      legal;
  logic [   VALUE_BYTES-1:0] size_bytes;
  logic [    FLIT_BYTES-1:0] target_bytes;
  logic [       VALUE_W-1:0] size_bits;
  logic [       VALUE_W-1:0] target_value;
  logic [       VALUE_W-1:0] operand_value;
  logic [       VALUE_W-1:0] compare_value;
  logic [        WIDE_W-1:0] target_key;
  logic [        WIDE_W-1:0] operand_key;
  logic                      signed_op;
  logic [WORDS_PER_FLIT-1:0] target_words;
  logic [WORDS_PER_FLIT-1:0] operand_words;
  logic                      poisoned;

  always_comb begin
    unique case (in_op)
      AOP_ADD, AOP_AND, AOP_OR, AOP_XOR, AOP_SMIN, AOP_SMAX, AOP_UMIN, AOP_UMAX, AOP_SWAP:
      legal = in_size <= SIZE_WIDE;
      AOP_CAS: legal = in_size <= SIZE_CAS_MAX;
      default: legal = 1'b0;
    endcase
    if ((in_offset & OFFSET_W'((1 << in_size) - 1)) != '0) legal = 1'b0;
  end

  always_comb begin
    size_bytes = '0;
    for (int b = 0; b < VALUE_BYTES; b++) size_bytes[b] = b < (1 << in_size);
    target_bytes = FLIT_BYTES'(size_bytes) << in_offset;
    for (int b = 0; b < VALUE_BYTES; b++) size_bits[8*b+:8] = {8{size_bytes[b]}};
  end

  assign target_value = VALUE_W'(in_target >> {in_offset, 3'b000}) & size_bits;
  assign operand_value = in_operand[VALUE_W-1:0] & size_bits;
  assign compare_value = in_operand[FLIT_DATA_W-1:VALUE_W] & size_bits;

  // Signed operands are sign-extended and their top bit inverted, so one
  // unsigned comparator serves both orders.
  assign signed_op = in_op == AOP_SMIN || in_op == AOP_SMAX;

  function automatic logic [WIDE_W-1:0] order_key(
      input logic [WIDE_W-1:0] value, input logic [SIZE_W-1:0] size, input logic is_signed);
    logic [WIDE_W-1:0] key;
    key = value;
    if (is_signed) begin
      unique case (size)
        SIZE_W'(0): key = WIDE_W'(signed'(value[7:0]));
        SIZE_W'(1): key = WIDE_W'(signed'(value[15:0]));
        SIZE_W'(2): key = WIDE_W'(signed'(value[31:0]));
        default:    key = value;
      endcase
      key[WIDE_W-1] = !key[WIDE_W-1];
    end
    return key;
  endfunction

  assign target_key  = order_key(target_value[WIDE_W-1:0], in_size, signed_op);
  assign operand_key = order_key(operand_value[WIDE_W-1:0], in_size, signed_op);

  // Poison counts on the target words and on the operand words the operation reads.
  always_comb begin
    if (in_size == SIZE_CAS_MAX) begin
      target_words  = WORDS_PER_FLIT'(2'b11) << in_offset[OFFSET_W-1-:WORD_SEL_W];
      operand_words = in_op == AOP_CAS ? 4'b1111 : 4'b0011;
    end else begin
      target_words  = WORDS_PER_FLIT'(1) << in_offset[OFFSET_W-1-:WORD_SEL_W];
      operand_words = in_op == AOP_CAS ? 4'b0101 : 4'b0001;
    end
  end

  assign poisoned = |(in_target_poison & target_words) || |(in_operand_poison & operand_words);

  logic                                s1_valid;
  logic           [         TRK_W-1:0] s1_trk;
  lhn_atomic_op_e                      s1_op;
  logic           [      OFFSET_W-1:0] s1_offset;
  logic                                s1_legal;
  logic                                s1_poisoned;
  logic           [    FLIT_BYTES-1:0] s1_target_bytes;
  logic           [   FLIT_DATA_W-1:0] s1_target;
  logic           [WORDS_PER_FLIT-1:0] s1_target_poison;
  logic           [       VALUE_W-1:0] s1_target_value;
  logic           [       VALUE_W-1:0] s1_operand_value;
  logic           [       VALUE_W-1:0] s1_compare_value;
  logic           [        WIDE_W-1:0] s1_target_key;
  logic           [        WIDE_W-1:0] s1_operand_key;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_trk           <= in_trk;
      s1_op            <= in_op;
      s1_offset        <= in_offset;
      s1_legal         <= legal;
      s1_poisoned      <= poisoned;
      s1_target_bytes  <= target_bytes;
      s1_target        <= in_target;
      s1_target_poison <= in_target_poison;
      s1_target_value  <= target_value;
      s1_operand_value <= operand_value;
      s1_compare_value <= compare_value;
      s1_target_key    <= target_key;
      s1_operand_key   <= operand_key;
    end
  end

  // STAGE 2: ADD IN 32-BIT HALVES, LOGIC, HALF COMPARES
  logic [HALF_W:0] sum_low;
  logic [HALF_W-1:0] sum_high_carry0;
  logic [HALF_W-1:0] sum_high_carry1;
  logic [WIDE_W-1:0] arith;
  logic [WIDE_W-1:0] target_wide;
  logic [WIDE_W-1:0] operand_wide;
  logic [WORDS_PER_FLIT-1:0] cas_half_equal;

  assign target_wide = s1_target_value[WIDE_W-1:0];
  assign operand_wide = s1_operand_value[WIDE_W-1:0];

  // Carry select on the upper half keeps the add to one 32-bit delay.
  assign sum_low = {1'b0, target_wide[HALF_W-1:0]} + {1'b0, operand_wide[HALF_W-1:0]};
  assign sum_high_carry0 = target_wide[WIDE_W-1:HALF_W] + operand_wide[WIDE_W-1:HALF_W];
  assign sum_high_carry1 = target_wide[WIDE_W-1:HALF_W] + operand_wide[WIDE_W-1:HALF_W] + 1'b1;

  always_comb begin
    unique case (s1_op)
      AOP_AND: arith = target_wide & operand_wide;
      AOP_OR:  arith = target_wide | operand_wide;
      AOP_XOR: arith = target_wide ^ operand_wide;
      default: arith = {sum_low[HALF_W] ? sum_high_carry1 : sum_high_carry0, sum_low[HALF_W-1:0]};
    endcase
  end

  for (genvar h = 0; h < WORDS_PER_FLIT; h++) begin : g_cas_half
    assign cas_half_equal[h] = s1_target_value[h*HALF_W+:HALF_W] ==
        s1_compare_value[h*HALF_W+:HALF_W];
  end

  logic                                s2_valid;
  logic           [         TRK_W-1:0] s2_trk;
  lhn_atomic_op_e                      s2_op;
  logic           [      OFFSET_W-1:0] s2_offset;
  logic                                s2_legal;
  logic                                s2_poisoned;
  logic           [    FLIT_BYTES-1:0] s2_target_bytes;
  logic           [   FLIT_DATA_W-1:0] s2_target;
  logic           [WORDS_PER_FLIT-1:0] s2_target_poison;
  logic           [       VALUE_W-1:0] s2_target_value;
  logic           [       VALUE_W-1:0] s2_operand_value;
  logic           [        WIDE_W-1:0] s2_arith;
  logic                                s2_less_high;
  logic                                s2_equal_high;
  logic                                s2_less_low;
  logic           [WORDS_PER_FLIT-1:0] s2_cas_half_equal;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_trk            <= s1_trk;
      s2_op             <= s1_op;
      s2_offset         <= s1_offset;
      s2_legal          <= s1_legal;
      s2_poisoned       <= s1_poisoned;
      s2_target_bytes   <= s1_target_bytes;
      s2_target         <= s1_target;
      s2_target_poison  <= s1_target_poison;
      s2_target_value   <= s1_target_value;
      s2_operand_value  <= s1_operand_value;
      s2_arith          <= arith;
      s2_less_high      <= s1_target_key[WIDE_W-1:HALF_W] < s1_operand_key[WIDE_W-1:HALF_W];
      s2_equal_high     <= s1_target_key[WIDE_W-1:HALF_W] == s1_operand_key[WIDE_W-1:HALF_W];
      s2_less_low       <= s1_target_key[HALF_W-1:0] < s1_operand_key[HALF_W-1:0];
      s2_cas_half_equal <= cas_half_equal;
    end
  end

  // STAGE 3: COMPARE, RESULT SELECT, MERGE INTO THE FLIT
  logic                      target_less;
  logic                      cas_match;
  logic                      update;
  logic [       VALUE_W-1:0] result;
  logic [   FLIT_DATA_W-1:0] result_placed;
  logic [   FLIT_DATA_W-1:0] line;
  logic [   FLIT_DATA_W-1:0] old_value;
  logic [WORDS_PER_FLIT-1:0] old_poison;

  assign target_less = s2_less_high || (s2_equal_high && s2_less_low);
  assign cas_match = &s2_cas_half_equal;
  assign update = s2_legal && !s2_poisoned;

  always_comb begin
    unique case (s2_op)
      AOP_SMIN, AOP_UMIN: result = target_less ? s2_target_value : s2_operand_value;
      AOP_SMAX, AOP_UMAX: result = target_less ? s2_operand_value : s2_target_value;
      AOP_SWAP: result = s2_operand_value;
      AOP_CAS: result = cas_match ? s2_operand_value : s2_target_value;
      default: result = VALUE_W'(s2_arith);
    endcase
  end

  assign result_placed = FLIT_DATA_W'(result) << {s2_offset, 3'b000};

  always_comb begin
    line = s2_target;
    for (int b = 0; b < FLIT_BYTES; b++) begin
      if (update && s2_target_bytes[b]) line[8*b+:8] = result_placed[8*b+:8];
    end
  end

  assign old_value  = s2_legal ? FLIT_DATA_W'(s2_target_value) : '0;
  assign old_poison = {WORDS_PER_FLIT{s2_legal && s2_poisoned}};

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_trk         <= s2_trk;
      out_line        <= line;
      out_line_poison <= s2_target_poison;
      out_old         <= old_value;
      out_old_poison  <= old_poison;
      out_applied     <= update;
    end
  end

endmodule
