// P4 of the snoop filter: tag compare, free way, victim choice and error report.
module lhn_filter_lookup
  import lhn_pkg::*;
#(
    parameter  int unsigned SET_W = 12,
    localparam int unsigned TAG_W = LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,

    // CORRECTED ROW FROM P3
    input logic                             valid,
    input logic               [  SET_W-1:0] set,
    input logic               [ LINE_W-1:0] line,
    input logic               [AGENT_W-1:0] agent,
    input logic               [  TRK_W-1:0] trk,
    input logic               [  TAG_W-1:0] tags    [WAYS],
    input lhn_fword_t                       words   [WAYS],
    input logic               [   WAYS-1:0] ce_tag,
    input logic               [   WAYS-1:0] ce_state,
    input logic               [   WAYS-1:0] ue_tag,
    input logic               [   WAYS-1:0] ue_state,
    input lhn_victim_policy_e               policy,

    // P5 RESULT
    output logic                      lk_valid,
    output logic                      lk_hit,
    output logic         [ WAY_W-1:0] lk_hit_way,
    output lhn_fword_t                lk_hit_word,
    output logic                      lk_free_valid,
    output logic         [ WAY_W-1:0] lk_free_way,
    output logic                      lk_victim_valid,
    output logic         [ WAY_W-1:0] lk_victim_way,
    output lhn_fword_t                lk_victim_word,
    output logic         [LINE_W-1:0] lk_victim_line,
    output logic                      lk_corrected,
    output logic         [  WAYS-1:0] lk_ue_tag,
    output logic         [  WAYS-1:0] lk_ue_state,
    output logic                      lk_unknown,
    output lhn_err_evt_t              err
);

  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  // Priority encoder built as a tree of pairs, because synthesis keeps the RTL structure.
  function automatic logic [WAY_W-1:0] lowest_way(input logic [WAYS-1:0] vec);
    logic [WAYS-1:0] any_set;
    logic [WAY_W-1:0] index[WAYS];
    any_set = vec;
    for (int i = 0; i < WAYS; i++) index[i] = '0;
    for (int level = 0; level < WAY_W; level++) begin
      for (int i = 0; i < (WAYS >> (level + 1)); i++) begin
        index[i]   = any_set[2*i] ? index[2*i] : (index[2*i+1] | WAY_W'(1 << level));
        any_set[i] = any_set[2*i] | any_set[2*i+1];
      end
    end
    return index[0];
  endfunction

  // First set bit at or after start, wrapping around.
  function automatic logic [WAY_W-1:0] first_from(input logic [WAYS-1:0] vec,
                                                  input logic [WAY_W-1:0] start);
    logic [WAYS-1:0] upper;
    for (int i = 0; i < WAYS; i++) upper[i] = vec[i] && (WAY_W'(i) >= start);
    return lowest_way((upper != '0) ? upper : vec);
  endfunction

  // Exactly one bit set, as a tree of (any, several) pairs.
  function automatic logic exactly_one(input logic [MAX_AGENTS-1:0] vec);
    logic [MAX_AGENTS-1:0] any_set;
    logic [MAX_AGENTS-1:0] several;
    any_set = vec;
    several = '0;
    for (int level = 0; level < AGENT_W; level++) begin
      for (int i = 0; i < (MAX_AGENTS >> (level + 1)); i++) begin
        several[i] = several[2*i] | several[2*i+1] | (any_set[2*i] & any_set[2*i+1]);
        any_set[i] = any_set[2*i] | any_set[2*i+1];
      end
    end
    return any_set[0] && !several[0];
  endfunction

  logic         [TAG_W-1:0] lookup_tag;
  logic         [ WAYS-1:0] match_known;  // tag matches, state word good
  logic         [ WAYS-1:0] match_unknown;  // tag matches, state word uncorrectable
  logic         [ WAYS-1:0] free;
  logic         [ WAYS-1:0] candidate;
  logic         [ WAYS-1:0] single;
  logic         [ WAYS-1:0] preferred;
  logic         [ WAYS-1:0] ce_any;
  logic         [WAY_W-1:0] hit_way;
  logic         [WAY_W-1:0] free_way;
  logic         [WAY_W-1:0] victim_way;
  logic         [WAY_W-1:0] start;
  logic         [WAY_W-1:0] rotate;  // policy 0 tie-break pointer
  logic         [     15:0] lfsr;
  logic                     hit;
  logic                     unknown;
  logic                     victim_valid;
  logic                     victim_needed;
  lhn_err_evt_t             err_next;
  logic         [WAY_W-1:0] err_way;

  assign lookup_tag = line[LINE_W-1:SET_W];

  // WAY CLASSES
  // A tombstone (evicting, Invalid) still holds its line, so it matches and is never free.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic holds;
      holds = (words[w].fstate != FS_INVALID) || words[w].evicting;
      match_known[w] = !ue_tag[w] && !ue_state[w] && holds && (tags[w] == lookup_tag);
      match_unknown[w] = !ue_tag[w] && ue_state[w] && (tags[w] == lookup_tag);
      free[w] = !ue_tag[w] && !ue_state[w] && !holds;
      candidate[w] = !ue_tag[w] && !ue_state[w] &&
          (words[w].fstate != FS_INVALID) && !words[w].evicting;
      single[w] = candidate[w] && exactly_one(words[w].presence);
    end
  end

  // HIT AND FREE WAY
  // A good entry wins over a way whose state word is lost, which only keeps a stale tag there.
  assign hit      = (match_known != '0) || (match_unknown != '0);
  assign hit_way  = lowest_way((match_known != '0) ? match_known : match_unknown);
  assign free_way = lowest_way(free);

  // UNKNOWN PRESENCE
  // The line's own way lost its state word, or the line misses the good ways
  // of a set in which a quarantined way may hold it.
  assign unknown  = (match_known == '0) && ((match_unknown != '0) || (ue_tag != '0));

  // VICTIM
  always_comb begin
    if (policy == VICTIM_RANDOM) begin
      preferred = candidate;
      start     = lfsr[WAY_W-1:0];
    end else begin
      preferred = (single != '0) ? single : candidate;
      start     = rotate;
    end
  end

  assign victim_valid  = (candidate != '0);
  assign victim_way    = first_from(preferred, start);
  assign victim_needed = valid && !hit && (free == '0) && victim_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate <= '0;
      lfsr   <= LFSR_SEED;
    end else begin
      if (victim_needed) rotate <= victim_way + 1'b1;
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[14] ^ lfsr[12] ^ lfsr[3]};
    end
  end

  // ERROR EVENT
  // One event a pass: uncorrectable tags first, then uncorrectable states, then corrections.
  assign ce_any = ce_tag | ce_state;

  always_comb begin
    err_next       = '0;
    err_next.valid = valid && ((ue_tag | ue_state | ce_any) != '0);
    err_next.agent = agent;
    err_next.trk   = trk;
    if (ue_tag != '0) begin
      err_way       = lowest_way(ue_tag);
      err_next.code = ERR_FLT_UE_TAG;
    end else if (ue_state != '0) begin
      err_way       = lowest_way(ue_state);
      err_next.code = ERR_FLT_UE_STATE;
    end else begin
      err_way       = lowest_way(ce_any);
      err_next.code = ERR_FLT_CE;
    end
    if (ue_tag != '0) err_next.line = line;
    else err_next.line = tag_to_line(LINE_W'(tags[err_way]), SET_W_MAX'(set), SET_W);
  end

  // P5 REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lk_valid  <= 1'b0;
      err.valid <= 1'b0;
    end else begin
      lk_valid  <= valid;
      err.valid <= err_next.valid;
    end
  end

  always_ff @(posedge clk) begin
    lk_hit          <= hit;
    lk_hit_way      <= hit_way;
    lk_hit_word     <= words[hit_way];
    lk_free_valid   <= (free != '0);
    lk_free_way     <= free_way;
    lk_victim_valid <= victim_valid;
    lk_victim_way   <= victim_way;
    lk_victim_word  <= words[victim_way];
    lk_victim_line  <= tag_to_line(LINE_W'(tags[victim_way]), SET_W_MAX'(set), SET_W);
    lk_corrected    <= (ce_any != '0);
    lk_ue_tag       <= ue_tag;
    lk_ue_state     <= ue_state;
    lk_unknown      <= unknown;
    err.code        <= err_next.code;
    err.agent       <= err_next.agent;
    err.trk         <= err_next.trk;
    err.line        <= err_next.line;
  end

endmodule
