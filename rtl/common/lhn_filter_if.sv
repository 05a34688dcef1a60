// Snoop filter access from the coherence pipeline: read at P1, lookup result
// at P5, row write at P6.
interface lhn_filter_if;
  import lhn_pkg::*;

  // P1 READ
  logic rd_valid;
  logic [SET_W_MAX-1:0] rd_set;
  logic [LINE_W-1:0] rd_line;
  logic [AGENT_W-1:0] rd_agent;  // requester, for the error log
  logic [TRK_W-1:0] rd_trk;

  // P5 LOOKUP RESULT
  logic lk_valid;
  logic lk_hit;  // a good way holds the line, evicting or not
  logic [WAY_W-1:0] lk_hit_way;
  lhn_fword_t lk_hit_word;
  logic lk_free_valid;  // invalid, not evicting, not quarantined
  logic [WAY_W-1:0] lk_free_way;
  logic lk_victim_valid;  // valid and not evicting, by the victim policy
  logic [WAY_W-1:0] lk_victim_way;
  lhn_fword_t lk_victim_word;
  logic [LINE_W-1:0] lk_victim_line;
  logic lk_corrected;  // the row had a single-bit error, write it back
  logic [WAYS-1:0] lk_ue_tag;
  logic [WAYS-1:0] lk_ue_state;
  logic lk_unknown;  // holders unknown: lost state word or quarantined set

  // WALKER VIEW OF THE ROW (inputs at P3 and P4, result at P5)
  logic [MAX_AGENTS-1:0] wk_mask;  // agents whose entries are walked, zero for none
  logic [WAY_W-1:0] wk_from;
  logic [WAY_W-1:0] wk_row_way;  // read-window way, at P3
  logic lk_walk_valid;
  logic [WAY_W-1:0] lk_walk_way;
  logic [LINE_W-1:0] lk_walk_line;
  lhn_fword_t lk_walk_word;
  logic lk_walk_lost;
  lhn_win_entry_t lk_win_entry;

  // P6 WRITE (way A installs or updates a line, way B changes a state word only)
  logic wr_valid;
  logic [SET_W_MAX-1:0] wr_set;
  logic wr_a_valid;
  logic [WAY_W-1:0] wr_a_way;
  logic [LINE_W-1:0] wr_a_line;
  lhn_fword_t wr_a_word;
  logic wr_b_valid;
  logic [WAY_W-1:0] wr_b_way;
  lhn_fword_t wr_b_word;

  modport filter(
      input rd_valid,
      input rd_set,
      input rd_line,
      input rd_agent,
      input rd_trk,
      output lk_valid,
      output lk_hit,
      output lk_hit_way,
      output lk_hit_word,
      output lk_free_valid,
      output lk_free_way,
      output lk_victim_valid,
      output lk_victim_way,
      output lk_victim_word,
      output lk_victim_line,
      output lk_corrected,
      output lk_ue_tag,
      output lk_ue_state,
      output lk_unknown,
      input wk_mask,
      input wk_from,
      input wk_row_way,
      output lk_walk_valid,
      output lk_walk_way,
      output lk_walk_line,
      output lk_walk_word,
      output lk_walk_lost,
      output lk_win_entry,
      input wr_valid,
      input wr_set,
      input wr_a_valid,
      input wr_a_way,
      input wr_a_line,
      input wr_a_word,
      input wr_b_valid,
      input wr_b_way,
      input wr_b_word
  );

  modport tracker(
      output rd_valid,
      output rd_set,
      output rd_line,
      output rd_agent,
      output rd_trk,
      input lk_valid,
      input lk_hit,
      input lk_hit_way,
      input lk_hit_word,
      input lk_free_valid,
      input lk_free_way,
      input lk_victim_valid,
      input lk_victim_way,
      input lk_victim_word,
      input lk_victim_line,
      input lk_corrected,
      input lk_ue_tag,
      input lk_ue_state,
      input lk_unknown,
      output wk_mask,
      output wk_from,
      output wk_row_way,
      input lk_walk_valid,
      input lk_walk_way,
      input lk_walk_line,
      input lk_walk_word,
      input lk_walk_lost,
      input lk_win_entry,
      output wr_valid,
      output wr_set,
      output wr_a_valid,
      output wr_a_way,
      output wr_a_line,
      output wr_a_word,
      output wr_b_valid,
      output wr_b_way,
      output wr_b_word
  );
endinterface
