module gsk_dedup_report
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input ts_t i_ns_time,

    // overload, straight from the compare
    input  logic      i_ovl_valid,
    input  trig_rpt_t i_ovl,
    output logic      o_ovl_drop,

    // exact table full or overflowed, once a copy is good
    input  logic     i_xrpt_valid,
    input  logic     i_xrpt_pend,
    input  entry_t   i_xrpt_entry,
    input  logic     i_xrpt_copy,
    input  outcome_e i_xrpt_outcome,
    output logic     o_xrpt_accept,

    // scheduler
    input  logic  i_done_valid,
    output logic  o_frame_done_ready,
    output logic  o_action_done_ready,
    input  done_t i_done,
    output logic  o_done_fire,
    input  logic  i_ins_room,

    // entry reads, id and reason in the same cycle, copy word in the next
    output entry_t      o_rd_entry,
    output logic        o_rd_copy,
    output logic        o_rpt_rd_valid,
    input  trig_id_t    i_rd_id,
    input  vrd_reason_e i_rd_vrd_reason,
    input  copy_rpt_t   i_rpt_rd_data,

    // host records, unsent reports wait for room, sent and abort reports never do
    output logic       o_trig_rpt_valid,
    input  logic       i_trig_rpt_ready,
    output trig_rpt_t  o_trig_rpt,
    output logic       o_sent_rpt_valid,
    output trig_rpt_t  o_sent_rpt,
    output logic       o_abort_rpt_valid,
    output abort_rpt_t o_abort_rpt
);

  localparam int TRIG_DEPTH = 8;
  localparam int OVL_DEPTH = 4;
  localparam int TRIG_QUEUE_DEPTH = TRIG_DEPTH - 1;
  localparam int TRIG_COUNT_W = $clog2(TRIG_DEPTH + 1);
  localparam int OVL_COUNT_W = $clog2(OVL_DEPTH + 1);

  logic          [               OVL_COUNT_W-1:0] ovl_count;
  logic                                           trig_room;
  logic                                           trig_room_r;
  logic          [              TRIG_COUNT_W-1:0] trig_count_nxt;
  logic          [               OVL_COUNT_W-1:0] ovl_count_nxt;
  logic                                           p1_trig_nxt;
  logic                                           frame_kind;
  logic                                           trig_in_valid;
  logic                                           trig_in_ready;
  trig_rpt_t                                      trig_in;
  logic                                           ovl_in_ready;
  logic                                           ovl_valid;
  logic                                           ovl_pop;
  trig_rpt_t                                      ovl_head;
  logic                                           sent_valid_r;
  trig_rpt_t                                      sent_r;
  logic                                           abort_valid_r;
  abort_rpt_t                                     abort_r;

  logic                                           p1_trig_r;
  logic                                           p1_sent_r;
  logic                                           p1_abort_r;
  trig_id_t                                       p1_id_r;
  logic                                           p1_feed_r;
  outcome_e                                       p1_outcome_r;
  logic                                           p1_port_r;
  seq_t                                           p1_seq_r;
  ts_t                                            p1_ts_order_r;
  abort_reason_e                                  p1_abort_reason_r;
  vrd_reason_e                                    p1_vrd_reason_r;
  risk_reason_e                                   p1_risk_reason_r;
  logic                                           risk_done;
  trig_rpt_t                                      p1_rpt;

  logic          [              TRIG_COUNT_W-1:0] trig_count_r;
  logic                                           trig_push;
  logic                                           trig_pop;
  logic                                           trig_head_valid_r;
  trig_rpt_t                                      trig_head_r;
  logic                                           trig_head_free;
  logic                                           trig_direct;
  logic                                           trig_queue_push;
  logic                                           trig_queue_ready;
  logic                                           trig_queue_valid;
  logic                                           trig_queue_pop;
  trig_rpt_t                                      trig_queue_head;
  logic          [$clog2(TRIG_QUEUE_DEPTH+1)-1:0] trig_queue_count;

  // room counts the report of the previous cycle and a waiting overload
  assign trig_room = int'(trig_count_r) + int'(p1_trig_r) + int'(ovl_valid) < TRIG_DEPTH;

  // The room is also kept as a register, from the next counts, for the
  // ready below.
  assign p1_trig_nxt = o_xrpt_accept || (o_done_fire && i_done.kind == DONE_RETIRE);
  assign trig_count_nxt = trig_count_r + TRIG_COUNT_W'(trig_push) - TRIG_COUNT_W'(trig_pop);
  assign ovl_count_nxt = ovl_count + OVL_COUNT_W'(i_ovl_valid && ovl_in_ready) -
      OVL_COUNT_W'(ovl_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_room_r <= 1'b1;
    end else begin
      trig_room_r <= int'(trig_count_nxt) + int'(p1_trig_nxt) + int'(ovl_count_nxt != '0) < TRIG_DEPTH;
    end
  end

  // The two readies come from registers only. A frame done (sent or abort)
  // needs nothing but insert room, so the host stream never holds it, and
  // it goes ahead of an exact-table report on the read port.
  assign frame_kind = i_done.kind inside {DONE_SENT, DONE_ABORT};
  assign o_frame_done_ready = i_ins_room;
  assign o_action_done_ready = !i_xrpt_pend && trig_room_r && i_ins_room;
  assign o_done_fire = i_done_valid && (frame_kind ? o_frame_done_ready : o_action_done_ready);
  assign o_xrpt_accept = i_xrpt_valid && trig_room && !o_done_fire;

  assign o_rd_entry = o_xrpt_accept ? i_xrpt_entry : i_done.entry;
  assign o_rd_copy = o_xrpt_accept ? i_xrpt_copy : i_done.copy;
  assign o_rpt_rd_valid = o_xrpt_accept || (o_done_fire && i_done.kind != DONE_UNLINK);

  // The reject reason rides only on an OUT_RISK retire and an ABORT_RISK
  // abort, and is zero in every other report.
  assign risk_done = !o_xrpt_accept &&
      ((i_done.kind == DONE_RETIRE && i_done.outcome == OUT_RISK) ||
       (i_done.kind == DONE_ABORT && i_done.abort_reason == ABORT_RISK));

  // report stage, after the copy word read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_trig_r  <= 1'b0;
      p1_sent_r  <= 1'b0;
      p1_abort_r <= 1'b0;
    end else begin
      p1_trig_r  <= p1_trig_nxt;
      p1_sent_r  <= o_done_fire && i_done.kind == DONE_SENT;
      p1_abort_r <= o_done_fire && i_done.kind == DONE_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_id_r <= i_rd_id;
    p1_feed_r <= o_rd_copy;
    p1_vrd_reason_r <= i_rd_vrd_reason;
    p1_abort_reason_r <= i_done.abort_reason;
    p1_risk_reason_r <= risk_done ? i_done.risk_reason : RISK_NONE;
    if (o_xrpt_accept) begin
      p1_outcome_r <= i_xrpt_outcome;
      p1_port_r <= 1'b0;
      p1_seq_r <= '0;
      p1_ts_order_r <= i_ns_time;
    end else begin
      p1_outcome_r <= i_done.kind == DONE_SENT ? OUT_SENT : i_done.outcome;
      p1_port_r <= i_done.port;
      p1_seq_r <= i_done.seq;
      p1_ts_order_r <= i_done.ts_order;
    end
  end

  // report of the stage above
  always_comb begin
    p1_rpt.id = p1_id_r;
    p1_rpt.session = i_rpt_rd_data.session;
    p1_rpt.outcome = p1_outcome_r;
    p1_rpt.risk_reason = p1_risk_reason_r;
    p1_rpt.feed = p1_feed_r;
    p1_rpt.port = p1_port_r;
    p1_rpt.seq = p1_seq_r;
    p1_rpt.ts_arrival = i_rpt_rd_data.ts_arrival;
    p1_rpt.ts_order = p1_ts_order_r;
  end

  // unsent trigger reports, the stage above goes first
  assign trig_in_valid = p1_trig_r || ovl_valid;
  assign trig_in = p1_trig_r ? p1_rpt : ovl_head;

  assign ovl_pop = ovl_valid && !p1_trig_r && trig_in_ready;

  // An overload cannot be held back at the feed, so one that finds the queue
  // full is dropped here and counted.
  assign o_ovl_drop = i_ovl_valid && !ovl_in_ready;

  gsk_fifo #(
      .WIDTH($bits(trig_rpt_t)),
      .DEPTH(OVL_DEPTH)
  ) u_ovl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ovl_valid),
      .o_ready(ovl_in_ready),
      .i_data (i_ovl),
      .o_valid(ovl_valid),
      .i_ready(ovl_pop),
      .o_data (ovl_head),
      .o_count(ovl_count)
  );

  // The unsent reports leave from a head register, with a queue of seven
  // behind it. A report goes straight to the head when the queue is empty,
  // so a report still leaves in the cycle after its push, and eight are
  // held in all as before.
  assign trig_in_ready = i_rst_n && int'(trig_count_r) < TRIG_DEPTH;
  assign trig_push = trig_in_valid && trig_in_ready;
  assign trig_pop = trig_head_valid_r && i_trig_rpt_ready;
  assign trig_head_free = !trig_head_valid_r || i_trig_rpt_ready;
  assign trig_direct = trig_push && trig_head_free && !trig_queue_valid;
  assign trig_queue_push = trig_push && !trig_direct;
  assign trig_queue_pop = trig_queue_valid && trig_head_free;

  gsk_fifo #(
      .WIDTH($bits(trig_rpt_t)),
      .DEPTH(TRIG_QUEUE_DEPTH)
  ) u_trig_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(trig_queue_push),
      .o_ready(trig_queue_ready),
      .i_data (trig_in),
      .o_valid(trig_queue_valid),
      .i_ready(trig_queue_pop),
      .o_data (trig_queue_head),
      .o_count(trig_queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_head_valid_r <= 1'b0;
      trig_count_r <= '0;
    end else begin
      if (trig_head_free) begin
        trig_head_valid_r <= trig_queue_valid || trig_push;
      end
      trig_count_r <= trig_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trig_queue_pop) begin
      trig_head_r <= trig_queue_head;
    end else if (trig_direct) begin
      trig_head_r <= trig_in;
    end
  end

  assign o_trig_rpt_valid = trig_head_valid_r;
  assign o_trig_rpt = trig_head_r;

  // Sent and abort reports leave from registers, one per cycle in the order
  // of their dones, and the host interface takes or drops each at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r  <= 1'b0;
      abort_valid_r <= 1'b0;
    end else begin
      sent_valid_r  <= p1_sent_r;
      abort_valid_r <= p1_abort_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_sent_r) begin
      sent_r <= p1_rpt;
    end
    if (p1_abort_r) begin
      abort_r.id <= p1_id_r;
      abort_r.session <= i_rpt_rd_data.session;
      abort_r.port <= p1_port_r;
      abort_r.feed <= p1_feed_r;
      abort_r.reason <= p1_abort_reason_r;
      abort_r.vrd_reason <= p1_vrd_reason_r;
      abort_r.risk_reason <= p1_risk_reason_r;
      abort_r.seq <= p1_seq_r;
      abort_r.ts_order <= p1_ts_order_r;
    end
  end

  assign o_sent_rpt_valid = sent_valid_r;
  assign o_sent_rpt = sent_r;
  assign o_abort_rpt_valid = abort_valid_r;
  assign o_abort_rpt = abort_r;

