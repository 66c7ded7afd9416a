// risk responder: one verdict seven cycles after each request, by a rule the
// test sets, and a record of every check to hold the scheduler to its rules

typedef struct {
  int           port;
  int           session;
  int           entry;
  bit           copy;
  int           tpl;
  int           pick;
  int           vrd_at;
  bit           pass;
  risk_reason_e reason;
  bit           added;
  bit           sell;
  qty_t         qty;
  notional_t    notional;
  bit           ended;
  bit           end_failed;
  int           end_at;
  bit           resolved;
} risk_chk_t;

// knobs
int risk_reject_pct;
int risk_shrink_ready_pct;
bit risk_reject_tpl[NUM_TEMPLATES];
bit risk_reject_entry[NUM_ENTRIES];
bit risk_reject_once[NUM_ENTRIES];
bit risk_abort_once[NUM_ENTRIES];

risk_chk_t risk_chks[$];
ent_status_t [NUM_ENTRIES-1:0] risk_status_d1;
ent_status_t [NUM_ENTRIES-1:0] risk_status_d2;
int risk_wait[NUM_PORTS][$];
int risk_busy[NUM_SESSIONS];
bit risk_closed[NUM_SESSIONS];
int risk_last_vrd[NUM_SESSIONS];
int risk_fail_at[NUM_SESSIONS][$];
int risk_fail_entry[NUM_SESSIONS][$];
int risk_rej_copy[NUM_ENTRIES];
risk_reason_e risk_rej_reason[NUM_ENTRIES];
bit risk_void_open[NUM_ENTRIES];
bit risk_shrink_prev[NUM_PORTS];
bit risk_offer_was[NUM_PORTS];
int risk_unoffered_checks;
bit risk_shrink_was_valid[NUM_PORTS];
risk_shrink_t risk_shrink_last[NUM_PORTS];
int risk_requests;
int risk_rejects;
int risk_voids;
int risk_rechecks;
int risk_shrinks;
int risk_commits;
int risk_held_ends;
int risk_risk_retires;
int risk_hidden_offers;

// an exempt template is always passed and moves no exposure
function automatic bit risk_exempt(input int tpl);
  return tpl % 5 == 0;
endfunction

function automatic void risk_reset();
  risk_chks.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    risk_wait[p].delete();
    risk_shrink_prev[p] = 1'b0;
    risk_offer_was[p] = 1'b0;
    risk_shrink_was_valid[p] = 1'b0;
  end
  for (int s = 0; s < NUM_SESSIONS; s++) begin
    risk_busy[s] = -1;
    risk_closed[s] = 1'b0;
    risk_last_vrd[s] = -1;
    risk_fail_at[s].delete();
    risk_fail_entry[s].delete();
  end
  for (int e = 0; e < NUM_ENTRIES; e++) begin
    risk_rej_copy[e] = -1;
    risk_void_open[e] = 1'b0;
    risk_reject_entry[e] = 1'b0;
    risk_reject_once[e] = 1'b0;
    risk_abort_once[e] = 1'b0;
  end
  for (int t = 0; t < NUM_TEMPLATES; t++) begin
    risk_reject_tpl[t] = 1'b0;
  end
  risk_requests = 0;
  risk_rejects = 0;
  risk_voids = 0;
  risk_rechecks = 0;
  risk_shrinks = 0;
  risk_commits = 0;
  risk_held_ends = 0;
  risk_risk_retires = 0;
  risk_hidden_offers = 0;
  risk_unoffered_checks = 0;
  risk_hidden_marks = 0;
  risk_stat_rollbacks = 0;
  risk_wire_rollbacks = 0;
endfunction

function automatic void risk_new_trigger(input int e);
  risk_rej_copy[e] = -1;
  risk_void_open[e] = 1'b0;
endfunction

