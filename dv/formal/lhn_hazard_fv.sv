// Proof harness for lhn_hazard: wait lists against an arrival-order reference.
module lhn_hazard_fv
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 4,
    parameter int unsigned LINES        = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ins_valid,
    input logic [ TRK_W-1:0] ins_trk,
    input logic [LINE_W-1:0] ins_line,
    input logic              ins_behind_active,
    input logic              rel_valid,
    input logic [ TRK_W-1:0] rel_trk,
    input logic              unl_valid,
    input logic [ TRK_W-1:0] unl_trk
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned INTERLOCK_CYCLES = 5;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [N-1:0] vec_t;

  lhn_hazard_if hzd ();

  assign hzd.ins_valid         = ins_valid;
  assign hzd.ins_trk           = ins_trk;
  assign hzd.ins_line          = ins_line;
  assign hzd.ins_behind_active = ins_behind_active;
  assign hzd.rel_valid         = rel_valid;
  assign hzd.rel_trk           = rel_trk;
  assign hzd.unl_valid         = unl_valid;
  assign hzd.unl_trk           = unl_trk;

  lhn_hazard #(
      .NUM_TRACKERS(N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .hzd  (hzd)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REFERENCE LISTS
  // ahead[i][j]: i and j wait on one line and i is nearer the head.
  vec_t              ref_valid;
  logic [LINE_W-1:0] ref_line  [N];
  vec_t              ahead     [N];

  // Inserts on their way to the P3 link, as the unit stages them.
  logic              p2_valid;
  idx_t              p2_idx;
  logic [LINE_W-1:0] p2_line;
  logic              p2_behind;
  logic              p3_valid;
  idx_t              p3_idx;
  logic [LINE_W-1:0] p3_line;
  logic              p3_behind;

  idx_t              ins_idx;
  idx_t              rel_idx;
  idx_t              unl_idx;

  assign ins_idx = ins_trk[IDX_W-1:0];
  assign rel_idx = rel_trk[IDX_W-1:0];
  assign unl_idx = unl_trk[IDX_W-1:0];

  // List shape of the reference
  vec_t is_head;
  vec_t is_tail;
  idx_t succ[N];
  idx_t pred[N];

  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      is_head[i] = ref_valid[i];
      is_tail[i] = ref_valid[i];
      succ[i] = '0;
      pred[i] = '0;
      for (int j = 0; j < int'(N); j++) begin
        if (ahead[j][i]) is_head[i] = 1'b0;
        if (ahead[i][j]) is_tail[i] = 1'b0;
      end
      for (int j = 0; j < int'(N); j++) begin
        logic after_between;
        logic before_between;
        after_between  = 1'b0;
        before_between = 1'b0;
        for (int k = 0; k < int'(N); k++) begin
          if (ahead[i][k] && ahead[k][j]) after_between = 1'b1;
          if (ahead[j][k] && ahead[k][i]) before_between = 1'b1;
        end
        if (ahead[i][j] && !after_between) succ[i] = idx_t'(j);
        if (ahead[j][i] && !before_between) pred[i] = idx_t'(j);
      end
    end
  end

  // Next state: release and unlink first, then the link
  vec_t removed;
  vec_t kept;
  vec_t members;
  vec_t member_head;
  vec_t member_tail;
  vec_t ref_valid_d;
  vec_t ahead_d[N];
  logic link_free;
  idx_t link_pred;

  always_comb begin
    removed = '0;
    if (rel_valid) removed[rel_idx] = 1'b1;
    if (unl_valid) removed[unl_idx] = 1'b1;
    kept = ref_valid & ~removed;
    for (int i = 0; i < int'(N); i++) ahead_d[i] = kept[i] ? (ahead[i] & kept) : '0;

    members = '0;
    for (int i = 0; i < int'(N); i++) begin
      members[i] = kept[i] && (ref_line[i] == p3_line);
    end
    for (int i = 0; i < int'(N); i++) begin
      member_head[i] = members[i];
      member_tail[i] = members[i];
      for (int j = 0; j < int'(N); j++) begin
        if (ahead_d[j][i]) member_head[i] = 1'b0;
        if (ahead_d[i][j]) member_tail[i] = 1'b0;
      end
    end
    link_free = (members == '0);
    link_pred = '0;
    for (int i = 0; i < int'(N); i++) begin
      if (p3_behind ? member_head[i] : member_tail[i]) link_pred = idx_t'(i);
    end

    ref_valid_d = kept;
    if (p3_valid) begin
      ref_valid_d[p3_idx] = 1'b1;
      for (int i = 0; i < int'(N); i++) begin
        if (members[i]) begin
          // A back-invalidation goes right behind the active tracker, any
          // other insert behind the last waiter.
          if (!p3_behind || member_head[i]) ahead_d[i][p3_idx] = 1'b1;
          else ahead_d[p3_idx][i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= '0;
      for (int i = 0; i < int'(N); i++) ahead[i] <= '0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      ref_valid <= ref_valid_d;
      ahead     <= ahead_d;
      p2_valid  <= ins_valid;
      p3_valid  <= p2_valid;
    end
    p2_idx    <= ins_idx;
    p2_line   <= ins_line;
    p2_behind <= ins_behind_active;
    p3_idx    <= p2_idx;
    p3_line   <= p2_line;
    p3_behind <= p2_behind;
    if (p3_valid) ref_line[p3_idx] <= p3_line;
  end

  // EXPECTED RESULTS
  logic exp_rsp_valid;
  idx_t exp_rsp_idx;
  logic exp_rsp_active;
  idx_t exp_rsp_pred;
  logic exp_wake_valid;
  idx_t exp_wake_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_rsp_valid  <= 1'b0;
      exp_wake_valid <= 1'b0;
    end else begin
      exp_rsp_valid  <= p3_valid;
      exp_wake_valid <= rel_valid && !is_tail[rel_idx];
    end
    exp_rsp_idx    <= p3_idx;
    exp_rsp_active <= link_free;
    exp_rsp_pred   <= link_pred;
    exp_wake_idx   <= succ[rel_idx];
  end

  // LEGAL REQUESTS
  // The tracker sends numbers below NUM_TRACKERS, inserts a tracker only when
  // it is neither linked nor in flight (it may be released in the same
  // cycle), releases only the active tracker, unlinks only a waiting one, and
  // never releases and unlinks on one line in one cycle. The set interlock
  // keeps a second insert on a line out for INTERLOCK_CYCLES cycles. Lines are
  // drawn from LINES values to keep the state small.
  logic [INTERLOCK_CYCLES-1:0]             recent_valid;
  logic [INTERLOCK_CYCLES-1:0][LINE_W-1:0] recent_line;

  always_ff @(posedge clk) begin
    if (!rst_n) recent_valid <= '0;
    else recent_valid <= {recent_valid[INTERLOCK_CYCLES-2:0], ins_valid};
    recent_line <= {recent_line[INTERLOCK_CYCLES-2:0], ins_line};
  end

  always_comb begin
    if (started && rst_n) begin
      if (ins_valid) begin
        assume (32'(ins_trk) < N);
        assume (ins_line < LINE_W'(LINES));
        assume (!ref_valid[ins_idx] || removed[ins_idx]);
        assume (!(p2_valid && p2_idx == ins_idx) && !(p3_valid && p3_idx == ins_idx));
        for (int c = 0; c < int'(INTERLOCK_CYCLES); c++) begin
          assume (!(recent_valid[c] && recent_line[c] == ins_line));
        end
      end
      if (rel_valid) begin
        assume (32'(rel_trk) < N);
        assume (is_head[rel_idx]);
      end
      if (unl_valid) begin
        assume (32'(unl_trk) < N);
        assume (ref_valid[unl_idx] && !is_head[unl_idx]);
      end
      if (rel_valid && unl_valid) assume (ref_line[rel_idx] != ref_line[unl_idx]);
    end
  end

  // PROPERTIES PER ENTRY
  for (genvar i = 0; i < int'(N); i++) begin : g_entry
    always_comb begin
      if (started && rst_n && ref_valid[i]) begin
        a_line : assert (dut.line_q[i] == ref_line[i]);
        if (!is_tail[i]) a_next : assert (dut.next_q[i] == succ[i]);
        if (!is_head[i]) a_prev : assert (dut.prev_q[i] == pred[i]);
      end
    end
  end

  // PROPERTIES
  // Every list in the unit equals the reference list: the same trackers, in
  // arrival order, each linked once, the head active.
  always_comb begin
    if (started && rst_n) begin
      a_linked : assert (dut.valid_q == ref_valid);
      a_active : assert (dut.active_q == is_head);
      a_tail : assert ((dut.tail_q & ref_valid) == is_tail);

      // Insert results
      a_rsp_valid : assert (hzd.ins_rsp_valid == exp_rsp_valid);
      if (exp_rsp_valid) begin
        a_rsp_trk : assert (hzd.ins_rsp_trk == TRK_W'(exp_rsp_idx));
        a_rsp_active : assert (hzd.ins_rsp_active == exp_rsp_active);
        if (!exp_rsp_active) a_rsp_pred : assert (hzd.ins_rsp_pred == TRK_W'(exp_rsp_pred));
      end

      // A release wakes exactly the next waiter, and nothing else wakes
      a_wake_valid : assert (hzd.wake_valid == exp_wake_valid);
      if (exp_wake_valid) a_wake_trk : assert (hzd.wake_trk == TRK_W'(exp_wake_idx));
    end
  end

endmodule
