// Records of the reserved trackers that run back-invalidations.
module lhn_tracker_binv
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,

    // TRACKER EVENTS
    input lhn_action_t                     act,
    input logic        [RSVD_TRACKERS-1:0] free,
    input logic        [RSVD_TRACKERS-1:0] busy,
    input logic        [RSVD_TRACKERS-1:0] rel_sent,
    input logic        [RSVD_TRACKERS-1:0] rsvd_busy,          // a pass is in the pipeline
    input logic                            binv_insert_valid,
    input logic        [       RSVD_W-1:0] binv_insert_idx,
    input logic                            ins_event_valid,
    input logic        [        TRK_W-1:0] ins_event_trk,
    input logic                            ins_event_active,
    input logic        [        TRK_W-1:0] ins_event_pred,
    input logic                            rel_q_valid,
    input logic        [        TRK_W-1:0] rel_q_trk,
    input logic                            wake_valid,
    input logic        [        TRK_W-1:0] wake_trk,
    input logic                            pend_take_valid,
    input logic        [        TRK_W-1:0] pend_take_trk,

    // RECORDS
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_alloc,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_inserted,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_installed,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_active,
    output logic       [RSVD_TRACKERS-1:0][    LINE_W-1:0] rsvd_line,
    output logic       [RSVD_TRACKERS-1:0][ SET_W_MAX-1:0] rsvd_set,
    output logic       [RSVD_TRACKERS-1:0][     WAY_W-1:0] rsvd_way,
    output logic       [RSVD_TRACKERS-1:0][    LINE_W-1:0] rsvd_new_line,
    output lhn_fword_t [RSVD_TRACKERS-1:0]                 rsvd_new_word,
    output logic       [RSVD_TRACKERS-1:0]                 rsvd_walk,
    output logic       [RSVD_TRACKERS-1:0][MAX_AGENTS-1:0] rsvd_mask,
    output logic       [RSVD_TRACKERS-1:0][     TRK_W-1:0] rsvd_read_trk,
    output logic       [RSVD_TRACKERS-1:0]                 pend_binv,
    output logic       [RSVD_TRACKERS-1:0]                 binv_rel,
    output logic       [RSVD_TRACKERS-1:0]                 binv_unl
);

  localparam int unsigned GEN_TRACKERS = NUM_TRACKERS - RSVD_TRACKERS;

  logic [RSVD_TRACKERS-1:0]            rsvd_pred_rel;
  logic [RSVD_TRACKERS-1:0][TRK_W-1:0] rsvd_pred;

  // RECORD UPDATE
  logic [RSVD_TRACKERS-1:0]            tomb_match;

  always_comb begin
    for (int b = 0; b < RSVD_TRACKERS; b++) begin
      tomb_match[b] = act.valid && act.tomb_wake && rsvd_alloc[b] && !rsvd_installed[b] &&
          (rsvd_line[b] == act.line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsvd_alloc     <= '0;
      rsvd_inserted  <= '0;
      rsvd_installed <= '0;
      rsvd_active    <= '0;
      rsvd_pred_rel  <= '0;
      rsvd_pred      <= '0;
      rsvd_read_trk  <= '0;
      rsvd_line      <= '0;
      rsvd_set       <= '0;
      rsvd_way       <= '0;
      rsvd_new_line  <= '0;
      rsvd_new_word  <= '0;
      rsvd_walk      <= '0;
      rsvd_mask      <= '0;
      pend_binv      <= '0;
    end else begin
      for (int b = 0; b < RSVD_TRACKERS; b++) begin
        logic [TRK_W-1:0] trk;
        trk = TRK_W'(GEN_TRACKERS + b);

        if (free[b]) begin
          rsvd_alloc[b]     <= 1'b0;
          rsvd_inserted[b]  <= 1'b0;
          rsvd_installed[b] <= 1'b0;
          rsvd_active[b]    <= 1'b0;
          rsvd_pred_rel[b]  <= 1'b0;
          pend_binv[b]      <= 1'b0;
        end else if (act.valid && act.binv_alloc && act.binv_idx == RSVD_W'(b)) begin
          rsvd_alloc[b]     <= 1'b1;
          rsvd_inserted[b]  <= 1'b0;
          rsvd_installed[b] <= 1'b0;
          rsvd_active[b]    <= 1'b0;
          rsvd_pred_rel[b]  <= 1'b0;
          pend_binv[b]      <= 1'b1;
          rsvd_read_trk[b]  <= act.trk;
          rsvd_line[b]      <= act.binv_line;
          rsvd_set[b]       <= act.set;
          rsvd_way[b]       <= act.binv_way;
          rsvd_new_line[b]  <= act.line;
          rsvd_new_word[b]  <= act.binv_word;
          rsvd_walk[b]      <= act.binv_walk;
          rsvd_mask[b]      <= act.binv_mask;
        end else begin
          if (binv_insert_valid && binv_insert_idx == RSVD_W'(b)) rsvd_inserted[b] <= 1'b1;
          if (act.valid && act.binv_install && act.trk == trk) rsvd_installed[b] <= 1'b1;

          // The record takes the result carried by the pass. Releases up to
          // the link in P3 are folded into that result, so only a release of
          // the predecessor presented with the result at P4 is looked back for.
          if (ins_event_valid && ins_event_trk == trk) begin
            rsvd_active[b] <= ins_event_active;
            rsvd_pred[b] <= ins_event_pred;
            rsvd_pred_rel[b] <= rel_q_valid && rel_q_trk == ins_event_pred;
          end else if (rel_q_valid && rel_q_trk == rsvd_pred[b]) begin
            rsvd_pred_rel[b] <= 1'b1;
          end
          if (wake_valid && wake_trk == trk) rsvd_active[b] <= 1'b1;

          if ((wake_valid && wake_trk == trk && !rsvd_installed[b]) || tomb_match[b]) begin
            pend_binv[b] <= 1'b1;
          end else if (pend_take_valid && pend_take_trk == trk) begin
            pend_binv[b] <= 1'b0;
          end
        end
      end
    end
  end

  // FINISH
  // Back-invalidations finish on their own rules: released when active,
  // unlinked while still waiting behind a predecessor that has not released.
  logic [RSVD_TRACKERS-1:0] binv_finished;

  always_comb begin
    for (int b = 0; b < RSVD_TRACKERS; b++) begin
      binv_finished[b] = rsvd_alloc[b] && rsvd_installed[b] && !pend_binv[b] && !rsvd_busy[b] &&
          !busy[b] && !rel_sent[b];
      binv_rel[b] = binv_finished[b] && rsvd_active[b];
      binv_unl[b] = binv_finished[b] && !rsvd_active[b] && !rsvd_pred_rel[b] &&
          !(rel_q_valid && rel_q_trk == rsvd_pred[b]);
    end
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{act};

endmodule