// the latest check of an entry on a port that has not yet ended
function automatic int risk_find(input int p, input int e);
  for (int i = risk_chks.size() - 1; i >= 0; i--) begin
    if (risk_chks[i].port == p && risk_chks[i].entry == e && !risk_chks[i].ended) begin
      return i;
    end
  end
  return -1;
endfunction

// the copy whose order the plan expects to be sent, as predict chooses it
function automatic int final_copy(input int e);
  plan_t p;
  p = plan[e];
  if (p.good0) begin
    return 0;
  end
  if (p.has_copy1 && p.present1 <= p.verdict0 && p.good1) begin
    return 1;
  end
  return -1;
endfunction

// a failed frame of a session marks its later frames failed
function automatic void risk_log_fail(input int s, input int e);
  risk_fail_at[s].push_back(cycle);
  risk_fail_entry[s].push_back(e);
endfunction

// the scheduler may have ended the frame earlier in this same cycle
function automatic void risk_frame_sent(input int p, input int e);
  int i;
  i = -1;
  for (int k = risk_chks.size() - 1; k >= 0 && i < 0; k--) begin
    if (risk_chks[k].port == p && risk_chks[k].entry == e
        && (!risk_chks[k].ended || risk_chks[k].end_at == cycle)) begin
      i = k;
    end
  end
  if (i < 0) begin
    return;
  end
  check(risk_chks[i].vrd_at < cycle && risk_chks[i].pass, $sformatf(
        "risk: entry %0d sent on port %0d without a passed check", e, p));
  check(!risk_chks[i].resolved, $sformatf("risk: entry %0d sent after its shrink", e));
  risk_chks[i].resolved = 1'b1;
  risk_commits++;
endfunction

