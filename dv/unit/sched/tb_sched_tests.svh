task automatic set_defaults();
  spec_en <= 1'b0;
  risk_defaults();
  port_entry_cap <= '{default: (ENTRY_W + 1)'(NUM_ENTRIES)};
  entry_reserve <= '0;
  grant_pct = 100;
  abort_pct = 0;
  other_pct = 0;
  done_ready_pct = 100;
  action_ready_pct = 100;
  ack_pct = 20;
  ack_enable = 1'b1;
  window_bytes = 8000;
  tight_wire = 1'b0;
  enq_hold = 1'b0;
  install_block_cap = 256;
  meas_start = NO_CYCLE;
  meas_end = 0;
endtask

function automatic int ent_aborts_pending();
  int count;
  count = 0;
  for (int e = 0; e < NUM_ENTRIES; e++) begin
    count += ent_aborts[e];
  end
  return count;
endfunction

task automatic expect_fate(input int e, input fate_e fate, input outcome_e outcome);
  check(e >= 0, "no free entry");
  plan[e].fate = fate;
  plan[e].outcome = outcome;
endtask

task automatic bad_trigger(input int session, output int e);
  plan_t p;
  p = simple_plan(session, 1);
  p.good0 = 1'b0;
  e = add_trigger(p);
endtask

