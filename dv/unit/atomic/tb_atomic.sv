module tb_atomic;
  import lhn_pkg::*;

  localparam int unsigned LATENCY = 3;
  localparam int unsigned RANDOM_CASES = 120000;
  localparam int unsigned MIN_CASES = 100000;
  localparam int unsigned WATCHDOG = 1000000;
  localparam int unsigned OPS = 10;
  localparam int unsigned SIZES = 5;
  localparam int unsigned CORNERS = 12;  // boundary values, the rest are random
  localparam int unsigned QUEUE_LIMIT = 64;
  localparam int unsigned COMPARE_BYTE = 16;

  // REFERENCE
  import "DPI-C" function int lhn_atomic_ref_flit(
    input bit [FLIT_DATA_W-1:0] target,
    input int target_poison,
    input bit [FLIT_DATA_W-1:0] operand,
    input int operand_poison,
    input int op,
    input int size_log2,
    input int offset,
    output bit [FLIT_DATA_W-1:0] line,
    output int line_poison,
    output bit [FLIT_DATA_W-1:0] old,
    output int old_poison,
    output int applied
  );
  import "DPI-C" function int lhn_atomic_self_test(input int verbose);

  // CLOCK, RESET AND DUT
  logic                                clk;
  logic                                rst_n;
  logic                                in_valid;
  logic           [         TRK_W-1:0] in_trk;
  lhn_atomic_op_e                      in_op;
  logic           [               2:0] in_size;
  logic           [               4:0] in_offset;
  logic           [   FLIT_DATA_W-1:0] in_target;
  logic           [WORDS_PER_FLIT-1:0] in_target_poison;
  logic           [   FLIT_DATA_W-1:0] in_operand;
  logic           [WORDS_PER_FLIT-1:0] in_operand_poison;
  logic                                out_valid;
  logic           [         TRK_W-1:0] out_trk;
  logic           [   FLIT_DATA_W-1:0] out_line;
  logic           [WORDS_PER_FLIT-1:0] out_line_poison;
  logic           [   FLIT_DATA_W-1:0] out_old;
  logic           [WORDS_PER_FLIT-1:0] out_old_poison;
  logic                                out_applied;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lhn_atomic dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_trk           (in_trk),
      .in_op            (in_op),
      .in_size          (in_size),
      .in_offset        (in_offset),
      .in_target        (in_target),
      .in_target_poison (in_target_poison),
      .in_operand       (in_operand),
      .in_operand_poison(in_operand_poison),
      .out_valid        (out_valid),
      .out_trk          (out_trk),
      .out_line         (out_line),
      .out_line_poison  (out_line_poison),
      .out_old          (out_old),
      .out_old_poison   (out_old_poison),
      .out_applied      (out_applied)
  );

  // CASES
  typedef struct {
    lhn_atomic_op_e            op;
    int                        size;
    int                        offset;
    logic [FLIT_DATA_W-1:0]    target;
    logic [WORDS_PER_FLIT-1:0] target_poison;
    logic [FLIT_DATA_W-1:0]    operand;
    logic [WORDS_PER_FLIT-1:0] operand_poison;
  } stimulus_t;

  typedef struct {
    logic [TRK_W-1:0] trk;
    bit [FLIT_DATA_W-1:0] line;
    int line_poison;
    bit [FLIT_DATA_W-1:0] old;
    int old_poison;
    int applied;
    longint issued;
    stimulus_t stimulus;
  } expected_t;

  stimulus_t stimulus_q[$];
  expected_t expected_q[$];
  int issue_pct;
  bit stop_issue;
  longint cycle;
  longint cases;
  int unsigned errors;
  logic [TRK_W-1:0] next_trk;

  // COVERAGE
  int offset_hits[OPS][SIZES][FLIT_BYTES];
  int cas_match[SIZES];
  int cas_miss[SIZES];
  int wraps[SIZES];
  int mixed_sign[SIZES];
  int half_carries;
  int poison_target;
  int poison_outside;
  int poison_operand_read;
  int poison_operand_ignored;
  int back_to_back;
  int resets_in_flight;
  int applied_count;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic string describe(stimulus_t s);
    return $sformatf(
        "%s size %0d offset %0d target %h/%h operand %h/%h",
        s.op.name(),
        1 << s.size,
        s.offset,
        s.target,
        s.target_poison,
        s.operand,
        s.operand_poison
    );
  endfunction

  // VALUES
  function automatic logic [63:0] size_mask(int bytes);
    return bytes == 8 ? '1 : (64'd1 << (8 * bytes)) - 1;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [FLIT_DATA_W-1:0] random_flit();
    logic [FLIT_DATA_W-1:0] flit;
    for (int w = 0; w < FLIT_DATA_W / 32; w++) flit[w*32+:32] = $urandom();
    return flit;
  endfunction

  // Zero, one, minus one, the signed limits and the edges of the lower half
  function automatic logic [63:0] corner(int k, int bytes);
    logic [63:0] mask = size_mask(bytes);
    logic [63:0] sign = 64'd1 << (8 * bytes - 1);
    logic [63:0] low = (64'd1 << (4 * bytes)) - 1;
    case (k)
      0: return 64'd0;
      1: return 64'd1;
      2: return mask;
      3: return sign;
      4: return sign - 1;
      5: return sign + 1;
      6: return mask - 1;
      7: return low;
      8: return low + 1;
      9: return mask ^ low;
      10: return low >> 1;
      11: return (low >> 1) + 1;
      default: return random64() & mask;
    endcase
  endfunction

  function automatic void put_bytes(ref logic [FLIT_DATA_W-1:0] flit, input int first,
                                    input int count, input logic [63:0] value);
    for (int b = 0; b < count; b++) flit[(first+b)*8+:8] = value[b*8+:8];
  endfunction

  function automatic logic [63:0] get_bytes(logic [FLIT_DATA_W-1:0] flit, int first, int count);
    logic [63:0] value = '0;
    for (int b = 0; b < count; b++) value[b*8+:8] = flit[(first+b)*8+:8];
    return value;
  endfunction

  function automatic int max_size(lhn_atomic_op_e op);
    return op == AOP_CAS ? 4 : 3;
  endfunction

  function automatic logic [WORDS_PER_FLIT-1:0] words_of(int first, int count);
    logic [WORDS_PER_FLIT-1:0] mask = '0;
    for (int b = first; b < first + count; b++) mask[b/8] = 1'b1;
    return mask;
  endfunction

  // Place target, operand and compare values. A 16-byte CAS takes two 8-byte values each.
  function automatic stimulus_t build(lhn_atomic_op_e op, int size, int offset,
                                      logic [63:0] target_value[2], logic [63:0] operand_value[2],
                                      logic [63:0] compare_value[2]);
    stimulus_t s;
    int bytes = 1 << size;
    int part = bytes > 8 ? 8 : bytes;
    s.op = op;
    s.size = size;
    s.offset = offset;
    s.target = random_flit();
    s.operand = random_flit();
    s.target_poison = '0;
    s.operand_poison = '0;
    for (int h = 0; h < bytes / part; h++) begin
      put_bytes(s.target, offset + 8 * h, part, target_value[h]);
      put_bytes(s.operand, 8 * h, part, operand_value[h]);
      if (op == AOP_CAS) put_bytes(s.operand, COMPARE_BYTE + 8 * h, part, compare_value[h]);
    end
    return s;
  endfunction

  // DRIVER
  always @(posedge clk) begin
    if (rst_n && !stop_issue && stimulus_q.size() != 0 && $urandom_range(99) < issue_pct) begin
      automatic stimulus_t s = stimulus_q.pop_front();
      in_valid <= 1'b1;
      in_trk <= next_trk;
      in_op <= s.op;
      in_size <= 3'(s.size);
      in_offset <= 5'(s.offset);
      in_target <= s.target;
      in_target_poison <= s.target_poison;
      in_operand <= s.operand;
      in_operand_poison <= s.operand_poison;
      next_trk <= next_trk + 1'b1;
    end else begin
      // Inputs are sampled only at issue, so idle cycles carry noise
      in_valid <= 1'b0;
      in_trk <= TRK_W'($urandom());
      in_op <= lhn_atomic_op_e'($urandom_range(15));
      in_size <= 3'($urandom());
      in_offset <= 5'($urandom());
      in_target <= random_flit();
      in_target_poison <= 4'($urandom());
      in_operand <= random_flit();
      in_operand_poison <= 4'($urandom());
    end
  end

  // COVERAGE OF ONE ISSUE
  function automatic void record_coverage(stimulus_t s);
    int bytes = 1 << s.size;
    logic [WORDS_PER_FLIT-1:0] target_words = words_of(s.offset, bytes);
    logic [WORDS_PER_FLIT-1:0] operand_words = words_of(0, bytes);
    if (s.op == AOP_CAS) operand_words |= words_of(COMPARE_BYTE, bytes);
    offset_hits[s.op][s.size][s.offset]++;

    if (s.op == AOP_CAS) begin
      bit equal = 1;
      for (int b = 0; b < bytes; b++)
      if (s.target[(s.offset+b)*8+:8] != s.operand[(COMPARE_BYTE+b)*8+:8]) equal = 0;
      if (equal) cas_match[s.size]++;
      else cas_miss[s.size]++;
    end else begin
      logic [63:0] t = get_bytes(s.target, s.offset, bytes);
      logic [63:0] o = get_bytes(s.operand, 0, bytes);
      logic [64:0] sum = {1'b0, t} + {1'b0, o};
      logic [32:0] low_sum = {1'b0, t[31:0]} + {1'b0, o[31:0]};
      if (s.op == AOP_ADD && (bytes == 8 ? sum[64] : sum[8*bytes])) wraps[s.size]++;
      if (s.op == AOP_ADD && bytes == 8 && low_sum[32]) half_carries++;
      if ((s.op == AOP_SMIN || s.op == AOP_SMAX) && t[8*bytes-1] != o[8*bytes-1])
        mixed_sign[s.size]++;
    end

    if ((s.target_poison & target_words) != 0) poison_target++;
    else if (s.target_poison != 0) poison_outside++;
    if ((s.operand_poison & operand_words) != 0) poison_operand_read++;
    else if (s.operand_poison != 0) poison_operand_ignored++;
  endfunction

  // MONITOR AND SCOREBOARD
  bit   in_reset;
  logic issued_1;
  logic issued_2;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // The first reset edge still shows the last result of the running pipeline
      if (in_reset && out_valid) fail("out_valid during reset");
      if (!in_reset && expected_q.size() != 0) resets_in_flight++;
      expected_q.delete();
      in_reset <= 1'b1;
      issued_1 <= 1'b0;
      issued_2 <= 1'b0;
    end else begin
      in_reset <= 1'b0;
      if (in_valid) begin
        expected_t e;
        stimulus_t s;
        s.op = in_op;
        s.size = int'(in_size);
        s.offset = int'(in_offset);
        s.target = in_target;
        s.target_poison = in_target_poison;
        s.operand = in_operand;
        s.operand_poison = in_operand_poison;
        if (lhn_atomic_ref_flit(
                in_target,
                int'(in_target_poison),
                in_operand,
                int'(in_operand_poison),
                int'(in_op),
                int'(in_size),
                int'(in_offset),
                e.line,
                e.line_poison,
                e.old,
                e.old_poison,
                e.applied
            ) == 0)
          fail($sformatf("testbench issued an illegal atomic: %s", describe(s)));
        e.trk = in_trk;
        e.issued = cycle;
        e.stimulus = s;
        expected_q.push_back(e);
        cases++;
        if (e.applied != 0) applied_count++;
        record_coverage(s);
        if (issued_1 && issued_2) back_to_back++;
      end
      issued_1 <= in_valid;
      issued_2 <= issued_1;

      if (out_valid) begin
        if (expected_q.size() == 0) begin
          fail("out_valid with no operation in flight");
        end else begin
          automatic expected_t e = expected_q.pop_front();
          automatic string what = describe(e.stimulus);
          if (cycle - e.issued != LATENCY)
            fail($sformatf(
                 "result %0d cycles after issue, expected %0d: %s", cycle - e.issued, LATENCY, what
                 ));
          if (out_trk != e.trk) fail($sformatf("out_trk %0d, expected %0d", out_trk, e.trk));
          if (out_line !== e.line)
            fail($sformatf("out_line %h, expected %h: %s", out_line, e.line, what));
          if (out_line_poison !== 4'(e.line_poison))
            fail($sformatf(
                 "out_line_poison %h, expected %h: %s", out_line_poison, e.line_poison, what));
          if (out_old !== e.old)
            fail($sformatf("out_old %h, expected %h: %s", out_old, e.old, what));
          if (out_old_poison !== 4'(e.old_poison))
            fail($sformatf("out_old_poison %h, expected %h: %s", out_old_poison, e.old_poison, what
                 ));
          if (out_applied !== (e.applied != 0))
            fail($sformatf("out_applied %b, expected %0d: %s", out_applied, e.applied, what));
        end
      end
      if (expected_q.size() != 0 && cycle - expected_q[0].issued > LATENCY)
        fail($sformatf(
             "no result %0d cycles after issue: %s",
             cycle - expected_q[0].issued,
             describe(
                 expected_q[0].stimulus
             )
             ));
    end
  end

  // SWEEP: EVERY OPERATION, SIZE AND OFFSET OVER PAIRS OF BOUNDARY VALUES
  task automatic sweep();
    for (int op = 0; op < OPS; op++) begin
      for (int size = 0; size <= max_size(lhn_atomic_op_e'(op)); size++) begin
        int bytes = 1 << size;
        int part = bytes > 8 ? 8 : bytes;
        int offsets = FLIT_BYTES / bytes;
        int pairs = CORNERS * CORNERS;
        int count = pairs > offsets ? pairs : offsets;
        for (int i = 0; i < count; i++) begin
          logic [63:0] t[2];
          logic [63:0] o[2];
          logic [63:0] c[2];
          t[0] = corner((i % pairs) / CORNERS, part);
          o[0] = corner(i % CORNERS, part);
          t[1] = o[0];
          o[1] = t[0];
          c = t;
          if (op == AOP_CAS && i % 2 == 1) c[(i/2)%2] ^= 64'd1 << ((i / 4) % (8 * part));
          while (stimulus_q.size() > QUEUE_LIMIT) @(posedge clk);
          stimulus_q.push_back(build(lhn_atomic_op_e'(op), size, (i % offsets) * bytes, t, o, c));
        end
      end
    end
  endtask

  // RANDOM CASES, BIASED TOWARD BOUNDARIES, WITH POISON
  function automatic stimulus_t random_case();
    lhn_atomic_op_e op = lhn_atomic_op_e'($urandom_range(OPS - 1));
    int size = $urandom_range(max_size(op));
    int bytes = 1 << size;
    int part = bytes > 8 ? 8 : bytes;
    int offset = $urandom_range(FLIT_BYTES / bytes - 1) * bytes;
    logic [63:0] mask = size_mask(part);
    logic [63:0] t[2];
    logic [63:0] o[2];
    logic [63:0] c[2];
    stimulus_t s;
    for (int h = 0; h < 2; h++) begin
      t[h] = corner($urandom_range(2 * CORNERS - 1), part);
      o[h] = corner($urandom_range(2 * CORNERS - 1), part);
      c[h] = t[h];
    end

    // ADD operands that carry through the low half or the whole value
    if (op == AOP_ADD && $urandom_range(3) == 0) begin
      logic [63:0] delta[4] = '{64'd0, 64'd1, mask, 64'd1 << (4 * part)};
      o[0] = (~t[0] + 64'd1 + delta[$urandom_range(3)]) & mask;
    end

    // CAS compare values: equal, one bit off, or unrelated
    if (op == AOP_CAS) begin
      case ($urandom_range(
          3
      ))
        0, 1: ;
        2: c[$urandom_range(bytes>8?1 : 0)] ^= 64'd1 << $urandom_range(8 * part - 1);
        default: for (int h = 0; h < 2; h++) c[h] = corner($urandom_range(2 * CORNERS - 1), part);
      endcase
    end

    s = build(op, size, offset, t, o, c);
    if ($urandom_range(99) < 20) begin
      case ($urandom_range(
          4
      ))
        0: s.target_poison = words_of(offset, bytes) & 4'($urandom_range(15, 1));
        1: s.target_poison = ~words_of(offset, bytes) & 4'($urandom());
        2: s.operand_poison = 4'($urandom_range(15, 1));
        3: s.operand_poison = 4'b1 << $urandom_range(3);
        default: begin
          s.target_poison  = 4'($urandom());
          s.operand_poison = 4'($urandom());
        end
      endcase
    end
    return s;
  endfunction

  task automatic random_phase(int count);
    for (int i = 0; i < count; i++) begin
      if (i % 1000 == 0) begin
        int pick = $urandom_range(3);
        issue_pct = pick == 0 ? 100 : pick == 1 ? 75 : pick == 2 ? 35 : 5;
      end
      while (stimulus_q.size() > QUEUE_LIMIT) @(posedge clk);
      stimulus_q.push_back(random_case());
    end
  endtask

  task automatic drain();
    while (stimulus_q.size() != 0 || expected_q.size() != 0) @(posedge clk);
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // Reset while operations are in flight, then check that none of them completes
  task automatic reset_in_flight();
    issue_pct = 100;
    while (expected_q.size() < 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    rst_n <= 1'b1;
    stop_issue = 1;
    repeat (LATENCY + 3) @(posedge clk);
    stop_issue = 0;
  endtask

  function automatic void check_coverage();
    for (int op = 0; op < OPS; op++)
    for (int size = 0; size <= max_size(lhn_atomic_op_e'(op)); size++)
    for (int offset = 0; offset < FLIT_BYTES; offset += 1 << size)
    if (offset_hits[op][size][offset] == 0)
      fail($sformatf("coverage: op %0d size %0d offset %0d never issued", op, 1 << size, offset));
    for (int size = 0; size < SIZES; size++) begin
      if (cas_match[size] < 50 || cas_miss[size] < 50)
        fail($sformatf(
             "coverage: CAS size %0d matched %0d and missed %0d times",
             1 << size,
             cas_match[size],
             cas_miss[size]
             ));
      if (size < SIZES - 1 && (wraps[size] < 50 || mixed_sign[size] < 50))
        fail($sformatf(
             "coverage: size %0d has %0d ADD wraps and %0d mixed-sign SMIN/SMAX",
             1 << size,
             wraps[size],
             mixed_sign[size]
             ));
    end
    if (half_carries < 100)
      fail($sformatf("coverage: %0d ADD carries across the halves", half_carries));
    if (poison_target < 100 || poison_outside < 100 || poison_operand_read < 100 ||
        poison_operand_ignored < 100)
      fail($sformatf(
           "coverage: poison on target %0d, outside %0d, read operand %0d, ignored operand %0d",
           poison_target,
           poison_outside,
           poison_operand_read,
           poison_operand_ignored
           ));
    if (back_to_back < 1000)
      fail($sformatf("coverage: %0d issues with three in flight", back_to_back));
    if (resets_in_flight == 0) fail("coverage: no reset with operations in flight");
    if (cases < MIN_CASES) fail($sformatf("only %0d cases checked", cases));
  endfunction

  // MAIN
  initial begin
    int self_test_failures;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_atomic: seed %0d", seed);
    rst_n = 1'b0;
    in_valid = 1'b0;
    cycle = 0;
    cases = 0;
    errors = 0;
    next_trk = '0;
    issue_pct = 100;
    stop_issue = 0;
    in_reset = 0;
    self_test_failures = lhn_atomic_self_test(1);
    if (self_test_failures != 0)
      fail($sformatf("reference self-test: %0d failures", self_test_failures));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    sweep();
    drain();
    $display("sweep done: %0d cases by cycle %0d", cases, cycle);
    random_phase(RANDOM_CASES / 2);
    reset_in_flight();
    random_phase(RANDOM_CASES / 2);
    drain();

    check_coverage();
    $display(
        "tb_atomic: %0d cases, %0d applied, %0d with three in flight, poison target %0d outside %0d operand read %0d ignored %0d, %0d ADD half carries, %0d resets in flight",
        cases, applied_count, back_to_back, poison_target, poison_outside, poison_operand_read,
        poison_operand_ignored, half_carries, resets_in_flight);
    if (errors == 0) $display("PASS tb_atomic");
    else $display("FAIL tb_atomic: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(WATCHDOG) * 10);
    $display("FAIL tb_atomic: watchdog");
    $finish;
  end

endmodule
