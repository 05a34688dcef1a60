// ADMISSION ORDER HELPERS
// Admission to the first home message takes longer than a Retry decision takes to
// reach the RSP port, so a younger request that went after the older one's Retry
// shows admission no earlier than a few cycles before that Retry.
localparam int ORDER_SLACK = 4;
localparam int LINE_GROUP_BASE = 1000;  // sets above those of the filler lines

function automatic line_t order_line(int group, int k);
  return set_line(LINE_GROUP_BASE + group, k);
endfunction

function automatic void order_start();
  u_mon.check_admission_order(1);
  u_mem.read_latency = 20;
endfunction

// Row of the request in the monitor's admission history, once its REQ flit is on the port
task automatic port_index(lhn_request req, int agent, output int index);
  int waited = 0;
  index = -1;
  while (req.port_time < 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 4000, $sformatf("REQ flit of agent %0d", agent))) return;
  end
  wait_cycles(2);
  index = u_mon.last_request(agent, req.line);
  check(index >= 0, $sformatf("the monitor has no record of agent %0d's request", agent));
endtask

function automatic bit check_bit(bit condition, string msg);
  check(condition, msg);
  return condition;
endfunction

// Port cycle at which the request had left its ingress buffer: its Retry or its first sign of admission
function automatic longint left_buffer(int index);
  longint retried = u_mon.retried_at(index);
  return retried >= 0 ? retried : u_mon.admitted_at(index);
endfunction

// A younger request must not show admission while the older one still waits. When the
// older one was admitted rather than retried, only first messages on one line keep
// pipeline order, so that case is checked on one line only.
function automatic void expect_not_passed(int older, int younger, bit same_line, string what);
  longint left = left_buffer(older);
  longint went = u_mon.admitted_at(younger);
  longint retried = u_mon.retried_at(older);
  if (!check_bit(left >= 0 && went >= 0, $sformatf("%s: no sign that both requests left", what)))
    return;
  if (retried >= 0)
    check(went >= retried - ORDER_SLACK, $sformatf(
          "%s: the younger request showed admission at port cycle %0d, the older one was retried at %0d",
          what,
          went,
          retried
          ));
  else if (same_line)
    check(went > left, $sformatf(
          "%s: the younger request showed admission at port cycle %0d, the older one at %0d",
          what,
          went,
          left
          ));
endfunction

task automatic wait_left(lhn_request req, int index, string what, int limit = 2000);
  int waited = 0;
  while (left_buffer(
      index
  ) < 0) begin
    @(posedge clk);
    if (waited_too_long(waited, limit, what)) return;
  end
endtask

// An agent asks again only once the next owner has taken the line from it
task automatic wait_can_ask_again(int agent, line_t line);
  int waited = 0;
  while (!(agents[agent].state(
      line
  ) == ST_I && agents[agent].can_issue(
      line
  ))) begin
    @(posedge clk);
    if (waited_too_long(waited, 2000, $sformatf("agent %0d free to ask again", agent))) return;
  end
endtask

// DIRECTED: HIGH CLASS BEHIND A LOW-CLASS HEAD HELD BY THE HEADROOM
// Seven trackers are free, so the low-class head waits for its Retry while a
// high-class request on its line could allocate at once.
task automatic t_adm_high_behind_low();
  line_t line = order_line(0, 0);
  lhn_request low;
  lhn_request high;
  int low_at;
  int high_at;
  order_start();
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  low = issue(1, REQ_READ_UNIQUE, line, 0);
  port_index(low, 1, low_at);
  wait_cycles(4);
  high = issue(2, REQ_READ_UNIQUE, line, 1);
  port_index(high, 2, high_at);
  wait_filled(low, "fill of the low-class request");
  wait_filled(high, "fill of the high-class request");
  $display(
      "high behind low: low-class REQ at %0d, Retry at %0d, high-class REQ at %0d, admitted at %0d, fills at %0d and %0d",
      u_mon.accepted_at(low_at), u_mon.retried_at(low_at), u_mon.accepted_at(high_at),
      u_mon.admitted_at(high_at), low.fill_time, high.fill_time);
  check(u_mon.retried_at(low_at) >= 0, "the low-class head held by the headroom got no Retry");
  expect_not_passed(low_at, high_at, 1, "high class behind a held low-class head");
  check(low.fill_time < high.fill_time,
        "the high-class request took the line ahead of the older low-class one");
  free_all_trackers();
