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
    input  entry_t   i_xrpt_entry,
    input  logic     i_xrpt_copy,
    input  outcome_e i_xrpt_outcome,
    output logic     o_xrpt_accept,

    // scheduler
    input  logic  i_done_valid,
    output logic  o_done_ready,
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

    // host records
    output logic       o_trig_rpt_valid,
    input  logic       i_trig_rpt_ready,
    output trig_rpt_t  o_trig_rpt,
    output logic       o_abort_rpt_valid,
    input  logic       i_abort_rpt_ready,
    output abort_rpt_t o_abort_rpt
);

  localparam int TRIG_DEPTH = 8;
  localparam int ABORT_DEPTH = 4;
  localparam int OVL_DEPTH = 4;

  logic          [ $clog2(TRIG_DEPTH+1)-1:0] trig_count;
  logic          [$clog2(ABORT_DEPTH+1)-1:0] abort_count;
  logic          [  $clog2(OVL_DEPTH+1)-1:0] ovl_count;
  logic                                      trig_room;
  logic                                      abort_room;
  logic                                      trig_in_valid;
  logic                                      trig_in_ready;
  trig_rpt_t                                 trig_in;
  logic                                      abort_in_ready;
  abort_rpt_t                                abort_in;
  logic                                      ovl_in_ready;
  logic                                      ovl_valid;
  logic                                      ovl_pop;
  trig_rpt_t                                 ovl_head;

  logic                                      p1_trig_r;
  logic                                      p1_abort_r;
  trig_id_t                                  p1_id_r;
  logic                                      p1_feed_r;
  outcome_e                                  p1_outcome_r;
  logic                                      p1_port_r;
  seq_t                                      p1_seq_r;
  ts_t                                       p1_ts_order_r;
  abort_reason_e                             p1_abort_reason_r;
  vrd_reason_e                               p1_vrd_reason_r;

  // room counts the report of the previous cycle and a waiting overload
  assign trig_room = int'(trig_count) + int'(p1_trig_r) + int'(ovl_valid) < TRIG_DEPTH;
  assign abort_room = int'(abort_count) + int'(p1_abort_r) < ABORT_DEPTH;

  assign o_xrpt_accept = i_xrpt_valid && trig_room;
  assign o_done_ready = !i_xrpt_valid && trig_room && abort_room && i_ins_room;
  assign o_done_fire = i_done_valid && o_done_ready;

  assign o_rd_entry = i_xrpt_valid ? i_xrpt_entry : i_done.entry;
  assign o_rd_copy = i_xrpt_valid ? i_xrpt_copy : i_done.copy;
  assign o_rpt_rd_valid = o_xrpt_accept || (o_done_fire && i_done.kind != DONE_UNLINK);

  // report stage, after the copy word read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_trig_r  <= 1'b0;
      p1_abort_r <= 1'b0;
    end else begin
      p1_trig_r <= o_xrpt_accept ||
          (o_done_fire && (i_done.kind == DONE_SENT || i_done.kind == DONE_RETIRE));
      p1_abort_r <= o_done_fire && i_done.kind == DONE_ABORT;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_id_r <= i_rd_id;
    p1_feed_r <= o_rd_copy;
    p1_vrd_reason_r <= i_rd_vrd_reason;
    p1_abort_reason_r <= i_done.abort_reason;
    if (i_xrpt_valid) begin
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

  // trigger reports, the stage above goes first
  always_comb begin
    trig_in_valid = p1_trig_r || ovl_valid;
    trig_in = ovl_head;
    if (p1_trig_r) begin
      trig_in.id = p1_id_r;
      trig_in.session = i_rpt_rd_data.session;
      trig_in.outcome = p1_outcome_r;
      trig_in.feed = p1_feed_r;
      trig_in.port = p1_port_r;
      trig_in.seq = p1_seq_r;
      trig_in.ts_arrival = i_rpt_rd_data.ts_arrival;
      trig_in.ts_order = p1_ts_order_r;
    end
  end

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

  gsk_fifo #(
      .WIDTH($bits(trig_rpt_t)),
      .DEPTH(TRIG_DEPTH)
  ) u_trig_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(trig_in_valid),
      .o_ready(trig_in_ready),
      .i_data (trig_in),
      .o_valid(o_trig_rpt_valid),
      .i_ready(i_trig_rpt_ready),
      .o_data (o_trig_rpt),
      .o_count(trig_count)
  );

  // abort reports
  always_comb begin
    abort_in.id = p1_id_r;
    abort_in.session = i_rpt_rd_data.session;
    abort_in.port = p1_port_r;
    abort_in.feed = p1_feed_r;
    abort_in.reason = p1_abort_reason_r;
    abort_in.vrd_reason = p1_vrd_reason_r;
    abort_in.seq = p1_seq_r;
    abort_in.ts_order = p1_ts_order_r;
  end

  gsk_fifo #(
      .WIDTH($bits(abort_rpt_t)),
      .DEPTH(ABORT_DEPTH)
  ) u_abort_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p1_abort_r),
      .o_ready(abort_in_ready),
      .i_data (abort_in),
      .o_valid(o_abort_rpt_valid),
      .i_ready(i_abort_rpt_ready),
      .o_data (o_abort_rpt),
      .o_count(abort_count)
  );

`ifndef SYNTHESIS
  // reports are never dropped
  trig_report_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_trig_r |-> trig_in_ready);

  abort_report_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_abort_r |-> abort_in_ready);

  overload_dropped_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ovl_drop |-> int'(ovl_count) == OVL_DEPTH);

  overload_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ovl_count) <= OVL_DEPTH);

  one_source_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_xrpt_accept && o_done_fire));

  done_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid && !o_done_ready |=> i_done_valid && $stable(
      i_done
  ));

  trig_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trig_rpt_valid && !i_trig_rpt_ready |=> o_trig_rpt_valid && $stable(
      o_trig_rpt
  ));

  abort_report_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_abort_rpt_valid && !i_abort_rpt_ready |=> o_abort_rpt_valid && $stable(
      o_abort_rpt
  ));
`endif

endmodule
