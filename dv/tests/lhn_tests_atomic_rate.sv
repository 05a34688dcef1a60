// ATOMIC THROUGHPUT UNDER THE ATOMIC CREDITS
localparam int RATE_PER_AGENT = 16;  // Atomics per agent, alternately a miss and a Modified line
localparam int RATE_SKIP = 64;  // completions left out at each end of the window

function automatic line_t rate_line(int agent, int k);
  return plain_line(3000 + agent * RATE_PER_AGENT + k);
endfunction

// Agent a's Modified lines are held by agent a + 1
function automatic int rate_owner(int agent);
  return (agent + 1) % NUM_AGENTS;
endfunction

function automatic longint rate_done();
  longint total = 0;
  for (int a = 0; a < NUM_AGENTS; a++) total += agents[a].atomics_done;
  return total;
endfunction

task automatic t_atomic_throughput();
  int total = NUM_AGENTS * RATE_PER_AGENT;
  longint done_base[NUM_AGENTS];
  longint errors_base[NUM_AGENTS];
  longint issued;
  longint checked;
  longint base;
  longint start_cycle;
  longint window_start = -1;
  longint window_end = -1;
  longint wait_start;
  longint wait_end;
  longint dat_in_start;
  longint dat_in_end;
  longint writes_start;
  longint writes_end;
  longint busy_cycles;
  real rate;
  real hold_mean;
  real trip_mean;
  real queue_mean;
  if (NUM_AGENTS < 32) begin
    tb_error($sformatf("atomic_throughput needs 32 agents, built with %0d", NUM_AGENTS));
    return;
  end

  // MODIFIED LINES
  // Every odd Atomic of agent a goes to a line that agent a + 1 holds in M.
  u_mesh.lcrd_hold_pct = 0;
  for (int a = 0; a < NUM_AGENTS; a++)
    for (int k = 1; k < RATE_PER_AGENT; k += 2)
      agents[rate_owner(a)].request(REQ_READ_UNIQUE, rate_line(a, k));
  wait_idle();
  for (int a = 0; a < NUM_AGENTS; a++)
    for (int k = 1; k < RATE_PER_AGENT; k += 2) begin
      expect_state(rate_owner(a), rate_line(a, k), ST_E, "atomic throughput set-up");
      agents[rate_owner(a)].do_store(rate_line(a, k));
    end

  // ATOMICS FROM EVERY AGENT AT ONCE
  for (int a = 0; a < NUM_AGENTS; a++) begin
    done_base[a]   = agents[a].atomics_done;
    errors_base[a] = agents[a].atomic_errors;
  end
  issued = lhn_ref::atomic_count(0);
  checked = lhn_ref::atomic_count(4);
  base = rate_done();
  rate_credit_at.delete();
  rate_go_at.delete();
  rate_operand_at.delete();
  rate_takes = 0;
  rate_go_flits = 0;
  rate_operands = 0;
  rate_hold_sum = 0;
  rate_hold_max = 0;
  rate_hold_min = -1;
  rate_trip_sum = 0;
  rate_trip_max = 0;
  rate_trip_min = -1;
  rate_queue_sum = 0;
  rate_queue_max = 0;
  rate_queue_min = -1;
  rate_dat_in = 0;
  rate_credit_wait = 0;
  rate_go_late = 0;
  rate_watch = 1;
  start_cycle = cycle;
  for (int k = 0; k < RATE_PER_AGENT; k++)
    for (int a = 0; a < NUM_AGENTS; a++) random_legal_atomic(a, rate_line(a, k));

  // MEASURED WINDOW
  // From the completion after the first RATE_SKIP to the one before the last
  // RATE_SKIP, so that neither the start nor the drain is counted.
  while (rate_done() - base < total) begin
    @(posedge clk);
    if (window_start < 0 && rate_done() - base >= RATE_SKIP) begin
      window_start = cycle;
      wait_start   = rate_credit_wait;
      dat_in_start = rate_dat_in;
      writes_start = u_mem.aw_count;
    end
    if (window_end < 0 && rate_done() - base >= total - RATE_SKIP) begin
      window_end = cycle;
      wait_end   = rate_credit_wait;
      dat_in_end = rate_dat_in;
      writes_end = u_mem.aw_count;
    end
  end
  busy_cycles = cycle - start_cycle;
  wait_idle();
  rate_watch = 0;

  // EVERY ATOMIC ONCE, WITH THE MODEL'S VALUES
  for (int a = 0; a < NUM_AGENTS; a++) begin
    check(agents[a].atomics_done - done_base[a] == RATE_PER_AGENT, $sformatf(
          "agent %0d completed %0d Atomics, expected %0d",
          a,
          agents[a].atomics_done - done_base[a],
          RATE_PER_AGENT
          ));
    check(agents[a].atomic_errors == errors_base[a], $sformatf(
          "agent %0d got CompErr for a legal Atomic", a));
    for (int k = 0; k < RATE_PER_AGENT; k++) begin
      expect_memory(rate_line(a, k), "atomic throughput");
      if (k % 2 == 1) expect_state(rate_owner(a), rate_line(a, k), ST_I, "snooped M owner");
    end
  end
  check(lhn_ref::atomic_count(0) - issued == total, $sformatf(
        "%0d Atomics performed by the model, expected %0d", lhn_ref::atomic_count(0) - issued, total
        ));
  check(
      lhn_ref::atomic_count(4) - checked == total, $sformatf(
      "%0d old values checked by the model, expected %0d", lhn_ref::atomic_count(4) - checked, total
      ));
  check(rate_go_flits == total && rate_operands == total && rate_takes == total, $sformatf(
        "%0d GoWrite flits, %0d operands and %0d operand takes for %0d Atomics",
        rate_go_flits,
        rate_operands,
        rate_takes,
        total
        ));
  check(rate_credit_at.num() == 0, $sformatf(
        "%0d atomic credits still held at the end", rate_credit_at.num()));

  // FIGURES
  if (window_start < 0 || window_end <= window_start) begin
    tb_error("atomic throughput: no measured window");
    return;
  end
  rate = real'(total - 2 * RATE_SKIP) / real'(window_end - window_start);
  hold_mean = real'(rate_hold_sum) / real'(rate_takes);
  trip_mean = real'(rate_trip_sum) / real'(rate_takes);
  queue_mean = real'(rate_queue_sum) / real'(rate_takes);
  $display(
      "atomic throughput: %0d Atomics (half misses, half Modified elsewhere) in %0d cycles, %0.3f Atomics a cycle over the %0d completions of cycles %0d to %0d",
      total, busy_cycles, rate, total - 2 * RATE_SKIP, window_start, window_end);
  $display(
      "atomic throughput: credit held %0.2f cycles on average, %0d at most, %0d at least, GoWrite to operand on the ports %0.2f on average (%0d to %0d), operand to ALU take %0.2f on average (%0d to %0d)",
      hold_mean, rate_hold_max, rate_hold_min, trip_mean, rate_trip_min, rate_trip_max, queue_mean,
      rate_queue_min, rate_queue_max);
  $display(
      "atomic throughput: in the window %0.3f DAT-in flits a cycle and %0.3f memory line writes a cycle (the ports allow 1 and 0.5)",
      real'(dat_in_end - dat_in_start) / real'(window_end - window_start),
      real'(writes_end - writes_start) / real'(window_end - window_start));
  $display(
      "atomic throughput: %0d cycles with every credit held and an Atomic's GoWrite due (%0d in the window), %0d GoWrites on the port other than a cycle after their credit",
      rate_credit_wait, wait_end - wait_start, rate_go_late);
  $display("atomic throughput: %0.3f Atomics a cycle allowed by %0d credits at the mean hold",
           real'(ATOMIC_CREDITS) / hold_mean, ATOMIC_CREDITS);
endtask
