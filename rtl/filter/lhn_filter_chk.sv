// Assertions on the snoop filter's pipeline rules, bound to lhn_filter.
module lhn_filter_chk
  import lhn_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 4096
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done,
    input logic                          rd_valid,
    input logic          [SET_W_MAX-1:0] rd_set,
    input logic          [   LINE_W-1:0] rd_line,
    input logic                          wr_valid,
    input logic          [SET_W_MAX-1:0] wr_set,
    input logic                          wr_a_valid,
    input logic          [    WAY_W-1:0] wr_a_way,
    input logic          [   LINE_W-1:0] wr_a_line,
    input logic                          wr_b_valid,
    input logic          [    WAY_W-1:0] wr_b_way,
    input logic                          lk_valid,
    input logic                          lk_hit,
    input logic          [    WAY_W-1:0] lk_hit_way,
    input logic                          lk_free_valid,
    input logic          [    WAY_W-1:0] lk_free_way,
    input logic                          lk_victim_valid,
    input logic                          lk_victim_evicting,
    input lhn_fstate_e                   lk_victim_fstate,
    input logic          [    WAY_W-1:0] lk_victim_way,
    input logic          [     WAYS-1:0] lk_ue_tag,
    input logic          [     WAYS-1:0] lk_ue_state,
    input logic                          lk_unknown,
    input logic                          quarantined,
    input logic          [     WAYS-1:0] p6_ue_tag,
    input logic                          err_valid,
    input lhn_err_code_e                 err_code
);

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned ROWS = FILTER_SETS / BANKS;
  localparam logic [SET_W_MAX-1:0] SET_MASK = SET_W_MAX'((1 << SET_W) - 1);

  // PASSES IN P2 TO P6
  logic [          5:1] past_valid;
  logic [SET_W_MAX-1:0] past_set   [1:5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[4:1], rd_valid};
    end
  end

  always_ff @(posedge clk) begin
    past_set[1] <= rd_set;
    for (int k = 2; k <= 5; k++) past_set[k] <= past_set[k-1];
  end

  // SWEEP
  a_no_read_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> init_done);
  a_no_write_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> init_done);
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !init_done [* ROWS] ##1 init_done);

  // READ RULES
  a_read_set_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (rd_set & ~SET_MASK) == '0);
  a_read_line_in_set :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> set_index(
      rd_line, SET_W
  ) == rd_set);
  a_read_bank_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && wr_valid |-> rd_set[BANK_W-1:0] != wr_set[BANK_W-1:0]);

  for (genvar k = 1; k <= 5; k++) begin : g_in_flight
    a_read_set_not_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid && past_valid[k] |-> rd_set != past_set[k]);
  end

  // WRITE RULES
  a_write_in_p6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> past_valid[5] && wr_set == past_set[5]);
  a_write_ways_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_a_valid && wr_b_valid |-> wr_a_way != wr_b_way);
  a_write_line_in_set :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_a_valid |-> set_index(
      wr_a_line, SET_W
  ) == wr_set);

  // LOOKUP RESULT
  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##4 lk_valid);
  a_lookup_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> past_valid[4]);
  a_hit_tag_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && lk_hit |-> !lk_ue_tag[lk_hit_way]);
  a_free_way_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && lk_free_valid |-> !lk_ue_tag[lk_free_way] && !lk_ue_state[lk_free_way]);
  a_victim_held_not_evicting :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && lk_victim_valid |-> !lk_victim_evicting &&
          lk_victim_fstate != FS_INVALID && !lk_ue_tag[lk_victim_way] &&
          !lk_ue_state[lk_victim_way]);
  a_error_with_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> lk_valid);

  // LOST WORDS
  a_unknown_hit_lost_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && lk_hit |-> lk_unknown == lk_ue_state[lk_hit_way]);
  a_unknown_miss_quarantined :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && !lk_hit |-> lk_unknown == (lk_ue_tag != '0));
  a_error_order :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid && err_valid |->
      err_code == ((lk_ue_tag != '0) ? ERR_FLT_UE_TAG :
                   (lk_ue_state != '0) ? ERR_FLT_UE_STATE : ERR_FLT_CE));
  a_lost_words_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_valid && ((lk_ue_tag | lk_ue_state) != '0) |-> err_valid);

  // QUARANTINE
  // Installing a line is the only write that re-encodes a tag word, so it must
  // never land on a quarantined way.
  a_quarantine_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && wr_a_valid |-> !p6_ue_tag[wr_a_way]);
  a_quarantine_flag_set :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid && (lk_ue_tag != '0) |-> quarantined);
  a_quarantine_flag_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) quarantined |=> quarantined);
  a_quarantine_flag_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !quarantined);

endmodule
