// Line CAM over the trackers with one ordered wait list per line, in three stages.
module lhn_hazard
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    lhn_hazard_if.hazard hzd
);

  localparam int unsigned IDX_W = (NUM_TRACKERS > 1) ? $clog2(NUM_TRACKERS) : 1;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NUM_TRACKERS-1:0] trk_vec_t;
  typedef logic [NUM_TRACKERS-1:0][IDX_W-1:0] trk_ptr_t;

  function automatic trk_vec_t decode(input idx_t idx);
    trk_vec_t onehot;
    onehot = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      onehot[t] = idx == IDX_W'(t);
    end
    return onehot;
  endfunction

  function automatic idx_t encode(input trk_vec_t onehot);
    idx_t idx;
    idx = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (onehot[t]) idx = idx | IDX_W'(t);
    end
    return idx;
  endfunction

  // TRACKER NUMBERS
  // Numbers at or above NUM_TRACKERS are never sent, so only the low bits
  // take part.
  idx_t rel_idx;
  idx_t unl_idx;

  assign rel_idx = hzd.rel_trk[IDX_W-1:0];
  assign unl_idx = hzd.unl_trk[IDX_W-1:0];

  if (IDX_W < TRK_W) begin : g_unused_bits
    logic unused_trk_bits;
    assign unused_trk_bits = ^{
      hzd.ins_trk[TRK_W-1:IDX_W], hzd.rel_trk[TRK_W-1:IDX_W], hzd.unl_trk[TRK_W-1:IDX_W]
    };
  end

  // ENTRIES
  trk_vec_t                                valid_q;  // linked on its line
  trk_vec_t                                active_q;  // owns its line
  trk_vec_t                                tail_q;  // last on its line, next_q unused
  trk_ptr_t                                next_q;
  trk_ptr_t                                prev_q;
  logic     [NUM_TRACKERS-1:0][LINE_W-1:0] line_q;

  // P1 INSERT REGISTER
  logic                                    cmp_valid;
  idx_t                                    cmp_idx;
  logic     [      LINE_W-1:0]             cmp_line;
  logic                                    cmp_behind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid  <= 1'b0;
      cmp_idx    <= '0;
      cmp_behind <= 1'b0;
    end else begin
      cmp_valid  <= hzd.ins_valid;
      cmp_idx    <= hzd.ins_trk[IDX_W-1:0];
      cmp_behind <= hzd.ins_behind_active;
    end
  end

  always_ff @(posedge clk) begin
    cmp_line <= hzd.ins_line;
  end

  // P2 LINE COMPARE
  // The match is taken against the linked entries only. The same-set
  // interlock keeps any other insert on the line out of P1 until this one
  // has left P6, so no insert on the line is in flight and none is bypassed.
  trk_vec_t cmp_hit;
  logic     link_valid;
  idx_t     link_idx;
  logic     link_behind;
  trk_vec_t link_hit;

  always_comb begin
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      cmp_hit[t] = valid_q[t] && (line_q[t] == cmp_line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid  <= 1'b0;
      link_idx    <= '0;
      link_behind <= 1'b0;
    end else begin
      link_valid  <= cmp_valid;
      link_idx    <= cmp_idx;
      link_behind <= cmp_behind;
    end
  end

  always_ff @(posedge clk) begin
    link_hit <= cmp_hit;
  end

  // The line is stored now. The entry stays invalid until P3 links it.
  always_ff @(posedge clk) begin
    if (cmp_valid) line_q[cmp_idx] <= cmp_line;
  end

  // RELEASE AND UNLINK
  // Release and unlink are applied first, and the P3 link works on the list
  // as they leave it. Trackers released or unlinked since the compare drop
  // out of the match through view_valid, so an insert behind a tracker
  // released in P2 or P3 links behind its successor, or becomes active if
  // the line empties.
  trk_vec_t rel_onehot;
  trk_vec_t unl_onehot;
  logic     rel_wakes;
  idx_t     rel_next;
  idx_t     unl_prev;
  idx_t     unl_next;
  logic     unl_tail;
  trk_vec_t view_valid;
  trk_vec_t view_active;
  trk_vec_t view_tail;
  trk_ptr_t view_next;
  trk_ptr_t view_prev;

  always_comb begin
    rel_onehot  = hzd.rel_valid ? decode(rel_idx) : '0;
    unl_onehot  = hzd.unl_valid ? decode(unl_idx) : '0;
    rel_next    = next_q[rel_idx];
    rel_wakes   = hzd.rel_valid && !tail_q[rel_idx];
    unl_prev    = prev_q[unl_idx];
    unl_next    = next_q[unl_idx];
    unl_tail    = tail_q[unl_idx];

    view_valid  = valid_q & ~rel_onehot & ~unl_onehot;
    view_active = active_q & ~rel_onehot;
    view_tail   = tail_q;
    view_next   = next_q;
    view_prev   = prev_q;

    if (rel_wakes) view_active = view_active | decode(rel_next);

    if (hzd.unl_valid) begin
      view_next[unl_prev] = unl_next;
      if (unl_tail) begin
        view_tail[unl_prev] = 1'b1;
      end else begin
        view_prev[unl_next] = unl_prev;
      end
    end
  end

  // P3 LINK
  trk_vec_t hit;
  trk_vec_t pred_onehot;  // tracker the insert links behind
  logic     line_free;
  idx_t     pred;
  idx_t     pred_next;
  logic     pred_tail;
  trk_vec_t ins_onehot;

  always_comb begin
    hit         = link_hit & view_valid;
    pred_onehot = hit & (link_behind ? view_active : view_tail);
    line_free   = !(|hit);
    pred        = encode(pred_onehot);
    pred_next   = '0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (pred_onehot[t]) pred_next = pred_next | view_next[t];
    end
    pred_tail  = |(pred_onehot & view_tail);
    ins_onehot = link_valid ? decode(link_idx) : '0;
  end

  // NEXT STATE
  trk_vec_t valid_d;
  trk_vec_t active_d;
  trk_vec_t tail_d;
  trk_ptr_t next_d;
  trk_ptr_t prev_d;

  always_comb begin
    valid_d  = view_valid | ins_onehot;
    active_d = view_active & ~ins_onehot;
    tail_d   = view_tail;
    next_d   = view_next;
    prev_d   = view_prev;

    if (link_valid) begin
      if (line_free) begin
        active_d[link_idx] = 1'b1;
        tail_d[link_idx]   = 1'b1;
      end else begin
        next_d[link_idx] = pred_next;
        tail_d[link_idx] = pred_tail;
        prev_d[link_idx] = pred;
        if (!pred_tail) prev_d[pred_next] = link_idx;
        for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
          if (pred_onehot[t]) begin
            next_d[t] = link_idx;
            tail_d[t] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      active_q <= '0;
      tail_q   <= '0;
      next_q   <= '0;
      prev_q   <= '0;
    end else begin
      valid_q  <= valid_d;
      active_q <= active_d;
      tail_q   <= tail_d;
      next_q   <= next_d;
      prev_q   <= prev_d;
    end
  end

  // RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hzd.ins_rsp_valid  <= 1'b0;
      hzd.ins_rsp_trk    <= '0;
      hzd.ins_rsp_active <= 1'b0;
      hzd.ins_rsp_pred   <= '0;
      hzd.wake_valid     <= 1'b0;
      hzd.wake_trk       <= '0;
    end else begin
      hzd.ins_rsp_valid  <= link_valid;
      hzd.ins_rsp_trk    <= TRK_W'(link_idx);
      hzd.ins_rsp_active <= line_free;
      hzd.ins_rsp_pred   <= TRK_W'(pred);
      hzd.wake_valid     <= rel_wakes;
      hzd.wake_trk       <= TRK_W'(rel_next);
    end
  end

endmodule