endtask

// DIRECTED: AN AGENT ASKS AGAIN WHILE AN OLDER HEAD WAITS
// Agents 2 and 5 wait on the line behind the owner's held snoop while agent 1's
// low-class request arrives and waits for the headroom. Agent 2 gets the line, loses
// it to agent 5 and asks again.
task automatic t_adm_ask_again();
  line_t line = order_line(1, 0);
  lhn_request first;
  lhn_request next;
  lhn_request low;
  lhn_request again;
  int low_at;
  int again_at;
  int busy;
  order_start();
  make_dirty(3, line);
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  agents[3].hold_snoops = 1;
  first = issue(2, REQ_READ_UNIQUE, line, 1);
  wait_cycles(4);
  next = issue(5, REQ_READ_UNIQUE, line, 1);
  wait_cycles(40);
  read_trackers_busy(busy);
  check(busy == held_target + 2, $sformatf(
        "%0d trackers allocated with %0d held and two requests in flight", busy, held_target));
  low = issue(1, REQ_READ_UNIQUE, line, 0);
  port_index(low, 1, low_at);
  wait_cycles(8);
  agents[3].hold_snoops = 0;
  wait_filled(first, "fill of agent 2's first request");
  wait_can_ask_again(2, line);
  again = issue(2, REQ_READ_UNIQUE, line, 1);
  port_index(again, 2, again_at);
  wait_filled(next, "fill of agent 5's request");
  wait_filled(low, "fill of the low-class request");
  wait_filled(again, "fill of the request asked again");
  $display(
      "ask again: low-class REQ at %0d, left its buffer at %0d (Retry %0d), second request REQ at %0d, admitted at %0d",
      u_mon.accepted_at(low_at), left_buffer(low_at), u_mon.retried_at(low_at), u_mon.accepted_at(
      again_at), u_mon.admitted_at(again_at));
  check(u_mon.accepted_at(again_at) < left_buffer(low_at),
        "setup: the low-class request left its buffer before agent 2 asked again");
  expect_not_passed(low_at, again_at, 1, "request asked again");
  check(low.fill_time < again.fill_time,
        "the agent that asked again took the line ahead of the older request");
  free_all_trackers();
endtask

// DIRECTED: TWO LINES OF ONE SET AND ANOTHER SET
task automatic t_adm_two_lines_one_set();
  lhn_request held;
  lhn_request younger;
  lhn_request other;
  int held_at;
  int younger_at;
  int other_at;
  order_start();
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  held = issue(1, REQ_READ_SHARED, order_line(2, 0), 0);
  port_index(held, 1, held_at);
  wait_cycles(4);
  younger = issue(2, REQ_READ_SHARED, order_line(2, 1), 1);
  port_index(younger, 2, younger_at);
  wait_cycles(4);
  other = issue(3, REQ_READ_SHARED, order_line(3, 0), 1);
  port_index(other, 3, other_at);
  wait_filled(held, "fill of the held request");
  wait_filled(younger, "fill of the younger request of its set");
  wait_filled(other, "fill of the request on another set");
  $display(
      "two lines: held REQ at %0d, Retry at %0d, same set REQ at %0d admitted at %0d, other set REQ at %0d admitted at %0d",
      u_mon.accepted_at(held_at), u_mon.retried_at(held_at), u_mon.accepted_at(younger_at),
      u_mon.admitted_at(younger_at), u_mon.accepted_at(other_at), u_mon.admitted_at(other_at));
  check(u_mon.retried_at(held_at) >= 0, "the low-class head held by the headroom got no Retry");
  check(u_mon.admitted_at(other_at) >= 0 && u_mon.admitted_at(other_at) < u_mon.retried_at(held_at),
        "the request on another set waited for the held set");
  expect_not_passed(held_at, younger_at, 0, "younger request of the held set");
  free_all_trackers();
