module gsk_sched_port
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_pick_valid,
    input tx_req_t i_pick,
    // the pick asks for a risk check, and with SPEC_EN clear waits for it
    input logic    i_pick_check,
    input logic    i_pick_hide,
    output logic   o_offer_busy,

    input logic      i_vrd_valid,
    input risk_vrd_t i_vrd,

    output logic    o_tx_req_valid,
    output tx_req_t o_tx_req,

    input logic     i_grant_valid,
    input grant_t   i_grant,
    input logic     i_tx_start,
    // the MAC's start word can no longer be stopped by a verdict of the next cycle
    input logic     i_tx_commit,
    input logic     i_tx_done_valid,
    input tx_done_t i_tx_done,
    input ts_t      i_ns_time,

    input ent_status_t [NUM_ENTRIES-1:0] i_ent_status,
    input logic        [NUM_ENTRIES-1:0] i_stale,

    output logic                                      o_issue_valid,
    output logic          [$clog2(ISSUE_SLOTS+1)-1:0] o_new_count,
    output logic                                      o_end_valid,
    output issue_slot_t                               o_end,
    output logic                                      o_end_failed,
    output logic                                      o_end_cancelled,
    output abort_reason_e                             o_end_reason,
    output logic                                      o_end_dropped,
    output logic                                      o_end_pair,
    output tx_req_t                                   o_end_second,
    output logic                                      o_end_second_issued,
    output logic          [         NUM_SESSIONS-1:0] o_uncertain,
    output logic          [         NUM_SESSIONS-1:0] o_poisoned,
    output logic                                      o_held,
    output wire_vrd_t                                 o_wire_vrd
);

  localparam int COUNT_W = $clog2(ISSUE_SLOTS + 1);
  localparam int HELD_W = $clog2(HELD_ENDS + 1);

  logic                          offer_valid_r;
  tx_req_t                       offer_r;
  logic                          offer_poison_r;
  logic        [     LATE_W-1:0] offer_wait_r;
  logic        [     LATE_W-1:0] offer_wait;
  issue_slot_t [ISSUE_SLOTS-1:0] slot_r;
  issue_slot_t [ISSUE_SLOTS-1:0] slot_nxt;
  logic        [    COUNT_W-1:0] count_r;
  logic        [    COUNT_W-1:0] count_nxt;
  logic                          grant_new;
  logic                          grant_any;
  logic                          done_any;
  issue_slot_t                   ended;
  issue_slot_t                   granted;
  logic                          poison_now;
  logic                          poison_offer;
  logic                          poison_slot;
  logic                          commit_slot;
  wire_vrd_t                     wire_vrd_nxt;

  // risk records of the offer and of frames whose end waits for a verdict
  logic                          offer_show_r;
  logic                          offer_hide_r;
  risk_rec_t                     offer_rec_r;
  risk_rec_t                     offer_rec;
  held_end_t   [  HELD_ENDS-1:0] held_r;
  held_end_t   [  HELD_ENDS-1:0] held_nxt;
  logic        [     HELD_W-1:0] held_count_r;
  logic        [     HELD_W-1:0] held_count_nxt;
  logic        [  HELD_ENDS-1:0] vrd_held;
  logic        [ISSUE_SLOTS-1:0] vrd_slot;
  logic                          vrd_offer;
  logic                          vrd_found;
  // verilator lint_off UNUSEDSIGNAL
  // only the assertions read the frame a verdict names
  tx_req_t                       vrd_target;
  // verilator lint_on UNUSEDSIGNAL
  logic                          settled;
  logic                          mac_end;
  logic                          direct_end;
  logic                          hold_push;
  logic                          drop_push;
  logic                          offer_shown;
  logic                          held_out;
  logic        [  HELD_ENDS-1:0] poison_held;
  issue_slot_t                   ended_now;
  issue_slot_t                   dropped;
  held_end_t                     held_entry;

  function automatic logic pending(input logic checked, input logic known);
    return checked && !known;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the session and entry of a verdict only pick the frame
  function automatic risk_rec_t with_verdict(input risk_rec_t rec, input risk_vrd_t vrd);
    risk_rec_t out;
    out          = rec;
    out.known    = 1'b1;
    out.pass     = vrd.pass;
    out.reason   = vrd.reason;
    out.added    = vrd.added;
    out.sell     = vrd.sell;
    out.qty      = vrd.qty;
    out.notional = vrd.notional;
    return out;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The verdict belongs to the oldest frame of the port still waiting for
  // one, because checks are asked and answered in pick order.
  always_comb begin
    vrd_held   = '0;
    vrd_slot   = '0;
    vrd_offer  = 1'b0;
    vrd_found  = 1'b0;
    vrd_target = offer_r;
    for (int i = 0; i < HELD_ENDS; i++) begin
      if (HELD_W'(i) < held_count_r && pending(
              held_r[i].slot.risk.checked, held_r[i].slot.risk.known
          ) && !vrd_found) begin
        vrd_held[i] = 1'b1;
        vrd_found   = 1'b1;
        vrd_target  = held_r[i].slot.req;
      end
    end
    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (COUNT_W'(i) < count_r && slot_r[i].class_id == CLS_NEW && pending(
              slot_r[i].risk.checked, slot_r[i].risk.known
          ) && !vrd_found) begin
        vrd_slot[i] = 1'b1;
        vrd_found   = 1'b1;
        vrd_target  = slot_r[i].req;
      end
    end
    if (offer_valid_r && pending(offer_rec_r.checked, offer_rec_r.known) && !vrd_found) begin
      vrd_offer = 1'b1;
      vrd_found = 1'b1;
    end
    if (!i_vrd_valid) begin
      vrd_held  = '0;
      vrd_slot  = '0;
      vrd_offer = 1'b0;
    end
  end

  assign offer_rec = vrd_offer ? with_verdict(offer_rec_r, i_vrd) : offer_rec_r;

  // A frame that the MAC ends before its verdict waits as a held end, and
  // so does an order that was never offered and is dropped at its verdict.
  assign mac_end = done_any && slot_r[0].class_id == CLS_NEW;
  assign settled = !pending(slot_r[0].risk.checked, slot_r[0].risk.known);
  assign direct_end = mac_end && settled;
  assign hold_push = mac_end && !settled;
  assign offer_shown = i_vrd.pass && !offer_poison_r && !poison_offer;
  assign drop_push = vrd_offer && offer_hide_r && !offer_shown;
  assign held_out = held_count_r != '0 && held_r[0].slot.risk.known && !done_any;

  assign grant_any = i_grant_valid;
  assign grant_new = i_grant_valid && i_grant.class_id == CLS_NEW;
  assign done_any = i_tx_done_valid;

  assign o_tx_req_valid = offer_show_r;
  assign o_tx_req = offer_r;
  assign o_offer_busy = offer_valid_r;

  // A frame that fails takes every later frame of its session with it,
  // because their sequence numbers follow its own.
  assign ended = slot_r[0];
  assign poison_now = direct_end && !ended.poison && (i_tx_done.aborted || i_tx_done.cancelled);
  assign poison_offer = poison_now && offer_valid_r && offer_r.session == ended.req.session;
  assign poison_slot = poison_now && count_r == COUNT_W'(2) && slot_r[1].class_id == CLS_NEW
      && slot_r[1].req.session == ended.req.session;

  // an order dropped at its verdict still waits to end behind a failed frame
  always_comb begin
    for (int i = 0; i < HELD_ENDS; i++) begin
      poison_held[i] = poison_now && HELD_W'(i) < held_count_r && held_r[i].dropped
          && !held_r[i].slot.poison && held_r[i].slot.req.session == ended.req.session;
    end
  end

  always_comb begin
    o_end_second = poison_slot ? slot_r[1].req : offer_r;
    for (int i = 0; i < HELD_ENDS; i++) begin
      if (poison_held[i]) begin
        o_end_second = held_r[i].slot.req;
      end
    end
  end

  assign o_end_pair = poison_offer || poison_slot || poison_held != '0;
  assign o_end_second_issued = poison_slot && slot_r[1].issued;

  // Offer, held until granted. A hidden offer is shown in the cycle after a
  // passing verdict and dropped after any other.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r  <= 1'b0;
      offer_poison_r <= 1'b0;
      offer_show_r   <= 1'b0;
      offer_hide_r   <= 1'b0;
    end else if (grant_new) begin
      offer_valid_r  <= 1'b0;
      offer_poison_r <= 1'b0;
      offer_show_r   <= 1'b0;
      offer_hide_r   <= 1'b0;
    end else if (i_pick_valid) begin
      offer_valid_r  <= 1'b1;
      offer_poison_r <= 1'b0;
      offer_show_r   <= !i_pick_hide;
      offer_hide_r   <= i_pick_hide;
    end else if (drop_push) begin
      offer_valid_r  <= 1'b0;
      offer_poison_r <= 1'b0;
      offer_hide_r   <= 1'b0;
    end else begin
      if (poison_offer) begin
        offer_poison_r <= 1'b1;
      end
      if (vrd_offer && offer_hide_r) begin
        offer_show_r <= 1'b1;
        offer_hide_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick_valid && !offer_valid_r) begin
      offer_r <= i_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_rec_r <= '0;
    end else if (i_pick_valid && !offer_valid_r) begin
      offer_rec_r <= '{checked: i_pick_check, reason: RISK_NONE, default: '0};
    end else begin
      offer_rec_r <= offer_rec;
    end
  end

  // cycles the offer has waited with its stale bit set
  always_comb begin
    offer_wait = offer_wait_r;
    if (offer_valid_r && !offer_r.is_hseg && i_stale[offer_r.entry]
        && offer_wait != LATE_W'(LATE_COUNT)) begin
      offer_wait = offer_wait + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !offer_valid_r || grant_new) begin
      offer_wait_r <= '0;
    end else begin
      offer_wait_r <= offer_wait;
    end
  end

  always_comb begin
    granted = '0;
    granted.class_id = i_grant.class_id;
    if (grant_new) begin
      granted.req = offer_r;
      granted.poison = offer_poison_r || poison_offer;
      granted.issued = !granted.poison;
      granted.late_wait = offer_wait;
      granted.late = !granted.poison && offer_wait == LATE_W'(LATE_COUNT);
      granted.risk = offer_rec;
    end
  end

  assign o_issue_valid = grant_new && offer_valid_r && granted.issued;

  // The frame being committed is the oldest that has not started and does
  // not end in this cycle.
  assign commit_slot   = slot_r[0].started || done_any;

  // granted frames: start stamp, end, then the new grant
  always_comb begin
    slot_nxt  = slot_r;
    count_nxt = count_r;

    if (i_tx_start) begin
      if (!slot_nxt[0].started) begin
        slot_nxt[0].started  = 1'b1;
        slot_nxt[0].ts_order = i_ns_time;
      end else begin
        slot_nxt[1].started  = 1'b1;
        slot_nxt[1].ts_order = i_ns_time;
      end
    end

    // A cancelled frame never starts, so a start pulse that was taken for it
    // belongs to the frame granted after it.
    if (done_any && i_tx_done.cancelled && slot_nxt[0].started && count_r == COUNT_W'(2)
        && !slot_nxt[1].started) begin
      slot_nxt[1].started  = 1'b1;
      slot_nxt[1].ts_order = slot_nxt[0].ts_order;
    end

    if (poison_slot) begin
      slot_nxt[1].poison = 1'b1;
    end

    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (vrd_slot[i]) begin
        slot_nxt[i].risk = with_verdict(slot_nxt[i].risk, i_vrd);
      end
    end

    // A granted order that waits too long for the wire is dropped. The frame
    // whose start the MAC commits in this cycle is not marked, because the
    // mark would reach the MAC only with the start character on the pins.
    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (COUNT_W'(i) < count_r && slot_nxt[i].class_id == CLS_NEW && !slot_nxt[i].req.is_hseg
          && !slot_nxt[i].started && !slot_nxt[i].poison && i_stale[slot_nxt[i].req.entry]
          && !(i_tx_commit && commit_slot == 1'(i))) begin
        if (slot_nxt[i].late_wait == LATE_W'(LATE_COUNT)) begin
          slot_nxt[i].late = 1'b1;
        end else begin
          slot_nxt[i].late_wait = slot_nxt[i].late_wait + 1'b1;
        end
      end
    end

    if (done_any) begin
      slot_nxt[0] = slot_nxt[1];
      slot_nxt[1] = '0;
      count_nxt   = count_nxt - 1'b1;
    end

    if (grant_any) begin
      slot_nxt[count_nxt[0]] = granted;
      count_nxt = count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r  <= '0;
      count_r <= '0;
    end else begin
      slot_r  <= slot_nxt;
      count_r <= count_nxt;
    end
  end

  // the end keeps its start stamp even when a cancel passes it on
  always_comb begin
    ended_now = ended;
    if (i_tx_start && !ended.started) begin
      ended_now.started  = 1'b1;
      ended_now.ts_order = i_ns_time;
    end
    if (vrd_slot[0]) begin
      ended_now.risk = with_verdict(ended.risk, i_vrd);
    end
  end

  always_comb begin
    dropped = '0;
    dropped.class_id = CLS_NEW;
    dropped.req = offer_r;
    dropped.poison = offer_poison_r || poison_offer;
    dropped.risk = offer_rec;
  end

  // held ends, released in order once their verdict is in, in a cycle in
  // which the MAC ends no frame of the port
  always_comb begin
    held_nxt = held_r;
    held_count_nxt = held_count_r;
    for (int i = 0; i < HELD_ENDS; i++) begin
      if (vrd_held[i]) begin
        held_nxt[i].slot.risk = with_verdict(held_r[i].slot.risk, i_vrd);
      end
      if (poison_held[i]) begin
        held_nxt[i].slot.poison = 1'b1;
      end
    end
    if (held_out) begin
      for (int i = 0; i < HELD_ENDS - 1; i++) begin
        held_nxt[i] = held_nxt[i+1];
      end
      held_nxt[HELD_ENDS-1] = '0;
      held_count_nxt = held_count_nxt - 1'b1;
    end
    held_entry = '0;
    if (hold_push || drop_push) begin
      if (hold_push) begin
        held_entry.slot = ended_now;
        held_entry.cancelled = i_tx_done.cancelled;
        held_entry.reason = i_tx_done.reason;
        held_entry.dropped = 1'b0;
      end else begin
        held_entry.slot = dropped;
        held_entry.cancelled = 1'b1;
        held_entry.reason = ABORT_RISK;
        held_entry.dropped = 1'b1;
      end
      held_nxt[held_count_nxt[$clog2(HELD_ENDS)-1:0]] = held_entry;
      held_count_nxt = held_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      held_count_r <= '0;
    end else begin
      held_r <= held_nxt;
      held_count_r <= held_count_nxt;
    end
  end

  assign o_held = held_count_r != '0;

  always_comb begin
    if (done_any) begin
      o_end = ended_now;
      o_end_failed = i_tx_done.aborted || i_tx_done.cancelled;
      o_end_cancelled = i_tx_done.cancelled;
      o_end_reason = i_tx_done.reason;
      o_end_dropped = 1'b0;
    end else begin
      o_end = held_r[0].slot;
      o_end_failed = 1'b1;
      o_end_cancelled = held_r[0].cancelled;
      o_end_reason = held_r[0].reason;
      o_end_dropped = held_r[0].dropped;
    end
  end

  assign o_end_valid = direct_end || held_out;

  always_comb begin
    o_new_count = '0;
    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (COUNT_W'(i) < count_r && slot_r[i].class_id == CLS_NEW) begin
        o_new_count = o_new_count + 1'b1;
      end
    end
  end

  // Sessions with a frame whose outcome is open, or that waits to be
  // dropped. A frame is certain once its copy is good and its check passed,
  // and a held end is never certain.
  always_comb begin
    o_uncertain = '0;
    o_poisoned  = '0;
    for (int i = 0; i <= ISSUE_SLOTS; i++) begin
      // verilator lint_off UNUSEDSIGNAL
      // only the verdict of the frame's own copy is read
      tx_req_t      req;
      copy_status_t copy;
      risk_rec_t    rec;
      // verilator lint_on UNUSEDSIGNAL
      logic         live;
      logic         poison;
      logic         late;
      if (i < ISSUE_SLOTS) begin
        req = slot_r[i].req;
        live = COUNT_W'(i) < count_r && slot_r[i].class_id == CLS_NEW;
        poison = slot_r[i].poison;
        late = slot_r[i].late;
        rec = slot_r[i].risk;
      end else begin
        req = offer_r;
        live = offer_valid_r;
        poison = offer_poison_r;
        late = 1'b0;
        rec = offer_rec_r;
      end
      copy = i_ent_status[req.entry].copy[req.copy];
      if (live && poison) begin
        o_poisoned[req.session] = 1'b1;
      end
      if (live && !poison && !req.is_hseg && (late || !(copy.vrd_known && copy.vrd_good)
          || (rec.checked && !(rec.known && rec.pass)))) begin
        o_uncertain[req.session] = 1'b1;
      end
    end
    for (int i = 0; i < HELD_ENDS; i++) begin
      if (HELD_W'(i) < held_count_r) begin
        if (held_r[i].slot.poison) begin
          o_poisoned[held_r[i].slot.req.session] = 1'b1;
        end else begin
          o_uncertain[held_r[i].slot.req.session] = 1'b1;
        end
      end
    end
  end

  // verdict of the oldest new segment after this cycle
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // the verdict needs the entry and copy of the oldest frame only
    issue_slot_t  oldest;
    copy_status_t copy;
    // verilator lint_on UNUSEDSIGNAL
    logic         rejected;
    logic         bad;
    oldest = (slot_nxt[0].class_id == CLS_NEW || count_nxt < COUNT_W'(2)) ? slot_nxt[0] : slot_nxt[1];
    copy = i_ent_status[oldest.req.entry].copy[oldest.req.copy];
    rejected = oldest.risk.checked && oldest.risk.known && !oldest.risk.pass;
    bad = (copy.vrd_known && !copy.vrd_good) || rejected;
    wire_vrd_nxt = '0;
    if (count_nxt != '0 && oldest.class_id == CLS_NEW) begin
      // a frame granted past its deadline is cancelled like a poisoned one
      if (oldest.poison || oldest.late) begin
        wire_vrd_nxt.known  = 1'b1;
        wire_vrd_nxt.good   = 1'b0;
        wire_vrd_nxt.reason = oldest.req.is_hseg ? VRD_GOOD : copy.vrd_reason;
      end else if (oldest.req.is_hseg) begin
        wire_vrd_nxt.known  = 1'b1;
        wire_vrd_nxt.good   = 1'b1;
        wire_vrd_nxt.reason = VRD_GOOD;
      end else begin
        // a pending check keeps a good copy unknown
        wire_vrd_nxt.known = bad ||
            (copy.vrd_known && !pending(oldest.risk.checked, oldest.risk.known));
        wire_vrd_nxt.good = !bad && copy.vrd_known &&
            !pending(oldest.risk.checked, oldest.risk.known);
        wire_vrd_nxt.reason = copy.vrd_reason;
        wire_vrd_nxt.risk = rejected;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wire_vrd <= '0;
    end else begin
      o_wire_vrd <= wire_vrd_nxt;
    end
  end

`ifndef SYNTHESIS
  offer_stable_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_req_valid && !grant_new |=> o_tx_req_valid && $stable(
      o_tx_req
  ));

  grant_only_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_new |-> offer_valid_r);

  no_pick_over_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> !offer_valid_r);

  no_pick_behind_failed_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pick_valid && poison_now |-> i_pick.session != ended.req.session);

  at_most_two_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_any |-> count_r < COUNT_W'(ISSUE_SLOTS) || done_any);

  done_only_when_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_any |-> count_r != '0);

  done_class_in_grant_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_any |-> i_tx_done.class_id == slot_r[0].class_id);

  start_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_start |-> (count_r != '0 && !slot_r[0].started)
                   || (count_r == COUNT_W'(2) && !slot_r[1].started));

  // a start is committed only for a frame that waits to start
  commit_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_commit |-> !i_tx_start && COUNT_W'(commit_slot) < count_r && !slot_r[commit_slot].started);

  // No late or poison mark reaches a frame whose start the MAC committed to.
  // The start of a cancelled frame's successor can meet the cancel's end.
  logic start_slot;
  assign start_slot = slot_r[0].started || (done_any && i_tx_done.cancelled);

  started_frame_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tx_start |-> !slot_r[start_slot].late && !slot_r[start_slot].poison);

  sent_frame_was_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_end && !i_tx_done.cancelled |-> o_end.started);

  held_frame_was_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_out && !held_r[0].cancelled |-> o_end.started);

  poisoned_frame_never_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && ended.poison |-> o_end_failed);

  late_frame_never_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && ended.late |-> o_end_failed);

  one_frame_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {poison_offer, poison_slot, poison_held}
  ));

  // risk verdicts and held ends
  verdict_has_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vrd_valid |-> vrd_found);

  verdict_names_its_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_vrd_valid |-> i_vrd.entry == vrd_target.entry && i_vrd.session == vrd_target.session);

  hidden_offer_never_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_new |-> offer_show_r);

  hidden_offer_not_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(offer_show_r && offer_hide_r));

  hidden_offer_is_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_hide_r |-> offer_rec_r.checked);

  // a pick neither meets a held end nor follows one
  no_pick_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> held_count_r == '0);

  held_ends_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hold_push || drop_push) |-> !(hold_push && drop_push)
      && (held_count_r < HELD_W'(HELD_ENDS) || held_out));

  early_end_is_a_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_push |-> i_tx_done.aborted || i_tx_done.cancelled);

  end_after_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_valid |-> !pending(
      o_end.risk.checked, o_end.risk.known
  ));

  sent_frame_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && !o_end_failed && o_end.risk.checked |-> o_end.risk.pass);

  // A held end has no frame of its session behind it, apart from an older
  // frame behind which an order was dropped.
  for (genvar i = 0; i < HELD_ENDS; i++) begin : g_held_check
    held_end_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      HELD_W'(i) < held_count_r && !held_r[i].dropped |-> !(offer_valid_r
        && offer_r.session == held_r[i].slot.req.session) && !(count_r != '0
        && slot_r[0].class_id == CLS_NEW && slot_r[0].req.session == held_r[i].slot.req.session)
        && !(count_r == COUNT_W'(2) && slot_r[1].class_id == CLS_NEW
        && slot_r[1].req.session == held_r[i].slot.req.session));
  end
`endif

endmodule