// orders and host segments of one session leave in arrival order
task automatic test_basic();
  int e;
  do_reset();
  set_defaults();
  install(3, 1'b0, 4000, 64, 0, 0, 0);
  for (int i = 0; i < 6; i++) begin
    e = add_trigger(simple_plan(3, 10 + i));
    if (i % 2 == 1) begin
      add_hseg(3, 100 + i * 200);
    end
    repeat (2) @(posedge clk);
  end
  wait_quiet(4000);
  check(sent_count == 6 && hseg_sent == 3, $sformatf(
        "basic: %0d sent, %0d host", sent_count, hseg_sent));
  check_all_final();
endtask

// four always-ready sessions on one port take turns
task automatic test_fairness();
  int e;
  int seen[NUM_SESSIONS];
  do_reset();
  set_defaults();
  window_bytes = 60000;
  for (int s = 0; s < 4; s++) begin
    install(s, 1'b0, 0, 64, 0, 0, 0);
  end
  for (int i = 0; i < 8; i++) begin
    for (int s = 0; s < 4; s++) begin
      e = add_trigger(simple_plan(s, 16));
    end
  end
  repeat (80) @(posedge clk);
  for (int s = 0; s < 4; s++) begin
    open_window(s, 60000);
  end
  wait_quiet(20000);
  check(sent_count == 32, "fairness: all sent");
  for (int s = 0; s < 4; s++) begin
    seen[s] = 0;
  end
  for (int i = 0; i < 16; i++) begin
    seen[grant_log[i]]++;
  end
  for (int s = 0; s < 4; s++) begin
    check(seen[s] >= 3 && seen[s] <= 5, $sformatf(
          "fairness: session %0d has %0d of the first 16 grants", s, seen[s]));
  end
  check(max_new_outstanding[0] == 2, "fairness: two frames never outstanding");
  check_all_final();
endtask

// session, port and reserve caps send the excess to the backlog
task automatic test_caps();
  int e;
  do_reset();
  set_defaults();
  install(5, 1'b1, 0, 2, 0, 0, 0);
  install(7, 1'b0, 4000, 64, 0, 0, 0);
  for (int i = 0; i < 5; i++) begin
    e = add_trigger(simple_plan(5, 2));
    if (i >= 2) begin
      expect_fate(e, FATE_RETIRE, OUT_BACKLOG);
    end
    repeat (6) @(posedge clk);
  end
  bad_trigger(5, e);
  repeat (6) @(posedge clk);
  for (int i = 0; i < 4; i++) begin
    e = add_trigger(simple_plan(7, 3));
    repeat (6) @(posedge clk);
  end
  wait_quiet(4000);
  check(retire_count[OUT_BACKLOG] == 3 && unlink_count == 1 && sent_count == 4,
        "caps: session cap backlog");
  open_window(5, 4000);
  wait_quiet(4000);
  check(sent_count == 6, "caps: capped session sends after the window opens");

  // port share
  port_entry_cap[0] <= (ENTRY_W + 1)'(3);
  install(8, 1'b0, 0, 64, 0, 0, 0);
  for (int i = 0; i < 5; i++) begin
    e = add_trigger(simple_plan(8, 2));
    if (i >= 3) begin
      expect_fate(e, FATE_RETIRE, OUT_BACKLOG);
    end
    repeat (6) @(posedge clk);
  end
  wait_quiet(4000);
  check(retire_count[OUT_BACKLOG] == 5, "caps: port cap backlog");

  // reserve: three linked entries already, 62 reserved leaves room for none
  entry_reserve <= ENTRY_W'(62);
  install(9, 1'b1, 0, 64, 0, 0, 0);
  e = add_trigger(simple_plan(9, 2));
  expect_fate(e, FATE_RETIRE, OUT_BACKLOG);
  wait_quiet(4000);
  check(retire_count[OUT_BACKLOG] == 6, "caps: reserve backlog");
  entry_reserve <= '0;
  port_entry_cap[0] <= (ENTRY_W + 1)'(NUM_ENTRIES);
  open_window(8, 4000);
  wait_quiet(4000);
  check(sent_count == 9, "caps: port-capped session drains");
  check_all_final();
endtask

// With the action dones stopped, as behind a stalled host stream, retires
// wait, while orders keep leaving with their dones taken and a takeover
// copy is still moved to its new session.
task automatic test_action_stall();
  int e;
  plan_t p;
  int sent_before;
  do_reset();
  set_defaults();
  install(11, 1'b0, 4000, 64, 0, 0, 0);
  install(12, 1'b1, 4000, 64, 0, 0, 0);
  action_ready_pct = 0;
  for (int i = 0; i < 8; i++) begin
    p = simple_plan(i % 2 == 0 ? 11 : 12, 2);
    p.malformed = 1'b1;
    e = add_trigger(p);
    repeat (4) @(posedge clk);
  end
  repeat (200) @(posedge clk);
  check(retire_count[OUT_MALFORMED] == 0, $sformatf(
        "action stall: %0d retires taken with the action dones stopped",
        retire_count[OUT_MALFORMED]));
  check(done_valid && done.kind == DONE_RETIRE, "action stall: no retire waits");
  for (int s = 20; s < 24; s++) begin
    install(s, 1'(s % 2), 4000, 64, 0, 0, 0);
  end
  sent_before = sent_count;
  for (int i = 0; i < 12; i++) begin
    e = add_trigger(simple_plan(20 + i % 4, 10));
    repeat (6) @(posedge clk);
  end
  repeat (3000) @(posedge clk);
  check(sent_count == sent_before + 12, $sformatf(
        "action stall: %0d of 12 orders sent with the action dones stopped",
        sent_count - sent_before));

  // a copy that takes over for another session is moved to that queue
  p = simple_plan(20, 2);
  p.good0 = 1'b0;
  p.verdict0 = cycle + 12;
  p.has_copy1 = 1'b1;
  p.session1 = 21;
  p.present1 = cycle + 2;
  p.fields1 = cycle + 4;
  p.verdict1 = cycle + 20;
  p.good1 = 1'b1;
  p.unordered = 1'b1;
  e = add_trigger(p);
  repeat (2000) @(posedge clk);
  check(sent_count == sent_before + 13 && session_sends[21] == 4, $sformatf(
        "action stall: the moved trigger was not sent, %0d sends on session 21",
        session_sends[21]));
  check(retire_count[OUT_MALFORMED] == 0, "action stall: a retire was taken while stopped");
  action_ready_pct = 100;
  wait_quiet(4000);
  check(retire_count[OUT_MALFORMED] == 8, $sformatf(
        "action stall: %0d of 8 retires after the stop", retire_count[OUT_MALFORMED]));
  check_all_final();
endtask

// retire reasons that depend on the trigger or the session
task automatic test_retire();
  int e;
  plan_t p;
  do_reset();
  set_defaults();
  install(9, 1'b0, 4000, 64, 0, 0, 0);
  p = simple_plan(9, 2);
  p.malformed = 1'b1;
  e = add_trigger(p);
  p = simple_plan(9, 2);
  p.patch_cnt = int'(tpl_info[2].slots) + 1;
  e = add_trigger(p);
  e = add_trigger(simple_plan(9, 5));
  e = add_trigger(simple_plan(40, 2));
  e = add_trigger(simple_plan(9, 7));
  bad_trigger(9, e);
  wait_quiet(4000);
  check(
      retire_count[OUT_MALFORMED] == 2 && retire_count[OUT_TPL_DISABLED] == 1
          && retire_count[OUT_NO_SESSION] == 1 && sent_count == 1 && unlink_count == 1,
      "retire: reasons");

  // retired although enqueued into an empty queue after a good verdict
  enq_hold = 1'b1;
  p = simple_plan(9, 2);
  p.malformed = 1'b1;
  e = add_trigger(p);
  repeat (10) @(posedge clk);
  enq_hold = 1'b0;
  wait_quiet(4000);
  enq_hold = 1'b1;
  e = add_trigger(simple_plan(9, 5));
  repeat (10) @(posedge clk);
  enq_hold = 1'b0;
  wait_quiet(4000);
  check(retire_count[OUT_MALFORMED] == 3 && retire_count[OUT_TPL_DISABLED] == 2 && sent_count == 1,
        "retire: reasons after a good verdict");

  // stale
  install(10, 1'b1, 0, 64, 50, 0, 0);
  for (int i = 0; i < 2; i++) begin
    e = add_trigger(simple_plan(10, 2));
    expect_fate(e, FATE_RETIRE, OUT_STALE);
  end
  repeat (120) @(posedge clk);
  open_window(10, 4000);
  wait_quiet(4000);
  check(retire_count[OUT_STALE] == 2, "retire: stale");
  check_all_final();
endtask

// Held triggers that join a queue together once the session is in the
// named state, each expected with the first outcome that applies of
// OUT_MALFORMED, OUT_REMOVED, OUT_NO_SESSION, OUT_CLOSING, OUT_TPL_DISABLED,
// OUT_RISK and OUT_STALE.
task automatic order_case(input int session, input bit stale, input outcome_e state_outcome,
                          input outcome_e good_outcome);
  int e;
  plan_t p;
  p = simple_plan(session, 2);
  p.malformed = 1'b1;
  e = add_trigger(p);
  expect_fate(e, FATE_RETIRE, OUT_MALFORMED);
  p = simple_plan(session, 2);
  p.patch_cnt = int'(tpl_info[2].slots) + 1;
  e = add_trigger(p);
  expect_fate(e, FATE_RETIRE, OUT_MALFORMED);
  e = add_trigger(simple_plan(session, 5));
  expect_fate(e, FATE_RETIRE, state_outcome);
  e = add_trigger(simple_plan(session, 2));
  expect_fate(e, FATE_RETIRE, good_outcome);
  repeat (stale ? 60 : 10) @(posedge clk);
endtask

task automatic test_outcome_order();
  do_reset();
  set_defaults();
  ack_enable = 1'b0;
  enq_hold = 1'b1;

  // not installed, and not installed after a close
  order_case(63, 1'b0, OUT_NO_SESSION, OUT_NO_SESSION);
  install(25, 1'b0, 4000, 64, 0, 0, 0);
  close_session(25);
  remove(25);
  release_removed(25);
  order_case(25, 1'b0, OUT_NO_SESSION, OUT_NO_SESSION);
  enq_hold = 1'b0;
  wait_quiet(4000);

  // closing, with stale triggers
  enq_hold = 1'b1;
  install(20, 1'b0, 4000, 64, 30, 0, 0);
  close_session(20);
  order_case(20, 1'b1, OUT_CLOSING, OUT_CLOSING);
  enq_hold = 1'b0;
  wait_quiet(4000);

  // removal in progress, with stale triggers
  enq_hold = 1'b1;
  install(21, 1'b1, 4000, 64, 30, 0, 0);
  remove(21);
  order_case(21, 1'b1, OUT_REMOVED, OUT_REMOVED);
  enq_hold = 1'b0;
  wait_quiet(4000);

  // open session, stale triggers
  enq_hold = 1'b1;
  install(22, 1'b0, 4000, 64, 30, 0, 0);
  order_case(22, 1'b1, OUT_TPL_DISABLED, OUT_STALE);
  enq_hold = 1'b0;
  wait_quiet(4000);

  check(retire_count[OUT_MALFORMED] == 10 && retire_count[OUT_NO_SESSION] == 4
          && retire_count[OUT_CLOSING] == 2 && retire_count[OUT_REMOVED] == 2
          && retire_count[OUT_TPL_DISABLED] == 1 && retire_count[OUT_STALE] == 1,
        "outcome order: retire counts");
  check_all_final();
endtask

// remove and close retire the queue once each verdict is good
task automatic test_remove_close();
  int e;
  int removed[$];
  do_reset();
  set_defaults();
  install(12, 1'b0, 0, 64, 0, 0, 0);
  for (int i = 0; i < 3; i++) begin
    e = add_trigger(simple_plan(12, 2));
    removed.push_back(e);
  end
  bad_trigger(12, e);
  add_hseg(12, 300);
  repeat (30) @(posedge clk);
  remove(12);
  foreach (removed[i]) begin
    expect_fate(removed[i], FATE_RETIRE, OUT_REMOVED);
  end
  order_list[12].delete();
  repeat (10) @(posedge clk);
  // the session stays installed until the release, so a trigger that joins
  // the queue meanwhile is retired as removed
  e = add_trigger(simple_plan(12, 2));
  wait_quiet(4000);
  check(retire_count[OUT_REMOVED] == 4 && retire_count[OUT_NO_SESSION] == 0 && unlink_count == 1,
        $sformatf("remove: queue retired, %0d removed and %0d not installed",
                  retire_count[OUT_REMOVED], retire_count[OUT_NO_SESSION]));
  for (int k = 0; k < HSEG_SLOTS; k++) begin
    check(!hslot_busy[0][k], "remove: host segment not released");
  end

  install(13, 1'b1, 0, 64, 0, 0, 0);
  for (int i = 0; i < 2; i++) begin
    e = add_trigger(simple_plan(13, 2));
    expect_fate(e, FATE_RETIRE, OUT_CLOSING);
  end
  repeat (20) @(posedge clk);
  close_session(13);
  wait_quiet(4000);
  check(retire_count[OUT_CLOSING] == 2, "close: queue retired");
  check_all_final();
endtask

// a trigger that reaches the head while a removal is in progress is retired
// as removed, even when its verdict comes after the release, and one that
// reaches the head after the release finds the session uninstalled
task automatic test_remove_release();
  int e;
  int slow;
  int behind;
  plan_t p;
  do_reset();
  set_defaults();
  install(14, 1'b1, 0, 64, 0, 0, 0);
  e = add_trigger(simple_plan(14, 2));
  repeat (20) @(posedge clk);
  remove(14);
  expect_fate(e, FATE_RETIRE, OUT_REMOVED);
  order_list[14].delete();
  repeat (10) @(posedge clk);
  for (int i = 0; i < 2; i++) begin
    e = add_trigger(simple_plan(14, 3));
    repeat (3) @(posedge clk);
  end
  repeat (30) @(posedge clk);
  p = simple_plan(14, 4);
  p.verdict0 = cycle + 200;
  p.promise = p.verdict0;
  slow = add_trigger(p);
  repeat (10) @(posedge clk);
  behind = add_trigger(simple_plan(14, 3));
  expect_fate(behind, FATE_RETIRE, OUT_NO_SESSION);
  repeat (40) @(posedge clk);
  check(retire_count[OUT_REMOVED] == 3, $sformatf(
        "remove: %0d of 3 triggers retired as removed before the release",
        retire_count[OUT_REMOVED]));
  release_removed(14);
  e = add_trigger(simple_plan(14, 5));
  repeat (200) @(posedge clk);
  wait_quiet(4000);
  check(plan[slow].outcome == OUT_REMOVED, "remove: slow trigger expected as removed");
  check(retire_count[OUT_REMOVED] == 4 && retire_count[OUT_NO_SESSION] == 2, $sformatf(
        "remove: %0d removed and %0d not installed after the release",
        retire_count[OUT_REMOVED], retire_count[OUT_NO_SESSION]));
  check_all_final();
endtask

// an enqueue meets the return of an aborted frame and the frame behind it
task automatic test_return_append();
  int e;
  plan_t p;
  do_reset();
  set_defaults();
  tight_wire = 1'b1;
  window_bytes = 60000;
  install(33, 1'b0, 60000, 64, 0, 0, 0);
  for (int round = 0; round < 4; round++) begin
    for (int i = 0; i < 5; i++) begin
      e = add_trigger(simple_plan(33, 40 + i));
    end
    repeat (12) @(posedge clk);
    fail_pairs = 1;
    p = simple_plan(33, 30 + round);
    p.enq_on_abort = 1'b1;
    e = add_trigger(p);
    wait_quiet(8000);
    check(fail_pairs == 0 && ent_final[e], $sformatf("return append: round %0d left unfinished", round));
  end
  check(sent_count == 24 && abort_count >= 4, $sformatf(
        "return append: %0d sent and %0d aborts", sent_count, abort_count));
  check(return_append_hits >= 4, $sformatf(
        "return append: an enqueue met a returned pair %0d times", return_append_hits));
  check_all_final();
endtask

// a head action pops a queue of two in the cycle after an append, so the
// new second node is still in the pending link
task automatic test_pending_link();
  int e;
  int verdict;
  plan_t p;
  do_reset();
  set_defaults();
  install(34, 1'b1, 4000, 64, 0, 0, 0);
  close_session(34);
  for (int delay = 0; delay < 12; delay++) begin
    verdict = cycle + 30;
    for (int i = 0; i < 2; i++) begin
      p = simple_plan(34, 2);
      p.verdict0 = verdict;
      p.promise = verdict;
      e = add_trigger(p);
      expect_fate(e, FATE_RETIRE, OUT_CLOSING);
    end
    p = simple_plan(34, 2);
    p.verdict0 = verdict;
    p.promise = verdict;
    p.enq_at = verdict + delay;
    e = add_trigger(p);
    expect_fate(e, FATE_RETIRE, OUT_CLOSING);
    repeat (40) @(posedge clk);
    wait_quiet(4000);
  end
  check(retire_count[OUT_CLOSING] == 36, $sformatf(
        "pending link: %0d of 36 retired as closing", retire_count[OUT_CLOSING]));
  check(link_pop_hits > 0, "pending link: no pop met a pending link at the second node");
  check_all_final();
endtask

// a takeover copy for another session moves the entry to that queue
task automatic test_switch();
  int e;
  plan_t p;
  do_reset();
  set_defaults();
  install(20, 1'b0, 4000, 64, 0, 0, 0);
  install(21, 1'b1, 4000, 64, 0, 0, 0);
  p = simple_plan(20, 2);
  p.good0 = 1'b0;
  p.verdict0 = cycle + 12;
  p.has_copy1 = 1'b1;
  p.session1 = 21;
  p.present1 = cycle + 2;
  p.fields1 = cycle + 4;
  p.verdict1 = cycle + 20;
  p.good1 = 1'b1;
  p.unordered = 1'b1;
  e = add_trigger(p);
  e = add_trigger(simple_plan(21, 3));
  wait_quiet(4000);
  check(session_sends[21] == 2 && session_sends[20] == 0, "switch: sent on the new session");
  check_all_final();
endtask

// aborted frames roll issue_nxt back and go again
task automatic test_rollback();
  int e;
  do_reset();
  set_defaults();
  abort_pct = 35;
  install(25, 1'b1, 8000, 64, 0, 0, 0);
  install(26, 1'b1, 8000, 64, 0, 0, 0);
  for (int i = 0; i < 12; i++) begin
    e = add_trigger(simple_plan(25 + i % 2, 10 + i));
    if (i % 4 == 0) begin
      add_hseg(26, 64 + i);
    end
    repeat (3) @(posedge clk);
  end
  wait_quiet(8000);
  check(sent_count == 12 && hseg_sent == 3 && abort_count > 0, "rollback: all sent after aborts");
  check_all_final();

  // aborts of frames with a good verdict while the next frame of the
  // session is already granted or offered
  for (int i = 0; i < 40; i++) begin
    e = add_trigger(simple_plan(25, 10 + i % 8));
    if (i % 8 == 3) begin
      add_hseg(25, 40 + i);
    end
  end
  wait_quiet(20000);
  check(sent_count == 52 && hseg_sent == 8, $sformatf(
        "rollback: %0d sent and %0d host segments after aborts behind frames", sent_count, hseg_sent
        ));
  check(pipelined[1] > 0, "rollback: no frame issued behind another of its session");
  check_all_final();
endtask

// speculation: early issue, abort on a bad verdict, takeover resend
task automatic test_speculation();
  int early;
  int late;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  @(posedge clk);
  install(30, 1'b0, 8000, 64, 0, 0, 0);
  p = simple_plan(30, 40);
  p.fields0 = cycle + 2;
  p.verdict0 = cycle + 40;
  p.promise = p.verdict0;
  p.good0 = 1'b0;
  p.has_copy1 = 1'b1;
  p.present1 = cycle + 1;
  p.fields1 = cycle + 3;
  p.verdict1 = cycle + 50;
  p.good1 = 1'b1;
  early = add_trigger(p);
  p = simple_plan(30, 40);
  p.verdict0 = cycle + 400;
  p.promise = p.verdict0;
  late = add_trigger(p);
  repeat (450) @(posedge clk);
  wait_quiet(4000);
  check(abort_count >= 1 && sent_count == 2, "speculation: abort and resend");
  check(first_grant[early] < plan[early].verdict0, "speculation: no early issue");
  check(first_grant[late] > plan[early].verdict1 + 100, "speculation: late verdict issued at once");
  check_all_final();
endtask

// token bucket: one token a visit after a burst of 2
task automatic test_throttle();
  int e;
  int start;
  do_reset();
  set_defaults();
  install(33, 1'b0, 30000, 64, 0, 64, 2);
  window_bytes = 30000;
  start = cycle;
  for (int i = 0; i < 8; i++) begin
    e = add_trigger(simple_plan(33, 2));
  end
  wait_quiet(8000);
  check(sent_count == 8, "throttle: all sent");
  check(grant_log.size() == 8, "throttle: grants");
  check(cycle - start >= (8 - 2 - 1) * REFILL_CYCLES, "throttle: faster than the token rate");
  check_all_final();
endtask

// a quarter token a visit gives one order every 256 cycles after the first
task automatic test_token_fraction();
  int entries[$];
  int spread;
  do_reset();
  set_defaults();
  install(36, 1'b1, 30000, 64, 0, 16, 1);
  window_bytes = 30000;
  for (int i = 0; i < 5; i++) begin
    entries.push_back(add_trigger(simple_plan(36, 2)));
  end
  repeat (1200) @(posedge clk);
  wait_quiet(8000);
  check(sent_count == 5, "token fraction: all sent");
  spread = first_grant[entries[4]] - first_grant[entries[0]];
  check(spread >= 4 * 256 - REFILL_CYCLES && spread <= 4 * 256 + REFILL_CYCLES + 8, $sformatf(
        "token fraction: five orders spread over %0d cycles", spread));
  check_all_final();
endtask

// A rate of 4 refills a sixteenth of a token every 64 cycles, so one order
// leaves every 1,024 cycles at any number of sessions. The session number
// fits the layout sizes.
task automatic test_token_period();
  int entries[$];
  int gap;
  do_reset();
  set_defaults();
  install(3, 1'b1, 30000, 16, 0, 4, 1);
  window_bytes = 30000;
  for (int i = 0; i < 4; i++) begin
    entries.push_back(add_trigger(simple_plan(3, 2)));
  end
  repeat (3 * 1024) @(posedge clk);
  wait_quiet(8000);
  check(sent_count == 4, "token period: all sent");
  for (int i = 1; i < 4; i++) begin
    gap = first_grant[entries[i]] - first_grant[entries[i-1]];
    check(gap >= 1024 - REFILL_CYCLES && gap <= 1024 + REFILL_CYCLES, $sformatf(
          "token period: %0d cycles between orders %0d and %0d, expected 1024", gap, i - 1, i));
  end
  check_all_final();
endtask

// an aborted order keeps its token spent
task automatic test_token_abort();
  int grants;
  do_reset();
  set_defaults();
  install(35, 1'b0, 30000, 64, 0, 8, 2);
  window_bytes = 30000;
  abort_pct = 100;
  for (int i = 0; i < 2; i++) begin
    void'(add_trigger(simple_plan(35, 2)));
  end
  repeat (150) @(posedge clk);
  grants = grant_log.size();
  check(grants >= 2 && abort_count + ent_aborts_pending() >= 1, "token abort: no abort seen");
  repeat (300) @(posedge clk);
  check(grant_log.size() == grants, $sformatf(
        "token abort: %0d grants after the tokens were spent", grant_log.size() - grants));
  abort_pct = 0;
  repeat (1200) @(posedge clk);
  wait_quiet(8000);
  check(sent_count == 2, "token abort: both sent once tokens came back");
  check_all_final();
endtask

// a bucket of 128 tokens, so the low six bits of the burst are zero
task automatic test_deep_burst();
  do_reset();
  set_defaults();
  install(34, 1'b0, 60000, 64, 0, 1, 128);
  window_bytes = 60000;
  for (int i = 0; i < 40; i++) begin
    void'(add_trigger(simple_plan(34, 2)));
  end
  wait_quiet(8000);
  check(sent_count == 40, "deep burst: all sent");
  check(grant_log.size() == 40, "deep burst: grants");
  check_all_final();
endtask

// Cycles from the posedge that first samples the last head condition to the
// posedge that first samples the offer.
task automatic offer_delay(input int e, input bit port, input bit spec, output int delay);
  int cond_at;
  int offer_at;
  bit enqueued;
  cond_at  = -1;
  offer_at = -1;
  enqueued = 1'b0;
  while (offer_at < 0) begin
    ent_status_t  st;
    copy_status_t active;
    @(posedge clk);
    st = ent_status[e];
    active = st.copy[st.active_copy];
    enqueued = enqueued || (enq_valid && int'(enq.entry) == e);
    if (cond_at < 0 && enqueued && active.fields_in && !st.exact_pend
        && (spec || (active.vrd_known && active.vrd_good))) begin
      cond_at = cycle;
    end
    if (tx_req_valid[port] && !tx_req[port].is_hseg && int'(tx_req[port].entry) == e) begin
      offer_at = cycle;
    end
    check(cycle < meas_end, "latency: no offer");
  end
  check(cond_at >= 0, "latency: offer before the head's conditions");
  delay = offer_at - cond_at;
endtask

// an idle port offers a head two cycles after its last condition turns true
task automatic test_latency();
  int e;
  int delay;
  plan_t p;
  do_reset();
  set_defaults();
  meas_end = cycle + 4000;
  install(44, 1'b1, 8000, 64, 0, 0, 0);

  // verdict last
  p = simple_plan(44, 2);
  p.verdict0 = cycle + 30;
  p.promise = p.verdict0;
  e = add_trigger(p);
  offer_delay(e, 1'b1, 1'b0, delay);
  check(delay == 2, $sformatf("latency: %0d cycles from the verdict to the offer", delay));
  wait_quiet(4000);

  // enqueue last
  enq_hold = 1'b1;
  e = add_trigger(simple_plan(44, 2));
  repeat (12) @(posedge clk);
  enq_hold = 1'b0;
  offer_delay(e, 1'b1, 1'b0, delay);
  check(delay == 2, $sformatf("latency: %0d cycles from the enqueue to the offer", delay));
  wait_quiet(4000);

  // exact-table result last
  p = simple_plan(44, 2);
  p.exact_until = cycle + 25;
  e = add_trigger(p);
  offer_delay(e, 1'b1, 1'b0, delay);
  check(delay == 2, $sformatf("latency: %0d cycles from the exact result to the offer", delay));
  wait_quiet(4000);

  // fields last, speculative
  spec_en <= 1'b1;
  tpl_info[41].len <= TPL_LEN_W'(256);
  tpl_info[41].enabled <= 1'b1;
  @(posedge clk);
  p = simple_plan(44, 41);
  p.fields0 = cycle + 20;
  p.verdict0 = cycle + 60;
  p.promise = p.verdict0;
  e = add_trigger(p);
  offer_delay(e, 1'b1, 1'b1, delay);
  check(delay == 2, $sformatf("latency: %0d cycles from the fields to the speculative offer", delay
        ));
  wait_quiet(4000);
  check(sent_count == 4, "latency: all sent");
  check_all_final();
endtask

// a queued trigger holds its template, a takeover moves the hold
task automatic test_tpl_held();
  int e;
  plan_t p;
  do_reset();
  set_defaults();
  ack_enable = 1'b0;
  tpl_info[12].enabled <= 1'b1;
  tpl_info[13].enabled <= 1'b1;
  tpl_info[14].enabled <= 1'b1;
  install(46, 1'b0, 0, 64, 0, 0, 0);
  check(tpl_held == '0, "template held: held after reset");

  p = simple_plan(46, 12);
  p.good0 = 1'b0;
  p.verdict0 = cycle + 20;
  p.promise = p.verdict0;
  p.has_copy1 = 1'b1;
  p.present1 = cycle + 2;
  p.fields1 = cycle + 4;
  p.verdict1 = cycle + 30;
  p.good1 = 1'b1;
  p.tpl1 = 13;
  e = add_trigger(p);
  repeat (15) @(posedge clk);
  check(tpl_held[12] && !tpl_held[13], "template held: queued trigger does not hold its template");
  repeat (25) @(posedge clk);
  check(!tpl_held[12] && tpl_held[13], "template held: takeover does not move the hold");
  check(wnd_blocked[46], "template held: closed window not reported");

  // a disable takes effect while held, and the trigger is retired at the head
  p = simple_plan(46, 14);
  p.unordered = 1'b1;
  e = add_trigger(p);
  repeat (12) @(posedge clk);
  check(tpl_held[14], "template held: second trigger does not hold its template");
  tpl_info[14].enabled <= 1'b0;
  expect_fate(e, FATE_RETIRE, OUT_TPL_DISABLED);
  repeat (4) @(posedge clk);
  check(tpl_held[14], "template held: disable drops the hold of a queued trigger");
  open_window(46, 4000);
  wait_quiet(4000);
  check(!wnd_blocked[46], "template held: open window reported blocked");
  check(tpl_held == '0, "template held: held after every trigger has left");
  check(sent_count == 1 && retire_count[OUT_TPL_DISABLED] == 1, "template held: outcomes");
  tpl_info[14].enabled <= 1'b1;
  check_all_final();
endtask

// a halt closes the session, a release uninstalls it
task automatic test_halt_release();
  int e;
  do_reset();
  set_defaults();
  install(47, 1'b1, 0, 64, 0, 0, 0);
  for (int i = 0; i < 2; i++) begin
    e = add_trigger(simple_plan(47, 2));
    expect_fate(e, FATE_RETIRE, OUT_CLOSING);
  end
  repeat (20) @(posedge clk);
  @(negedge clk);
  halt_valid = 1'b1;
  halt = sess_t'(47);
  @(negedge clk);
  halt_valid = 1'b0;
  wait_quiet(4000);
  check(retire_count[OUT_CLOSING] == 2, "halt: queue retired as closing");

  @(negedge clk);
  release_valid   = 1'b1;
  release_session = sess_t'(47);
  installed[47]   = 1'b0;
  @(negedge clk);
  release_valid = 1'b0;
  e = add_trigger(simple_plan(47, 2));
  wait_quiet(4000);
  check(retire_count[OUT_NO_SESSION] == 1, "release: session still installed");
  check_all_final();
endtask

// a session at its block cap waits and is counted, the others go on
task automatic test_block_cap();
  int waits;
  int e;
  do_reset();
  set_defaults();
  ack_enable = 1'b0;
  tpl_info[15].len <= TPL_LEN_W'(200);
  tpl_info[15].enabled <= 1'b1;
  install_block_cap = 4;
  install(49, 1'b0, 30000, 64, 0, 0, 0);
  install_block_cap = 256;
  install(50, 1'b0, 30000, 64, 0, 0, 0);
  for (int i = 0; i < 3; i++) begin
    e = add_trigger(simple_plan(49, 15));
    e = add_trigger(simple_plan(50, 15));
  end
  waits = 0;
  repeat (400) begin
    @(posedge clk);
    waits += stat[SST_CAP_WAIT];
    check(!wnd_blocked[49], "block cap: a wait at the cap reported as a window wait");
  end
  check(session_sends[49] == 1 && session_sends[50] == 3, $sformatf(
        "block cap: %0d and %0d sent", session_sends[49], session_sends[50]));
  check(waits > 250, $sformatf("block cap: %0d cycles of waiting counted", waits));
  ack_enable = 1'b1;
  repeat (1000) @(posedge clk);
  wait_quiet(8000);
  check(sent_count == 6, "block cap: all sent after the acknowledgments");
  check_all_final();
endtask

// no order is offered after its deadline, and one offered at it is sent
task automatic test_deadline_edge();
  int e;
  int len;
  int sent;
  int stale;
  int oldest;
  plan_t p;
  do_reset();
  set_defaults();
  ack_enable = 1'b0;
  len = int'(tpl_info[2].len);
  install(48, 1'b1, 0, 64, 40, 0, 0);
  sent   = 0;
  stale  = 0;
  oldest = -1;
  for (int delay = 20; delay < 45; delay++) begin
    p = simple_plan(48, 2);
    p.unordered = 1'b1;
    p.stale_ok = 1'b1;
    e = add_trigger(p);
    repeat (delay) @(posedge clk);
    open_window(48, (sent + 1) * len);
    wait_quiet(4000);
    if (plan[e].outcome == OUT_STALE) begin
      stale++;
      break;
    end else begin
      sent++;
      if (last_offer_age[48] > oldest) begin
        oldest = last_offer_age[48];
      end
    end
  end
  check(sent > 0 && stale > 0, $sformatf("deadline: %0d sent, %0d stale", sent, stale));
  check(oldest == 40, $sformatf("deadline: oldest order offered at %0d cycles, deadline 40", oldest
        ));

  // stale already when it is enqueued into an empty queue with an open window
  install(52, 1'b0, 4000, 64, 6, 0, 0);
  enq_hold = 1'b1;
  e = add_trigger(simple_plan(52, 2));
  expect_fate(e, FATE_RETIRE, OUT_STALE);
  repeat (12) @(posedge clk);
  enq_hold = 1'b0;
  wait_quiet(4000);
  check(retire_count[OUT_STALE] == stale + 1 && first_grant[e] < 0,
        "deadline: a trigger stale at its enqueue was offered");
  check_all_final();
endtask

// An order offered in time that waits at its port behind a long frame is
// sent whole or retired stale with nothing on the wire, whichever cycle its
// wait runs out in relative to the start that the MAC commits to. The last
// order sent has its start character on the pins 18 cycles after its
// deadline.
task automatic test_late_commit();
  int e;
  int sent;
  int stale;
  int latest;
  plan_t p;
  do_reset();
  set_defaults();
  tight_wire = 1'b1;
  window_bytes = 60000;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  @(posedge clk);
  install(4, 1'b0, 60000, 64, 0, 0, 0);
  install(5, 1'b0, 60000, 64, 20, 0, 0);
  sent   = 0;
  stale  = 0;
  latest = -1;
  for (int delay = 30; delay < 76; delay++) begin
    p = simple_plan(4, 40);
    p.enq_at = cycle + 1;
    void'(add_trigger(p));
    repeat (delay) @(posedge clk);
    p = simple_plan(5, 2);
    p.enq_at = cycle + 1;
    p.unordered = 1'b1;
    p.stale_ok = 1'b1;
    e = add_trigger(p);
    wait_quiet(4000);
    if (plan[e].outcome == OUT_STALE) begin
      stale++;
    end else begin
      sent++;
      if (start_age[e] > latest) begin
        latest = start_age[e];
      end
    end
  end
  check(sent > 0 && stale > 0 && abort_count == 0 && ent_aborts_pending() == 0, $sformatf(
        "late commit: %0d sent, %0d stale, %0d aborted", sent, stale, abort_count));
  check(latest == 20 + 18, $sformatf(
        "late commit: last start character %0d cycles after the arrival, deadline 20", latest));
  check_all_final();
endtask

// a trigger that turns stale while its speculative order is on the wire is
// checked again after the abort and retired
task automatic test_stale_takeover();
  int e;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  @(posedge clk);
  install(51, 1'b0, 8000, 64, 60, 0, 0);
  p = simple_plan(51, 40);
  p.verdict0 = cycle + 50;
  p.promise = p.verdict0;
  p.good0 = 1'b0;
  p.has_copy1 = 1'b1;
  p.present1 = cycle + 1;
  p.fields1 = cycle + 3;
  p.verdict1 = cycle + 70;
  p.good1 = 1'b1;
  e = add_trigger(p);
  expect_fate(e, FATE_RETIRE, OUT_STALE);
  repeat (200) @(posedge clk);
  wait_quiet(4000);
  check(first_grant[e] >= 0 && first_grant[e] < plan[e].verdict0, "stale takeover: no early issue");
  check(abort_count == 1 && retire_count[OUT_STALE] == 1 && sent_count == 0,
        "stale takeover: the takeover copy was sent late");
  check_all_final();
endtask

// one session alone on each port, with more orders than the port can carry
task automatic test_throughput();
  int e;
  int added  [NUM_PORTS];
  int session[NUM_PORTS];
  do_reset();
  set_defaults();
  tight_wire = 1'b1;
  window_bytes = 60000;
  ack_pct = 50;
  session[0] = 40;
  session[1] = 41;
  for (int p = 0; p < NUM_PORTS; p++) begin
    install(session[p], 1'(p), 60000, 64, 0, 0, 0);
    added[p] = 0;
  end
  meas_start = cycle + 1000;
  meas_end   = meas_start + THROUGHPUT_CYCLES;
  while (cycle < meas_end) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (added[p] - session_sends[session[p]] < 8) begin
        int t;
        t = $urandom_range(NUM_TEMPLATES - 1, 0);
        if (!tpl_info[t].enabled) begin
          t = (t + 1) % NUM_TEMPLATES;
        end
        e = add_trigger(simple_plan(session[p], t));
        if (e >= 0) begin
          added[p]++;
        end
      end
    end
  end
  wait_quiet(20000);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int permille;
    permille = wire_cycles[p] * 1000 / THROUGHPUT_CYCLES;
    $display("throughput: port %0d carries %0d.%0d%% of line rate over %0d cycles, %0d orders", p,
             permille / 10, permille % 10, THROUGHPUT_CYCLES, session_sends[session[p]]);
    check(permille >= 980, $sformatf("throughput: port %0d at %0d per mille", p, permille));
    check(pipelined[p] > 0, "throughput: no frame issued behind another of its session");
  end
  check_all_final();
endtask

task automatic random_traffic(input int cycles, input int sessions[$]);
  for (int t = 0; t < cycles; t++) begin
    @(posedge clk);
    if ($urandom_range(99, 0) < 12) begin
      int s;
      int e;
      s = sessions[$urandom_range(sessions.size()-1, 0)];
      if ($urandom_range(99, 0) < 8) begin
        s = 50 + $urandom_range(3, 0);
      end
      e = add_trigger(random_plan(s));
    end
    if ($urandom_range(999, 0) < 8) begin
      int s;
      s = sessions[$urandom_range(sessions.size()-1, 0)];
      if (hseg_fifo.size() < 2) begin
        add_hseg(s, $urandom_range(1460, 1));
      end
    end
  end
endtask

// random traffic with backpressure, aborts and a reset in the middle
task automatic test_random();
  int sessions[$];
  for (int round = 0; round < 2; round++) begin
    do_reset();
    set_defaults();
    grant_pct = 60;
    abort_pct = 5;
    other_pct = 20;
    done_ready_pct = 70;
    action_ready_pct = 70;
    window_bytes = 6000;
    sessions.delete();
    for (int s = 0; s < 12; s++) begin
      install(s * 3, 1'($urandom_range(1, 0)), $urandom_range(6000, 2000), 64, 0, 0, 0);
      sessions.push_back(s * 3);
    end
    random_traffic(round == 0 ? 1500 : 3000, sessions);
    if (round == 0) begin
      continue;
    end
    wait_quiet(20000);
    check(sent_count > 50 && abort_count > 0 && unlink_count > 0, "random: coverage of outcomes");
    check_all_final();
  end
endtask

// one test by name, for runs of a single case
// An enqueue in the cycle after its entry is named goes straight to its
// ready bit even when its session has a deadline, so the offer still follows
// two cycles after it.
task automatic test_latency_deadline();
  int e;
  int delay;
  plan_t p;
  do_reset();
  set_defaults();
  meas_end = cycle + 4000;
  install(45, 1'b0, 8000, 64, 2000, 0, 0);
  repeat (20) @(posedge clk);
  p = simple_plan(45, 2);
  p.fields0 = cycle;
  p.verdict0 = cycle;
  p.promise = cycle;
  p.enq_at = cycle + 1;
  e = add_trigger(p);
  offer_delay(e, 1'b0, 1'b0, delay);
  check(delay == 2, $sformatf("latency: %0d cycles from the enqueue to the offer, deadline 2000",
                              delay));
  wait_quiet(4000);
  check(sent_count == 1, "latency with a deadline: sent");
  check_all_final();
endtask

// A copy that takes over for another session joins that queue at the
// takeover, ahead of a later trigger of the session: once while its failed
// order is still on the wire of the old session's port, and once from the
// middle of its old queue.
task automatic test_takeover_join();
  int x;
  int y;
  int w;
  int u;
  int v;
  int x_new_grant;
  int x_old_end;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  tpl_info[41].len <= TPL_LEN_W'(20);
  tpl_info[41].enabled <= 1'b1;
  @(posedge clk);
  install(60, 1'b0, 8000, 64, 0, 0, 0);
  install(61, 1'b1, 8000, 64, 0, 0, 0);

  // the failed order is long, so it stays on port 0 well after the takeover
  p = simple_plan(60, 40);
  p.verdict0 = cycle + 40;
  p.promise = p.verdict0;
  p.good0 = 1'b0;
  p.has_copy1 = 1'b1;
  p.session1 = 61;
  p.tpl1 = 41;
  p.present1 = cycle + 1;
  p.fields1 = cycle + 3;
  p.verdict1 = cycle + 45;
  p.good1 = 1'b1;
  p.unordered = 1'b1;
  x = add_trigger(p);
  while (!ent_switched[x]) begin
    @(posedge clk);
  end
  check(first_grant[x] >= 0 && frames[0].size() != 0, "takeover join: the first order is not on the wire");
  repeat (8) @(posedge clk);
  y = add_trigger(simple_plan(61, 41));
  x_new_grant = -1;
  x_old_end = -1;
  while (x_new_grant < 0) begin
    @(posedge clk);
    if (tx_done_valid[0]) begin
      x_old_end = cycle;
    end
    if (grant_valid[1] && grant[1].class_id == CLS_NEW && int'(tx_req[1].entry) == x) begin
      x_new_grant = cycle;
    end
    check(!(grant_valid[1] && grant[1].class_id == CLS_NEW && int'(tx_req[1].entry) == y)
          || x_new_grant >= 0, "takeover join: the later trigger was issued first");
    check(cycle < plan[x].verdict0 + 2000, "takeover join: the takeover copy was never issued");
  end
  check(x_old_end >= 0 && x_old_end < x_new_grant,
        "takeover join: the takeover copy issued before its failed frame ended");
  wait_quiet(4000);
  check(sent_seq[y] == sent_seq[x] + seq_t'(20), $sformatf(
        "takeover join: session 61 sent %0h then %0h", sent_seq[x], sent_seq[y]));
  check(abort_count == 1, "takeover join: the failed order was not aborted");
  check_all_final();

  // from the middle of a queue whose head waits for a late verdict
  install(62, 1'b0, 8000, 64, 0, 0, 0);
  install(63, 1'b1, 8000, 64, 0, 0, 0);
  p = simple_plan(62, 41);
  p.verdict0 = cycle + 400;
  p.promise = p.verdict0;
  w = add_trigger(p);
  u = add_trigger(simple_plan(62, 41));
  p = simple_plan(62, 41);
  p.verdict0 = cycle + 30;
  p.promise = p.verdict0;
  p.good0 = 1'b0;
  p.has_copy1 = 1'b1;
  p.session1 = 63;
  p.present1 = cycle + 1;
  p.fields1 = cycle + 3;
  p.verdict1 = cycle + 35;
  p.good1 = 1'b1;
  p.unordered = 1'b1;
  x = add_trigger(p);
  v = add_trigger(simple_plan(62, 41));
  while (!ent_switched[x]) begin
    @(posedge clk);
  end
  repeat (8) @(posedge clk);
  y = add_trigger(simple_plan(63, 41));
  while (cycle < plan[w].verdict0) begin
    @(posedge clk);
  end
  wait_quiet(4000);
  check(first_grant[x] < first_grant[w], "takeover join: the takeover waited behind its old head");
  check(sent_seq[y] == sent_seq[x] + seq_t'(20), $sformatf(
        "takeover join: session 63 sent %0h then %0h", sent_seq[x], sent_seq[y]));
  check(sent_seq[u] == sent_seq[w] + seq_t'(20) && sent_seq[v] == sent_seq[u] + seq_t'(20),
        "takeover join: the old session lost its order");
  check_all_final();
endtask

// A copy takes over for a session on the other port in the cycle in which
// the frame of its failed copy ends. The failed order waits behind a long
// frame and is cancelled, and the bad verdict is moved from round to round
// by the distance between the take and that end, with an enqueue that holds
// the take back in some rounds.
task automatic test_take_at_end();
  int x;
  int y;
  int z;
  int base;
  int offset;
  int gap;
  int lag;
  int fillers;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  tpl_info[41].len <= TPL_LEN_W'(20);
  tpl_info[41].enabled <= 1'b1;
  @(posedge clk);
  install(54, 1'b0, 60000, 64, 0, 0, 0);
  install(55, 1'b1, 60000, 64, 0, 0, 0);
  install(56, 1'b1, 60000, 64, 0, 0, 0);
  offset = 80;
  gap = 2;
  lag = 0;
  fillers = 0;
  for (int round = 0; round < 192; round++) begin
    base = cycle;
    // a long frame of the same session keeps the port busy
    p = simple_plan(54, 40);
    p.enq_at = base + 1;
    x = add_trigger(p);
    p = simple_plan(54, 40);
    p.enq_at = base + 2;
    p.verdict0 = base + offset;
    p.promise = p.verdict0;
    p.good0 = 1'b0;
    p.has_copy1 = 1'b1;
    p.session1 = 55;
    p.tpl1 = 41;
    p.present1 = base + 1;
    p.fields1 = base + 3;
    p.verdict1 = p.verdict0 + 4;
    p.good1 = 1'b1;
    p.unordered = 1'b1;
    y = add_trigger(p);
    take_cycle[y] = -1;
    end_cycle[y] = -1;
    // enqueues that hold the take back by the distance left
    z = -1;
    for (int i = 0; i < gap && gap <= 2; i++) begin
      p = simple_plan(56, 41);
      p.enq_at = plan[y].verdict0 + lag + round % 5 - 3;
      z = add_trigger(p);
      fillers++;
    end
    wait_quiet(4000);
    check(ent_final[x] && ent_final[y] && (z < 0 || ent_final[z]), $sformatf(
          "take at end: round %0d left unfinished", round));
    check(sent_port[y] == 1, $sformatf("take at end: round %0d sent the takeover on port %0d",
                                       round, sent_port[y]));
    check(take_cycle[y] >= 0 && end_cycle[y] >= 0, $sformatf(
          "take at end: round %0d without a take or an end", round));
    gap = end_cycle[y] - take_cycle[y];
    if (z < 0) begin
      lag = take_cycle[y] - plan[y].verdict0;
    end else if (gap == 0) begin
      gap = end_cycle[y] - take_cycle[y] + (take_cycle[y] - plan[y].verdict0 - lag);
    end
    if (!end_cancel[y]) begin
      offset -= 3;
      gap = 3;
    end else if (gap > 2 || z >= 0 && gap != 0) begin
      offset += gap > 4 ? 3 : 1;
    end else if (gap < 0) begin
      offset -= 1;
    end
  end
  check(sent_count == 192 * 2 + fillers, $sformatf("take at end: %0d sent", sent_count));
  check(take_at_end_hits >= 1, $sformatf(
        "take at end: a take met the end of its own frame %0d times", take_at_end_hits));
  check_all_final();
endtask

// A copy takes over for session 58 while the failed order of its first copy
// is still on the wire of session 57, and session 57 is removed at offsets
// from before to after the take. Every removal must retire the queue as
// removed and end its drain, and the session must be installed and used
// again.
task automatic test_remove_after_take();
  int x;
  int w;
  int e;
  int removed_at;
  int limit;
  int take_first;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  tpl_info[40].len <= TPL_LEN_W'(256);
  tpl_info[40].enabled <= 1'b1;
  tpl_info[41].len <= TPL_LEN_W'(20);
  tpl_info[41].enabled <= 1'b1;
  @(posedge clk);
  install(57, 1'b0, 60000, 64, 0, 0, 0);
  install(58, 1'b1, 60000, 64, 0, 0, 0);
  take_first = 0;
  for (int round = 0; round < 10; round++) begin
    p = simple_plan(57, 40);
    p.verdict0 = cycle + 40;
    p.promise = p.verdict0;
    p.good0 = 1'b0;
    p.has_copy1 = 1'b1;
    p.session1 = 58;
    p.tpl1 = 41;
    p.present1 = cycle + 1;
    p.fields1 = cycle + 3;
    p.verdict1 = cycle + 45;
    p.good1 = 1'b1;
    p.unordered = 1'b1;
    x = add_trigger(p);
    take_cycle[x] = -1;
    w = add_trigger(simple_plan(57, 41));

    // the failed frame runs for about 80 cycles past its grant
    removed_at = plan[x].verdict0 + round * 4 - 8;
    while (cycle < removed_at) begin
      @(posedge clk);
    end
    check(first_grant[x] >= 0 && frames[0].size() != 0, $sformatf(
          "remove after take: round %0d removed with the failed order off the wire", round));
    remove(57);
    expect_fate(w, FATE_RETIRE, OUT_REMOVED);
    order_list[57].delete();
    if (take_cycle[x] >= 0) begin
      take_first++;
    end
    wait_quiet(4000);
    check(ent_final[x] && ent_final[w] && sent_port[x] == 1, $sformatf(
          "remove after take: round %0d left unfinished", round));
    release_removed(57);

    limit = cycle + 20;
    while (dut.draining[57]) begin
      check(cycle < limit, $sformatf(
            "remove after take: round %0d drain of session 57 never ended", round));
      @(posedge clk);
    end
    install(57, 1'b0, 60000, 64, 0, 0, 0);
    e = add_trigger(simple_plan(57, 41));
    limit = cycle + 400;
    while (!ent_final[e]) begin
      check(cycle < limit, $sformatf(
            "remove after take: round %0d session 57 sent nothing after its install", round));
      @(posedge clk);
    end
  end
  check(retire_count[OUT_REMOVED] == 10 && sent_count == 20, $sformatf(
        "remove after take: %0d removed and %0d sent", retire_count[OUT_REMOVED], sent_count));
  check(take_first >= 3 && take_first < 10, $sformatf(
        "remove after take: %0d of 10 takes came before the remove", take_first));
  check_all_final();
endtask

// Two triggers wait for late verdicts in the queue of session 59 when it is
// removed, and a trigger that joins behind them takes over for session 58
// from the middle of the queue. The session is released and installed again
// before the two verdicts, so both must still be retired as removed, and a
// later trigger must be sent.
task automatic test_remove_late_take();
  int a;
  int b;
  int c;
  int e;
  int limit;
  plan_t p;
  do_reset();
  set_defaults();
  install(59, 1'b0, 60000, 64, 0, 0, 0);
  install(58, 1'b1, 60000, 64, 0, 0, 0);
  p = simple_plan(59, 41);
  p.verdict0 = cycle + 300;
  p.promise = p.verdict0;
  a = add_trigger(p);
  p.verdict0 = cycle + 320;
  p.promise = p.verdict0;
  b = add_trigger(p);
  repeat (20) @(posedge clk);
  remove(59);
  expect_fate(a, FATE_RETIRE, OUT_REMOVED);
  expect_fate(b, FATE_RETIRE, OUT_REMOVED);
  order_list[59].delete();
  repeat (4) @(posedge clk);

  p = simple_plan(59, 41);
  p.verdict0 = cycle + 30;
  p.promise = p.verdict0;
  p.good0 = 1'b0;
  p.has_copy1 = 1'b1;
  p.session1 = 58;
  p.present1 = cycle + 1;
  p.fields1 = cycle + 3;
  p.verdict1 = cycle + 35;
  p.good1 = 1'b1;
  p.unordered = 1'b1;
  c = add_trigger(p);
  take_cycle[c] = -1;
  limit = cycle + 400;
  while (!ent_final[c]) begin
    check(cycle < limit, "remove late take: the takeover copy was never sent");
    @(posedge clk);
  end
  check(take_cycle[c] >= 0 && !ent_final[a] && !ent_final[b],
        "remove late take: the take did not leave the removed triggers behind");
  release_removed(59);
  install(59, 1'b0, 60000, 64, 0, 0, 0);
  while (cycle < plan[b].verdict0) begin
    @(posedge clk);
  end
  wait_quiet(4000);
  check(ent_final[a] && ent_final[b] && retire_count[OUT_REMOVED] == 2, $sformatf(
        "remove late take: %0d of 2 triggers retired as removed", retire_count[OUT_REMOVED]));

  e = add_trigger(simple_plan(59, 41));
  limit = cycle + 400;
  while (!ent_final[e]) begin
    check(cycle < limit, "remove late take: session 59 sent nothing after its install");
    @(posedge clk);
  end
  check(sent_count == 2 && retire_count[OUT_NO_SESSION] == 0, $sformatf(
        "remove late take: %0d sent and %0d not installed", sent_count,
        retire_count[OUT_NO_SESSION]));
  check_all_final();
endtask

task automatic run_named(input string name);
  case (name)
    "basic": test_basic();
    "fairness": test_fairness();
    "caps": test_caps();
    "retire": test_retire();
    "remove_close": test_remove_close();
    "outcome_order": test_outcome_order();
    "switch": test_switch();
    "rollback": test_rollback();
    "speculation": test_speculation();
    "throttle": test_throttle();
    "token_fraction": test_token_fraction();
    "token_abort": test_token_abort();
    "token_period": test_token_period();
    "deep_burst": test_deep_burst();
    "latency": test_latency();
    "tpl_held": test_tpl_held();
    "halt_release": test_halt_release();
    "block_cap": test_block_cap();
    "deadline_edge": test_deadline_edge();
    "stale_takeover": test_stale_takeover();
    "late_commit": test_late_commit();
    "throughput": test_throughput();
    "random": test_random();
    "remove_release": test_remove_release();
    "return_append": test_return_append();
    "pending_link": test_pending_link();
    "latency_deadline": test_latency_deadline();
    "action_stall": test_action_stall();
    "takeover_join": test_takeover_join();
    "take_at_end": test_take_at_end();
    "remove_after_take": test_remove_after_take();
    "remove_late_take": test_remove_late_take();
    "risk": test_risk();
    "risk_directed": test_risk_directed();
    "risk_random": test_risk_random();
    "risk_close": test_risk_close();
    "risk_void": test_risk_void();
    default: check(1'b0, {"unknown test ", name});
  endcase
endtask

initial begin
  string only;
  void'($value$plusargs("seed=%d", seed));
  void'($urandom(seed));
  rst_n = 1'b0;
  cycle = 0;
  cyc = '0;
  ns_time = '0;
  checks = 0;
  errors = 0;
  set_templates();
  set_defaults();
  if ($value$plusargs("test=%s", only)) begin
    run_named(only);
  end else begin
    test_basic();
    test_fairness();
    test_caps();
    test_retire();
    test_remove_close();
    test_outcome_order();
    test_switch();
    test_rollback();
    test_speculation();
    test_throttle();
    test_token_fraction();
    test_token_abort();
    test_token_period();
    test_deep_burst();
    test_latency();
    test_tpl_held();
    test_halt_release();
    test_block_cap();
    test_deadline_edge();
    test_stale_takeover();
    test_late_commit();
    test_throughput();
    test_random();
    test_remove_release();
    test_return_append();
    test_pending_link();
    test_latency_deadline();
    test_action_stall();
    test_takeover_join();
    test_take_at_end();
    test_remove_after_take();
    test_remove_late_take();
  end
  $display("checks %0d, errors %0d", checks, errors);
  if (errors == 0 && checks > (only.len() != 0 ? 0 : 1000)) begin
    $display("PASS");
  end
  $finish;
end
