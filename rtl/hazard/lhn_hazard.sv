// Line CAM over the trackers with one ordered wait list per line.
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
  idx_t ins_idx;
  idx_t rel_idx;
  idx_t unl_idx;

  assign ins_idx = hzd.ins_trk[IDX_W-1:0];
  assign rel_idx = hzd.rel_trk[IDX_W-1:0];
  assign unl_idx = hzd.unl_trk[IDX_W-1:0];

  if (IDX_W < TRK_W) begin : g_unused_bits
    logic unused_trk_bits;
    assign unused_trk_bits = ^{
      hzd.ins_trk[TRK_W-1:IDX_W], hzd.rel_trk[TRK_W-1:IDX_W], hzd.unl_trk[TRK_W-1:IDX_W]
    };
  end

  // ENTRIES
  trk_vec_t                                valid_q;
  trk_vec_t                                active_q;  // owns its line
  trk_vec_t                                tail_q;  // last on its line, next_q unused
  trk_ptr_t                                next_q;
  trk_ptr_t                                prev_q;
  logic     [NUM_TRACKERS-1:0][LINE_W-1:0] line_q;

  // RELEASE AND UNLINK
  // Release and unlink are applied first, and the insert works on the list as
  // they leave it. An insert behind a tracker released in the same cycle then
  // links behind its successor, or becomes active if the line empties.
  trk_vec_t                                rel_onehot;
  trk_vec_t                                unl_onehot;
  logic                                    rel_wakes;
  idx_t                                    rel_next;
  idx_t                                    unl_prev;
  idx_t                                    unl_next;
  logic                                    unl_tail;
  trk_vec_t                                view_valid;
  trk_vec_t                                view_active;
  trk_vec_t                                view_tail;
  trk_ptr_t                                view_next;
  trk_ptr_t                                view_prev;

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

  // INSERT
  trk_vec_t hit;
  trk_vec_t pred_onehot;  // tracker the insert links behind
  logic     line_free;
  idx_t     pred;
  idx_t     pred_next;
  logic     pred_tail;
  trk_vec_t ins_onehot;

  always_comb begin
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      hit[t] = view_valid[t] && (line_q[t] == hzd.ins_line);
    end
    pred_onehot = hit & (hzd.ins_behind_active ? view_active : view_tail);
    line_free   = !(|hit);
    pred        = encode(pred_onehot);
    pred_next   = '0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (pred_onehot[t]) pred_next = pred_next | view_next[t];
    end
    pred_tail  = |(pred_onehot & view_tail);
    ins_onehot = hzd.ins_valid ? decode(ins_idx) : '0;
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

    if (hzd.ins_valid) begin
      if (line_free) begin
        active_d[ins_idx] = 1'b1;
        tail_d[ins_idx]   = 1'b1;
      end else begin
        next_d[ins_idx] = pred_next;
        tail_d[ins_idx] = pred_tail;
        prev_d[ins_idx] = pred;
        if (!pred_tail) prev_d[pred_next] = ins_idx;
        for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
          if (pred_onehot[t]) begin
            next_d[t] = ins_idx;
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

  always_ff @(posedge clk) begin
    if (hzd.ins_valid) line_q[ins_idx] <= hzd.ins_line;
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
      hzd.ins_rsp_valid  <= hzd.ins_valid;
      hzd.ins_rsp_trk    <= hzd.ins_trk;
      hzd.ins_rsp_active <= line_free;
      hzd.ins_rsp_pred   <= TRK_W'(pred);
      hzd.wake_valid     <= rel_wakes;
      hzd.wake_trk       <= TRK_W'(rel_next);
    end
  end

endmodule
