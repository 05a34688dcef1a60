module lhn_inclusion_chk
  import lhn_pkg::*;
  import lhn_ref_pkg::*;
#(
    parameter int unsigned FILTER_SETS = 4096,
    parameter int unsigned NUM_AGENTS  = 32
) (
    input logic clk,
    input logic rst_n
);

  // ROW LAYOUT
  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned ROWS = FILTER_SETS / BANKS;
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned TAG_CW = TAG_W + secded_chk_w(TAG_W);
  localparam int unsigned STATE_CW = FWORD_W + secded_chk_w(FWORD_W);
  localparam int unsigned ENTRY_W = TAG_CW + STATE_CW;
  localparam int unsigned ROW_W = WAYS * ENTRY_W;

  int miss_count;
  int entry_count;
  bit [WAYS-1:0] quarantined_ways[int];  // by set, until reset
  lhn_fword_t bad_state_words[int];  // by set * WAYS + way, as injected

  // INJECTED ERRORS
  function automatic bit tag_broken(int set, int way);
    return quarantined_ways.exists(set) && quarantined_ways[set][way];
  endfunction

  // The stored state word still holds the injected bits
  function automatic bit state_broken(int set, int way, lhn_fword_t word);
    return bad_state_words.exists(set * WAYS + way) && bad_state_words[set*WAYS+way] == word;
  endfunction

  // A way is left out while its tag is quarantined or its state word still holds the injected bits
  function automatic bit bad_way(int set, int way, lhn_fword_t word);
    return tag_broken(set, way) || state_broken(set, way, word);
  endfunction

  function automatic void miss(string text);
    miss_count++;
    lhn_ref::error($sformatf("filter: %s", text));
  endfunction

  // VERIFICATION VIEW
  function automatic logic [ROW_W-1:0] peek(int bank, int row);
    case (bank)
      0: return lhn_tb.u_dut.u_filter.g_bank[0].u_ram.peek(row);
      1: return lhn_tb.u_dut.u_filter.g_bank[1].u_ram.peek(row);
      2: return lhn_tb.u_dut.u_filter.g_bank[2].u_ram.peek(row);
      default: return lhn_tb.u_dut.u_filter.g_bank[3].u_ram.peek(row);
    endcase
  endfunction

  // ONE ENTRY
  // Every presence bit must name a holder, every holder must have its bit, and the
  // entry state must match the holders' states.
  function automatic void check_entry(logic [LINE_W-1:0] line, lhn_fword_t word);
    logic [MAX_AGENTS-1:0] holders;
    lhn_state_e states[MAX_AGENTS];
    int count;
    holders = '0;
    count   = 0;
    for (int a = 0; a < MAX_AGENTS; a++) begin
      states[a]  = (a < NUM_AGENTS) ? lhn_ref::state_of(a, line) : ST_I;
      holders[a] = states[a] != ST_I;
      if (holders[a]) count++;
    end

    if (word.evicting)
      miss($sformatf(
           "line 0x%011h still marked evicting at quiescence (%s, presence 0x%08h)",
           line,
           word.fstate.name(),
           word.presence
           ));
    if (word.fstate == FS_INVALID) return;

    for (int a = 0; a < MAX_AGENTS; a++) begin
      if (holders[a] && !word.presence[a])
        miss($sformatf(
             "agent %0d holds line 0x%011h in %s, but its presence bit is clear",
             a,
             line,
             states[a].name()
             ));
      if (!holders[a] && word.presence[a])
        miss($sformatf(
             "presence bit of agent %0d set for line 0x%011h, which it does not hold", a, line));
    end
    if (word.presence == '0)
      miss($sformatf("line 0x%011h is %s with no presence bit", line, word.fstate.name()));

    case (word.fstate)
      FS_SHARED: begin
        for (int a = 0; a < MAX_AGENTS; a++)
        if (holders[a] && states[a] != ST_S)
          miss($sformatf("line 0x%011h is Shared but agent %0d holds %s", line, a, states[a].name()
               ));
      end
      FS_UNIQUE: begin
        if (word.presence != (MAX_AGENTS'(1) << word.owner))
          miss($sformatf(
               "line 0x%011h is Unique(%0d) with presence 0x%08h", line, word.owner, word.presence
               ));
        if (holders[word.owner] && !(states[word.owner] inside {ST_E, ST_M}))
          miss($sformatf(
               "line 0x%011h is Unique(%0d) but the owner holds %s",
               line,
               word.owner,
               states[word.owner].name()
               ));
      end
      default: begin
        if (!word.presence[word.owner])
          miss($sformatf(
               "line 0x%011h is Owned(%0d) without the owner's presence bit", line, word.owner));
        for (int a = 0; a < MAX_AGENTS; a++)
        if (holders[a] && states[a] != ((a == int'(word.owner)) ? ST_O : ST_S))
          miss($sformatf(
               "line 0x%011h is Owned(%0d) but agent %0d holds %s",
               line,
               word.owner,
               a,
               states[a].name()
               ));
      end
    endcase
  endfunction

  // ONE LINE
  function automatic void lookup(logic [LINE_W-1:0] line, output bit found,
                                 output lhn_fword_t word);
    logic [SET_W_MAX-1:0] set;
    logic [ROW_W-1:0] row_word;
    set = set_index(line, SET_W);
    row_word = peek(int'(set_bank(set)), int'(set >> BANK_W));
    found = 1'b0;
    word = '0;
    for (int way = 0; way < WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      lhn_fword_t way_word;
      entry = row_word[way*ENTRY_W+:ENTRY_W];
      way_word = entry[TAG_CW+:FWORD_W];
      if (bad_way(int'(set), way, way_word)) continue;
      if (way_word.fstate == FS_INVALID && !way_word.evicting) continue;
      if (LINE_W'(entry[TAG_W-1:0]) != (line >> SET_W)) continue;
      found = 1'b1;
      word  = way_word;
    end
  endfunction

  // Whether the line's entry holds the agent, at a read's CompData: 1 or 0, and -1 where a
  // broken or quarantined way of the set leaves it open.
  function automatic int holds(logic [LINE_W-1:0] line, int agent);
    int set;
    bit found;
    lhn_fword_t word;
    set = int'(set_index(line, SET_W));
    if (quarantined_ways.exists(set)) return -1;
    for (int way = 0; way < WAYS; way++) if (bad_state_words.exists(set * WAYS + way)) return -1;
    lookup(line, found, word);
    return int'(found && word.presence[agent]);
  endfunction

  // HOME MODEL ENTRIES
  // Lines the home model has seen released are compared with their entry once idle.
  function automatic void compare_due(bit all);
    longint line;
    while (lhn_home_check_due(
        line, int'(all)
    ) != 0) begin
      bit found;
      lhn_fword_t word;
      lookup(LINE_W'(line), found, word);
      lhn_home_filter(line, int'(found), int'(word.evicting), int'(word.fstate), int'(word.owner),
                      longint'(word.presence));
    end
  endfunction

  // A way of the set is evicting or holds the line
  function automatic bit set_marked(logic [LINE_W-1:0] line);
    logic [SET_W_MAX-1:0] set;
    logic [ROW_W-1:0] row_word;
    set = set_index(line, SET_W);
    row_word = peek(int'(set_bank(set)), int'(set >> BANK_W));
    for (int way = 0; way < WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      lhn_fword_t way_word;
      entry = row_word[way*ENTRY_W+:ENTRY_W];
      way_word = entry[TAG_CW+:FWORD_W];
      if (bad_way(int'(set), way, way_word)) continue;
      if (way_word.evicting) return 1'b1;
      if (way_word.fstate != FS_INVALID && LINE_W'(entry[TAG_W-1:0]) == (line >> SET_W))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sets of the reads that took a victim, at their memory read
  function automatic void view_sets();
    longint line;
    int due;
    due = lhn_home_set_view_due(line);
    while (due != 0) begin
      lhn_home_set_view(line, int'(set_marked(LINE_W'(line))));
      due = lhn_home_set_view_due(line);
    end
  endfunction

  // Quarantine marks last until reset
  always @(posedge clk) begin
    if (rst_n) begin
      view_sets();
      compare_due(1'b0);
    end else begin
      quarantined_ways.delete();
      bad_state_words.delete();
    end
  end

  function automatic void mark_quarantined_way(int set, int way);
    if (!quarantined_ways.exists(set)) quarantined_ways[set] = '0;
    quarantined_ways[set][way] = 1'b1;
  endfunction

  function automatic void mark_bad_state_word(int set, int way, lhn_fword_t word);
    bad_state_words[set*WAYS+way] = word;
  endfunction

  // A held line may go without an entry only under unknown presence, as the home model knows it
  function automatic bit exempt_line(logic [LINE_W-1:0] line);
    return lhn_home_presence_unknown(longint'(line)) != 0;
  endfunction

  // WHOLE FILTER
  // The caller passes the lines that its agents hold. They are counted apart from the
  // reference model, so a view that reads nothing cannot pass against a model that holds
  // nothing.
  task automatic check_inclusion(string stage, bit agent_lines[logic [LINE_W-1:0]]);
    bit found[logic [LINE_W-1:0]];
    int start_errors;
    int held_count;
    int expected_count;
    int entered_count;
    start_errors = miss_count;
    entry_count  = 0;
    compare_due(1'b1);

    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        logic [ROW_W-1:0] row_word;
        logic [SET_W_MAX-1:0] set;
        set = SET_W_MAX'(row * BANKS + bank);
        row_word = peek(bank, row);
        if ($isunknown(row_word)) begin
          miss($sformatf("X in bank %0d row %0d", bank, row));
          continue;
        end
        for (int way = 0; way < WAYS; way++) begin
          logic [ENTRY_W-1:0] entry;
          logic [TAG_W-1:0] tag;
          lhn_fword_t word;
          logic [LINE_W-1:0] line;
          entry = row_word[way*ENTRY_W+:ENTRY_W];
          tag   = entry[TAG_W-1:0];
          word  = entry[TAG_CW+:FWORD_W];
          if (bad_way(int'(set), way, word)) continue;
          if (word.fstate == FS_INVALID && !word.evicting) continue;
          line = tag_to_line(LINE_W'(tag), set, SET_W);
          entry_count++;
          if (found.exists(line)) begin
            miss($sformatf("line 0x%011h has two entries (set %0d way %0d)", line, set, way));
            continue;
          end
          found[line] = 1'b1;
          check_entry(line, word);
        end
      end
    end

    held_count = 0;
    for (int i = 0; i < lhn_ref::line_count(); i++) begin
      logic [LINE_W-1:0] line;
      logic [MAX_AGENTS-1:0] holders;
      lhn_ref::line_get(i, line, holders);
      if (holders != '0) held_count++;
      if (holders == '0 || found.exists(line) || exempt_line(line)) continue;
      for (int a = 0; a < NUM_AGENTS; a++)
      if (holders[a])
        miss($sformatf(
             "agent %0d holds line 0x%011h in %s, but the filter has no entry (set %0d)",
             a,
             line,
             lhn_ref::state_of(
                 a, line
             ).name(),
             set_index(
                 line, SET_W
             )
             ));
    end

    // AGENTS' OWN LINES
    expected_count = 0;
    entered_count  = 0;
    foreach (agent_lines[line]) begin
      if (exempt_line(line)) continue;
      expected_count++;
      if (found.exists(line)) entered_count++;
    end
    if (entered_count != expected_count)
      miss($sformatf(
           "%s: %0d of the %0d lines held by the agents with a known entry have one in the filter",
           stage,
           entered_count,
           expected_count
           ));
    if (held_count != agent_lines.num())
      miss($sformatf(
           "%s: the agents hold %0d lines, the reference model %0d",
           stage,
           agent_lines.num(),
           held_count
           ));

    $display(
        "LHN-INCL check %s: %0d filter entries, %0d model lines (%0d held), %0d agent lines (%0d expected in the filter), %0d misses",
        stage, entry_count, lhn_ref::line_count(), held_count, agent_lines.num(), expected_count,
        miss_count - start_errors);
  endtask

  function automatic int misses();
    return miss_count;
  endfunction

  initial miss_count = 0;

endmodule
