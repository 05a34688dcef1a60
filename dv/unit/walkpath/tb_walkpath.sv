// Walker way selection at P4 and the walker's P5 decision, checked against a reference of the rules.
module tb_walkpath;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;

  parameter int unsigned FILTER_SETS = 4096;
  parameter int unsigned NUM_AGENTS = 32;

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned CHK_W = 7;  // SECDED check bits of both words at both sizes
  localparam int unsigned TAG_CW_W = TAG_W + CHK_W;
  localparam int unsigned ENTRY_W = TAG_CW_W + FWORD_W + CHK_W;
  localparam int unsigned RANDOM_ROWS = 40000;
  localparam int unsigned RANDOM_PASSES = 60000;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [MAX_AGENTS-1:0] AGENT_MASK = MAX_AGENTS'((64'd1 << NUM_AGENTS) - 64'd1);

  typedef logic [MAX_AGENTS-1:0] agent_vec_t;

  // CLOCK
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // RANDOM HELPERS
  function automatic bit chance(input int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic agent_vec_t random_agents(input int unsigned density);
    agent_vec_t vec;
    vec = '0;
    for (int a = 0; a < int'(MAX_AGENTS); a++) vec[a] = chance(density);
    return vec;
  endfunction

  function automatic lhn_fword_t random_word();
    lhn_fword_t word;
    word.evicting = chance(25);
    word.fstate   = lhn_fstate_e'($urandom_range(3));
    word.owner    = AGENT_W'($urandom());
    word.presence = chance(15) ? '0 : random_agents($urandom_range(1, 3) * 5);
    return word;
  endfunction

  //////////////////////////////////////////////////////////////////////////////
  // WAY SELECTION
  //////////////////////////////////////////////////////////////////////////////

  logic [WAYS*ENTRY_W-1:0] row;
  logic [WAY_W-1:0] row_way;
  logic sel_valid;
  logic [SET_W-1:0] sel_set;
  logic [TAG_W-1:0] tags[WAYS];
  lhn_fword_t words[WAYS];
  logic [WAYS-1:0] ce_tag;
  logic [WAYS-1:0] ce_state;
  logic [WAYS-1:0] ue_tag;
  logic [WAYS-1:0] ue_state;
  logic [WAY_W-1:0] from;
  agent_vec_t mask;

  logic walk_valid;
  logic [WAY_W-1:0] walk_way;
  logic [LINE_W-1:0] walk_line;
  lhn_fword_t walk_word;
  logic walk_lost;
  lhn_win_entry_t win_entry;

  lhn_walk_select #(
      .SET_W(SET_W)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .row       (row),
      .row_way   (row_way),
      .valid     (sel_valid),
      .set       (sel_set),
      .tags      (tags),
      .words     (words),
      .ce_tag    (ce_tag),
      .ce_state  (ce_state),
      .ue_tag    (ue_tag),
      .ue_state  (ue_state),
      .from      (from),
      .mask      (mask),
      .walk_valid(walk_valid),
      .walk_way  (walk_way),
      .walk_line (walk_line),
      .walk_word (walk_word),
      .walk_lost (walk_lost),
      .win_entry (win_entry)
  );

  // REFERENCE OF THE SELECTION
  // A way is walked when its tag word is good, it is at or above the pass's way,
  // and either its state word is lost and the mask names some agent, or it holds
  // a valid entry that is not evicting and has a holder in the mask. The lowest
  // such way wins.
  typedef struct {
    logic              valid;
    logic [WAY_W-1:0]  way;
    logic [LINE_W-1:0] line;
    lhn_fword_t        word;
    logic              lost;
  } select_t;

  // Set index of the interface specification, for a check of the rebuilt line.
  function automatic logic [SET_W-1:0] fold_set(input logic [LINE_W-1:0] line);
    logic [SET_W-1:0] low;
    logic [SET_W-1:0] high;
    low  = line[SET_W-1:0];
    high = line[2*SET_W-1:SET_W];
    return low ^ high ^ (high << 1);
  endfunction

  function automatic logic [LINE_W-1:0] unfold_line(input logic [TAG_W-1:0] tag,
                                                    input logic [SET_W-1:0] set);
    logic [SET_W-1:0] high;
    high = tag[SET_W-1:0];
    return {tag, set ^ high ^ (high << 1)};
  endfunction

  function automatic bit way_walked(input int way);
    if (ue_tag[way] || way < int'(from)) return 1'b0;
    if (ue_state[way]) return mask != '0;
    return words[way].fstate != FS_INVALID && !words[way].evicting &&
        (words[way].presence & mask) != '0;
  endfunction

  function automatic select_t select_ref();
    select_t result;
    result.valid = 1'b0;
    result.way   = '0;
    result.line  = '0;
    result.word  = '0;
    result.lost  = 1'b0;
    for (int way = int'(WAYS) - 1; way >= 0; way--) begin
      if (way_walked(way)) begin
        result.valid = sel_valid;
        result.way   = WAY_W'(way);
        result.line  = unfold_line(tags[way], sel_set);
        result.word  = words[way];
        result.lost  = ue_state[way];
      end
    end
    return result;
  endfunction

  // Read-window entry of the way named at P3, from the raw row and the P4 flags.
  function automatic lhn_win_entry_t window_ref(input logic [WAYS*ENTRY_W-1:0] raw_row,
                                                input int way);
    lhn_win_entry_t entry;
    logic [ENTRY_W-1:0] raw;
    raw            = raw_row[way*ENTRY_W+:ENTRY_W];
    entry          = '0;
    entry.tag      = WIN_TAG_W'(raw[TAG_W-1:0]);
    entry.tag_chk  = raw[TAG_CW_W-1:TAG_W];
    entry.word     = raw[TAG_CW_W+FWORD_W-1:TAG_CW_W];
    entry.word_chk = raw[ENTRY_W-1:ENTRY_W-CHK_W];
    entry.tag_ce   = ce_tag[way];
    entry.tag_ue   = ue_tag[way];
    entry.word_ce  = ce_state[way];
    entry.word_ue  = ue_state[way];
    return entry;
  endfunction

  // SELECTION STIMULUS
  int unsigned cover_select[string];

  function automatic void note_select(input string name);
    if (cover_select.exists(name)) cover_select[name]++;
    else cover_select[name] = 1;
  endfunction

  task automatic random_select_inputs();
    int unsigned style;
    style = $urandom_range(9);
    for (int b = 0; b < int'(WAYS * ENTRY_W); b += 32) row[b+:32] = $urandom();
    row_way   = WAY_W'($urandom());
    sel_valid = chance(90);
    sel_set   = SET_W'($urandom());
    for (int w = 0; w < int'(WAYS); w++) begin
      tags[w]  = {$urandom(), $urandom()};
      words[w] = random_word();
    end
    ce_tag   = WAYS'($urandom());
    ce_state = WAYS'($urandom());
    ue_tag   = '0;
    ue_state = '0;
    for (int w = 0; w < int'(WAYS); w++) begin
      ue_tag[w]   = chance(style == 0 ? 60 : 8);
      ue_state[w] = chance(style == 1 ? 40 : 6);
    end
    from = chance(50) ? '0 : WAY_W'($urandom());
    case ($urandom_range(
        4
    ))
      0: mask = '0;
      1: mask = agent_vec_t'(1) << $urandom_range(NUM_AGENTS - 1);
      2: mask = AGENT_MASK;
      default: mask = random_agents(8) & AGENT_MASK;
    endcase
  endtask

  task automatic cover_select_case(input select_t expected);
    if (!sel_valid) return;
    if (mask == '0) note_select("empty mask");
    if (!expected.valid) note_select("no way walked");
    if (expected.valid && expected.lost) note_select("lost state word walked");
    if (expected.valid && expected.way > from && from != '0) note_select("start above way 0");
    for (int w = int'(from); w < int'(expected.valid ? expected.way : WAYS); w++) begin
      if (ue_tag[w] && !ue_state[w] && words[w].fstate != FS_INVALID && !words[w].evicting &&
          (words[w].presence & mask) != '0)
        note_select("quarantined holder skipped");
      if (!ue_tag[w] && !ue_state[w] && words[w].fstate != FS_INVALID && words[w].evicting &&
          (words[w].presence & mask) != '0)
        note_select("evicting holder skipped");
      if (!ue_tag[w] && !ue_state[w] && words[w].fstate == FS_INVALID &&
          (words[w].presence & mask) != '0)
        note_select("invalid way with presence skipped");
    end
    for (int w = 0; w < int'(from); w++) begin
      if (!ue_tag[w] && (ue_state[w] || (words[w].fstate != FS_INVALID && !words[w].evicting &&
                                         (words[w].presence & mask) != '0)))
        note_select("way below the start skipped");
    end
  endtask

  // One cycle of the selector. The outputs seen after an edge belong to the
  // P4 inputs applied before it, and the window entry also to the P3 row of
  // the cycle before.
  select_t expected_select;
  logic expected_select_due;
  logic [SET_W-1:0] expected_set;
  logic [WAYS*ENTRY_W-1:0] last_row;
  int last_row_way;
  logic last_row_due;
  lhn_win_entry_t expected_window;
  logic expected_window_due;

  task automatic check_select_outputs();
    if (expected_select_due) begin
      if (walk_valid !== expected_select.valid) begin
        fail($sformatf("walk_valid %0b, expected %0b", walk_valid, expected_select.valid));
      end else if (expected_select.valid) begin
        if (walk_way !== expected_select.way)
          fail($sformatf("walk_way %0d, expected %0d", walk_way, expected_select.way));
        if (walk_line !== expected_select.line)
          fail($sformatf("walk_line %h, expected %h", walk_line, expected_select.line));
        if (walk_word !== expected_select.word)
          fail($sformatf("walk_word %h, expected %h", walk_word, expected_select.word));
        if (walk_lost !== expected_select.lost)
          fail($sformatf("walk_lost %0b, expected %0b", walk_lost, expected_select.lost));
        if (fold_set(walk_line) !== expected_set)
          fail($sformatf("walk_line %h is not in set %h", walk_line, expected_set));
      end
    end
    if (expected_window_due && win_entry !== expected_window)
      fail($sformatf("win_entry %h, expected %h", win_entry, expected_window));
  endtask

  task automatic select_cycle();
    select_t        select_now;
    lhn_win_entry_t window_now;
    logic           window_now_due;
    select_now     = select_ref();
    window_now_due = last_row_due;
    window_now     = last_row_due ? window_ref(last_row, last_row_way) : '0;
    cover_select_case(select_now);

    @(posedge clk);
    #1;
    expected_select     = select_now;
    expected_select_due = 1'b1;
    expected_set        = sel_set;
    expected_window     = window_now;
    expected_window_due = window_now_due;
    check_select_outputs();
    last_row     = row;
    last_row_way = int'(row_way);
    last_row_due = 1'b1;
  endtask

  // DIRECTED ROWS
  task automatic clear_select_inputs();
    row       = '0;
    row_way   = '0;
    sel_valid = 1'b1;
    sel_set   = SET_W'(12'h5A3);
    for (int w = 0; w < int'(WAYS); w++) begin
      tags[w]  = TAG_W'(64'h1234_5000 + w);
      words[w] = '0;
    end
    ce_tag   = '0;
    ce_state = '0;
    ue_tag   = '0;
    ue_state = '0;
    from     = '0;
    mask     = '0;
  endtask

  // Applies the row, runs it through, and compares the way with a value given
  // here by hand (-1 for none) as well as with the reference.
  task automatic directed_select(input string name, input int expected_way);
    select_t reference;
    reference = select_ref();
    if ((reference.valid ? int'(reference.way) : -1) != expected_way)
      fail($sformatf(
           "%s: reference gives way %0d, the rule gives %0d",
           name,
           reference.valid ? int'(reference.way) : -1,
           expected_way
           ));
    select_cycle();
    if ((walk_valid ? int'(walk_way) : -1) != expected_way)
      fail($sformatf(
           "%s: way %0d walked, expected %0d", name, walk_valid ? int'(walk_way) : -1, expected_way
           ));
  endtask

  task automatic directed_selects();
    agent_vec_t removed;
    removed = agent_vec_t'(1) << 3;

    // holder of the mask in way 5 only
    clear_select_inputs();
    mask = removed;
    words[2] = '{evicting: 1'b0, fstate: FS_SHARED, owner: '0, presence: agent_vec_t'(1) << 4};
    words[5] = '{evicting: 1'b0, fstate: FS_SHARED, owner: '0, presence: removed | 32'h1};
    words[9] = '{evicting: 1'b0, fstate: FS_UNIQUE, owner: 5'd3, presence: removed};
    directed_select("first holder", 5);

    // an evicting holder and a quarantined holder are passed over
    words[5].evicting = 1'b1;
    ue_tag[9] = 1'b1;
    directed_select("evicting and quarantined ways", -1);

    // a lost state word is walked for any mask that names an agent
    ue_state[7] = 1'b1;
    directed_select("lost state word", 7);
    mask = '0;
    directed_select("lost state word, empty mask", -1);

    // a lost state word under a quarantined tag is not walked
    mask = removed;
    ue_tag[7] = 1'b1;
    directed_select("lost state word in a quarantined way", -1);

    // the starting way
    clear_select_inputs();
    mask = removed;
    for (int w = 0; w < int'(WAYS); w++)
      words[w] = '{evicting: 1'b0, fstate: FS_OWNED, owner: 5'd3, presence: removed};
    from = 4'd15;
    directed_select("start at the last way", 15);
    from = 4'd6;
    directed_select("start at way 6", 6);
    words[6].fstate = FS_INVALID;
    directed_select("invalid way at the start", 7);

    // the P4 valid gates the result
    sel_valid = 1'b0;
    directed_select("no pass at P4", -1);
  endtask

  //////////////////////////////////////////////////////////////////////////////
  // P5 DECISION
  //////////////////////////////////////////////////////////////////////////////

  lhn_pass_t pass;
  logic lk_valid;
  logic lk_hit;
  logic [WAY_W-1:0] lk_hit_way;
  lhn_fword_t lk_hit_word;
  logic lk_corrected;
  logic lk_unknown;
  logic lk_walk_valid;
  logic [WAY_W-1:0] lk_walk_way;
  logic [LINE_W-1:0] lk_walk_line;
  lhn_fword_t lk_walk_word;
  logic lk_walk_lost;
  agent_vec_t unknown_agents;
  logic [RSVD_TRACKERS-1:0] rsvd_avail;
  lhn_binv_view_t binv;

  logic take;
  lhn_action_t act;
  logic res_found;
  logic res_alloc;

  lhn_tracker_walk #(
      .NUM_AGENTS(NUM_AGENTS)
  ) u_walk (
      .pass          (pass),
      .lk_valid      (lk_valid),
      .lk_hit        (lk_hit),
      .lk_hit_way    (lk_hit_way),
      .lk_hit_word   (lk_hit_word),
      .lk_corrected  (lk_corrected),
      .lk_unknown    (lk_unknown),
      .lk_walk_valid (lk_walk_valid),
      .lk_walk_way   (lk_walk_way),
      .lk_walk_line  (lk_walk_line),
      .lk_walk_word  (lk_walk_word),
      .lk_walk_lost  (lk_walk_lost),
      .unknown_agents(unknown_agents),
      .rsvd_avail    (rsvd_avail),
      .binv          (binv),
      .take          (take),
      .act           (act),
      .res_found     (res_found),
      .res_alloc     (res_alloc)
  );

  // REFERENCE OF THE DECISION
  // Walker passes and walker back-invalidations are decided here, every other
  // pass is left to the other decision blocks. Fields the rules do not name
  // stay zero, and the row is written when a way changes or a word was corrected.
  typedef struct {
    logic        take;
    logic        found;
    logic        alloc;
    lhn_action_t act;
    string       path;
  } decision_t;

  function automatic decision_t decide_ref();
    decision_t  result;
    agent_vec_t holders;
    agent_vec_t snooped;
    agent_vec_t remaining;
    bit         own_way;
    bit         line_there;

    result.take       = 1'b0;
    result.found      = 1'b0;
    result.alloc      = 1'b0;
    result.path       = "not a walker pass";
    result.act        = '0;
    result.act.valid  = pass.valid;
    result.act.trk    = pass.trk;
    result.act.kind   = pass.kind;
    result.act.lookup = pass.lookup;
    result.act.line   = pass.line;
    result.act.set    = pass.set;
    result.act.snp_op = SNP_UNIQUE;

    if (pass.kind == PASS_WALK) begin
      // The chosen way gets a reserved tracker and the evicting mark.
      result.take = 1'b1;
      result.found = lk_walk_valid && !pass.walk_window;
      result.alloc = result.found && rsvd_avail != '0;
      result.path  = pass.walk_window ? "window pass" :
          (!result.found ? "walk pass, nothing found" :
          (!result.alloc ? "walk pass, no reserved tracker" :
          (lk_walk_lost ? "walk pass, lost word" : "walk pass, way taken")));
      if (pass.valid && result.alloc) begin
        result.act.binv_alloc = 1'b1;
        result.act.binv_line  = lk_walk_line;
        result.act.binv_way   = lk_walk_way;
        result.act.binv_walk  = 1'b1;
        result.act.binv_mask  = pass.walk_mask;
        if (!lk_walk_lost) begin
          result.act.wr_b_valid = 1'b1;
          result.act.wr_b_way = lk_walk_way;
          result.act.wr_b_word = lk_walk_word;
          result.act.wr_b_word.evicting = 1'b1;
        end
      end
    end else if (pass.kind == PASS_BINV && binv.walk) begin
      result.take = 1'b1;
      own_way = lk_valid && lk_hit && lk_hit_way == binv.way;
      line_there = own_way && lk_hit_word.fstate != FS_INVALID;
      if (!pass.valid || binv.installed) begin
        result.path = "walker back-invalidation, installed";
      end else if (lk_unknown) begin
        // Holders unknown, so every agent that may hold the line is snooped.
        result.path = pass.active ? "walker back-invalidation, unknown" :
            "walker back-invalidation, unknown and waiting";
        if (pass.active) begin
          result.act.binv_install = 1'b1;
          result.act.snp_targets  = unknown_agents & AGENT_MASK;
          result.act.snp_valid    = result.act.snp_targets != '0;
          result.act.wr_b_valid   = 1'b1;
          result.act.wr_b_way     = binv.way;
        end
      end else if (!line_there) begin
        // The line left, and a tombstone in the way is cleared.
        result.path = (own_way && lk_hit_word.evicting) ? "walker back-invalidation, tombstone" :
            "walker back-invalidation, line gone";
        result.act.binv_install = 1'b1;
        if (own_way && lk_hit_word.evicting) begin
          result.act.wr_b_valid = 1'b1;
          result.act.wr_b_way   = binv.way;
        end
      end else if (pass.active) begin
        holders                 = lk_hit_word.presence & AGENT_MASK;
        snooped                 = holders & binv.walk_mask;
        remaining               = holders & ~binv.walk_mask;
        result.act.binv_install = 1'b1;
        result.act.snp_targets  = snooped;
        result.act.snp_valid    = snooped != '0;
        result.act.wr_b_valid   = 1'b1;
        result.act.wr_b_way     = binv.way;
        if (remaining == '0) begin
          result.path = "walker back-invalidation, entry emptied";
        end else begin
          result.act.wr_b_word.presence = remaining;
          result.act.wr_b_word.owner    = lk_hit_word.owner;
          result.act.wr_b_word.fstate   = lk_hit_word.fstate;
          // Unique or Owned by a removed agent leaves the others Shared.
          if ((lk_hit_word.fstate == FS_UNIQUE || lk_hit_word.fstate == FS_OWNED) &&
              binv.walk_mask[lk_hit_word.owner] && holders[lk_hit_word.owner]) begin
            result.act.wr_b_word.fstate = FS_SHARED;
            result.path = "walker back-invalidation, owner removed";
          end else begin
            result.path = snooped == '0 ? "walker back-invalidation, no holder removed" :
                "walker back-invalidation, sharers removed";
          end
        end
      end else begin
        result.path = "walker back-invalidation, waiting";
      end
    end

    result.act.wr_valid = result.act.wr_b_valid || (lk_valid && lk_corrected);
    return result;
  endfunction

  // Fields behind a clear valid bit are not used downstream and are not compared.
  function automatic lhn_action_t used_fields(input lhn_action_t act_in);
    lhn_action_t result;
    result = act_in;
    if (!result.wr_a_valid) begin
      result.wr_a_way  = '0;
      result.wr_a_line = '0;
      result.wr_a_word = '0;
    end
    if (!result.wr_b_valid) begin
      result.wr_b_way  = '0;
      result.wr_b_word = '0;
    end
    if (!result.snp_valid) begin
      result.snp_op         = SNP_UNIQUE;
      result.snp_targets    = '0;
      result.snp_keep_dirty = 1'b0;
      result.fwd_agent      = '0;
      result.fwd_txn        = '0;
    end
    if (!result.binv_alloc) begin
      result.binv_idx  = '0;
      result.binv_line = '0;
      result.binv_way  = '0;
      result.binv_word = '0;
      result.binv_walk = 1'b0;
      result.binv_mask = '0;
    end
    return result;
  endfunction

  // DECISION STIMULUS
  int unsigned cover_decide[string];

  task automatic random_decision_inputs();
    pass = '0;
    pass.valid = chance(90);
    pass.trk = TRK_W'($urandom());
    pass.kind = lhn_pass_kind_e'($urandom_range(3));
    pass.lookup = chance(95);
    pass.inserted = chance(50);
    pass.active = chance(60);
    pass.line = {$urandom(), $urandom()};
    pass.set = SET_W_MAX'($urandom());
    pass.agent = AGENT_W'($urandom());
    pass.txn = TXN_W'($urandom());
    pass.walk_mask = chance(70) ? (agent_vec_t'(1) << $urandom_range(MAX_AGENTS - 1)) :
        random_agents(10);
    pass.walk_from = WAY_W'($urandom());
    pass.walk_window = chance(15);
    pass.install = chance(10);

    lk_valid = chance(90);
    lk_hit = chance(70);
    lk_corrected = chance(20);
    lk_unknown = chance(15);
    lk_hit_word = random_word();
    if (chance(60))
      lk_hit_word.presence = lk_hit_word.presence | (agent_vec_t'(1) << lk_hit_word.owner);
    if (chance(40)) lk_hit_word.evicting = 1'b1;

    binv           = '0;
    binv.installed = chance(15);
    binv.way       = WAY_W'($urandom());
    binv.new_line  = {$urandom(), $urandom()};
    binv.new_word  = random_word();
    binv.walk      = chance(80);
    binv.walk_mask = chance(50) ? (agent_vec_t'(1) << lk_hit_word.owner) : pass.walk_mask;
    if (chance(20)) binv.walk_mask = binv.walk_mask | random_agents(20);
    lk_hit_way     = chance(70) ? binv.way : WAY_W'($urandom());

    lk_walk_valid  = chance(70);
    lk_walk_way    = WAY_W'($urandom());
    lk_walk_line   = {$urandom(), $urandom()};
    lk_walk_word   = random_word();
    lk_walk_lost   = chance(20);
    unknown_agents = chance(10) ? '0 : random_agents(50);
    rsvd_avail     = chance(25) ? '0 : RSVD_TRACKERS'($urandom());
  endtask

  task automatic check_decision(input string name);
    decision_t   expected;
    lhn_action_t seen;
    #1;
    expected = decide_ref();
    seen     = used_fields(act);
    if (cover_decide.exists(expected.path)) cover_decide[expected.path]++;
    else cover_decide[expected.path] = 1;

    if (take !== expected.take) begin
      fail($sformatf("%s (%s): take %0b, expected %0b", name, expected.path, take, expected.take));
      return;
    end
    if (!expected.take) return;
    if (pass.valid && pass.kind == PASS_WALK) begin
      if (res_found !== expected.found || res_alloc !== expected.alloc)
        fail($sformatf(
             "%s (%s): found %0b alloc %0b, expected %0b %0b",
             name,
             expected.path,
             res_found,
             res_alloc,
             expected.found,
             expected.alloc
             ));
    end
    if (!pass.valid) begin
      if (seen.valid !== 1'b0) fail($sformatf("%s: action valid without a pass", name));
      return;
    end

    // Any free reserved tracker may be taken.
    if (seen.binv_alloc === 1'b1) begin
      if (!rsvd_avail[seen.binv_idx])
        fail($sformatf(
             "%s (%s): reserved tracker %0d taken but not free", name, expected.path, seen.binv_idx
             ));
      expected.act.binv_idx = seen.binv_idx;
    end
    expected.act = used_fields(expected.act);
    if (seen !== expected.act) begin
      fail($sformatf("%s (%s): action differs from the reference", name, expected.path));
      if (errors <= 30) begin
        $display("  seen     wr_b %0b way %0d word %h snp %0b %h install %0b alloc %0b",
                 seen.wr_b_valid, seen.wr_b_way, seen.wr_b_word, seen.snp_valid, seen.snp_targets,
                 seen.binv_install, seen.binv_alloc);
        $display("  expected wr_b %0b way %0d word %h snp %0b %h install %0b alloc %0b",
                 expected.act.wr_b_valid, expected.act.wr_b_way, expected.act.wr_b_word,
                 expected.act.snp_valid, expected.act.snp_targets, expected.act.binv_install,
                 expected.act.binv_alloc);
      end
    end
  endtask

  // DIRECTED DECISIONS
  // Each case states its outcome by hand as well as through the reference.
  task automatic clear_decision_inputs();
    pass           = '0;
    pass.valid     = 1'b1;
    pass.trk       = TRK_W'(125);
    pass.lookup    = 1'b1;
    pass.active    = 1'b1;
    pass.line      = LINE_W'(64'h00AB_CDEF_0123);
    pass.set       = SET_W_MAX'(12'h123);
    lk_valid       = 1'b1;
    lk_hit         = 1'b1;
    lk_hit_way     = 4'd9;
    lk_hit_word    = '0;
    lk_corrected   = 1'b0;
    lk_unknown     = 1'b0;
    lk_walk_valid  = 1'b0;
    lk_walk_way    = '0;
    lk_walk_line   = '0;
    lk_walk_word   = '0;
    lk_walk_lost   = 1'b0;
    unknown_agents = AGENT_MASK;
    rsvd_avail     = '1;
    binv           = '0;
    binv.way       = 4'd9;
    binv.walk      = 1'b1;
    binv.walk_mask = agent_vec_t'(1) << 3;
  endtask

  task automatic directed_decisions();
    // walker pass finds way 4 with trackers 124 and 125 held
    clear_decision_inputs();
    pass.kind      = PASS_WALK;
    pass.walk_mask = agent_vec_t'(1) << 3;
    lk_walk_valid  = 1'b1;
    lk_walk_way    = 4'd4;
    lk_walk_line   = LINE_W'(64'h0000_0042_1123);
    lk_walk_word   = '{evicting: 1'b0, fstate: FS_SHARED, owner: '0, presence: 32'h0000_0009};
    rsvd_avail     = 4'b1100;
    #1;
    if (!(res_found && res_alloc && act.binv_alloc && act.binv_idx >= 2 && act.wr_b_valid &&
          act.wr_b_way == 4'd4 && act.wr_b_word.evicting && act.wr_b_word.presence == 32'h9))
      fail("walk pass: way 4 not taken with a free reserved tracker");
    check_decision("walk pass");

    // every reserved tracker held
    rsvd_avail = '0;
    #1;
    if (!(res_found && !res_alloc && !act.binv_alloc && !act.wr_b_valid))
      fail("walk pass with every reserved tracker held");
    check_decision("walk pass, trackers held");

    // lost state word, tracker taken and word left alone
    rsvd_avail   = 4'b0001;
    lk_walk_lost = 1'b1;
    #1;
    if (!(act.binv_alloc && act.binv_idx == 0 && !act.wr_b_valid))
      fail("walk pass on a lost state word");
    check_decision("walk pass, lost word");

    // window pass never starts a back-invalidation
    pass.walk_window = 1'b1;
    #1;
    if (res_found || act.binv_alloc) fail("window pass started a back-invalidation");
    check_decision("window pass");

    // Owned by removed agent 3 with sharers 1 and 6
    clear_decision_inputs();
    pass.kind   = PASS_BINV;
    lk_hit_word = '{evicting: 1'b1, fstate: FS_OWNED, owner: 5'd3, presence: 32'h0000_004A};
    #1;
    if (!(act.snp_valid && act.snp_targets == 32'h8 && act.wr_b_valid && act.wr_b_way == 4'd9 &&
          act.wr_b_word.fstate == FS_SHARED && act.wr_b_word.presence == 32'h42 &&
          !act.wr_b_word.evicting && act.binv_install))
      fail("Owned by a removed agent does not become Shared");
    check_decision("owner removed");

    // Unique of the removed agent becomes Invalid
    lk_hit_word = '{evicting: 1'b1, fstate: FS_UNIQUE, owner: 5'd3, presence: 32'h0000_0008};
    #1;
    if (!(act.snp_targets == 32'h8 && act.wr_b_valid && act.wr_b_word == '0))
      fail("Unique of a removed agent is not written Invalid");
    check_decision("unique removed");

    // a waiting pass does nothing
    pass.active = 1'b0;
    #1;
    if (act.snp_valid || act.wr_b_valid || act.binv_install) fail("a waiting pass acted");
    check_decision("waiting");

    // line gone, tombstone in the way
    pass.active = 1'b1;
    lk_hit_word = '{evicting: 1'b1, fstate: FS_INVALID, owner: '0, presence: '0};
    #1;
    if (!(act.binv_install && act.wr_b_valid && act.wr_b_word == '0 && !act.snp_valid))
      fail("tombstone not cleared");
    check_decision("tombstone");

    // line moved to another way
    lk_hit_way  = 4'd2;
    lk_hit_word = '{evicting: 1'b0, fstate: FS_SHARED, owner: '0, presence: 32'h8};
    #1;
    if (!(act.binv_install && !act.wr_b_valid && !act.snp_valid))
      fail("line in another way was touched");
    check_decision("line gone");

    // unknown presence snoops U and empties the entry
    lk_hit_way     = 4'd9;
    lk_unknown     = 1'b1;
    unknown_agents = 32'hF000_00F1;
    #1;
    if (!(act.snp_valid && act.snp_targets == (32'hF000_00F1 & AGENT_MASK) && act.wr_b_valid &&
          act.wr_b_word == '0))
      fail("unknown presence not snooped to U");
    check_decision("unknown");

    // a read's back-invalidation is not the walker's
    binv.walk = 1'b0;
    #1;
    if (take) fail("a read's back-invalidation was taken");
    check_decision("read back-invalidation");

    // correction alone writes the row
    clear_decision_inputs();
    pass.kind    = PASS_WALK;
    lk_corrected = 1'b1;
    #1;
    if (!(act.wr_valid && !act.wr_b_valid)) fail("corrected row not written back");
    check_decision("corrected");
  endtask

  //////////////////////////////////////////////////////////////////////////////
  // MAIN
  //////////////////////////////////////////////////////////////////////////////

  localparam string SELECT_CASES[8] = '{
      "empty mask",
      "no way walked",
      "lost state word walked",
      "start above way 0",
      "quarantined holder skipped",
      "evicting holder skipped",
      "invalid way with presence skipped",
      "way below the start skipped"
  };

  localparam string DECISION_PATHS[16] = '{
      "not a walker pass",
      "window pass",
      "walk pass, nothing found",
      "walk pass, no reserved tracker",
      "walk pass, lost word",
      "walk pass, way taken",
      "walker back-invalidation, installed",
      "walker back-invalidation, unknown",
      "walker back-invalidation, unknown and waiting",
      "walker back-invalidation, tombstone",
      "walker back-invalidation, line gone",
      "walker back-invalidation, entry emptied",
      "walker back-invalidation, owner removed",
      "walker back-invalidation, no holder removed",
      "walker back-invalidation, sharers removed",
      "walker back-invalidation, waiting"
  };

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors              = 0;
    cycle               = 0;
    expected_select_due = 1'b0;
    expected_window_due = 1'b0;
    last_row_due        = 1'b0;
    clear_select_inputs();
    clear_decision_inputs();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (walk_valid !== 1'b0) fail("walk_valid set in reset");
    rst_n = 1'b1;

    directed_selects();
    for (int i = 0; i < int'(RANDOM_ROWS); i++) begin
      random_select_inputs();
      select_cycle();
    end
    directed_decisions();
    for (int i = 0; i < int'(RANDOM_PASSES); i++) begin
      random_decision_inputs();
      check_decision("random");
    end

    // COVERAGE
    foreach (cover_select[name]) $display("select %-40s %0d", name, cover_select[name]);
    foreach (cover_decide[name]) $display("decision %-50s %0d", name, cover_decide[name]);
    foreach (SELECT_CASES[i])
    if (!cover_select.exists(SELECT_CASES[i]))
      fail($sformatf("selection case never reached: %s", SELECT_CASES[i]));
    foreach (DECISION_PATHS[i])
    if (!cover_decide.exists(DECISION_PATHS[i]))
      fail($sformatf("decision path never reached: %s", DECISION_PATHS[i]));

    if (errors == 0) begin
      $display("PASS tb_walkpath");
      $finish;
    end else begin
      $display("FAIL tb_walkpath: %0d errors", errors);
      $fatal(1, "tb_walkpath failed");
    end
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_walkpath: watchdog");
    $fatal(1);
  end

endmodule