// The scheduler's end of a frame: its rollback, its return to the queue or
// its commit. A reject is void when an earlier frame of the session failed
// between the pick and this end.
function automatic void risk_frame_end(input int p, input int e, input bit failed);
  int i;
  bit void_reject;
  risk_chk_t c;
  i = risk_find(p, e);
  if (i < 0) begin
    return;
  end
  c = risk_chks[i];
  check(c.vrd_at < cycle, $sformatf(
        "risk: frame of entry %0d ended at %0d before its verdict at %0d", e, cycle, c.vrd_at));
  risk_chks[i].ended = 1'b1;
  risk_chks[i].end_failed = failed;
  risk_chks[i].end_at = cycle;
  if (c.pass) begin
    return;
  end
  check(failed, $sformatf("risk: rejected entry %0d committed", e));
  void_reject = 1'b0;
  for (int k = 0; k < risk_fail_at[c.session].size(); k++) begin
    if (risk_fail_at[c.session][k] > c.pick && risk_fail_at[c.session][k] < cycle
        && risk_fail_entry[c.session][k] != e) begin
      void_reject = 1'b1;
    end
  end
  if (void_reject) begin
    risk_voids++;
    risk_void_open[e] = 1'b1;
    return;
  end
  risk_rej_copy[e] = int'(c.copy);
  risk_rej_reason[e] = c.reason;
  if (int'(c.copy) == final_copy(e) && plan[e].fate == FATE_SENT) begin
    plan[e].fate = FATE_RETIRE;
    plan[e].outcome = risk_closed[c.session] ? OUT_CLOSING : OUT_RISK;
    if (!plan[e].unordered) begin
      for (int k = 0; k < order_list[c.session].size(); k++) begin
        if (order_list[c.session][k] == e) begin
          order_list[c.session].delete(k);
          break;
        end
      end
    end
  end
endfunction

// every added check has been either committed or shrunk, exactly once
task automatic risk_check_final();
  foreach (risk_chks[i]) begin
    risk_chk_t c;
    c = risk_chks[i];
    if (c.added) begin
      check(c.resolved, $sformatf(
            "risk: added check of entry %0d on port %0d neither committed nor shrunk", c.entry,
            c.port));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(risk_wait[p].size() == 0 && !risk_shrink_valid[p], "risk: checks or shrinks left over");
  end
  check(risk_requests == 0 || risk_unoffered_checks > risk_requests, $sformatf(
        "risk: %0d checks and only %0d unoffered cycles", risk_requests, risk_unoffered_checks));
  // orders dropped at a reject before their grant are no rollback
  check(risk_stat_rollbacks == risk_wire_rollbacks, $sformatf(
        "risk: SST_ROLLBACK counted %0d for %0d new frames aborted or cancelled",
        risk_stat_rollbacks, risk_wire_rollbacks));
endtask

// rollbacks counted by the scheduler and new frames ended failed by the wire
int risk_stat_rollbacks = 0;
int risk_wire_rollbacks = 0;

// requests and verdicts
always @(posedge clk) begin
  if (!rst_n) begin
    risk_vrd_valid <= '0;
    risk_shrink_ready <= '0;
  end else begin
    risk_stat_rollbacks += int'(stat[SST_ROLLBACK]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_done_valid[p] && tx_done[p].class_id == CLS_NEW
          && (tx_done[p].aborted || tx_done[p].cancelled)) begin
        risk_wire_rollbacks++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (risk_chk_valid[p]) begin
        risk_chk_t c;
        risk_req_t r;
        int s;
        int e;
        r = risk_chk[p];
        s = int'(r.session);
        e = int'(r.entry);
        check(risk_en, "risk: a check asked while CTRL.RISK_EN is clear");
        check(risk_busy[s] < 0, $sformatf("risk: session %0d has two checks in flight", s));
        check(risk_last_vrd[s] <= cycle - 1, $sformatf(
              "risk: session %0d picked at %0d, before the verdict at %0d", s, cycle - 1,
              risk_last_vrd[s]));
        check(!(risk_shrink_was_valid[p] && int'(risk_shrink_last[p].session) == s), $sformatf(
              "risk: session %0d picked while its shrink waits", s));
        check(risk_rej_copy[e] != int'(r.copy), $sformatf(
              "risk: rejected copy %0d of entry %0d checked again", r.copy, e));
        // the pick took the facts of the status two cycles before the request
        check(int'(risk_status_d2[e].session) == s && r.copy == risk_status_d2[e].active_copy
              && r.tpl == risk_status_d2[e].tpl && r.patch_cnt == risk_status_d2[e].patch_cnt,
              $sformatf("risk: request of entry %0d does not match its active copy", e));
        if (risk_void_open[e]) begin
          risk_void_open[e] = 1'b0;
          risk_rechecks++;
        end
        c.ended = 1'b0;
        c.end_failed = 1'b0;
        c.end_at = 0;
        c.resolved = 1'b0;
        c.sell = 1'b0;
        c.qty = '0;
        c.notional = '0;
        c.port = p;
        c.session = s;
        c.entry = e;
        c.copy = r.copy;
        c.tpl = int'(r.tpl);
        c.pick = cycle - 1;
        c.vrd_at = cycle + RISK_VRD_CYCLES;
        c.pass = risk_exempt(c.tpl) || !(risk_reject_tpl[c.tpl] || risk_reject_entry[e]
            || risk_reject_once[e] || $urandom_range(99, 0) < risk_reject_pct);
        risk_reject_once[e] = 1'b0;
        c.reason = c.pass ? RISK_NONE : risk_reason_e'($urandom_range(7, 1));
        c.added = c.pass && !risk_exempt(c.tpl);
        if (c.added) begin
          c.sell = 1'($urandom_range(1, 0));
          c.qty = qty_t'($urandom_range(1000000, 1));
          c.notional = {32'($urandom()), 32'($urandom())};
        end
        risk_chks.push_back(c);
        risk_wait[p].push_back(risk_chks.size() - 1);
        risk_busy[s] = risk_chks.size() - 1;
        risk_requests++;
        if (!c.pass) begin
          risk_rejects++;
        end
      end

      // the verdict leaves in its cycle
      if (risk_vrd_valid[p]) begin
        int i;
        i = risk_wait[p].pop_front();
        check(risk_chks[i].vrd_at == cycle, "risk: responder out of step");
        risk_busy[risk_chks[i].session] = -1;
        risk_last_vrd[risk_chks[i].session] = cycle;
      end
      risk_vrd_valid[p] <= 1'b0;
      if (risk_wait[p].size() != 0 && risk_chks[risk_wait[p][0]].vrd_at == cycle + 1) begin
        risk_chk_t c;
        c = risk_chks[risk_wait[p][0]];
        risk_vrd_valid[p] <= 1'b1;
        risk_vrd[p] <= '{
            session: sess_t'(c.session),
            entry: entry_t'(c.entry),
            pass: c.pass,
            reason: c.reason,
            added: c.added,
            sell: c.sell,
            qty: c.qty,
            notional: c.notional
        };
      end

      // shrinks, taken as the unit takes them, never in a verdict cycle
      if (risk_shrink_valid[p] && risk_shrink_ready[p]) begin
        risk_shrink_t sh;
        int found;
        sh = risk_shrink[p];
        found = -1;
        foreach (risk_chks[i]) begin
          if (found < 0 && risk_chks[i].port == p && risk_chks[i].added && !risk_chks[i].resolved
              && risk_chks[i].session == int'(sh.session) && risk_chks[i].sell == sh.sell
              && risk_chks[i].qty == sh.qty && risk_chks[i].notional == sh.notional) begin
            found = i;
          end
        end
        check(found >= 0, $sformatf("risk: shrink of session %0d on port %0d matches no frame",
                                    sh.session, p));
        if (found >= 0) begin
          check(risk_chks[found].ended && risk_chks[found].end_failed
                && risk_chks[found].end_at < cycle && risk_chks[found].vrd_at < cycle, $sformatf(
                "risk: shrink of entry %0d before its frame rolled back", risk_chks[found].entry));
          risk_chks[found].resolved = 1'b1;
          risk_shrinks++;
        end
      end
      if (risk_shrink_prev[p] && !(risk_shrink_ready[p])) begin
        check(risk_shrink_valid[p] && risk_shrink[p] == risk_shrink_last[p],
              "risk: waiting shrink withdrawn or changed");
      end
      risk_shrink_prev[p] = risk_shrink_valid[p] && !risk_shrink_ready[p];
      risk_shrink_was_valid[p] = risk_shrink_valid[p];
      risk_shrink_last[p] = risk_shrink[p];
      risk_shrink_ready[p] <= !(risk_wait[p].size() != 0
                                && risk_chks[risk_wait[p][0]].vrd_at == cycle + 1)
          && $urandom_range(99, 0) < risk_shrink_ready_pct;
    end

    // A session is marked unoffered while its check is in flight, up to the
    // cycle after the verdict, and in the first cycle of any offer.
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      bit in_check;
      bit offer_new;
      in_check = risk_busy[s] >= 0 || (risk_last_vrd[s] >= 0 && risk_last_vrd[s] >= cycle - 1);
      offer_new = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tx_req_valid[p] && !risk_offer_was[p] && int'(tx_req[p].session) == s) begin
          offer_new = 1'b1;
        end
      end
      check(unoffered[s] == (in_check || offer_new), $sformatf(
            "session %0d unoffered %b, check in flight %b, new offer %b", s, unoffered[s],
            in_check, offer_new));
      risk_unoffered_checks += int'(unoffered[s]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      risk_offer_was[p] = tx_req_valid[p];
    end
    risk_status_d2 = risk_status_d1;
    risk_status_d1 = ent_status;
  end
