// Assertions on the hazard unit's wait lists and its request rules.
module lhn_hazard_chk
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned IDX_W        = 7
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ins_valid,
    input logic [       TRK_W-1:0]             ins_trk,
    input logic [      LINE_W-1:0]             ins_line,
    input logic                                cmp_valid,
    input logic [       IDX_W-1:0]             cmp_idx,
    input logic                                link_valid,
    input logic [       IDX_W-1:0]             link_idx,
    input logic                                link_behind,
    input logic                                line_free,
    input logic                                ins_rsp_valid,
    input logic [       TRK_W-1:0]             ins_rsp_trk,
    input logic                                ins_rsp_active,
    input logic [       TRK_W-1:0]             ins_rsp_pred,
    input logic                                rel_valid,
    input logic [       TRK_W-1:0]             rel_trk,
    input logic                                unl_valid,
    input logic [       TRK_W-1:0]             unl_trk,
    input logic                                wake_valid,
    input logic [       TRK_W-1:0]             wake_trk,
    input logic [NUM_TRACKERS-1:0]             valid_q,
    input logic [NUM_TRACKERS-1:0]             active_q,
    input logic [NUM_TRACKERS-1:0]             tail_q,
    input logic [NUM_TRACKERS-1:0][ IDX_W-1:0] next_q,
    input logic [NUM_TRACKERS-1:0][ IDX_W-1:0] prev_q,
    input logic [NUM_TRACKERS-1:0][LINE_W-1:0] line_q
);

  // Tracker numbers are range-checked below, so only their low bits index.
  logic [IDX_W-1:0] ins_idx;
  logic [IDX_W-1:0] rsp_idx;
  logic [IDX_W-1:0] pred_idx;
  logic [IDX_W-1:0] rel_idx;
  logic [IDX_W-1:0] unl_idx;
  logic [IDX_W-1:0] wake_idx;

  assign ins_idx  = ins_trk[IDX_W-1:0];
  assign rsp_idx  = ins_rsp_trk[IDX_W-1:0];
  assign pred_idx = ins_rsp_pred[IDX_W-1:0];
  assign rel_idx  = rel_trk[IDX_W-1:0];
  assign unl_idx  = unl_trk[IDX_W-1:0];
  assign wake_idx = wake_trk[IDX_W-1:0];

  // ONE ACTIVE TRACKER PER LINE
  logic two_active;

  always_comb begin
    two_active = 1'b0;
    for (int i = 0; i < int'(NUM_TRACKERS); i++) begin
      for (int j = i + 1; j < int'(NUM_TRACKERS); j++) begin
        if (valid_q[i] && active_q[i] && valid_q[j] && active_q[j] && (line_q[i] == line_q[j])) begin
          two_active = 1'b1;
        end
      end
    end
  end

  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_active);

  // LIST INTEGRITY
  for (genvar t = 0; t < int'(NUM_TRACKERS); t++) begin : g_entry
    localparam logic [IDX_W-1:0] SELF = IDX_W'(t);

    a_next_on_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[t] && !tail_q[t]
        |-> valid_q[next_q[t]] && !active_q[next_q[t]]
            && (line_q[next_q[t]] == line_q[t]) && (prev_q[next_q[t]] == SELF));

    a_waiting_has_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[t] && !active_q[t]
        |-> valid_q[prev_q[t]] && !tail_q[prev_q[t]]
            && (next_q[prev_q[t]] == SELF));
  end

  // REQUEST RULES
  a_ins_range :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> 32'(ins_trk) < NUM_TRACKERS);

  a_rel_range :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> 32'(rel_trk) < NUM_TRACKERS);

  a_unl_range :
  assert property (@(posedge clk) disable iff (!rst_n) unl_valid |-> 32'(unl_trk) < NUM_TRACKERS);

  // SAME-LINE INSERTS
  // Every insert also looks up its set, so the set interlock keeps a second
  // insert on the line out of P1 while the first is in P2 to P6. The unit
  // relies on this, because its compare does not see an insert still in
  // flight.
  localparam int unsigned INTERLOCK_CYCLES = 5;

  logic [INTERLOCK_CYCLES-1:0]             recent_valid;
  logic [INTERLOCK_CYCLES-1:0][LINE_W-1:0] recent_line;
  logic                                    line_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
      recent_line  <= '0;
    end else begin
      recent_valid <= {recent_valid[INTERLOCK_CYCLES-2:0], ins_valid};
      recent_line  <= {recent_line[INTERLOCK_CYCLES-2:0], ins_line};
    end
  end

  always_comb begin
    line_in_flight = 1'b0;
    for (int c = 0; c < int'(INTERLOCK_CYCLES); c++) begin
      if (recent_valid[c] && (recent_line[c] == ins_line)) line_in_flight = 1'b1;
    end
  end

  a_ins_line_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) ins_valid |-> !line_in_flight);

  // INSERTS IN FLIGHT
  a_ins_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid
      |-> !(cmp_valid && (cmp_idx == ins_idx)) && !(link_valid && (link_idx == ins_idx)));

  a_cmp_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_valid |-> !valid_q[cmp_idx]);

  a_link_unlinked :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !valid_q[link_idx]);

  // A tracker may be inserted again in the cycle that releases it.
  a_ins_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_valid
      |-> !valid_q[ins_idx] || (rel_valid && (rel_trk == ins_trk))
          || (unl_valid && (unl_trk == ins_trk)));

  a_rel_of_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> valid_q[rel_idx] && active_q[rel_idx]);

  a_unl_of_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      unl_valid |-> valid_q[unl_idx] && !active_q[unl_idx]);

  a_rel_unl_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && unl_valid |-> line_q[rel_idx] != line_q[unl_idx]);

  // RESULTS
  a_wake_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_valid |-> (32'(wake_trk) < NUM_TRACKERS) && valid_q[wake_idx] && active_q[wake_idx]);

  a_ins_rsp_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_rsp_valid |-> (32'(ins_rsp_trk) < NUM_TRACKERS) && valid_q[rsp_idx] && (active_q[rsp_idx] == ins_rsp_active));

  a_ins_rsp_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
      ins_rsp_valid && !ins_rsp_active
      |-> (32'(ins_rsp_pred) < NUM_TRACKERS) && (prev_q[rsp_idx] == pred_idx)
          && (next_q[pred_idx] == rsp_idx));

  // PREVIOUS CYCLE
  logic             link_valid_q;
  logic [IDX_W-1:0] link_idx_q;
  logic             link_behind_q;
  logic             line_free_q;
  logic             rel_wakes_q;
  logic [IDX_W-1:0] rel_next_q;
  int               linked_expected;
  logic [IDX_W-1:0] rel_next;
  logic             rel_wakes;
  int               linked_count;

  assign rel_next     = next_q[rel_idx];
  assign rel_wakes    = rel_valid && !tail_q[rel_idx];
  assign linked_count = $countones(valid_q);

  always_ff @(posedge clk) begin
    link_valid_q    <= rst_n && link_valid;
    link_idx_q      <= link_idx;
    link_behind_q   <= link_behind;
    line_free_q     <= line_free;
    rel_wakes_q     <= rst_n && rel_wakes;
    rel_next_q      <= rel_next;
    linked_expected <= linked_count + int'(link_valid) - int'(rel_valid) - int'(unl_valid);
  end

  // ARRIVAL ORDER
  // An insert joins the tail of its line, and a back-invalidation goes right
  // behind the active tracker.
  a_link_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && !link_behind_q && !line_free_q |-> tail_q[link_idx_q]);

  a_link_behind_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && link_behind_q && !line_free_q |-> active_q[prev_q[link_idx_q]]);

  a_link_free_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && line_free_q |-> active_q[link_idx_q] && tail_q[link_idx_q]);

  // NO TRACKER LOST OR LINKED TWICE
  // Linked trackers change only by inserts, releases and unlinks, and no
  // entry is the successor of two others.
  logic linked_checked;
  logic next_shared;

  always_ff @(posedge clk) linked_checked <= rst_n;

  always_comb begin
    next_shared = 1'b0;
    for (int i = 0; i < int'(NUM_TRACKERS); i++) begin
      for (int j = i + 1; j < int'(NUM_TRACKERS); j++) begin
        if (valid_q[i] && !tail_q[i] && valid_q[j] && !tail_q[j] && (next_q[i] == next_q[j])) begin
          next_shared = 1'b1;
        end
      end
    end
  end

  a_linked_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      linked_checked |-> linked_count == linked_expected);

  a_next_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !next_shared);

  // WAKE OF THE NEXT WAITER
  a_wake_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_wakes_q |-> wake_valid && (wake_trk == TRK_W'(rel_next_q)));

  a_wake_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) !rel_wakes_q |-> !wake_valid);

endmodule
