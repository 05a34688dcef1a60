// Random unit test of lhn_hazard against a per-line queue model.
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
  // One queue of trackers per line in wait order. The first one owns the
  // line. In a cycle, release and unlink apply before the insert.
  logic [LINE_W-1:0] line_pool[NUM_LINES];
  int unsigned wait_list[NUM_LINES][$];
  logic busy[NUM_TRACKERS];
  logic back_inv[NUM_TRACKERS];  // inserted behind the active one

  // EXPECTED OUTPUTS FOR THE NEXT CHECK
  logic exp_rsp_valid;
  int unsigned exp_rsp_trk;
  logic exp_rsp_active;
  int unsigned exp_rsp_pred;
  logic exp_wake_valid;
  int unsigned exp_wake_trk;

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
  int unsigned n_rel_ins_line;
  int unsigned n_rel_ins_line_active;
  int unsigned n_rel_behind_line;
  int unsigned n_unl_ins_line;
  int unsigned n_rel_unl;
  int unsigned n_back_to_back;
  int unsigned n_reuse;
  int unsigned errors;
  int unsigned cycle;

  int prev_ins_line;
  logic freed_last[NUM_TRACKERS];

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

  function automatic int pick_line(input int rel_line, input int unsigned pct_hot);
    int unsigned roll;
    roll = $urandom() % 100;
    if (rel_line != NONE && roll < 30) return rel_line;
    if (prev_ins_line != NONE && roll < 55) return prev_ins_line;
    if (($urandom() % 100) < pct_hot) return int'($urandom() % HOT_LINES);
    return int'($urandom() % NUM_LINES);
  endfunction

  // CHECK
  task automatic check_outputs();
    if (hzd.ins_rsp_valid !== exp_rsp_valid) begin
      $display("ERROR cycle %0d: ins_rsp_valid %0b, expected %0b", cycle, hzd.ins_rsp_valid,
               exp_rsp_valid);
      errors++;
    end else if (exp_rsp_valid) begin
      if (hzd.ins_rsp_trk !== TRK_W'(exp_rsp_trk) || hzd.ins_rsp_active !== exp_rsp_active
          || (!exp_rsp_active && hzd.ins_rsp_pred !== TRK_W'(exp_rsp_pred))) begin
        $display("ERROR cycle %0d: ins_rsp trk %0d active %0b pred %0d, expected %0d %0b %0d",
                 cycle, hzd.ins_rsp_trk, hzd.ins_rsp_active, hzd.ins_rsp_pred, exp_rsp_trk,
                 exp_rsp_active, exp_rsp_pred);
        errors++;
      end
    end

    if (hzd.wake_valid !== exp_wake_valid
        || (exp_wake_valid && hzd.wake_trk !== TRK_W'(exp_wake_trk))) begin
      $display("ERROR cycle %0d: wake %0b trk %0d, expected %0b %0d", cycle, hzd.wake_valid,
               hzd.wake_trk, exp_wake_valid, exp_wake_trk);
      errors++;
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
    int unsigned free_list[$];
    int unsigned lines_busy[$];
    int unsigned unl_choices[$];
    int unsigned pos;

    rel_line = NONE;
    unl_line = NONE;
    ins_line = NONE;
    exp_rsp_valid = 1'b0;
    exp_wake_valid = 1'b0;

    // RELEASE
    for (int l = 0; l < int'(NUM_LINES); l++) begin
      if (wait_list[l].size() != 0) lines_busy.push_back(l);
    end
    if (lines_busy.size() != 0 && ($urandom() % 100) < pct_rel) begin
      rel_line = int'(lines_busy[$urandom()%lines_busy.size()]);
      rel_trk = wait_list[rel_line].pop_front();
      busy[rel_trk] = 1'b0;
      n_rel++;
      if (wait_list[rel_line].size() != 0) begin
        exp_wake_valid = 1'b1;
        exp_wake_trk   = wait_list[rel_line][0];
        n_wake++;
      end
    end

    // UNLINK OF A WAITING BACK-INVALIDATION, NEVER ON THE RELEASED LINE
    if (($urandom() % 100) < 20) begin
      for (int l = 0; l < int'(NUM_LINES); l++) begin
        if (l == rel_line) continue;
        for (int p = 1; p < wait_list[l].size(); p++) begin
          if (back_inv[wait_list[l][p]]) unl_choices.push_back(l * 1024 + p);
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
        n_unl++;
        if (rel_line != NONE) n_rel_unl++;
      end
    end

    // INSERT
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (!busy[t] && !(rel_line != NONE && t == int'(rel_trk))
          && !(unl_line != NONE && t == int'(unl_trk))) begin
        free_list.push_back(t);
      end
    end
    if (allow_ins && free_list.size() != 0 && ($urandom() % 100) < pct_ins) begin
      ins_trk = free_list[$urandom()%free_list.size()];
      ins_line = pick_line(rel_line, 70);
      behind = ($urandom() % 100) < 25;
      busy[ins_trk] = 1'b1;
      back_inv[ins_trk] = behind;
      n_ins++;
      if (freed_last[ins_trk]) n_reuse++;
      if (ins_line == rel_line) begin
        n_rel_ins_line++;
        if (behind) n_rel_behind_line++;
        if (wait_list[ins_line].size() == 0) n_rel_ins_line_active++;
      end
      if (ins_line == unl_line) n_unl_ins_line++;
      if (ins_line == prev_ins_line) n_back_to_back++;

      exp_rsp_valid = 1'b1;
      exp_rsp_trk = ins_trk;
      exp_rsp_active = wait_list[ins_line].size() == 0;
      if (behind) begin
        n_behind++;
        if (exp_rsp_active) n_behind_empty++;
        if (wait_list[ins_line].size() > 1) n_behind_ahead++;
      end
      if (exp_rsp_active) begin
        n_ins_active++;
        wait_list[ins_line].push_back(ins_trk);
      end else if (behind) begin
        n_ins_wait++;
        exp_rsp_pred = wait_list[ins_line][0];
        wait_list[ins_line].insert(1, ins_trk);
      end else begin
        n_ins_wait++;
        exp_rsp_pred = wait_list[ins_line][$];
        wait_list[ins_line].push_back(ins_trk);
      end
    end
    prev_ins_line = ins_line;

    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      freed_last[t] = (rel_line != NONE && t == int'(rel_trk))
          || (unl_line != NONE && t == int'(unl_trk));
    end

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
    total = 0;
    for (int l = 0; l < int'(NUM_LINES); l++) total += wait_list[l].size();
    return total;
  endfunction

  task automatic require(input string name, input int unsigned count);
    $display("  %-28s %0d", name, count);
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
    end
    prev_ins_line = NONE;
    exp_rsp_valid = 1'b0;
    exp_wake_valid = 1'b0;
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
      step(1'b0, 60, 0);
      cycle++;
    end
    @(negedge clk);
    check_outputs();
    hzd.ins_valid  = 1'b0;
    hzd.rel_valid  = 1'b0;
    hzd.unl_valid  = 1'b0;
    exp_rsp_valid  = 1'b0;
    exp_wake_valid = 1'b0;
    @(negedge clk);
    check_outputs();

    if (outstanding() != 0) begin
      $display("ERROR: watchdog, %0d trackers still listed", outstanding());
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
    require("ins and rel on one line", n_rel_ins_line);
    require("  of them line emptied", n_rel_ins_line_active);
    require("  of them behind-active", n_rel_behind_line);
    require("ins and unl on one line", n_unl_ins_line);
    require("rel and unl in one cycle", n_rel_unl);
    require("back-to-back inserts, line", n_back_to_back);
    require("tracker reused next cycle", n_reuse);

    if (errors == 0) begin
      $display("PASS tb_hazard");
      $finish;
    end else begin
      $display("FAIL tb_hazard: %0d errors", errors);
      $fatal(1, "tb_hazard failed");
    end
  end

endmodule