end

// orders marked failed while they wait unseen for their verdict
int risk_hidden_marks;

always @(posedge clk) begin
  if (rst_n && ((dut.g_port[0].u_pick.u_port.poison_offer
                 && dut.g_port[0].u_pick.u_port.offer_hide_r)
                || dut.g_port[0].u_pick.u_port.poison_held != '0
                || (dut.g_port[1].u_pick.u_port.poison_offer
                    && dut.g_port[1].u_pick.u_port.offer_hide_r)
                || dut.g_port[1].u_pick.u_port.poison_held != '0)) begin
    risk_hidden_marks++;
  end
end

// the scheduler's frame ends, seen inside it
always @(posedge clk) begin
  if (rst_n && risk_en) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (dut.end_valid[p] && !dut.end_slot[p].req.is_hseg) begin
        risk_frame_end(p, int'(dut.end_entry[p]), dut.end_failed[p]);
        // an end without a MAC end is one that waited for its verdict
        if (!tx_done_valid[p]) begin
          risk_held_ends++;
        end
      end
    end
  end
end

// With SPEC_EN clear a checked order is offered in the cycle after its
// passing verdict.
task automatic risk_offer_seen(input int p, input tx_req_t r);
  int i;
  if (!risk_en || r.is_hseg || spec_en) begin
    return;
  end
  i = risk_find(p, int'(r.entry));
  if (i < 0) begin
    return;
  end
  check(risk_chks[i].pass && risk_chks[i].vrd_at + 1 == cycle, $sformatf(
        "risk: entry %0d offered at %0d, verdict %0s at %0d", r.entry, cycle,
        risk_chks[i].pass ? "pass" : "reject", risk_chks[i].vrd_at));
  risk_hidden_offers++;
endtask

// a done carries a reject reason only for OUT_RISK and ABORT_RISK
function automatic void risk_done_seen(input done_t d);
  int e;
  e = int'(d.entry);
  if (d.kind == DONE_RETIRE && d.outcome == OUT_RISK) begin
    check(risk_rej_copy[e] == int'(d.copy) && d.risk_reason == risk_rej_reason[e], $sformatf(
          "risk: entry %0d retired with reason %0d, rejected copy %0d reason %0d", e,
          d.risk_reason, risk_rej_copy[e], risk_rej_reason[e]));
    risk_risk_retires++;
  end else if (d.kind == DONE_ABORT && d.abort_reason == ABORT_RISK) begin
    check(d.risk_reason != RISK_NONE, "risk: abort for the check without a reason");
  end else begin
    check(d.risk_reason == RISK_NONE, $sformatf(
          "risk: done of kind %0d for entry %0d with a reject reason", d.kind, e));
  end
endfunction

// a speculative start needs the check's verdict before the fcs as well
task automatic risk_start_seen(input int p, input tx_req_t r);
  int i;
  if (!risk_en || r.is_hseg) begin
    return;
  end
  i = risk_find(p, int'(r.entry));
  if (i < 0 || risk_chks[i].vrd_at >= cycle) begin
    return;
  end
  check(risk_chks[i].vrd_at + ABORT_CYCLES < cycle + 1 + frame_cycles(int'(r.len)),
        "risk: start with the risk verdict after the fcs");
endtask

task automatic risk_defaults();
  risk_en <= 1'b0;
  risk_reject_pct = 0;
  risk_shrink_ready_pct = 100;
endtask

// directed cases: a pass, a reject of a good trigger, a reject whose copy
// turns bad with a standby copy, and one without, with SPEC_EN set and clear
task automatic test_risk_directed();
  int e;
  int taken;
  int dead;
  plan_t p;
  for (int spec = 0; spec < 2; spec++) begin
    do_reset();
    set_defaults();
    spec_en <= 1'(spec);
    risk_en <= 1'b1;
    install(4, 1'b0, 60000, 64, 0, 0, 0);
    install(5, 1'b1, 60000, 64, 0, 0, 0);
    window_bytes = 60000;
    for (int t = 1; t < 12; t++) begin
      tpl_info[t].enabled <= 1'b1;
    end
    tpl_info[2].len <= TPL_LEN_W'(256);
    @(posedge clk);

    e = add_trigger(simple_plan(4, 1));
    wait_quiet(4000);
    check(sent_count == 1 && risk_requests == 1, "risk directed: passing order not sent once");

    risk_reject_tpl[2] = 1'b1;
    e = add_trigger(simple_plan(4, 2));
    wait_quiet(4000);
    check(retire_count[OUT_RISK] == 1 && risk_risk_retires == 1,
          "risk directed: rejected good trigger not retired as OUT_RISK");

    // rejected while its verdict is open, which then turns bad: the standby
    // copy of another template takes over and passes its own check
    p = simple_plan(4, 2);
    p.fields0 = cycle + 2;
    p.verdict0 = cycle + 60;
    p.promise = p.verdict0;
    p.good0 = 1'b0;
    p.has_copy1 = 1'b1;
    p.present1 = cycle + 1;
    p.fields1 = cycle + 3;
    p.verdict1 = cycle + 80;
    p.good1 = 1'b1;
    p.tpl1 = 3;
    taken = add_trigger(p);
    // the same without a standby copy, so the entry dies
    p = simple_plan(5, 2);
    p.fields0 = cycle + 2;
    p.verdict0 = cycle + 60;
    p.promise = p.verdict0;
    p.good0 = 1'b0;
    dead = add_trigger(p);
    repeat (150) @(posedge clk);
    wait_quiet(4000);
    if (spec == 1) begin
      check(sent_count == 2 && unlink_count == 1 && session_sends[4] == 2,
            "risk directed: takeover after a rejected speculative copy");
    end else begin
      check(sent_count == 2 && unlink_count == 1, "risk directed: store and forward outcomes");
    end
    check(risk_rejects >= 1 + 2 * spec, $sformatf("risk directed: %0d rejects", risk_rejects));
    risk_reject_tpl[2] = 1'b0;

    // a reject of an exempt template is never asked for
    risk_reject_tpl[5] = 1'b1;
    e = add_trigger(simple_plan(5, 5));
    wait_quiet(4000);
    check(sent_count == 3, "risk directed: exempt template not sent");
    risk_reject_tpl[5] = 1'b0;

    // A copy that turns bad just after its speculative pick is cancelled
    // before its check's verdict, so its end waits for that verdict. The
    // bad verdict is moved over the cycles around the pick.
    if (spec == 1) begin
      int held_before;
      held_before = risk_held_ends;
      for (int delay = 0; delay < 12; delay++) begin
        p = simple_plan(4, 2);
        p.fields0 = cycle + 1;
        p.verdict0 = cycle + 4 + delay;
        p.promise = cycle + 60;
        p.good0 = 1'b0;
        p.has_copy1 = 1'b1;
        p.present1 = cycle + 1;
        p.fields1 = cycle + 2;
        p.verdict1 = cycle + 30;
        p.good1 = 1'b1;
        p.tpl1 = 3;
        e = add_trigger(p);
        risk_reject_entry[e] = delay % 2 == 1;
        wait_quiet(4000);
        risk_reject_entry[e] = 1'b0;
      end
      check(risk_held_ends > held_before, "risk directed: no frame end waited for its verdict");
    end

    // RISK_EN clear again: no check
    risk_en <= 1'b0;
    @(posedge clk);
    begin
      int requests;
      int sent;
      requests = risk_requests;
      sent = sent_count;
      e = add_trigger(simple_plan(5, 1));
      wait_quiet(4000);
      check(risk_requests == requests && sent_count == sent + 1,
            "risk directed: check with RISK_EN clear");
    end
    risk_check_final();
    check_all_final();
  end
endtask

// Random traffic with rejects, aborts and slow shrinks, both SPEC_EN
// settings. Aborts of certain frames with a frame of the session behind make
// void rejects.
task automatic test_risk_random();
  int sessions[$];
  int voids;
  int rejects;
  int shrinks;
  int held;
  voids = 0;
  rejects = 0;
  shrinks = 0;
  held = 0;
  for (int round = 0; round < 4; round++) begin
    do_reset();
    set_defaults();
    risk_en <= 1'b1;
    spec_en <= 1'(round % 2);
    risk_reject_pct = 15;
    risk_shrink_ready_pct = 60;
    grant_pct = 60;
    abort_pct = 8;
    other_pct = 20;
    done_ready_pct = 70;
    action_ready_pct = 70;
    window_bytes = 6000;
    fail_pairs = 30;
    sessions.delete();
    for (int s = 0; s < 8; s++) begin
      install(s * 5, 1'(s % 2), $urandom_range(6000, 3000), 64, 0, 0, 0);
      sessions.push_back(s * 5);
    end
    random_traffic(3000, sessions);
    // Denser orders on few sessions, so frames wait behind frames. Every
    // tenth order is aborted on the wire and the next of its session is
    // rejected once, which makes void rejects whatever the random aborts do.
    for (int i = 0; i < 60; i++) begin
      int e;
      e = add_trigger(simple_plan(sessions[i % 2], 1 + i % 9));
      if (i % 10 == 0) begin
        risk_abort_once[e] = 1'b1;
      end
      if (i % 10 == 2) begin
        risk_reject_once[e] = 1'b1;
      end
      repeat (2) @(posedge clk);
    end
    wait_quiet(40000);
    check_all_final();
    risk_check_final();
    voids += risk_voids;
    rejects += risk_rejects;
    shrinks += risk_shrinks;
    held += risk_held_ends;
    $display("risk random round %0d: spec %0d, %0d checks, %0d rejects, %0d void, %0d rechecked, %0d shrinks, %0d commits, %0d held ends, %0d OUT_RISK, %0d offers after a verdict",
             round, round % 2, risk_requests, risk_rejects, risk_voids, risk_rechecks,
             risk_shrinks, risk_commits, risk_held_ends, risk_risk_retires, risk_hidden_offers);
  end
  check(rejects > 0 && shrinks > 0 && voids > 0 && held > 0, $sformatf(
        "risk random: coverage %0d rejects, %0d shrinks, %0d void, %0d held ends", rejects, shrinks,
        voids, held));
endtask

// A close or a halt does not stop a check in flight: a passing order is
// still sent, and a rejected one waits for the frame's end and is then
// retired with the session's outcome.
task automatic test_risk_close();
  int a;
  int b;
  int requests;
  for (int spec = 0; spec < 2; spec++) begin
    for (int halted = 0; halted < 2; halted++) begin
      do_reset();
      set_defaults();
      spec_en <= 1'(spec);
      risk_en <= 1'b1;
      install(6, 1'b0, 60000, 64, 0, 0, 0);
      install(7, 1'b1, 60000, 64, 0, 0, 0);
      tpl_info[1].enabled <= 1'b1;
      tpl_info[2].enabled <= 1'b1;
      @(posedge clk);
      requests = risk_requests;
      a = add_trigger(simple_plan(6, 1));
      risk_reject_tpl[2] = 1'b1;
      b = add_trigger(simple_plan(7, 2));
      while (risk_requests < requests + 2) begin
        @(posedge clk);
      end
      risk_closed[6] = 1'b1;
      risk_closed[7] = 1'b1;
      @(negedge clk);
      if (halted == 1) begin
        halt_valid = 1'b1;
        halt = sess_t'(6);
        @(negedge clk);
        halt = sess_t'(7);
        @(negedge clk);
        halt_valid = 1'b0;
      end else begin
        sess_close_valid = 1'b1;
        sess_close = sess_t'(6);
        @(negedge clk);
        sess_close = sess_t'(7);
        @(negedge clk);
        sess_close_valid = 1'b0;
      end
      check(risk_wait[0].size() != 0 || risk_wait[1].size() != 0,
            "risk close: the checks ended before the close");
      wait_quiet(4000);
      check(ent_final[a] && sent_count == 1 && ent_final[b] && retire_count[OUT_CLOSING] == 1,
            $sformatf("risk close: %0d sent, %0d retired as closing", sent_count,
                      retire_count[OUT_CLOSING]));
      risk_check_final();
      check_all_final();
    end
  end
endtask

// An order is rejected once while the certain order ahead of it in its
// session is aborted at its fcs. The second order's enqueue is moved so
// that the abort falls before, during and after its check, and with SPEC_EN
// clear before and after its offer.
task automatic test_risk_void();
  int a;
  int b;
  for (int spec = 0; spec < 2; spec++) begin
    int voids;
    voids = 0;
    do_reset();
    set_defaults();
    spec_en <= 1'(spec);
    risk_en <= 1'b1;
    window_bytes = 60000;
    install(8, 1'b0, 60000, 64, 0, 0, 0);
    tpl_info[1].enabled <= 1'b1;
    tpl_info[1].len <= TPL_LEN_W'(8);
    tpl_info[3].enabled <= 1'b1;
    tpl_info[3].len <= TPL_LEN_W'(40);
    @(posedge clk);
    for (int offset = 0; offset < 40; offset++) begin
      a = add_trigger(simple_plan(8, 1));
      risk_abort_once[a] = 1'b1;
      repeat (offset) @(posedge clk);
      b = add_trigger(simple_plan(8, 3));
      risk_reject_once[b] = 1'b1;
      wait_quiet(4000);
      voids = risk_voids;
    end
    check(voids > 0 && risk_rechecks == voids, $sformatf(
          "risk void: %0d void rejects, %0d checked again, SPEC_EN %0d", voids, risk_rechecks,
          spec));
    $display("risk void: SPEC_EN %0d, %0d void of %0d rejects, %0d OUT_RISK, %0d unseen orders marked failed",
             spec, voids, risk_rejects, risk_risk_retires, risk_hidden_marks);
    if (spec == 0) begin
      check(risk_hidden_marks > 0, "risk void: no unseen order marked failed");
    end
    risk_check_final();
    check_all_final();
  end
endtask

// The promised verdict of a checked 256-byte order is moved from one that
// lets it start at once to one that holds its grant back. The start check of
// the wire holds every early start to the promise.
task automatic test_risk_promise();
  int e = 0;
  int first = 0;
  int at_once = 0;
  int held = 0;
  plan_t p;
  do_reset();
  set_defaults();
  spec_en <= 1'b1;
  risk_en <= 1'b1;
  install(4, 1'b0, 60000, 64, 0, 0, 0);
  window_bytes = 60000;
  tpl_info[2].enabled <= 1'b1;
  tpl_info[2].len <= TPL_LEN_W'(256);
  tight_wire = 1'b1;
  @(posedge clk);
  for (int delay = 60; delay < 110; delay++) begin
    first = cycle;
    p = simple_plan(4, 2);
    p.fields0 = cycle + 1;
    p.verdict0 = cycle + delay;
    p.promise = p.verdict0;
    e = add_trigger(p);
    wait_quiet(4000);
    if (first_grant[e] <= first + 10) begin
      at_once++;
    end else begin
      held++;
    end
  end
  tight_wire = 1'b0;
  check(at_once > 0 && held > 0, $sformatf(
        "risk promise: %0d grants at once and %0d held by the promise", at_once, held));
  check(sent_count == 50, $sformatf("risk promise: %0d of 50 orders sent", sent_count));
  risk_check_final();
  check_all_final();
endtask

task automatic test_risk();
  test_risk_directed();
  test_risk_close();
  test_risk_void();
  test_risk_random();
  test_risk_promise();
endtask