`ifndef SYNTHESIS
  // reports are never dropped
  trig_report_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_trig_r |-> trig_in_ready);

  one_frame_report_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_sent_rpt_valid && o_abort_rpt_valid));

  unsent_reports_only_in_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trig_rpt_valid |-> o_trig_rpt.outcome != OUT_SENT);

  sent_report_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sent_rpt_valid |-> o_sent_rpt.outcome == OUT_SENT);

  // a sent or abort done waits for insert room and nothing else
  frame_done_waits_only_for_inserts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && frame_kind && i_ins_room |-> o_done_fire);

  // the report of a sent done leaves two cycles after the done is taken
  sent_report_two_cycles_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_fire && i_done.kind == DONE_SENT |=> ##1 o_sent_rpt_valid && o_sent_rpt.seq == $past(
      i_done.seq, 2
  ));

  overload_dropped_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ovl_drop |-> int'(ovl_count) == OVL_DEPTH);

  overload_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ovl_count) <= OVL_DEPTH);

  one_source_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_xrpt_accept && o_done_fire));

  // a frame done is held until taken, and a waiting action done can only
  // give way to a frame done
  frame_done_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && frame_kind && !o_done_fire |=> i_done_valid && $stable(
      i_done
  ));

  action_done_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && !frame_kind && !o_done_fire |=> i_done_valid && ($stable(
      i_done
  ) || frame_kind));

  // the queue feeds the head and never fills before the count does
  trig_queue_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_queue_valid |-> trig_head_valid_r);

  trig_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(trig_count_r) == int'(trig_queue_count) + int'(trig_head_valid_r));

  trig_queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_queue_push |-> trig_queue_ready);

  trig_room_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_room_r == trig_room);

  trig_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(trig_count_r) <= TRIG_DEPTH);

  // a reject reason only where the outcome or abort reason names the risk check
  risk_reason_only_for_risk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_trig_rpt_valid && o_trig_rpt.outcome != OUT_RISK |-> o_trig_rpt.risk_reason == RISK_NONE)
      and (o_sent_rpt_valid |-> o_sent_rpt.risk_reason == RISK_NONE)
      and (o_abort_rpt_valid && o_abort_rpt.reason != ABORT_RISK |->
        o_abort_rpt.risk_reason == RISK_NONE));

  risk_done_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && ((i_done.kind == DONE_RETIRE && i_done.outcome == OUT_RISK) ||
        (i_done.kind == DONE_ABORT && i_done.abort_reason == ABORT_RISK)) |->
      i_done.risk_reason != RISK_NONE);

  trig_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trig_rpt_valid && !i_trig_rpt_ready |=> o_trig_rpt_valid && $stable(
      o_trig_rpt
  ));

`endif

endmodule
