// Random unit test of lhn_hazard against a per-line arrival-order model.
module tb_hazard
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 128,
    parameter int unsigned CYCLES       = 100000
);

  localparam int unsigned NUM_LINES = 16;
  localparam int unsigned HOT_LINES = 4;
  localparam int unsigned WATCHDOG = CYCLES + 20000;
  localparam int NONE = -1;

  // An insert is linked at its P3, two cycles after P1, and its result is
  // seen one cycle later. Offsets below count cycles from the insert's P1.
  localparam int LINK_OFFSET = 2;
  localparam int TRACK_OFFSETS = 4;  // P1 to the cycle after the link
  localparam int INTERLOCK_CYCLES = 6;  // P1 to the first cycle after P6
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  // CLOCK AND DUT
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lhn_hazard_if hzd ();

  lhn_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .hzd  (hzd.hazard)
  );

  // REFERENCE MODEL
  // One queue of trackers per line in arrival order. The first one owns the
  // line. A back-invalidation goes right behind the first one. In a cycle,
  // release and unlink apply before the link of the insert that reached P3.
  typedef struct {
    int unsigned trk;
    int          line;
    logic        behind;
    int unsigned start;   // cycle of its P1
    logic        linked;
    logic        active;
    int unsigned pred;
  } insert_t;

  logic [LINE_W-1:0] line_pool[NUM_LINES];
  int unsigned wait_list[NUM_LINES][$];
  insert_t in_flight[$];  // from P1 to one cycle after the link
  logic busy[NUM_TRACKERS];
  logic back_inv[NUM_TRACKERS];  // inserted behind the active one
  int last_ins_cycle[NUM_LINES];

  // EXPECTED OUTPUTS FOR THE NEXT CHECK
  logic exp_rsp_valid;
  int unsigned exp_rsp_trk;
  logic exp_rsp_active;
  int unsigned exp_rsp_pred;
  logic exp_wake_valid;
  int unsigned exp_wake_trk;
  int wake_line;  // line of the wake seen at the next check

  // COVERAGE COUNTS
  int unsigned n_ins;
  int unsigned n_ins_active;
  int unsigned n_ins_wait;
  int unsigned n_behind;
  int unsigned n_behind_ahead;  // went ahead of a waiting request
  int unsigned n_behind_empty;
  int unsigned n_rel;
  int unsigned n_wake;
  int unsigned n_unl;
  int unsigned n_unl_mid;  // unlinked with a successor
  int unsigned n_rel_unl;
  int unsigned n_interlock_limit;
  int unsigned n_reuse_same;
  int unsigned n_reuse_next;
  int unsigned n_rel_at[TRACK_OFFSETS];  // release on the line of an insert in flight
  int unsigned n_rel_pred_at[TRACK_OFFSETS];  // of the tracker it links or linked behind
  int unsigned n_unl_at[LINK_OFFSET+1];  // unlink on the line before the link
  int unsigned n_wake_at[TRACK_OFFSETS];  // wake on the line seen at this offset
  int unsigned errors;
  int unsigned cycle;

  logic freed_last[NUM_TRACKERS];
  logic freed_now[NUM_TRACKERS];

  function automatic logic [LINE_W-1:0] random_line();
    return LINE_W'({$urandom(), $urandom()});
  endfunction

  // Hot lines 0..3. Lines 4..7 differ from them in one bit, so the CAM must
  // compare every bit.
  task automatic make_lines();
    for (int l = 0; l < int'(NUM_LINES); l++) begin
      if (l >= int'(HOT_LINES) && l < 2 * int'(HOT_LINES)) begin
        line_pool[l] = line_pool[l-HOT_LINES] ^ (LINE_W'(1) << ($urandom() % LINE_W));
      end else begin
        line_pool[l] = random_line();
      end
    end
  endtask

  task automatic error(input string text);
    if (errors < MAX_ERRORS_SHOWN) $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endtask

  // The set interlock allows a second insert on a line only once the first
  // has left P6.
  function automatic logic line_open(input int line);
    return line != NONE && (last_ins_cycle[line] == NONE ||
                            int'(cycle) - last_ins_cycle[line] >= INTERLOCK_CYCLES);
  endfunction

  function automatic int pick_line(input int rel_line, input int unl_line);
    int unsigned roll;
    int line;
    roll = $urandom() % 100;
    if (roll < 25 && line_open(rel_line)) return rel_line;
    if (roll < 35 && line_open(unl_line)) return unl_line;
    for (int l = 0; l < int'(NUM_LINES); l++) begin
      if (roll < 60 && line_open(l) && int'(cycle) - last_ins_cycle[l] == INTERLOCK_CYCLES) begin
        return l;
      end
    end
    for (int tries = 0; tries < 8; tries++) begin
      line = (($urandom() % 100) < 70) ? int'($urandom() % HOT_LINES)
                                       : int'($urandom() % NUM_LINES);
      if (line_open(line)) return line;
    end
    return NONE;
  endfunction

  // CHECKS
  task automatic check_outputs();
    if (hzd.ins_rsp_valid !== exp_rsp_valid) begin
      error($sformatf("ins_rsp_valid %0b, expected %0b", hzd.ins_rsp_valid, exp_rsp_valid));
    end else if (exp_rsp_valid) begin
      if (hzd.ins_rsp_trk !== TRK_W'(exp_rsp_trk) || hzd.ins_rsp_active !== exp_rsp_active
          || (!exp_rsp_active && hzd.ins_rsp_pred !== TRK_W'(exp_rsp_pred))) begin
        error($sformatf(
              "ins_rsp trk %0d active %0b pred %0d, expected %0d %0b %0d",
              hzd.ins_rsp_trk,
              hzd.ins_rsp_active,
              hzd.ins_rsp_pred,
              exp_rsp_trk,
              exp_rsp_active,
              exp_rsp_pred
              ));
      end
    end

    if (hzd.wake_valid !== exp_wake_valid
        || (exp_wake_valid && hzd.wake_trk !== TRK_W'(exp_wake_trk))) begin
      error($sformatf(
            "wake %0b trk %0d, expected %0b %0d",
            hzd.wake_valid,
            hzd.wake_trk,
            exp_wake_valid,
            exp_wake_trk
            ));
    end
  endtask

  // Walks every list of the unit from its active tracker and compares it
  // with the model's queue of the line.
  task automatic check_lists();
    int unsigned listed;
    int unsigned cur;
    int unsigned size;
    listed = 0;
    for (int l = 0; l < int'(NUM_LINES); l++) begin
      size = wait_list[l].size();
      listed += size;
      if (size == 0) continue;
      cur = wait_list[l][0];
      for (int unsigned i = 0; i < size; i++) begin
        if (cur != wait_list[l][i]) begin
          error($sformatf(
                "line %0d position %0d holds tracker %0d, expected %0d", l, i, cur, wait_list[l][i]
                ));
          break;
        end
        if (!dut.valid_q[cur] || dut.line_q[cur] !== line_pool[l]
            || dut.active_q[cur] !== (i == 0) || dut.tail_q[cur] !== (i == size - 1)) begin
          error($sformatf(
                "line %0d tracker %0d: valid %0b active %0b tail %0b line %0h",
                l,
                cur,
                dut.valid_q[cur],
                dut.active_q[cur],
                dut.tail_q[cur],
                dut.line_q[cur]
                ));
          break;
        end
        if (i + 1 < size) begin
          if (dut.prev_q[dut.next_q[cur]] != IDX_W'(cur)) begin
            error($sformatf("line %0d tracker %0d: successor does not point back", l, cur));
            break;
          end
          cur = int'(dut.next_q[cur]);
        end
      end
    end
    if ($countones(dut.valid_q) != listed) begin
      error($sformatf("unit lists %0d trackers, model %0d", $countones(dut.valid_q), listed));
    end
  endtask

  // STIMULUS AND MODEL STEP
  task automatic step(input logic allow_ins, input int unsigned pct_rel,
                      input int unsigned pct_ins);
    int rel_line;
    int unl_line;
    int ins_line;
    int unsigned rel_trk;
    int unsigned unl_trk;
    int unsigned ins_trk;
    logic behind;
    logic rel_was_pred;  // the release removed the tracker a new insert would link behind
    int unsigned free_list[$];
    int unsigned lines_busy[$];
    int unsigned lines_near[$];
    int unsigned unl_choices[$];
    int unsigned pos;
    int offset;
    insert_t rec;

    rel_line = NONE;
    unl_line = NONE;
    ins_line = NONE;
    exp_rsp_valid = 1'b0;
    exp_wake_valid = 1'b0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) freed_now[t] = 1'b0;

    // RELEASE
    // Half the releases go to a line with an insert in flight.
    for (int l = 0; l < int'(NUM_LINES); l++) begin
      if (wait_list[l].size() != 0) lines_busy.push_back(l);
    end
    foreach (in_flight[i]) begin
      if (wait_list[in_flight[i].line].size() != 0) lines_near.push_back(in_flight[i].line);
    end
    if (lines_busy.size() != 0 && ($urandom() % 100) < pct_rel) begin
      if (lines_near.size() != 0 && ($urandom() % 2) == 0) begin
        rel_line = int'(lines_near[$urandom()%lines_near.size()]);
      end else begin
        rel_line = int'(lines_busy[$urandom()%lines_busy.size()]);
      end
      rel_trk = wait_list[rel_line][0];
      rel_was_pred = wait_list[rel_line].size() == 1;
      foreach (in_flight[i]) begin
        if (in_flight[i].line != rel_line) continue;
        offset = int'(cycle - in_flight[i].start);
        n_rel_at[offset]++;
        if (in_flight[i].linked ? (!in_flight[i].active && in_flight[i].pred == rel_trk)
            : (in_flight[i].behind || wait_list[rel_line].size() == 1)) begin
          n_rel_pred_at[offset]++;
        end
      end
      void'(wait_list[rel_line].pop_front());
      busy[rel_trk] = 1'b0;
      freed_now[rel_trk] = 1'b1;
      n_rel++;
      if (wait_list[rel_line].size() != 0) begin
        exp_wake_valid = 1'b1;
        exp_wake_trk   = wait_list[rel_line][0];
        n_wake++;
      end
    end

    // UNLINK OF A WAITING BACK-INVALIDATION, NEVER ON THE RELEASED LINE
    if (($urandom() % 100) < 25) begin
      for (int l = 0; l < int'(NUM_LINES); l++) begin
        if (l == rel_line) continue;
        for (int p = 1; p < wait_list[l].size(); p++) begin
          if (back_inv[wait_list[l][p]]) begin
            unl_choices.push_back(l * 1024 + p);
            foreach (in_flight[i]) begin
              if (in_flight[i].line == l && !in_flight[i].linked)
                unl_choices.push_back(l * 1024 + p);
            end
          end
        end
      end
      if (unl_choices.size() != 0) begin
        pos = unl_choices[$urandom()%unl_choices.size()];
        unl_line = int'(pos / 1024);
        pos = pos % 1024;
        unl_trk = wait_list[unl_line][pos];
        if (pos + 1 < wait_list[unl_line].size()) n_unl_mid++;
        wait_list[unl_line].delete(pos);
        busy[unl_trk] = 1'b0;
        freed_now[unl_trk] = 1'b1;
        n_unl++;
        if (rel_line != NONE) n_rel_unl++;
        foreach (in_flight[i]) begin
          offset = int'(cycle - in_flight[i].start);
          if (in_flight[i].line == unl_line && offset <= LINK_OFFSET) n_unl_at[offset]++;
        end
      end
    end

    // LINK OF THE INSERT IN P3
    foreach (in_flight[i]) begin
      if (int'(cycle - in_flight[i].start) != LINK_OFFSET) continue;
      rec = in_flight[i];
      rec.linked = 1'b1;
      rec.active = wait_list[rec.line].size() == 0;
      if (rec.behind) begin
        n_behind++;
        if (rec.active) n_behind_empty++;
        if (wait_list[rec.line].size() > 1) n_behind_ahead++;
      end
      if (rec.active) begin
        n_ins_active++;
        wait_list[rec.line].push_back(rec.trk);
      end else if (rec.behind) begin
        n_ins_wait++;
        rec.pred = wait_list[rec.line][0];
        wait_list[rec.line].insert(1, rec.trk);
      end else begin
        n_ins_wait++;
        rec.pred = wait_list[rec.line][$];
        wait_list[rec.line].push_back(rec.trk);
      end
      in_flight[i] = rec;
      exp_rsp_valid = 1'b1;
      exp_rsp_trk = rec.trk;
      exp_rsp_active = rec.active;
      exp_rsp_pred = rec.pred;
    end

    // NEW INSERT
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (!busy[t]) free_list.push_back(t);
    end
    if (allow_ins && free_list.size() != 0 && ($urandom() % 100) < pct_ins) begin
      ins_line = pick_line(rel_line, unl_line);
    end
    if (ins_line != NONE) begin
      ins_trk = free_list[$urandom()%free_list.size()];
      if (rel_line != NONE && ($urandom() % 100) < 10) ins_trk = rel_trk;
      behind = ($urandom() % 100) < 25;
      if (ins_line == rel_line) begin
        n_rel_at[0]++;
        if (behind || rel_was_pred) n_rel_pred_at[0]++;
      end
      if (ins_line == unl_line) n_unl_at[0]++;
      busy[ins_trk] = 1'b1;
      back_inv[ins_trk] = behind;
      n_ins++;
      if (freed_now[ins_trk]) n_reuse_same++;
      if (freed_last[ins_trk]) n_reuse_next++;
      if (last_ins_cycle[ins_line] != NONE
          && int'(cycle) - last_ins_cycle[ins_line] == INTERLOCK_CYCLES) begin
        n_interlock_limit++;
      end
      last_ins_cycle[ins_line] = int'(cycle);
      rec = '{
          trk: ins_trk,
          line: ins_line,
          behind: behind,
          start: cycle,
          linked: 1'b0,
          active: 1'b0,
          pred: 0
      };
      in_flight.push_back(rec);
    end

    // WAKES SEEN WHILE AN INSERT IS IN FLIGHT
    if (wake_line != NONE) begin
      foreach (in_flight[i]) begin
        if (in_flight[i].line == wake_line) n_wake_at[cycle-in_flight[i].start]++;
      end
    end
    wake_line = exp_wake_valid ? rel_line : NONE;

    // Records leave one cycle after their link, once a release of the
    // predecessor there has been counted.
    while (in_flight.size() != 0 && int'(cycle - in_flight[0].start) >= TRACK_OFFSETS - 1) begin
      void'(in_flight.pop_front());
    end

    for (int t = 0; t < int'(NUM_TRACKERS); t++) freed_last[t] = freed_now[t];

    // DRIVE
    hzd.rel_valid = rel_line != NONE;
    hzd.rel_trk = (rel_line != NONE) ? TRK_W'(rel_trk) : '0;
    hzd.unl_valid = unl_line != NONE;
    hzd.unl_trk = (unl_line != NONE) ? TRK_W'(unl_trk) : '0;
    hzd.ins_valid = ins_line != NONE;
    hzd.ins_trk = (ins_line != NONE) ? TRK_W'(ins_trk) : '0;
    hzd.ins_line = (ins_line != NONE) ? line_pool[ins_line] : random_line();
    hzd.ins_behind_active = (ins_line != NONE) ? behind : 1'($urandom());
  endtask

  function automatic int unsigned outstanding();
    int unsigned total;
    total = in_flight.size();
    for (int l = 0; l < int'(NUM_LINES); l++) total += wait_list[l].size();
    return total;
  endfunction

  task automatic require(input string name, input int unsigned count);
    $display("  %-36s %0d", name, count);
    if (count == 0) begin
      $display("ERROR: scenario '%s' never happened", name);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int unsigned phase_len;
    int unsigned pct_rel;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hazard: NUM_TRACKERS=%0d seed=%0d cycles=%0d", NUM_TRACKERS, seed, CYCLES);

    make_lines();
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      busy[t] = 1'b0;
      back_inv[t] = 1'b0;
      freed_last[t] = 1'b0;
      freed_now[t] = 1'b0;
    end
    for (int l = 0; l < int'(NUM_LINES); l++) last_ins_cycle[l] = NONE;
    exp_rsp_valid = 1'b0;
    exp_wake_valid = 1'b0;
    wake_line = NONE;
    errors = 0;
    cycle = 0;

    hzd.ins_valid = 1'b0;
    hzd.ins_trk = '0;
    hzd.ins_line = '0;
    hzd.ins_behind_active = 1'b0;
    hzd.rel_valid = 1'b0;
    hzd.rel_trk = '0;
    hzd.unl_valid = 1'b0;
    hzd.unl_trk = '0;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Phases alternate between filling (few releases) and draining, so the
    // lists grow long and also empty out.
    phase_len = 0;
    pct_rel = 40;
    while (cycle < CYCLES) begin
      @(negedge clk);
      check_outputs();
      check_lists();
      if (phase_len == 0) begin
        phase_len = 200 + $urandom() % 800;
        pct_rel   = 15 + $urandom() % 70;
      end
      phase_len--;
      step(1'b1, pct_rel, 70);
      cycle++;
    end

    // DRAIN
    while (outstanding() != 0 && cycle < WATCHDOG) begin
      @(negedge clk);
      check_outputs();
      check_lists();
      step(1'b0, 60, 0);
      cycle++;
    end
    @(negedge clk);
    check_outputs();
    check_lists();
    hzd.ins_valid  = 1'b0;
    hzd.rel_valid  = 1'b0;
    hzd.unl_valid  = 1'b0;
    exp_rsp_valid  = 1'b0;
    exp_wake_valid = 1'b0;
    @(negedge clk);
    check_outputs();

    if (outstanding() != 0) begin
      $display("ERROR: watchdog, %0d trackers still listed or in flight", outstanding());
      errors++;
    end
    if (dut.valid_q !== '0) begin
      $display("ERROR: hazard unit still holds trackers after the drain");
      errors++;
    end

    $display("scenarios:");
    require("inserts", n_ins);
    require("inserts active at once", n_ins_active);
    require("inserts waiting", n_ins_wait);
    require("behind-active inserts", n_behind);
    require("behind-active, ahead of waiting", n_behind_ahead);
    require("behind-active, line empty", n_behind_empty);
    require("releases", n_rel);
    require("wakes", n_wake);
    require("unlinks", n_unl);
    require("unlinks with a successor", n_unl_mid);
    require("rel and unl in one cycle", n_rel_unl);
    require("inserts at the interlock limit", n_interlock_limit);
    require("tracker reused in its release cycle", n_reuse_same);
    require("tracker reused next cycle", n_reuse_next);
    for (int k = 0; k < TRACK_OFFSETS; k++) begin
      require($sformatf("release on the line at P%0d", k + 1), n_rel_at[k]);
      require($sformatf("  of its predecessor at P%0d", k + 1), n_rel_pred_at[k]);
      require($sformatf("wake on the line at P%0d", k + 1), n_wake_at[k]);
    end
    for (int k = 0; k <= LINK_OFFSET; k++) begin
      require($sformatf("unlink on the line at P%0d", k + 1), n_unl_at[k]);
    end

    if (errors == 0) begin
      $display("PASS tb_hazard");
      $finish;
    end else begin
      $display("FAIL tb_hazard: %0d errors", errors);
      $fatal(1, "tb_hazard failed");
    end
  end

endmodule
