// Directed unit test of lhn_ingress: credits, bypass timing, interlock and errors.
module tb_ingress
  import lhn_pkg::*;
#(
    parameter int unsigned NUM_AGENTS  = 32,
    parameter int unsigned FILTER_SETS = 4096
);

  localparam int unsigned SET_W = $clog2(FILTER_SETS);
  localparam int unsigned STAGES = 5;
  localparam int NONE = -1;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic req_valid;
  lhn_req_flit_t req_flit;
  logic req_crd_valid;
  logic [AGENT_W-1:0] req_crd_agent;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lhn_ingress_if p1 ();
  lhn_csr_if csr ();

  lhn_ingress #(
      .NUM_AGENTS (NUM_AGENTS),
      .FILTER_SETS(FILTER_SETS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_flit     (req_flit),
      .req_crd_valid(req_crd_valid),
      .req_crd_agent(req_crd_agent),
      .p1           (p1.ingress),
      .csr          (csr.ingress)
  );

  // PIPELINE MODEL (P2..P6 sets, shifted every cycle)
  logic stage_valid[STAGES];
  logic [SET_W_MAX-1:0] stage_set[STAGES];
  int inject_set;  // re-pass entering P2 next cycle, NONE if none
  logic [BANKS-1:0] block_bank;
  logic admit;
  logic take_enable;

  // AGENT MODEL AND MONITORS
  int unsigned credits[NUM_AGENTS];
  int unsigned credits_seen[NUM_AGENTS];
  int unsigned crd_total;
  logic send_valid;
  lhn_req_flit_t send_flit;
  int unsigned errors;
  int unsigned cycle;
  int unsigned err_seen;
  lhn_err_code_e last_err_code;
  logic [AGENT_W-1:0] last_err_agent;
  lhn_ingress_req_t cand_last;
  logic taken_last;
  int take_order[$];
  logic expect_cand;
  lhn_req_flit_t expect_flit;

  function automatic logic [SET_W_MAX-1:0] ref_set(input logic [PA_W-1:0] addr);
    logic [LINE_W-1:0] line;
    logic [SET_W_MAX-1:0] low;
    logic [SET_W_MAX-1:0] fold;
    line = addr[PA_W-1:6];
    low  = SET_W_MAX'(line % (1 << SET_W));
    fold = SET_W_MAX'((line >> SET_W) % (1 << SET_W));
    return (low ^ fold ^ (fold << 1)) & SET_W_MAX'((1 << SET_W) - 1);
  endfunction

  function automatic lhn_req_flit_t make_flit(input int unsigned agent, input logic [2:0] opcode,
                                              input logic [PA_W-1:0] addr);
    lhn_req_flit_t flit;
    flit             = '0;
    flit.opcode      = lhn_req_op_e'(opcode);
    flit.src         = AGENT_W'(agent);
    flit.txn         = TXN_W'($urandom());
    flit.prio        = 1'($urandom());
    flit.addr        = addr;
    flit.atomic_op   = AOP_ADD;
    flit.atomic_size = 3'd3;
    return flit;
  endfunction

  // Address whose set is a chosen value: line bits above 2*SET_W are free.
  function automatic logic [PA_W-1:0] addr_for_set(input logic [SET_W_MAX-1:0] set,
                                                   input int unsigned salt);
    logic [LINE_W-1:0] line;
    line = LINE_W'(salt) << (2 * SET_W);
    line = line | LINE_W'(set);
    return {line, 6'(salt)};
  endfunction

  task automatic fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // ONE CYCLE, DECIDED AT THE FALLING EDGE
  task automatic tick();
    logic p1_took;
    logic [SET_W_MAX-1:0] p1_set;

    @(negedge clk);
    cycle++;

    // registered outputs of the cycle
    if (req_crd_valid) begin
      if (int'(req_crd_agent) >= int'(NUM_AGENTS)) fail("credit to an unknown agent");
      else begin
        credits[int'(req_crd_agent)]++;
        credits_seen[int'(req_crd_agent)]++;
        crd_total++;
        if (credits[int'(req_crd_agent)] > REQ_CREDITS) fail("agent holds more than two credits");
      end
    end
    if (csr.err_ingress.valid) begin
      err_seen++;
      last_err_code  = csr.err_ingress.code;
      last_err_agent = csr.err_ingress.agent;
    end

    // pipeline shift
    p1_took = taken_last || (inject_set != NONE);
    p1_set  = taken_last ? cand_last.set : SET_W_MAX'(inject_set);
    for (int s = int'(STAGES) - 1; s > 0; s--) begin
      stage_valid[s] = stage_valid[s-1];
      stage_set[s]   = stage_set[s-1];
    end
    stage_valid[0] = p1_took;
    stage_set[0]   = p1_took ? p1_set : SET_W_MAX'($urandom());
    inject_set     = NONE;
    for (int s = 0; s < int'(STAGES); s++) begin
      p1.blk_set_valid[s] = stage_valid[s];
      p1.blk_set[s]       = stage_set[s];
    end
    p1.blk_bank = block_bank;
    p1.admit = admit;

    // request port
    req_valid = send_valid;
    req_flit = send_valid ? send_flit :
        lhn_req_flit_t'($bits(lhn_req_flit_t)'({$urandom(), $urandom(), $urandom()}));
    send_valid = 1'b0;
    #1;

    // candidate
    cand_last = p1.cand;
    if (expect_cand) begin
      if (!p1.cand_valid) fail("expected candidate missing");
      else if (p1.cand.flit !== expect_flit) fail("candidate is not the expected flit");
      expect_cand = 1'b0;
    end
    if (p1.cand_valid) begin
      if (p1.cand.set !== ref_set(p1.cand.flit.addr)) fail("candidate set index wrong");
      if (p1.cand.bank !== p1.cand.set[BANK_W-1:0]) fail("candidate bank wrong");
      if (block_bank[p1.cand.bank]) fail("candidate in a blocked bank");
      for (int s = 0; s < int'(STAGES); s++) begin
        if (stage_valid[s] && stage_set[s] == p1.cand.set) fail("candidate set is in P2..P6");
      end
      if (!admit) fail("candidate while admit is low");
    end
    taken_last   = p1.cand_valid && take_enable;
    p1.cand_take = taken_last;
    if (taken_last) take_order.push_back(int'(p1.cand.flit.src));
  endtask

  task automatic clear_takes();
    while (take_order.size() != 0) void'(take_order.pop_front());
  endtask

  task automatic send(input lhn_req_flit_t flit);
    send_valid = 1'b1;
    send_flit  = flit;
    if (int'(flit.src) < int'(NUM_AGENTS) && credits[int'(flit.src)] > 0) credits[int'(flit.src)]--;
  endtask

  task automatic expect_error(input lhn_err_code_e code, input int unsigned agent,
                              input int unsigned err_before);
    if (err_seen != err_before + 1)
      fail($sformatf("expected one error, saw %0d", err_seen - err_before));
    else if (last_err_code != code || last_err_agent != AGENT_W'(agent)) begin
      fail($sformatf(
           "error code %0d agent %0d, expected %0d %0d", last_err_code, last_err_agent, code, agent
           ));
    end
  endtask

  // MAIN
  initial begin
    int unsigned err_before;
    int unsigned agent;
    int unsigned wait_cycles;
    logic [SET_W_MAX-1:0] set;
    lhn_req_flit_t flit;

    void'($urandom(7));
    errors = 0;
    cycle = 0;
    err_seen = 0;
    crd_total = 0;
    send_valid = 1'b0;
    inject_set = NONE;
    block_bank = '0;
    admit = 1'b1;
    take_enable = 1'b1;
    taken_last = 1'b0;
    expect_cand = 1'b0;
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      credits[a] = 0;
      credits_seen[a] = 0;
    end
    for (int s = 0; s < int'(STAGES); s++) begin
      stage_valid[s] = 1'b0;
      stage_set[s]   = '0;
    end
    req_valid = 1'b0;
    req_flit = '0;
    p1.cand_take = 1'b0;
    p1.blk_set_valid = '0;
    p1.blk_set = '0;
    p1.blk_bank = '0;
    p1.admit = 1'b0;
    csr.init_done = 1'b0;
    csr.mode = '1;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // NO CREDIT BEFORE THE SWEEP ENDS
    $display("test: flit before init");
    err_before = err_seen;
    send(make_flit(0, REQ_READ_SHARED, 48'h1234_5678_9AC0));
    repeat (4) tick();
    expect_error(ERR_NO_CREDIT, 0, err_before);
    if (crd_total != 0) fail("credit returned err_before init_done");

    // TWO CREDITS TO EVERY AGENT, ONE A CYCLE
    $display("test: credits after init");
    csr.init_done = 1'b1;
    wait_cycles   = 0;
    while (crd_total < 2 * NUM_AGENTS && wait_cycles < 4 * NUM_AGENTS + 10) begin
      tick();
      wait_cycles++;
    end
    repeat (10) tick();
    if (crd_total != 2 * NUM_AGENTS) fail($sformatf("%0d credits after init", crd_total));
    if (wait_cycles > 2 * NUM_AGENTS + 2)
      fail($sformatf("init credits took %0d cycles", wait_cycles));
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (credits[a] != REQ_CREDITS) fail($sformatf("agent %0d holds %0d credits", a, credits[a]));
    end
    $display("  %0d credits in %0d cycles", crd_total, wait_cycles);

    // BYPASS: INPUT IN CYCLE 0, CANDIDATE IN CYCLE 1
    $display("test: bypass timing");
    err_before = err_seen;
    agent = 5 % NUM_AGENTS;
    flit = make_flit(agent, REQ_READ_UNIQUE, 48'hABCD_0123_4540);
    send(flit);
    tick();  // cycle 0: flit at the input
    expect_cand = 1'b1;
    expect_flit = flit;
    tick();  // cycle 1: candidate, taken
    if (!taken_last) fail("bypass candidate not taken in cycle 1");
    repeat (4) tick();
    if (credits[agent] != REQ_CREDITS) fail("credit of the taken request not returned");
    if (err_seen != err_before) fail("unexpected error on the bypass path");

    // STORED REQUEST WAITS FOR ITS SET TO LEAVE P2..P6
    $display("test: set interlock through the stages");
    agent = 7 % NUM_AGENTS;
    set   = SET_W_MAX'(12'h5A6 % FILTER_SETS);
    flit  = make_flit(agent, REQ_READ_SHARED, addr_for_set(set, 3));
    if (ref_set(flit.addr) != set) fail("address for the set is wrong");
    send(flit);
    tick();
    inject_set = int'(set);  // in P2 while the flit sits in the input register
    clear_takes();
    wait_cycles = 0;
    while (take_order.size() == 0 && wait_cycles < 20) begin
      tick();
      wait_cycles++;
    end
    if (wait_cycles != STAGES + 1)
      fail($sformatf("interlocked request taken after %0d cycles", wait_cycles));
    repeat (4) tick();

    // BANK WRITTEN BY P6
    $display("test: bank blocked");
    agent = 9 % NUM_AGENTS;
    flit  = make_flit(agent, REQ_EVICT, 48'h0000_0004_0100);
    clear_takes();
    block_bank = '0;
    set = ref_set(flit.addr);
    block_bank[set[BANK_W-1:0]] = 1'b1;
    send(flit);
    repeat (4) tick();
    if (take_order.size() != 0) fail("request taken while its bank was blocked");
    block_bank  = '0;
    expect_cand = 1'b1;
    expect_flit = flit;
    tick();
    repeat (4) tick();

    // TWO BUFFERED, THIRD HAS NO CREDIT
    $display("test: buffer full and no credit");
    admit = 1'b0;
    agent = 11 % NUM_AGENTS;
    err_before = err_seen;
    clear_takes();
    for (int n = 0; n < 3; n++) begin
      send(make_flit(agent, REQ_READ_SHARED, addr_for_set(SET_W_MAX'(n), n + 1)));
      tick();
    end
    repeat (3) tick();
    expect_error(ERR_NO_CREDIT, agent, err_before);
    clear_takes();
    admit = 1'b1;
    repeat (6) tick();
    if (take_order.size() != 2)
      fail($sformatf("%0d of two buffered requests taken", take_order.size()));
    if (credits[agent] != REQ_CREDITS) fail("credits of the buffered requests not returned");

    // BAD OPCODE: DROPPED, LOGGED, CREDIT RETURNED
    $display("test: bad opcode");
    agent = 13 % NUM_AGENTS;
    err_before = err_seen;
    clear_takes();
    send(make_flit(agent, 3'd6, 48'h0000_0000_1000));
    tick();
    send(make_flit(agent, 3'd7, 48'h0000_0000_2000));
    repeat (6) tick();
    if (err_seen != err_before + 2 || last_err_code != ERR_BAD_OPCODE)
      fail("bad opcode not logged");
    if (take_order.size() != 0) fail("bad opcode became a candidate");
    if (credits[agent] != REQ_CREDITS) fail("credit of a bad opcode not returned");

    // UNKNOWN AGENT
    if (NUM_AGENTS < MAX_AGENTS) begin
      $display("test: unknown agent");
      err_before = err_seen;
      send(make_flit(NUM_AGENTS, REQ_READ_SHARED, 48'h0000_0000_3000));
      repeat (4) tick();
      expect_error(ERR_NO_CREDIT, NUM_AGENTS, err_before);
      if (take_order.size() != 0) fail("unknown agent became a candidate");
    end

    // ROUND-ROBIN OVER AGENTS
    $display("test: round-robin");
    admit = 1'b0;
    err_before = err_seen;
    for (int n = 0; n < 8; n++) begin
      agent = (n * 3) % NUM_AGENTS;
      if (n > 0 && agent == 0) break;
      send(make_flit(agent, REQ_READ_SHARED, addr_for_set(SET_W_MAX'(n), 40 + n)));
      tick();
    end
    repeat (2) tick();
    clear_takes();
    admit = 1'b1;
    repeat (12) tick();
    // The last agent taken was 11, so agents above it go first.
    begin
      int sent[$];
      int expected[$];
      for (int n = 0; n < 8; n++) begin
        agent = (n * 3) % NUM_AGENTS;
        if (n > 0 && agent == 0) break;
        sent.push_back(int'(agent));
      end
      sent.sort();
      foreach (sent[i]) if (sent[i] > int'(11 % NUM_AGENTS)) expected.push_back(sent[i]);
      foreach (sent[i]) if (sent[i] <= int'(11 % NUM_AGENTS)) expected.push_back(sent[i]);
      if (take_order != expected) begin
        fail("round-robin order wrong");
        $display("  taken:    %p", take_order);
        $display("  expected: %p", expected);
      end
    end
    if (err_seen != err_before) fail("unexpected error in round-robin test");

    // ALL CREDITS BACK
    repeat (10) tick();
    for (int a = 0; a < int'(NUM_AGENTS); a++) begin
      if (credits[a] != REQ_CREDITS)
        fail($sformatf("agent %0d ends with %0d credits", a, credits[a]));
    end

    if (errors == 0) begin
      $display("PASS tb_ingress");
      $finish;
    end else begin
      $display("FAIL tb_ingress: %0d errors", errors);
      $fatal(1, "tb_ingress failed");
    end
  end

endmodule
