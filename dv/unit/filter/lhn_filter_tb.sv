// Unit testbench of the snoop filter, driven as the coherence pipeline drives it.
module lhn_filter_tb
  import lhn_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 16,
    parameter int unsigned CYCLES = 40000,
    parameter int unsigned SEED = 1
);

  // SIZES, FROM THE ENTRY FORMAT
  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned TAG_CW_W = TAG_W + secded_chk_w(TAG_W);
  localparam int unsigned STATE_CW_W = FWORD_W + secded_chk_w(FWORD_W);
  localparam int unsigned ENTRY_W = TAG_CW_W + STATE_CW_W;
  localparam int unsigned ROW_W = WAYS * ENTRY_W;
  localparam int unsigned ROWS = FILTER_SETS / BANKS;
  localparam int unsigned LATENCY = 4;  // read to lookup result
  localparam int unsigned WRITE_AT = 5;  // read to row write
  localparam int unsigned PHASE_CYCLES = CYCLES / 4;

  typedef logic [ROW_W-1:0] row_t;

  // Error state of a stored word: number of flipped bits.
  typedef enum int {
    CLEAN  = 0,
    SINGLE = 1,
    DOUBLE = 2
  } flips_e;

  typedef struct {
    logic [LINE_W-1:0] tag;
    lhn_fword_t        word;
    flips_e            tag_flips;
    flips_e            state_flips;
  } way_t;

  typedef struct {
    logic              hit;
    logic [WAY_W-1:0]  hit_way;
    logic              hit_known;
    lhn_fword_t        hit_word;
    logic              free_valid;
    logic [WAY_W-1:0]  free_way;
    logic              victim_valid;
    logic [WAY_W-1:0]  victim_way;
    logic              corrected;
    logic [WAYS-1:0]   ue_tag;
    logic [WAYS-1:0]   ue_state;
    logic              unknown;
    logic              err_valid;
    logic [3:0]        err_code;      // lhn_err_code_e
    logic [LINE_W-1:0] err_line;
  } expect_t;

  typedef struct {
    logic               valid;
    int                 set;
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] agent;
    logic [TRK_W-1:0]   trk;
    expect_t            result;
  } pass_t;

  // CLOCK, RESET, DUT
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lhn_filter_if flt ();
  lhn_csr_if csr ();

  lhn_filter #(
      .FILTER_SETS(FILTER_SETS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flt  (flt.filter),
      .csr  (csr.filter)
  );

  // Register-side signals this unit does not drive.
  assign csr.trk_busy         = '0;
  assign csr.err_ingress      = '0;
  assign csr.err_tracker_ack  = '0;
  assign csr.err_tracker_data = '0;
  assign csr.err_tracker_done = '0;
  assign csr.err_snoop_rsp    = '0;
  assign csr.err_snoop_dat    = '0;
  assign csr.err_databuf      = '0;
  assign csr.err_memport_rd   = '0;
  assign csr.err_memport_wr   = '0;

  logic unused_csr;
  assign unused_csr = ^{csr.trk_busy, csr.err_ingress, csr.err_tracker_ack, csr.err_tracker_data,
                        csr.err_tracker_done, csr.err_snoop_rsp, csr.err_snoop_dat, csr.err_databuf,
                        csr.err_memport_rd, csr.err_memport_wr, csr.err_filter};

  // MODEL STATE
  way_t model[FILTER_SETS][WAYS];
  pass_t passes[8];  // by issue cycle modulo 8
  int unsigned rotate;  // policy 0 tie-break pointer
  int hot_sets[16];  // most traffic goes here, so that large filters fill sets too
  int unsigned cycle;
  int unsigned errors;
  int checked_set;  // row written last cycle, checked through peek
  bit quarantined;  // some lookup since reset has seen a lost tag word
  lhn_victim_policy_e policy;

  // COVERAGE COUNTS
  int unsigned n_lookups;
  int unsigned n_hits;
  int unsigned n_tombstone_hits;
  int unsigned n_evicting_hits;
  int unsigned n_unknown_hits;
  int unsigned n_unknown_misses;
  int unsigned n_quarantine_writes;
  int unsigned n_free;
  int unsigned n_victim_single;
  int unsigned n_victim_multi;
  int unsigned n_random_victims;
  int unsigned n_random_over_single;
  int unsigned n_ce;
  int unsigned n_ue_tag;
  int unsigned n_ue_state;
  int unsigned n_writes;
  int unsigned n_corrected_writes;
  int unsigned n_rows_checked;
  int unsigned n_sweeps;
  bit random_ways_seen[WAYS];

  // Model helpers take whole ints and words and use part of them.
  /* verilator lint_off UNUSEDSIGNAL */

  // SECDED REFERENCE
  // Written the textbook way: each set data bit adds its Hamming position to the syndrome.
  function automatic int unsigned check_bits(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  int unsigned positions[64];  // Hamming position of each data bit

  function automatic void fill_positions();
    int unsigned position;
    position = 0;
    for (int j = 0; j < 64; j++) begin
      do position++; while (position < 3 || (position & (position - 1)) == 0);
      positions[j] = position;
    end
  endfunction

  function automatic int unsigned position_of(input int unsigned data_index);
    return positions[data_index];
  endfunction

  function automatic logic [127:0] encode(input logic [63:0] data, input int unsigned data_w);
    int unsigned ham_w;
    int unsigned syndrome;
    logic [127:0] code;
    logic overall;
    ham_w = check_bits(data_w) - 1;
    syndrome = 0;
    code = '0;
    for (int unsigned j = 0; j < data_w; j++) begin
      code[j] = data[j];
      if (data[j]) syndrome ^= position_of(j);
    end
    overall = 1'b0;
    for (int unsigned j = 0; j < data_w; j++) overall ^= data[j];
    for (int unsigned i = 0; i < ham_w; i++) begin
      code[data_w+i] = syndrome[i];
      overall ^= syndrome[i];
    end
    code[data_w+ham_w] = overall;
    return code;
  endfunction

  // Returns the flip class seen in a code word and the corrected data.
  function automatic flips_e decode(input logic [127:0] code, input int unsigned data_w,
                                    output logic [63:0] data);
    int unsigned ham_w;
    int unsigned syndrome;
    logic parity;
    ham_w = check_bits(data_w) - 1;
    syndrome = 0;
    parity = 1'b0;
    data = '0;
    for (int unsigned j = 0; j < data_w; j++) begin
      data[j] = code[j];
      parity ^= code[j];
      if (code[j]) syndrome ^= position_of(j);
    end
    for (int unsigned i = 0; i <= ham_w; i++) parity ^= code[data_w+i];
    for (int unsigned i = 0; i < ham_w; i++) if (code[data_w+i]) syndrome ^= (1 << i);
    if (!parity && syndrome == 0) return CLEAN;
    if (!parity) return DOUBLE;
    if (syndrome > data_w + ham_w) return DOUBLE;
    for (int unsigned j = 0; j < data_w; j++) if (syndrome == position_of(j)) data[j] = ~data[j];
    return SINGLE;
  endfunction

  // LINES OF A SET
  // The tag folds into the low set bits through (1 + x), so the low line bits follow from tag and set.
  function automatic logic [LINE_W-1:0] line_of(input logic [LINE_W-1:0] tag, input int set);
    logic [SET_W-1:0] fold;
    logic [SET_W-1:0] low;
    fold = tag[SET_W-1:0];
    low  = SET_W'(set) ^ fold ^ SET_W'(fold << 1);
    return {tag[TAG_W-1:0], low};
  endfunction

  function automatic logic [LINE_W-1:0] tag_of(input logic [LINE_W-1:0] line);
    return line >> SET_W;
  endfunction

  function automatic logic [LINE_W-1:0] random_tag();
    logic [63:0] bits;
    bits = {$urandom, $urandom};
    return LINE_W'(bits) & ((LINE_W'(1) << TAG_W) - 1);
  endfunction

  // ROW ACCESS THROUGH THE RAM WRAPPERS
  function automatic row_t peek_row(input int set);
    case (set % BANKS)
      0: return u_dut.g_bank[0].u_ram.peek(set / BANKS);
      1: return u_dut.g_bank[1].u_ram.peek(set / BANKS);
      2: return u_dut.g_bank[2].u_ram.peek(set / BANKS);
      default: return u_dut.g_bank[3].u_ram.peek(set / BANKS);
    endcase
  endfunction

  task automatic poke_row(input int set, input row_t value);
    case (set % BANKS)
      0: u_dut.g_bank[0].u_ram.poke(set / BANKS, value);
      1: u_dut.g_bank[1].u_ram.poke(set / BANKS, value);
      2: u_dut.g_bank[2].u_ram.poke(set / BANKS, value);
      default: u_dut.g_bank[3].u_ram.poke(set / BANKS, value);
    endcase
  endtask

  // EXPECTED LOOKUP
  function automatic logic holds(input lhn_fword_t word);
    return word.fstate != FS_INVALID || word.evicting;
  endfunction

  function automatic logic is_candidate(input way_t way);
    return way.tag_flips != DOUBLE && way.state_flips != DOUBLE &&
        way.word.fstate != FS_INVALID && !way.word.evicting;
  endfunction

  function automatic logic is_single(input way_t way);
    return is_candidate(way) && $countones(way.word.presence) == 1;
  endfunction

  function automatic expect_t expected(input int set, input logic [LINE_W-1:0] line);
    expect_t result;
    logic [WAYS-1:0] known;
    logic [WAYS-1:0] unknown;
    logic [WAYS-1:0] singles;
    logic [WAYS-1:0] candidates;
    logic [WAYS-1:0] preferred;
    int error_way;
    result = '{default: '0};
    known = '0;
    unknown = '0;
    singles = '0;
    candidates = '0;
    for (int w = 0; w < WAYS; w++) begin
      way_t way;
      logic tag_good;
      logic state_good;
      way = model[set][w];
      tag_good = way.tag_flips != DOUBLE;
      state_good = way.state_flips != DOUBLE;
      known[w] = tag_good && state_good && holds(way.word) && way.tag == tag_of(line);
      unknown[w] = tag_good && !state_good && way.tag == tag_of(line);
      candidates[w] = is_candidate(way);
      singles[w] = is_single(way);
      result.ue_tag[w] = !tag_good;
      result.ue_state[w] = !state_good;
      if (way.tag_flips == SINGLE || way.state_flips == SINGLE) result.corrected = 1'b1;
      if (!result.free_valid && tag_good && state_good && !holds(way.word)) begin
        result.free_valid = 1'b1;
        result.free_way   = WAY_W'(w);
      end
    end

    // hit, good entries first
    for (int w = WAYS - 1; w >= 0; w--) if (unknown[w]) result.hit_way = WAY_W'(w);
    for (int w = WAYS - 1; w >= 0; w--) if (known[w]) result.hit_way = WAY_W'(w);
    result.hit = (known | unknown) != '0;
    result.hit_known = known != '0;

    // unknown presence: the line's way lost its state word, or a quarantined way may hold it
    result.unknown = !result.hit_known && (unknown != '0 || result.ue_tag != '0);
    if (result.hit_known) result.hit_word = model[set][result.hit_way].word;

    // victim under policy 0
    result.victim_valid = candidates != '0;
    preferred = (singles != '0) ? singles : candidates;
    for (int k = 0; k < WAYS; k++) begin
      int w;
      w = (rotate + k) % WAYS;
      if (preferred[w]) begin
        result.victim_way = WAY_W'(w);
        break;
      end
    end

    // error event
    error_way = -1;
    if (result.ue_tag != '0) begin
      result.err_code = ERR_FLT_UE_TAG;
      result.err_line = line;
    end else if (result.ue_state != '0) begin
      result.err_code = ERR_FLT_UE_STATE;
      for (int w = WAYS - 1; w >= 0; w--) if (result.ue_state[w]) error_way = w;
    end else begin
      result.err_code = ERR_FLT_CE;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (model[set][w].tag_flips == SINGLE || model[set][w].state_flips == SINGLE) error_way = w;
      end
    end
    result.err_valid = (result.ue_tag | result.ue_state) != '0 || result.corrected;
    if (error_way >= 0) result.err_line = line_of(model[set][error_way].tag, set);
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endtask

  // CHECK ONE LOOKUP AT P5
  task automatic check_lookup(inout pass_t pass);
    expect_t want;
    logic [WAY_W-1:0] victim_way;
    want = expected(pass.set, pass.line);
    n_lookups++;

    if (!flt.lk_valid) fail("lk_valid missing four cycles after the read");
    if (flt.lk_hit !== want.hit)
      fail($sformatf(
           "set %0d line %h: hit %0b, expected %0b", pass.set, pass.line, flt.lk_hit, want.hit));
    if (want.hit && flt.lk_hit_way !== want.hit_way)
      fail($sformatf("set %0d: hit way %0d, expected %0d", pass.set, flt.lk_hit_way, want.hit_way));
    if (want.hit_known && flt.lk_hit_word !== want.hit_word)
      fail($sformatf("set %0d: hit word %h, expected %h", pass.set, flt.lk_hit_word, want.hit_word
           ));
    if (flt.lk_free_valid !== want.free_valid)
      fail($sformatf(
           "set %0d: free valid %0b, expected %0b", pass.set, flt.lk_free_valid, want.free_valid));
    if (want.free_valid && flt.lk_free_way !== want.free_way)
      fail($sformatf("set %0d: free way %0d, expected %0d", pass.set, flt.lk_free_way, want.free_way
           ));
    if (flt.lk_corrected !== want.corrected) fail("lk_corrected differs");
    if (flt.lk_ue_tag !== want.ue_tag) fail("lk_ue_tag differs");
    if (flt.lk_ue_state !== want.ue_state) fail("lk_ue_state differs");
    if (flt.lk_unknown !== want.unknown)
      fail($sformatf(
           "set %0d line %h: unknown %0b, expected %0b",
           pass.set,
           pass.line,
           flt.lk_unknown,
           want.unknown
           ));
    if (want.ue_tag != '0) quarantined = 1'b1;
    if (csr.flt_quarantined !== quarantined)
      fail($sformatf("quarantine flag %0b, expected %0b", csr.flt_quarantined, quarantined));

    // victim
    if (flt.lk_victim_valid !== want.victim_valid) fail("lk_victim_valid differs");
    victim_way = flt.lk_victim_way;
    if (want.victim_valid) begin
      way_t chosen;
      logic single_exists;
      chosen = model[pass.set][victim_way];
      single_exists = 1'b0;
      for (int w = 0; w < WAYS; w++) if (is_single(model[pass.set][w])) single_exists = 1'b1;
      if (!is_candidate(chosen)) fail($sformatf("victim way %0d is not a candidate", victim_way));
      if (chosen.word.evicting) fail("victim is evicting");
      if (policy == VICTIM_SINGLE_SHARER) begin
        if (single_exists && !is_single(chosen)) fail("policy 0 chose a multi-sharer way");
        if (victim_way !== want.victim_way)
          fail($sformatf("policy 0 victim way %0d, expected %0d", victim_way, want.victim_way));
        if (is_single(chosen)) n_victim_single++;
        else n_victim_multi++;
      end else begin
        n_random_victims++;
        random_ways_seen[victim_way] = 1'b1;
        if (single_exists && !is_single(chosen)) n_random_over_single++;
      end
      if (flt.lk_victim_word !== chosen.word) fail("victim word differs");
      if (flt.lk_victim_line !== line_of(chosen.tag, pass.set))
        fail($sformatf(
             "victim line %h, expected %h", flt.lk_victim_line, line_of(chosen.tag, pass.set)));
      if (!want.hit && !want.free_valid) rotate = (int'(victim_way) + 1) % WAYS;
    end

    // error event
    if (csr.err_filter.valid !== want.err_valid) fail("err_filter.valid differs");
    if (want.err_valid && csr.err_filter.code !== want.err_code)
      fail($sformatf("error code %0d, expected %0d", csr.err_filter.code, want.err_code));
    if (want.err_valid && csr.err_filter.line !== want.err_line)
      fail($sformatf("error line %h, expected %h", csr.err_filter.line, want.err_line));
    if (want.err_valid && (csr.err_filter.agent !== pass.agent || csr.err_filter.trk !== pass.trk))
      fail($sformatf(
           "error agent %0d tracker %0d, expected %0d and %0d",
           csr.err_filter.agent,
           csr.err_filter.trk,
           pass.agent,
           pass.trk
           ));

    // coverage
    if (want.hit) n_hits++;
    if (want.hit_known && want.hit_word.evicting) begin
      n_evicting_hits++;
      if (want.hit_word.fstate == FS_INVALID) n_tombstone_hits++;
    end
    if (want.hit && !want.hit_known) n_unknown_hits++;
    if (!want.hit && want.unknown) n_unknown_misses++;
    if (want.free_valid) n_free++;
    if (want.corrected) n_ce++;
    if (want.ue_tag != '0) n_ue_tag++;
    if (want.ue_state != '0) n_ue_state++;
    pass.result = want;
  endtask

  // RANDOM STATE WORDS
  function automatic lhn_fword_t random_word();
    lhn_fword_t  word;
    int unsigned kind;
    int unsigned sharers;
    word = '0;
    kind = $urandom_range(0, 99);
    if (kind < 20) return word;
    if (kind < 28) begin
      word.evicting = 1'b1;
      return word;
    end
    word.owner = AGENT_W'($urandom_range(0, MAX_AGENTS - 1));
    word.presence[word.owner] = 1'b1;
    case ($urandom_range(
        0, 2
    ))
      0: word.fstate = FS_UNIQUE;
      1: word.fstate = FS_OWNED;
      default: begin
        word.fstate = FS_SHARED;
        word.owner  = '0;
      end
    endcase
    if (word.fstate != FS_UNIQUE) begin
      sharers = $urandom_range(0, 3);
      for (int i = 0; i < sharers; i++) word.presence[$urandom_range(0, MAX_AGENTS-1)] = 1'b1;
    end
    if (kind < 38) word.evicting = 1'b1;
    return word;
  endfunction

  // A new line for a set that no holding way already has.
  function automatic logic [LINE_W-1:0] fresh_line(input int set);
    logic [LINE_W-1:0] tag;
    logic taken;
    do begin
      tag   = random_tag();
      taken = 1'b0;
      for (int w = 0; w < WAYS; w++) if (model[set][w].tag == tag) taken = 1'b1;
    end while (taken);
    return line_of(tag, set);
  endfunction

  // P6 WRITE DECISION
  task automatic drive_write(input pass_t pass);
    expect_t r;
    int way_a;
    int way_b;
    lhn_fword_t word_a;
    lhn_fword_t word_b;
    logic [LINE_W-1:0] line_a;
    int roll;
    r = pass.result;
    way_a = -1;
    way_b = -1;
    line_a = pass.line;
    word_a = random_word();
    word_b = random_word();
    roll = $urandom_range(0, 99);

    if (r.hit && r.hit_known) begin
      if (roll < 40) way_b = int'(r.hit_way);
      else if (roll < 60) way_a = int'(r.hit_way);
    end else if (r.hit) begin
      if (roll < 50) way_b = int'(r.hit_way);
      else way_a = int'(r.hit_way);
    end else if (r.free_valid) begin
      if (roll < 70) way_a = int'(r.free_way);
      if (roll < 20) begin
        way_b = $urandom_range(0, WAYS - 1);
        if (way_b == way_a) way_b = -1;
      end
    end else if (r.victim_valid) begin
      if (roll < 60) begin
        way_b = (policy == VICTIM_SINGLE_SHARER) ? int'(r.victim_way) : int'(flt.lk_victim_way);
        word_b = model[pass.set][way_b].word;
        word_b.evicting = 1'b1;
      end
      // take over a tombstone for the missing line
      for (int w = 0; w < WAYS; w++) begin
        way_t way;
        way = model[pass.set][w];
        if (roll < 40 && way_a < 0 && w != way_b && way.tag_flips != DOUBLE &&
            way.state_flips != DOUBLE && way.word.evicting && way.word.fstate == FS_INVALID)
          way_a = w;
      end
    end else if (roll < 30) begin
      way_b  = $urandom_range(0, WAYS - 1);
      word_b = '0;
    end

    // skip some writes, including some that would write a corrected row back
    if (way_a < 0 && way_b < 0 && (!r.corrected || roll >= 80)) return;
    if ($urandom_range(0, 99) < 5 && way_a < 0 && way_b < 0) return;

    flt.wr_valid   = 1'b1;
    flt.wr_set     = SET_W_MAX'(pass.set);
    flt.wr_a_valid = way_a >= 0;
    flt.wr_a_way   = WAY_W'(way_a);
    flt.wr_a_line  = line_a;
    flt.wr_a_word  = word_a;
    flt.wr_b_valid = way_b >= 0;
    flt.wr_b_way   = WAY_W'(way_b);
    flt.wr_b_word  = word_b;
    n_writes++;
    if (r.corrected) n_corrected_writes++;
    for (int w = 0; w < WAYS; w++) begin
      if (model[pass.set][w].tag_flips == DOUBLE && w != way_a) begin
        n_quarantine_writes++;
        break;
      end
    end

    // model update: the whole row goes back corrected, lost words stay lost
    for (int w = 0; w < WAYS; w++) begin
      if (model[pass.set][w].tag_flips == SINGLE) model[pass.set][w].tag_flips = CLEAN;
      if (model[pass.set][w].state_flips == SINGLE) model[pass.set][w].state_flips = CLEAN;
    end
    if (way_a >= 0) begin
      model[pass.set][way_a].tag = tag_of(line_a);
      model[pass.set][way_a].word = word_a;
      model[pass.set][way_a].tag_flips = CLEAN;
      model[pass.set][way_a].state_flips = CLEAN;
    end
    if (way_b >= 0) begin
      model[pass.set][way_b].word = word_b;
      model[pass.set][way_b].state_flips = CLEAN;
    end
    checked_set = pass.set;
  endtask

  // ROW CHECK THROUGH PEEK
  task automatic check_row(input int set);
    row_t row;
    row = peek_row(set);
    n_rows_checked++;
    for (int w = 0; w < WAYS; w++) begin
      logic [ENTRY_W-1:0] entry;
      logic [63:0] tag_data;
      logic [63:0] word_data;
      flips_e tag_seen;
      flips_e state_seen;
      entry = row[w*ENTRY_W+:ENTRY_W];
      tag_seen = decode(128'(entry[TAG_CW_W-1:0]), TAG_W, tag_data);
      state_seen = decode(128'(entry[ENTRY_W-1:TAG_CW_W]), FWORD_W, word_data);
      if (tag_seen !== model[set][w].tag_flips)
        fail($sformatf(
             "set %0d way %0d: stored tag word has %s, expected %s",
             set,
             w,
             tag_seen.name(),
             model[set][w].tag_flips.name()
             ));
      if (state_seen !== model[set][w].state_flips)
        fail($sformatf(
             "set %0d way %0d: stored state word has %s, expected %s",
             set,
             w,
             state_seen.name(),
             model[set][w].state_flips.name()
             ));
      if (tag_seen != DOUBLE && tag_data !== 64'(model[set][w].tag))
        fail($sformatf("set %0d way %0d: stored tag differs", set, w));
      if (state_seen != DOUBLE && word_data !== 64'(model[set][w].word))
        fail($sformatf("set %0d way %0d: stored state word differs", set, w));
    end
  endtask

  // ERROR INJECTION THROUGH POKE
  task automatic inject(input int set);
    row_t row;
    int   w;
    int   base;
    int   width;
    int   first;
    int   second;
    bit   state_word;
    bit   two;
    row = peek_row(set);
    w = $urandom_range(0, WAYS - 1);
    state_word = $urandom_range(0, 1) == 1;
    two = $urandom_range(0, 2) == 0;
    if (state_word && model[set][w].state_flips != CLEAN) return;
    if (!state_word && model[set][w].tag_flips != CLEAN) return;
    base  = w * ENTRY_W + (state_word ? TAG_CW_W : 0);
    width = state_word ? STATE_CW_W : TAG_CW_W;
    first = $urandom_range(0, width - 1);
    do second = $urandom_range(0, width - 1); while (second == first);
    row[base+first] = ~row[base+first];
    if (two) row[base+second] = ~row[base+second];
    poke_row(set, row);
    if (state_word) model[set][w].state_flips = two ? DOUBLE : SINGLE;
    else model[set][w].tag_flips = two ? DOUBLE : SINGLE;
  endtask

  // IDLE INPUTS
  task automatic idle_inputs();
    flt.rd_valid   = 1'b0;
    flt.rd_set     = '0;
    flt.rd_line    = '0;
    flt.rd_agent   = '0;
    flt.rd_trk     = '0;
    flt.wk_mask    = '0;
    flt.wk_from    = '0;
    flt.wk_row_way = '0;
    flt.wr_valid   = 1'b0;
    flt.wr_set     = '0;
    flt.wr_a_valid = 1'b0;
    flt.wr_a_way   = '0;
    flt.wr_a_line  = '0;
    flt.wr_a_word  = '0;
    flt.wr_b_valid = 1'b0;
    flt.wr_b_way   = '0;
    flt.wr_b_word  = '0;
  endtask

  // RESET AND SWEEP
  // Every row is filled with noise first, so the sweep has to clear it.
  task automatic reset_and_sweep(input int unsigned hold);
    int unsigned waited;
    rst_n = 1'b0;
    idle_inputs();
    for (int s = 0; s < FILTER_SETS; s++) begin
      row_t noise;
      for (int i = 0; i < ROW_W; i += 32) noise[i+:32] = $urandom;
      poke_row(s, noise);
    end
    repeat (hold) @(negedge clk);
    if (csr.init_done) fail("init_done set in reset");
    rst_n  = 1'b1;
    waited = 0;
    while (1) begin
      @(negedge clk);
      cycle++;
      waited++;
      if (flt.lk_valid || csr.err_filter.valid) fail("lookup output during the sweep");
      if (csr.flt_quarantined) fail("quarantine flag set after reset");
      if (csr.init_done || waited > ROWS + 8) break;
    end
    if (waited != ROWS) fail($sformatf("sweep took %0d cycles, expected %0d", waited, ROWS));
    if (!csr.init_done) fail("init_done never set");

    for (int s = 0; s < FILTER_SETS; s++) begin
      for (int w = 0; w < WAYS; w++)
      model[s][w] = '{tag: '0, word: '0, tag_flips: CLEAN, state_flips: CLEAN};
      check_row(s);
    end
    for (int i = 0; i < 8; i++) passes[i].valid = 1'b0;
    rotate = 0;
    checked_set = -1;
    quarantined = 1'b0;
    n_sweeps++;
  endtask

  // ONE PIPELINE CYCLE
  task automatic step(input bit issue, input int inject_percent);
    pass_t p5;
    pass_t p6;
    int write_bank;
    int set;
    bit busy;

    @(negedge clk);
    cycle++;

    // row written at the last edge
    if (checked_set >= 0) check_row(checked_set);
    checked_set = -1;
    idle_inputs();

    // P5 result
    p5 = passes[(cycle-LATENCY)%8];
    if (p5.valid) begin
      check_lookup(p5);
      passes[(cycle-LATENCY)%8] = p5;
    end else if (flt.lk_valid || csr.err_filter.valid) begin
      fail("lookup output without a read four cycles earlier");
    end
    if (csr.flt_quarantined !== quarantined) fail("quarantine flag changed without a lookup");

    // P6 write
    p6 = passes[(cycle-WRITE_AT)%8];
    passes[(cycle-WRITE_AT)%8].valid = 1'b0;
    if (p6.valid) drive_write(p6);
    write_bank = flt.wr_valid ? int'(flt.wr_set) % BANKS : -1;

    // error injection into a set that no pass holds
    if ($urandom_range(0, 99) < inject_percent) begin
      set  = hot_sets[$urandom_range(0, 15)];
      busy = 1'b0;
      for (int k = 1; k <= WRITE_AT; k++) begin
        if (passes[(cycle-k)%8].valid && passes[(cycle-k)%8].set == set) busy = 1'b1;
      end
      if (p6.valid && p6.set == set) busy = 1'b1;
      if (!busy) inject(set);
    end

    // P1 read, respecting the bank and set interlocks
    if (issue && $urandom_range(0, 99) < 85) begin
      if ($urandom_range(0, 99) < 80) set = hot_sets[$urandom_range(0, 15)];
      else set = $urandom_range(0, FILTER_SETS - 1);
      busy = (set % BANKS) == write_bank;
      for (int k = 1; k < WRITE_AT; k++) begin
        if (passes[(cycle-k)%8].valid && passes[(cycle-k)%8].set == set) busy = 1'b1;
      end
      if (p6.valid && p6.set == set) busy = 1'b1;
      if (!busy) begin
        pass_t p1;
        logic [WAY_W-1:0] w;
        p1.valid = 1'b1;
        p1.set = set;
        p1.result = '{default: '0};
        p1.agent = AGENT_W'($urandom_range(0, MAX_AGENTS - 1));
        p1.trk = TRK_W'($urandom_range(0, 127));
        w = WAY_W'($urandom_range(0, WAYS - 1));
        if ($urandom_range(0, 99) < 55) p1.line = line_of(model[set][w].tag, set);
        else p1.line = fresh_line(set);
        passes[cycle%8] = p1;
        flt.rd_valid = 1'b1;
        flt.rd_set = SET_W_MAX'(set);
        flt.rd_line = p1.line;
        flt.rd_agent = p1.agent;
        flt.rd_trk = p1.trk;
      end else begin
        passes[cycle%8].valid = 1'b0;
      end
    end else begin
      passes[cycle%8].valid = 1'b0;
    end
  endtask

  // STEP DRIVER
  // A module task is inlined at every call, so step and the checks under it
  // are called from this process alone. It runs the number of cycles that the
  // sequence hands it, and the sequence waits until they are done.
  int steps_left = 0;
  bit step_issue;
  int step_inject;

  initial
    forever begin
      wait (steps_left > 0);
      step(step_issue, step_inject);
      steps_left--;
    end

  task automatic run_steps(input int count, input bit issue, input int inject_percent);
    step_issue  = issue;
    step_inject = inject_percent;
    steps_left  = count;
    wait (steps_left == 0);
  endtask

  task automatic drain();
    run_steps(WRITE_AT + 2, 1'b0, 0);
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    int distinct;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fill_positions();
    for (int i = 0; i < 16; i++) hot_sets[i] = $urandom_range(0, FILTER_SETS - 1);
    errors = 0;
    cycle = 0;
    policy = VICTIM_SINGLE_SHARER;
    csr.mode = '0;
    rst_n = 1'b0;
    idle_inputs();

    reset_and_sweep(5);

    // policy 0, clean rows
    csr.mode.victim_policy = VICTIM_SINGLE_SHARER;
    run_steps(PHASE_CYCLES, 1'b1, 0);
    drain();

    // policy 1
    policy = VICTIM_RANDOM;
    csr.mode.victim_policy = VICTIM_RANDOM;
    run_steps(PHASE_CYCLES, 1'b1, 0);
    drain();

    // both policies with error injection, and a reset in mid-traffic
    policy = VICTIM_SINGLE_SHARER;
    csr.mode.victim_policy = VICTIM_SINGLE_SHARER;
    run_steps(PHASE_CYCLES, 1'b1, 3);
    reset_and_sweep(3);
    run_steps(PHASE_CYCLES / 2, 1'b1, 3);
    drain();
    policy = VICTIM_RANDOM;
    csr.mode.victim_policy = VICTIM_RANDOM;
    run_steps(PHASE_CYCLES / 2, 1'b1, 3);
    drain();

    // every row once more
    for (int s = 0; s < FILTER_SETS; s++) check_row(s);

    // scenario counts, so that a quiet run cannot pass
    distinct = 0;
    for (int w = 0; w < WAYS; w++) distinct += random_ways_seen[w];
    $display("lookups %0d hits %0d (evicting %0d, tombstone %0d, lost state %0d) free %0d",
             n_lookups, n_hits, n_evicting_hits, n_tombstone_hits, n_unknown_hits, n_free);
    $display("unknown presence: lost state word %0d, quarantined miss %0d; quarantine writes %0d",
             n_unknown_hits, n_unknown_misses, n_quarantine_writes);
    $display("victims: policy 0 single %0d multi %0d, policy 1 %0d (%0d ways, %0d over a single)",
             n_victim_single, n_victim_multi, n_random_victims, distinct, n_random_over_single);
    $display("errors seen: corrected %0d, tag lost %0d, state lost %0d; writes %0d (%0d corrected)",
             n_ce, n_ue_tag, n_ue_state, n_writes, n_corrected_writes);
    $display("rows checked %0d, sweeps %0d", n_rows_checked, n_sweeps);
    if (n_hits == 0 || n_evicting_hits == 0 || n_tombstone_hits == 0 || n_free == 0)
      fail("lookup scenarios not reached");
    if (n_victim_single == 0 || n_victim_multi == 0 || n_random_victims == 0)
      fail("victim scenarios not reached");
    if (distinct < WAYS / 2 || n_random_over_single == 0)
      fail("policy 1 choices do not spread over the candidates");
    if (n_ce == 0 || n_ue_tag == 0 || n_ue_state == 0 || n_corrected_writes == 0)
      fail("error scenarios not reached");
    if (n_unknown_hits == 0 || n_unknown_misses == 0 || n_quarantine_writes == 0)
      fail("unknown presence and quarantine scenarios not reached");

    if (errors == 0) begin
      $display("PASS lhn_filter_tb FILTER_SETS=%0d seed=%0d", FILTER_SETS, seed);
      $finish;
    end else begin
      $display("FAIL lhn_filter_tb FILTER_SETS=%0d seed=%0d: %0d errors", FILTER_SETS, seed,
               errors);
      $fatal(1);
    end
  end

  // CYCLE WATCHDOG
  initial begin
    repeat (2 * CYCLES + 8 * ROWS + 1000) @(posedge clk);
    $display("FAIL lhn_filter_tb: watchdog");
    $fatal(1);
  end

endmodule
