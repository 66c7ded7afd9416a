module gsk_sched_pick
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_spec_en,
    input logic i_risk_en,

    // registered per-session facts behind the ready bits
    input logic       [  NUM_SESSIONS-1:0] i_ready,
    input node_t      [  NUM_SESSIONS-1:0] i_head,
    input head_info_t [  NUM_SESSIONS-1:0] i_head_info,
    input seq_t       [  NUM_SESSIONS-1:0] i_issue_nxt,
    input pick_fact_t [   NUM_ENTRIES-1:0] i_pick_fact,
    input csum_t      [NUM_HSEG_NODES-1:0] i_hseg_psum,

    // sessions not to be popped in this cycle
    input  logic    [NUM_SESSIONS-1:0] i_failing,
    input  logic    [NUM_SESSIONS-1:0] i_enq_kill,
    input  logic    [NUM_SESSIONS-1:0] i_take_touch,
    input  logic                       i_port_hold,
    input  logic                       i_done_room,
    output logic    [NUM_SESSIONS-1:0] o_pick_grant,
    output sess_t                      o_pick_session,
    output node_t                      o_pick_node,
    output tx_req_t                    o_pick,
    output logic    [NUM_SESSIONS-1:0] o_pick_block,
    output logic                       o_pick_try,
    output logic                       o_pick_fire,
    output logic                       o_pick_check,

    input logic      i_risk_vrd_valid,
    input risk_vrd_t i_risk_vrd,

    output logic     o_tx_req_valid,
    output tx_req_t  o_tx_req,
    input  logic     i_grant_valid,
    input  grant_t   i_grant,
    input  logic     i_tx_start,
    input  logic     i_tx_commit,
    input  logic     i_tx_done_valid,
    input  tx_done_t i_tx_done,
    input  ts_t      i_ns_time,

    input ent_status_t [NUM_ENTRIES-1:0] i_ent_status,
    input logic        [NUM_ENTRIES-1:0] i_stale,

    output logic                           o_issue_valid,
    output logic                           o_end_valid,
    output issue_slot_t                    o_end,
    output logic                           o_end_failed,
    output logic                           o_end_cancelled,
    output logic                           o_end_dropped,
    output logic                           o_end_pair,
    output tx_req_t                        o_end_second,
    output logic                           o_end_second_issued,
    output logic        [NUM_SESSIONS-1:0] o_uncertain,
    output logic        [NUM_SESSIONS-1:0] o_poisoned,
    output wire_vrd_t                      o_wire_vrd,

    output logic  o_done_valid,
    output done_t o_done
);

  localparam int NEW_COUNT_W = $clog2(ISSUE_SLOTS + 1);

  logic          [$clog2(NUM_SESSIONS)-1:0] grant_idx;
  logic                                     pick_valid;
  logic                                     can_pick;
  logic                                     offer_busy;
  logic                                     held;
  logic                                     behind_failure;
  // verilator lint_off UNUSEDSIGNAL
  // the picked head is read field by field
  head_info_t                               info;
  // verilator lint_on UNUSEDSIGNAL
  seq_t                                     seq;
  logic          [         NEW_COUNT_W-1:0] new_count;
  abort_reason_e                            end_reason;

  gsk_rr_arb #(
      .N(NUM_SESSIONS)
  ) u_pick_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ready),
      .i_accept   (o_pick_try),
      .o_valid    (pick_valid),
      .o_grant    (o_pick_grant),
      .o_grant_idx(grant_idx)
  );

  // The picked head is selected by the one-hot grant from registered
  // per-session facts. Only the copy, template and patch count of an
  // order are read by its entry index, because they do not reach the
  // ready bit.
  assign o_pick_session = sess_t'(grant_idx);
  always_comb begin
    o_pick_node = '0;
    info = '0;
    seq = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      o_pick_node = o_pick_node | (o_pick_grant[s] ? i_head[s] : '0);
      info = info | (o_pick_grant[s] ? i_head_info[s] : '0);
      seq = seq | (o_pick_grant[s] ? i_issue_nxt[s] : '0);
    end
  end

  // A frame of the session failing now rolls issue_nxt back under the
  // pick, a stale enqueue is not offered, and a queue that a takeover is
  // about to change is not popped. All are applied per session, so the
  // queue pop needs no reduction over the grant.
  assign o_pick_block = o_pick_grant & (i_failing | i_enq_kill | i_take_touch);
  assign behind_failure = |(o_pick_grant & i_failing);

  // A port holding a frame end for its verdict picks nothing, so it never
  // holds more than the frames it has issued.
  assign can_pick = !offer_busy && !held && int'(new_count) < ISSUE_SLOTS && !i_port_hold
      && i_done_room;
  assign o_pick_try = pick_valid && can_pick;
  assign o_pick_fire = o_pick_try && !(|o_pick_block);

  // CTRL.RISK_EN is sampled at the pick, and an order picked with SPEC_EN
  // clear waits for its verdict
  assign o_pick_check = i_risk_en && !info.is_hseg;

  always_comb begin
    o_pick = '0;
    o_pick.is_hseg = info.is_hseg;
    o_pick.session = o_pick_session;
    o_pick.seq = seq;
    o_pick.len = info.len;
    if (info.is_hseg) begin
      o_pick.hslot = o_pick_node[HSEG_SLOT_W-1:0];
      o_pick.hsum  = i_hseg_psum[PORT*HSEG_SLOTS+int'(o_pick_node[HSEG_SLOT_W-1:0])];
    end else begin
      o_pick.entry = o_pick_node[ENTRY_W-1:0];
      o_pick.copy = i_pick_fact[o_pick_node[ENTRY_W-1:0]].copy;
      o_pick.tpl = i_pick_fact[o_pick_node[ENTRY_W-1:0]].tpl;
      o_pick.patch_cnt = i_pick_fact[o_pick_node[ENTRY_W-1:0]].patch_cnt;
    end
  end

  gsk_sched_port u_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_pick_valid       (o_pick_fire),
      .i_pick             (o_pick),
      .i_pick_check       (o_pick_check),
      .i_pick_hide        (o_pick_check && !i_spec_en),
      .o_offer_busy       (offer_busy),
      .i_vrd_valid        (i_risk_vrd_valid),
      .i_vrd              (i_risk_vrd),
      .o_tx_req_valid     (o_tx_req_valid),
      .o_tx_req           (o_tx_req),
      .i_grant_valid      (i_grant_valid),
      .i_grant            (i_grant),
      .i_tx_start         (i_tx_start),
      .i_tx_commit        (i_tx_commit),
      .i_tx_done_valid    (i_tx_done_valid),
      .i_tx_done          (i_tx_done),
      .i_ns_time          (i_ns_time),
      .i_ent_status       (i_ent_status),
      .i_stale            (i_stale),
      .o_issue_valid      (o_issue_valid),
      .o_new_count        (new_count),
      .o_end_valid        (o_end_valid),
      .o_end              (o_end),
      .o_end_failed       (o_end_failed),
      .o_end_cancelled    (o_end_cancelled),
      .o_end_reason       (end_reason),
      .o_end_dropped      (o_end_dropped),
      .o_end_pair         (o_end_pair),
      .o_end_second       (o_end_second),
      .o_end_second_issued(o_end_second_issued),
      .o_uncertain        (o_uncertain),
      .o_poisoned         (o_poisoned),
      .o_held             (held),
      .o_wire_vrd         (o_wire_vrd)
  );

  // A frame cancelled before its start character is rolled back like an
  // aborted one but gives no done event, because only a frame aborted on
  // the wire is reported to the host.
  always_comb begin
    o_done_valid = o_end_valid && !o_end.req.is_hseg && !o_end_cancelled;
    o_done = '0;
    o_done.kind = o_end_failed ? DONE_ABORT : DONE_SENT;
    o_done.entry = o_end.req.entry;
    o_done.copy = o_end.req.copy;
    o_done.outcome = OUT_SENT;
    o_done.abort_reason = end_reason;
    o_done.risk_reason = end_reason == ABORT_RISK ? o_end.risk.reason : RISK_NONE;
    o_done.port = 1'(PORT);
    o_done.seq = o_end.req.seq;
    o_done.ts_order = o_end.ts_order;
  end

`ifndef SYNTHESIS
  // the backlog has no say in the pick
  ready_session_is_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid && can_pick && !behind_failure
      && !(|(o_pick_grant & (i_enq_kill | i_take_touch)))
      |-> o_pick_fire);
`endif

endmodule