endtask

// DIRECTED: AGE STATE ACROSS RESET, REMOVAL AND RE-ENABLE
task automatic t_adm_age_reset();
  lhn_request held;
  lhn_request behind;
  lhn_request gone;
  lhn_request stays;
  lhn_request again;
  lhn_request later;
  int again_at;
  int later_at;
  int first_at;
  int hold_delay = u_mesh.in_delay_max;
  int waited = 0;
  line_t first_line = order_line(4, 2);
  int first_agent = 0;  // the first credit after reset goes to agent 0
  order_start();

  // reset with two requests of one set waiting
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  held = issue(1, REQ_READ_SHARED, order_line(4, 0), 0);
  wait_cycles(4);
  behind = issue(2, REQ_READ_SHARED, order_line(4, 1), 1);
  wait_cycles(30);
  u_mesh.in_delay_min = 0;
  u_mesh.in_delay_max = 0;
  reset_all(5);
  held_target = 0;
  agents[first_agent].force_prio = 0;
  agents[first_agent].request(REQ_READ_SHARED, first_line);
  set_mode(cfg_moesi, cfg_dct, cfg_policy);
  u_mesh.clear_stats();
  while (u_mesh.first_req_after_reset < 0) begin
    @(posedge clk);
    if (waited_too_long(waited, 5000, "first request after reset")) break;
  end
  check(u_mesh.first_req_after_reset == u_mesh.first_crd_after_reset + 1,
        "the first request after reset was not sent in the first allowed cycle");
  u_mesh.in_delay_max = hold_delay;
  wait_idle();
  first_at = u_mon.last_request(first_agent, first_line);
  expect_state(first_agent, first_line, ST_E, "request at the first credit after reset");
  check(u_mon.retried_at(first_at) < 0 && u_mon.admitted_at(first_at) >= 0 && u_mon.admitted_at(
        first_at) - u_mon.accepted_at(first_at) < RETRY_WAIT_CYCLES,
        "the first request after reset waited at its ingress head");
  for (int a = 1; a <= 2; a++) begin
    agents[a].force_prio = 0;
    agents[a].request(REQ_READ_SHARED, order_line(4, a - 1));
  end
  wait_idle();
  check(u_mesh.retry_flits == 0, $sformatf(
        "%0d Retry after reset with the tracker pool free", u_mesh.retry_flits));
  $display("age reset: first request after reset REQ at %0d, admitted at %0d", u_mon.accepted_at(
           first_at), u_mon.admitted_at(first_at));

  // removal of the agent whose request is the oldest of its set
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  gone = issue(4, REQ_READ_SHARED, order_line(5, 0), 0);
  wait_cycles(4);
  stays = issue(5, REQ_READ_SHARED, order_line(5, 1), 1);
  wait_cycles(20);
  agents[4].stop_requests();
  remove_agents(32'h1 << 4);
  wait_filled(stays, "fill of the younger request after the older one's agent was removed", 3000);
  free_all_trackers();
  wait_agent_idle(4);
  wait_agent_out(4);
  agents[4].reset_requests();
  agents[4].resume_requests();
  enable_agents(32'h1 << 4);
  wait_returned_credits(4);
  $display("age reset: removed agent's request %s, younger request filled at %0d",
           gone.fill_time != 0 ? "served" : "refused", stays.fill_time);

  // the enabled agent's slots start clean and keep the order again
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  again = issue(4, REQ_READ_SHARED, order_line(5, 2), 0);
  port_index(again, 4, again_at);
  wait_cycles(4);
  later = issue(6, REQ_READ_SHARED, order_line(5, 3), 1);
  port_index(later, 6, later_at);
  wait_filled(again, "fill of the enabled agent's request");
  wait_filled(later, "fill of the younger request behind it");
  check(u_mon.retried_at(again_at) >= 0, "the enabled agent's low-class head got no Retry");
  expect_not_passed(again_at, later_at, 0, "younger request behind the enabled agent");
  free_all_trackers();
endtask

// REVIEW AO1: TWO HEADS OF ONE LINE EXPIRE TOGETHER
// Every tracker is held, and agent 6's grant is held in the mesh while agents 5 and
// then 3 send requests for one line. Their head timers do not count while the grant
// is out, so both start counting when the resend allocates. Agent 5's request is
// older and must be retried, and own the line, first.
task automatic t_ao1_retry_age();
  line_t line = order_line(6, 0);
  lhn_request background;
  lhn_request older;
  lhn_request younger;
  int older_at;
  int younger_at;
  int grants0;
  int waited = 0;
  order_start();
  agents[6].hold_acks = 1;
  hold_trackers(GENERAL_TRACKERS);
  background = issue(6, REQ_READ_SHARED, fresh_line(), 1);
  wait_retried(background, "Retry with every general tracker held");
  u_mesh.rsp_delay_extra[6] = 60;
  grants0 = u_mon.grant_count();
  free_trackers(1);
  while (u_mon.grant_count() == grants0) begin
    @(posedge clk);
    if (waited_too_long(waited, 500, "CreditGrant after a tracker freed")) break;
  end
  older = issue(5, REQ_READ_UNIQUE, line, 1);
  port_index(older, 5, older_at);
  wait_cycles(20);
  younger = issue(3, REQ_READ_UNIQUE, line, 1);
  port_index(younger, 3, younger_at);
  wait_left(older, older_at, "Retry of the older request");
  wait_left(younger, younger_at, "Retry of the younger request");
  u_mesh.rsp_delay_extra[6] = 0;
  check(background.resend_time > younger.port_time,
        "setup: the grant was used before the younger request arrived");
  free_trackers(2);
  wait_filled(older, "fill of the older request");
  wait_filled(younger, "fill of the younger request");
  $display(
      "AO1: resend on the held grant at %0d, REQ flits at %0d and %0d, Retry at %0d and %0d, fills at %0d and %0d",
      background.resend_time, u_mon.accepted_at(older_at), u_mon.accepted_at(younger_at),
      u_mon.retried_at(older_at), u_mon.retried_at(younger_at), older.fill_time, younger.fill_time);
  if (u_mon.retried_at(younger_at) >= 0)
    check(u_mon.retried_at(older_at) >= 0 && u_mon.retried_at(older_at) < u_mon.retried_at(
          younger_at), "the younger request of the set was retried first");
  check(older.fill_time < younger.fill_time, "the younger request took the line first");
  free_all_trackers();
endtask

// REVIEW AO2: THE OLDER REQUEST IN A SECOND SLOT
// Agent 4's head is a low-class Evict held by the headroom, and its ReadUnique of the
// line waits behind it. Agent 6 completes on the line, loses it to agent 5 and asks again.
task automatic t_ao2_second_slot();
  line_t line = order_line(7, 0);
  line_t evicted = order_line(8, 0);
  lhn_request first;
  lhn_request next;
  lhn_request eviction;
  lhn_request slot;
  lhn_request again;
  int slot_at;
  int again_at;
  order_start();
  do_request(4, REQ_READ_SHARED, evicted);
  make_dirty(2, line);
  hold_trackers(GENERAL_TRACKERS - LOW_CLASS_HEADROOM + 1);
  agents[2].hold_snoops = 1;
  first = issue(6, REQ_READ_UNIQUE, line, 1);
  wait_cycles(4);
  next = issue(5, REQ_READ_UNIQUE, line, 1);
  wait_cycles(40);
  agents[4].force_prio = 0;
  eviction = agents[4].start_eviction(evicted);
  wait_cycles(2);
  slot = issue(4, REQ_READ_UNIQUE, line, 0);
  port_index(slot, 4, slot_at);
  wait_cycles(8);
  agents[2].hold_snoops = 0;
  wait_filled(first, "fill of the first request");
  wait_can_ask_again(6, line);
  again = issue(6, REQ_READ_UNIQUE, line, 1);
  wait_filled(next, "fill of agent 5's request");
  port_index(again, 6, again_at);
  wait_filled(slot, "fill of the request in the second slot", 5000);
  wait_filled(again, "fill of the request asked again", 5000);
  $display(
      "AO2: Evict retried %0d times, second-slot REQ at %0d, left at %0d, request asked again REQ at %0d, admitted at %0d",
      eviction.retries, u_mon.accepted_at(slot_at), left_buffer(slot_at), u_mon.accepted_at(
      again_at), u_mon.admitted_at(again_at));
  check(u_mon.accepted_at(again_at) < left_buffer(slot_at),
        "setup: the second-slot request left before agent 6 asked again");
  expect_not_passed(slot_at, again_at, 1, "request asked again behind a second slot");
  check(slot.fill_time < again.fill_time,
        "the agent that asked again took the line ahead of the older request in a second slot");
  free_all_trackers();
endtask

// REVIEW AO3: EACH PAIR ALREADY HAS A RETRY QUEUED
// The queue holds agent 3 then agent 5, each with one background retry. Agent 5 then
// sends O for the line and agent 3 the younger Y.
task automatic t_ao3_pair_queued();
  line_t line = order_line(9, 0);
  lhn_request back_b;
  lhn_request back_a;
  lhn_request older;
  lhn_request younger;
  int older_at;
  int younger_at;
  order_start();
  hold_trackers(GENERAL_TRACKERS);
  back_b = issue(3, REQ_READ_SHARED, fresh_line(), 1);
  wait_retried(back_b, "Retry of agent 3's background request");
  back_a = issue(5, REQ_READ_SHARED, fresh_line(), 1);
  wait_retried(back_a, "Retry of agent 5's background request");
  older = issue(5, REQ_READ_UNIQUE, line, 1);
  port_index(older, 5, older_at);
  wait_cycles(8);
  younger = issue(3, REQ_READ_UNIQUE, line, 1);
  port_index(younger, 3, younger_at);
  wait_cycles(200);
  free_trackers(1);
  wait_filled(older, "fill of O");
  wait_filled(younger, "fill of Y");
  $display(
      "AO3: O REQ at %0d (Retry %0d, %0d retries), Y REQ at %0d (Retry %0d, %0d retries), fills at %0d and %0d",
      u_mon.accepted_at(older_at), u_mon.retried_at(older_at), older.retries, u_mon.accepted_at(
      younger_at), u_mon.retried_at(younger_at), younger.retries, older.fill_time,
      younger.fill_time);
  check(older.fill_time < younger.fill_time, "Y took the line ahead of the older O");
  free_all_trackers();
endtask

// REVIEW AO4: THE LATER GRANT'S RESEND ARRIVES FIRST
// Agents 5 and then 3 are retried for one line, and agent 5's grant is held in the mesh.
task automatic t_ao4_resend_order();
  line_t line = order_line(10, 0);
  lhn_request older;
  lhn_request younger;
  order_start();
  hold_trackers(GENERAL_TRACKERS);
  older = issue(5, REQ_READ_UNIQUE, line, 1);
  wait_retried(older, "Retry of the older request");
  younger = issue(3, REQ_READ_UNIQUE, line, 1);
  wait_retried(younger, "Retry of the younger request");
  u_mesh.rsp_delay_extra[5] = 100;
  free_trackers(2);
  wait_filled(older, "fill of the older request", 3000);
  wait_filled(younger, "fill of the younger request", 3000);
  u_mesh.rsp_delay_extra[5] = 0;
  $display("AO4: resends at %0d (older) and %0d (younger), fills at %0d and %0d",
           older.resend_time, younger.resend_time, older.fill_time, younger.fill_time);
  // A slice may also hold the later grant back until the earlier resend allocated.
  if (younger.resend_time < older.resend_time)
    $display("AO4: the resend on the later grant arrived first");
  else $display("AO4: the later grant came after the earlier grant's resend");
  check(older.fill_time < younger.fill_time,
        "the resend on the later grant took the line ahead of the earlier grant");
  free_all_trackers();
endtask

// REVIEW AO5: A HIGH-CLASS OLDEST HEAD UNDER STREAMING RETRIES
// Agents 8 to 31 stream low-class ReadShared misses with CompAck 400 cycles late. That
// keeps more trackers taken than the low class may have, so low-class heads count,
// the retry queue stays busy and grants are out. Agent 1 then asks in the high class
// for a line that agent 7 holds dirty, and agents 2 and 3 follow on its set.
//
// Bound: the head's own 64 cycles, at most 31 heads retried ahead of it one a cycle,
// and a retry queue of at most 64 (agent, class) pairs with one retry each, drained
// at one grant per freed tracker. With a tracker freed every R cycles on average,
// measured over the 1,000 cycles before the request, the head leaves its buffer
// within 64 + 31 + 64 * R cycles of its REQ flit.
task automatic t_ao5_high_oldest();
  line_t line = order_line(11, 0);
  lhn_request oldest;
  lhn_request follower[2];
  int oldest_at = -1;
  int follower_at[2];
  int retries0;
  int queued_min;
  int release_interval;
  int bound;
  longint beats0;
  longint cycle0;
  longint lines_read;
  longint waited;
  string how;
  order_start();
  make_dirty(7, line);
  u_mem.read_latency = 120;
  for (int a = FILLER_FIRST; a < NUM_AGENTS; a++) begin
    agents[a].capacity = 1_000_000;
    agents[a].force_prio = 0;
    agents[a].ack_delay = 400;
    agents[a].stream_next = line_t'(42'h0_0140_0000 + a);
    agents[a].stream_stride = NUM_AGENTS;
    agents[a].stream_on = 1;
  end
  wait_cycles(3000);
  retries0 = u_mon.retry_count();
  beats0   = u_mem.r_beats;
  cycle0   = cycle;
  wait_cycles(1000);
  lines_read = (u_mem.r_beats - beats0) / 2;
  check(u_mon.retry_count() > retries0, "setup: no Retry under the streaming load");
  release_interval = lines_read == 0 ? 1000 : int'((cycle - cycle0 + lines_read - 1) / lines_read);
  bound = 64 + 31 + 64 * release_interval;
  oldest = issue(1, REQ_READ_UNIQUE, line, 1);
  queued_min = u_mon.retries_waiting();
  fork
    begin
      port_index(oldest, 1, oldest_at);
      wait_cycles(4);
      follower[0] = issue(2, REQ_READ_SHARED, order_line(11, 1), 0);
      port_index(follower[0], 2, follower_at[0]);
      wait_cycles(4);
      follower[1] = issue(3, REQ_READ_SHARED, order_line(11, 2), 1);
      port_index(follower[1], 3, follower_at[1]);
    end
    begin
      int spent = 0;
      while (oldest.port_time < 0 || (spent < bound + 200 && (oldest_at < 0 || left_buffer(
          oldest_at
      ) < 0))) begin
        @(posedge clk);
        if (oldest.port_time >= 0) spent++;
        if (u_mon.retries_waiting() < queued_min) queued_min = u_mon.retries_waiting();
      end
    end
  join
  waited = left_buffer(oldest_at) < 0 ? -1 : left_buffer(oldest_at) - u_mon.accepted_at(oldest_at);
  if (u_mon.retried_at(oldest_at) >= 0) how = "Retry";
  else how = "admitted";
  for (int a = FILLER_FIRST; a < NUM_AGENTS; a++) agents[a].stream_on = 0;
  wait_filled(oldest, "fill of the oldest head", 20000);
  for (int i = 0; i < 2; i++)
    wait_filled(follower[i], "fill of a younger request of its set", 20000);
  $display(
      "AO5: oldest head left its buffer %0d cycles after its REQ flit (%s, bound %0d with a tracker freed every %0d cycles), at least %0d retried requests waiting for a grant or resend in every cycle until then",
      waited, how, bound, release_interval, queued_min);
  check(queued_min > 0, "setup: the retry queue emptied while the oldest head waited");
  check(waited >= 0 && waited <= bound, $sformatf(
        "the oldest head of its set waited %0d cycles, bound %0d", waited, bound));
  for (int i = 0; i < 2; i++)
    expect_not_passed(oldest_at, follower_at[i], 0, "younger request behind the oldest head");
  for (int a = FILLER_FIRST; a < NUM_AGENTS; a++) agents[a].ack_delay = 0;
endtask
