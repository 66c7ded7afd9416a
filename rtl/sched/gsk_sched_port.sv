module gsk_sched_port
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_pick_valid,
    input tx_req_t i_pick,

    output logic    o_tx_req_valid,
    output tx_req_t o_tx_req,

    input logic     i_grant_valid,
    input grant_t   i_grant,
    input logic     i_tx_start,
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
    output logic                                      o_end_pair,
    output tx_req_t                                   o_end_second,
    output logic                                      o_end_second_issued,
    output logic          [         NUM_SESSIONS-1:0] o_uncertain,
    output logic          [         NUM_SESSIONS-1:0] o_poisoned,
    output wire_vrd_t                                 o_wire_vrd
);

  localparam int COUNT_W = $clog2(ISSUE_SLOTS + 1);

  logic                          offer_valid_r;
  tx_req_t                       offer_r;
  logic                          offer_poison_r;
  logic        [            1:0] offer_held_r;
  logic        [            1:0] offer_stale_r;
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
  wire_vrd_t                     wire_vrd_nxt;

  assign grant_any = i_grant_valid;
  assign grant_new = i_grant_valid && i_grant.class_id == CLS_NEW;
  assign done_any = i_tx_done_valid;

  assign o_tx_req_valid = offer_valid_r;
  assign o_tx_req = offer_r;

  // A frame that fails takes every later frame of its session with it,
  // because their sequence numbers follow its own.
  assign ended = slot_r[0];
  assign poison_now = done_any && ended.class_id == CLS_NEW && !ended.poison
      && (i_tx_done.aborted || i_tx_done.cancelled);
  assign poison_offer = poison_now && offer_valid_r && offer_r.session == ended.req.session;
  assign poison_slot = poison_now && count_r == COUNT_W'(2) && slot_r[1].class_id == CLS_NEW
      && slot_r[1].req.session == ended.req.session;

  assign o_end_pair = poison_offer || poison_slot;
  assign o_end_second = poison_slot ? slot_r[1].req : offer_r;
  assign o_end_second_issued = poison_slot && slot_r[1].issued;

  // offer, held until granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r  <= 1'b0;
      offer_poison_r <= 1'b0;
    end else if (grant_new) begin
      offer_valid_r  <= 1'b0;
      offer_poison_r <= 1'b0;
    end else if (i_pick_valid) begin
      offer_valid_r  <= 1'b1;
      offer_poison_r <= 1'b0;
    end else if (poison_offer) begin
      offer_poison_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pick_valid && !offer_valid_r) begin
      offer_r <= i_pick;
    end
  end

  // The stale bit looks two cycles ahead of an offer, so an offer still
  // held for its grant is late only once the bit has been set for two
  // cycles of the wait.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_held_r  <= '0;
      offer_stale_r <= '0;
    end else if (!offer_valid_r || grant_new) begin
      offer_held_r  <= '0;
      offer_stale_r <= '0;
    end else begin
      offer_held_r  <= {offer_held_r[0], 1'b1};
      offer_stale_r <= {offer_stale_r[0], i_stale[offer_r.entry] && !offer_r.is_hseg};
    end
  end

  always_comb begin
    granted = '0;
    granted.class_id = i_grant.class_id;
    if (grant_new) begin
      granted.req = offer_r;
      granted.poison = offer_poison_r || poison_offer;
      granted.issued = !granted.poison;
      granted.late = !granted.poison && offer_held_r[1] && offer_stale_r[1];
    end
  end

  assign o_issue_valid = grant_new && offer_valid_r && granted.issued;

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
    o_end = ended;
    if (i_tx_start && !ended.started) begin
      o_end.started  = 1'b1;
      o_end.ts_order = i_ns_time;
    end
  end

  assign o_end_valid  = done_any && ended.class_id == CLS_NEW;
  assign o_end_failed = i_tx_done.aborted || i_tx_done.cancelled;
  assign o_end_cancelled = i_tx_done.cancelled;
  assign o_end_reason = i_tx_done.reason;

  always_comb begin
    o_new_count = '0;
    for (int i = 0; i < ISSUE_SLOTS; i++) begin
      if (COUNT_W'(i) < count_r && slot_r[i].class_id == CLS_NEW) begin
        o_new_count = o_new_count + 1'b1;
      end
    end
  end

  // sessions with a frame whose outcome is open, or that waits to be dropped
  always_comb begin
    o_uncertain = '0;
    o_poisoned  = '0;
    for (int i = 0; i <= ISSUE_SLOTS; i++) begin
      // verilator lint_off UNUSEDSIGNAL
      // only the verdict of the frame's own copy is read
      tx_req_t      req;
      copy_status_t copy;
      // verilator lint_on UNUSEDSIGNAL
      logic         live;
      logic         poison;
      logic         late;
      if (i < ISSUE_SLOTS) begin
        req = slot_r[i].req;
        live = COUNT_W'(i) < count_r && slot_r[i].class_id == CLS_NEW;
        poison = slot_r[i].poison;
        late = slot_r[i].late;
      end else begin
        req = offer_r;
        live = offer_valid_r;
        poison = offer_poison_r;
        late = 1'b0;
      end
      copy = i_ent_status[req.entry].copy[req.copy];
      if (live && poison) begin
        o_poisoned[req.session] = 1'b1;
      end
      if (live && !poison && !req.is_hseg && (late || !(copy.vrd_known && copy.vrd_good))) begin
        o_uncertain[req.session] = 1'b1;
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
    oldest = (slot_nxt[0].class_id == CLS_NEW || count_nxt < COUNT_W'(2)) ? slot_nxt[0] : slot_nxt[1];
    copy = i_ent_status[oldest.req.entry].copy[oldest.req.copy];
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
        wire_vrd_nxt.known  = copy.vrd_known;
        wire_vrd_nxt.good   = copy.vrd_known && copy.vrd_good;
        wire_vrd_nxt.reason = copy.vrd_reason;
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

  sent_frame_was_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && !i_tx_done.cancelled |-> o_end.started);

  poisoned_frame_never_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && ended.poison |-> o_end_failed);

  late_frame_never_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_valid && ended.late |-> o_end_failed);

  one_frame_poisoned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(poison_offer && poison_slot));
`endif

endmodule
