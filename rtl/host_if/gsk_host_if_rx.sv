module gsk_host_if_rx
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init_done,
    input logic i_sent_rpt_en,
    input logic i_compact_rpt,

    input logic [NUM_SESSIONS-1:0] i_sess_installed,
    input logic [NUM_SESSIONS-1:0] i_sess_port,

    output logic        o_hrx_tvalid,
    input  logic        i_hrx_tready,
    output logic [31:0] o_hrx_tdata,
    output logic [ 3:0] o_hrx_tkeep,
    output logic        o_hrx_tlast,

    input  logic       [      NUM_FEEDS-1:0] i_feed_raw_valid,
    input  raw_beat_t  [      NUM_FEEDS-1:0] i_feed_raw,
    input  logic       [      NUM_PORTS-1:0] i_port_raw_valid,
    input  raw_beat_t  [      NUM_PORTS-1:0] i_port_raw,
    output logic       [               15:0] o_pay_space,
    input  logic                             i_pay_valid,
    output logic                             o_pay_ready,
    input  beat_t                            i_pay,
    input  logic                             i_pay_first,
    input  pay_desc_t                        i_pay_desc,
    input  logic                             i_trig_rpt_valid,
    output logic                             o_trig_rpt_ready,
    input  trig_rpt_t                        i_trig_rpt,
    input  logic                             i_sent_rpt_valid,
    input  trig_rpt_t                        i_sent_rpt,
    input  logic                             i_abort_rpt_valid,
    input  abort_rpt_t                       i_abort_rpt,
    input  logic       [NUM_SEV_SOURCES-1:0] i_sess_evt_valid,
    output logic       [NUM_SEV_SOURCES-1:0] o_sess_evt_ready,
    input  sess_evt_t  [NUM_SEV_SOURCES-1:0] i_sess_evt,
    input  logic                             i_hoff_valid,
    output logic                             o_hoff_ready,
    input  hoff_beat_t                       i_hoff,
    output logic                             o_hoff_idle,

    output logic           o_evt_taken,
    output sess_t          o_evt_session,
    output sess_evt_kind_e o_evt_kind,

    output logic o_rec_sent,
    output logic o_drop_sent,
    output logic o_drop_abort,
    output logic [NUM_FEEDS+NUM_PORTS-1:0] o_drop_raw
);

  localparam int NUM_RAW = NUM_FEEDS + NUM_PORTS;
  localparam int NUM_RR = NUM_RAW + 3;
  localparam int RR_PAY = NUM_RAW;
  localparam int RR_REPORT = NUM_RAW + 1;
  localparam int RR_UNACKED = NUM_RAW + 2;
  localparam int NUM_SRC = NUM_RR + 1;
  localparam int SRC_PRIO = NUM_RR;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam int PRIO_REQ = NUM_SEV_SOURCES + 1;
  localparam int PRIO_TRIG = NUM_SEV_SOURCES;

  // sources as the framer sees them, the priority source last
  logic       [         NUM_SRC-1:0]       rec_valid;
  rec_hdr_t   [         NUM_SRC-1:0]       rec_hdr;
  logic       [         NUM_SRC-1:0]       body_valid;
  logic       [         NUM_SRC-1:0][31:0] body;
  logic       [         NUM_SRC-1:0]       take;
  logic       [         NUM_RAW-1:0]       raw_drop;

  // unsent trigger reports, registered at the port
  logic                                    trig_valid;
  trig_rpt_t                               trig;
  logic                                    trig_pop;
  logic                                    trig_port;

  // priority fifo: unsent trigger reports and session events
  logic       [        PRIO_REQ-1:0]       prio_req;
  logic                                    prio_any;
  logic       [        PRIO_REQ-1:0]       prio_grant;
  logic       [$clog2(PRIO_REQ)-1:0]       prio_grant_idx;
  logic                                    prio_room;
  logic                                    prio_accept;
  logic                                    prio_push;
  fixed_rec_t                              prio_rec;
  sess_evt_t                               evt_sel;
  logic       [ NUM_SEV_SOURCES-1:0]       evt_valid;
  sess_evt_t  [ NUM_SEV_SOURCES-1:0]       evt;
  logic       [ NUM_SEV_SOURCES-1:0]       evt_pop;

  // report fifo: sent and abort reports
  logic                                    report_room;
  logic                                    sent_valid_r;
  trig_rpt_t                               sent_r;
  logic                                    abort_valid_r;
  abort_rpt_t                              abort_r;
  logic                                    sent_push;
  logic                                    report_want;
  logic                                    report_push;
  fixed_rec_t                              report_rec;
  logic       [                31:0]       latency;

  gsk_fifo #(
      .WIDTH($bits(trig_rpt_t)),
      .DEPTH(2),
      .READY_REG(1'b1)
  ) u_trig_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_trig_rpt_valid),
      .o_ready(o_trig_rpt_ready),
      .i_data (i_trig_rpt),
      .o_valid(trig_valid),
      .i_ready(trig_pop),
      .o_data (trig),
      // the fill level of the two input registers is not needed
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // The dedup front reports overloads and full or marked buckets without the
  // session's port, so it is taken from the session table here.
  assign trig_port = trig.outcome inside {OUT_OVERLOAD, OUT_EXACT_FULL, OUT_POSSIBLE_DUP} ?
      i_sess_installed[trig.session] && i_sess_port[trig.session] : trig.port;
  assign prio_req = {trig_valid, evt_valid};

  gsk_rr_arb #(
      .N(PRIO_REQ)
  ) u_prio_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (prio_req),
      .i_accept   (prio_accept),
      .o_valid    (prio_any),
      .o_grant    (prio_grant),
      .o_grant_idx(prio_grant_idx)
  );

  assign prio_accept = prio_any && prio_room;
  assign prio_push = prio_accept;
  assign trig_pop = prio_accept && prio_grant[PRIO_TRIG];
  assign evt_pop = {NUM_SEV_SOURCES{prio_accept}} & prio_grant[NUM_SEV_SOURCES-1:0];

  // Session events enter through two registers per source, like the trigger
  // reports, so the arbiter's grant never reaches a ready port.
  for (genvar source = 0; source < NUM_SEV_SOURCES; source++) begin : g_event_in
    gsk_fifo #(
        .WIDTH($bits(sess_evt_t)),
        .DEPTH(2),
        .READY_REG(1'b1)
    ) u_event_in (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_sess_evt_valid[source]),
        .o_ready(o_sess_evt_ready[source]),
        .i_data (i_sess_evt[source]),
        .o_valid(evt_valid[source]),
        .i_ready(evt_pop[source]),
        .o_data (evt[source]),
        // the fill level of the two input registers is not needed
        // verilator lint_off PINCONNECTEMPTY
        .o_count()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  always_comb begin
    evt_sel = evt[0];
    for (int source = 1; source < NUM_SEV_SOURCES; source++) begin
      if (prio_grant[source]) begin
        evt_sel = evt[source];
      end
    end
  end

  assign o_evt_taken = prio_accept && !prio_grant[PRIO_TRIG];
  assign o_evt_session = evt_sel.session;
  assign o_evt_kind = evt_sel.kind;

  always_comb begin
    prio_rec = '0;
    if (prio_grant[PRIO_TRIG]) begin
      prio_rec.hdr.rec_type = REC_TRIG_FULL;
      prio_rec.hdr.source = 8'(trig.session);
      prio_rec.hdr.length = 16'(REC_TRIG_FULL_BYTES);
      prio_rec.body = {
        trig.id[63:32],
        trig.id[31:0],
        trig_info(trig.outcome, trig.risk_reason, trig_port, trig.feed),
        trig.seq,
        trig.ts_arrival[63:32],
        trig.ts_arrival[31:0],
        trig.ts_order[63:32],
        trig.ts_order[31:0]
      };
    end else begin
      prio_rec.hdr.rec_type = REC_SESSION_EVENT;
      prio_rec.hdr.source = 8'(evt_sel.session);
      prio_rec.hdr.length = 16'(REC_SESSION_EVENT_BYTES);
      prio_rec.body = fixed_body_t'({{29'd0, evt_sel.kind}, evt_sel.seq, evt_sel.ack, 160'd0});
    end
  end

  gsk_host_if_rx_fixed #(
      .DEPTH(PRIO_DEPTH)
  ) u_prio (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (prio_push),
      .o_room      (prio_room),
      .i_rec       (prio_rec),
      .o_rec_valid (rec_valid[SRC_PRIO]),
      .o_rec_hdr   (rec_hdr[SRC_PRIO]),
      .o_body_valid(body_valid[SRC_PRIO]),
      .o_body      (body[SRC_PRIO]),
      .i_take      (take[SRC_PRIO])
  );

  // Sent and abort reports have no ready. The dedup front sends at most
  // one of them per cycle in the order they were made, and each is pushed
  // into the report fifo or dropped in the cycle after it arrives, so a
  // full priority fifo never holds back the reports of sent orders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r  <= 1'b0;
      abort_valid_r <= 1'b0;
    end else begin
      sent_valid_r  <= i_sent_rpt_valid;
      abort_valid_r <= i_abort_rpt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sent_rpt_valid) begin
      sent_r <= i_sent_rpt;
    end
    if (i_abort_rpt_valid) begin
      abort_r <= i_abort_rpt;
    end
  end

  assign sent_push = sent_valid_r && i_sent_rpt_en;
  assign report_want = sent_push || abort_valid_r;
  assign report_push = report_want && report_room;
  assign latency = sent_r.ts_order[31:0] - sent_r.ts_arrival[31:0];

  always_comb begin
    report_rec = '0;
    if (sent_valid_r && i_compact_rpt) begin
      report_rec.hdr.rec_type = REC_TRIG_COMPACT;
      report_rec.hdr.flags = {3'd0, sent_r.feed};
      report_rec.hdr.source = 8'(sent_r.session);
      report_rec.hdr.length = 16'(REC_TRIG_COMPACT_BYTES);
      report_rec.body = fixed_body_t'({
        sent_r.id[63:32], sent_r.id[31:0], sent_r.seq, latency, 128'd0
      });
    end else if (sent_valid_r) begin
      report_rec.hdr.rec_type = REC_TRIG_FULL;
      report_rec.hdr.source = 8'(sent_r.session);
      report_rec.hdr.length = 16'(REC_TRIG_FULL_BYTES);
      report_rec.body = fixed_body_t'({
        sent_r.id[63:32],
        sent_r.id[31:0],
        trig_info(sent_r.outcome, sent_r.risk_reason, sent_r.port, sent_r.feed),
        sent_r.seq,
        sent_r.ts_arrival[63:32],
        sent_r.ts_arrival[31:0],
        sent_r.ts_order[63:32],
        sent_r.ts_order[31:0]
      });
    end else begin
      report_rec.hdr.rec_type = REC_ABORT;
      report_rec.hdr.source = 8'(abort_r.session);
      report_rec.hdr.length = 16'(REC_ABORT_BYTES);
      report_rec.body = fixed_body_t'({
        abort_r.id[63:32],
        abort_r.id[31:0],
        abort_info(
          abort_r.reason, abort_r.vrd_reason, abort_r.risk_reason, abort_r.port, abort_r.feed
        ),
        abort_r.seq,
        abort_r.ts_order[63:32],
        abort_r.ts_order[31:0],
        64'd0
      });
    end
  end

  gsk_host_if_rx_fixed #(
      .DEPTH(REPORT_DEPTH)
  ) u_report (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (report_push),
      .o_room      (report_room),
      .i_rec       (report_rec),
      .o_rec_valid (rec_valid[RR_REPORT]),
      .o_rec_hdr   (rec_hdr[RR_REPORT]),
      .o_body_valid(body_valid[RR_REPORT]),
      .o_body      (body[RR_REPORT]),
      .i_take      (take[RR_REPORT])
  );

  // raw frames
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed_raw
    gsk_host_if_rx_raw #(
        .REC_TYPE(REC_RAW_FEED),
        .SOURCE  (8'(f))
    ) u_raw (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (i_feed_raw_valid[f]),
        .i_beat      (i_feed_raw[f]),
        .o_drop      (raw_drop[f]),
        .o_rec_valid (rec_valid[f]),
        .o_rec_hdr   (rec_hdr[f]),
        .o_body_valid(body_valid[f]),
        .o_body      (body[f]),
        .i_take      (take[f])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_raw
    gsk_host_if_rx_raw #(
        .REC_TYPE(REC_RAW_PORT),
        .SOURCE  (8'(p))
    ) u_raw (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (i_port_raw_valid[p]),
        .i_beat      (i_port_raw[p]),
        .o_drop      (raw_drop[NUM_FEEDS+p]),
        .o_rec_valid (rec_valid[NUM_FEEDS+p]),
        .o_rec_hdr   (rec_hdr[NUM_FEEDS+p]),
        .o_body_valid(body_valid[NUM_FEEDS+p]),
        .o_body      (body[NUM_FEEDS+p]),
        .i_take      (take[NUM_FEEDS+p])
    );
  end

  gsk_host_if_rx_pay u_pay (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_pay_space (o_pay_space),
      .i_pay_valid (i_pay_valid),
      .o_pay_ready (o_pay_ready),
      .i_pay       (i_pay),
      .i_pay_first (i_pay_first),
      .i_pay_desc  (i_pay_desc),
      .o_rec_valid (rec_valid[RR_PAY]),
      .o_rec_hdr   (rec_hdr[RR_PAY]),
      .o_body_valid(body_valid[RR_PAY]),
      .o_body      (body[RR_PAY]),
      .i_take      (take[RR_PAY])
  );

  // unacknowledged payload handed back by the retransmit manager
  logic        hoff_mid_r;
  logic [15:0] unacked_space;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hoff_mid_r <= 1'b0;
    end else if (i_hoff_valid && o_hoff_ready) begin
      hoff_mid_r <= !i_hoff.beat.last;
    end
  end

  gsk_host_if_rx_pay #(
      .REC_TYPE(REC_UNACKED),
      .DEPTH   (UNACKED_DEPTH)
  ) u_unacked (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_pay_space (unacked_space),
      .i_pay_valid (i_hoff_valid),
      .o_pay_ready (o_hoff_ready),
      .i_pay       (i_hoff.beat),
      .i_pay_first (!hoff_mid_r),
      .i_pay_desc  ({i_hoff.session, i_hoff.seq, i_hoff.len}),
      .o_rec_valid (rec_valid[RR_UNACKED]),
      .o_rec_hdr   (rec_hdr[RR_UNACKED]),
      .o_body_valid(body_valid[RR_UNACKED]),
      .o_body      (body[RR_UNACKED]),
      .i_take      (take[RR_UNACKED])
  );

  // Every unacknowledged record has been framed once the FIFO is empty, so
  // a session event queued after that follows them on the stream.
  assign o_hoff_idle = unacked_space == 16'(UNACKED_DEPTH) && !hoff_mid_r;

  // framer
  logic                                          rr_any;
  logic     [        NUM_RR-1:0]                 rr_grant;
  logic     [$clog2(NUM_RR)-1:0]                 rr_grant_idx;
  logic                                          rr_accept;
  logic                                          load;
  logic                                          start;
  logic     [         SRC_W-1:0]                 start_src;
  rec_hdr_t                                      start_hdr;
  logic     [    REC_WORD_W-1:0]                 start_words;
  logic     [       NUM_SRC-1:0][REC_WORD_W-1:0] rec_words;
  logic                                          busy_r;
  logic     [         SRC_W-1:0]                 src_r;
  logic     [    REC_WORD_W-1:0]                 left_r;
  logic     [               3:0]                 keep_r;
  logic                                          body_step;
  logic                                          beat_valid;
  logic     [              31:0]                 beat_data;
  logic     [               3:0]                 beat_keep;
  logic                                          beat_last;
  logic                                          out_free;
  logic                                          out_valid_r;
  logic     [              31:0]                 out_data_r;
  logic     [               3:0]                 out_keep_r;
  logic                                          out_last_r;
  logic                                          skid_valid_r;
  logic     [              31:0]                 skid_data_r;
  logic     [               3:0]                 skid_keep_r;
  logic                                          skid_last_r;

  gsk_rr_arb #(
      .N(NUM_RR)
  ) u_rr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rec_valid[NUM_RR-1:0]),
      .i_accept   (rr_accept),
      .o_valid    (rr_any),
      .o_grant    (rr_grant),
      .o_grant_idx(rr_grant_idx)
  );

  // The framer loads into a two-word output buffer whose ready is a register, which keeps
  // i_hrx_tready off the pops of the record stores.
  assign load = !skid_valid_r;
  assign start = load && !busy_r && i_init_done && (rec_valid[SRC_PRIO] || rr_any);
  assign start_src = rec_valid[SRC_PRIO] ? SRC_W'(SRC_PRIO) : SRC_W'(32'(rr_grant_idx));
  assign rr_accept = start && !rec_valid[SRC_PRIO];
  assign start_hdr = rec_hdr[start_src];
  assign start_words = rec_words[start_src];

  // word counts of every source, in parallel with the arbitration
  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      rec_words[source] = body_words(rec_hdr[source].length);
    end
  end
  assign body_step = load && busy_r && body_valid[src_r];

  always_comb begin
    take = '0;
    if (body_step) begin
      take[src_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      src_r  <= '0;
      left_r <= '0;
      keep_r <= '0;
    end else if (start) begin
      busy_r <= start_words != '0;
      src_r  <= start_src;
      left_r <= start_words;
      keep_r <= last_keep(start_hdr.length[1:0]);
    end else if (body_step) begin
      left_r <= left_r - 1'b1;
      busy_r <= left_r != REC_WORD_W'(1);
    end
  end

  always_comb begin
    beat_valid = start || body_step;
    if (start) begin
      beat_data = start_hdr;
      beat_keep = 4'hf;
      beat_last = start_words == '0;
    end else begin
      beat_data = body[src_r];
      beat_keep = left_r == REC_WORD_W'(1) ? keep_r : 4'hf;
      beat_last = left_r == REC_WORD_W'(1);
    end
  end

  // output buffer
  assign out_free = !out_valid_r || i_hrx_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_last_r   <= 1'b0;
      skid_valid_r <= 1'b0;
      skid_last_r  <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= skid_valid_r || beat_valid;
      out_last_r   <= skid_valid_r ? skid_last_r : beat_last;
      skid_valid_r <= 1'b0;
    end else if (beat_valid) begin
      skid_valid_r <= 1'b1;
      skid_last_r  <= beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : beat_data;
      out_keep_r <= skid_valid_r ? skid_keep_r : beat_keep;
    end else if (beat_valid) begin
      skid_data_r <= beat_data;
      skid_keep_r <= beat_keep;
    end
  end

  assign o_hrx_tvalid = out_valid_r;
  assign o_hrx_tdata  = out_data_r;
  assign o_hrx_tkeep  = out_keep_r;
  assign o_hrx_tlast  = out_last_r;

  // statistics
  assign o_rec_sent   = out_valid_r && i_hrx_tready && out_last_r;
  assign o_drop_sent  = sent_push && !report_room;
  assign o_drop_abort = abort_valid_r && !report_room;
  assign o_drop_raw   = raw_drop;

`ifndef SYNTHESIS
  one_frame_report_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sent_rpt_valid && i_abort_rpt_valid));

  sent_report_is_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent_rpt_valid |-> i_sent_rpt.outcome == OUT_SENT);

  unsent_report_not_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trig_rpt_valid |-> i_trig_rpt.outcome != OUT_SENT);

  // a sent or abort report is pushed or counted as dropped the cycle after it arrives
  frame_report_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    report_want |-> report_push || o_drop_sent || o_drop_abort);

  tvalid_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hrx_tvalid && !i_hrx_tready |=> o_hrx_tvalid);

  tdata_stable_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hrx_tvalid && !i_hrx_tready |=> $stable(
      {o_hrx_tdata, o_hrx_tkeep, o_hrx_tlast}
  ));

  keep_full_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hrx_tvalid && !o_hrx_tlast |-> o_hrx_tkeep == 4'hf);

  keep_contiguous_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hrx_tvalid && o_hrx_tlast |-> o_hrx_tkeep inside {4'h1, 4'h3, 4'h7, 4'hf});

  // a record never gives way to another before its last word
  records_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !(body_step && left_r == REC_WORD_W'(1)) |=> busy_r && $stable(
      src_r
  ));

  skid_only_behind_held_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  no_word_into_full_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !beat_valid);

  source_held_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !start);

  priority_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && rec_valid[SRC_PRIO] |-> start_src == SRC_W'(SRC_PRIO));

  unsent_report_only_to_priority_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_pop |-> prio_push && prio_grant[PRIO_TRIG]);

  session_event_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    evt_pop != '0 |-> prio_push && !prio_grant[PRIO_TRIG]);

  session_event_pop_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      evt_pop
  ) && (evt_pop & ~evt_valid) == '0);

  for (genvar source = 0; source < NUM_SEV_SOURCES; source++) begin : g_event_checks
    session_event_held_until_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sess_evt_valid[source] && !o_sess_evt_ready[source] |=> i_sess_evt_valid[source] && $stable(
        i_sess_evt[source]
    ));
  end

  unacked_beat_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hoff_valid && !o_hoff_ready |=> i_hoff_valid && $stable(
      i_hoff
  ));

  stream_quiet_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !start);

  one_prio_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prio_any |-> prio_grant[prio_grant_idx] && $onehot(
      prio_grant
  ));

  round_robin_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rr_any |-> (rr_grant & rec_valid[NUM_RR-1:0]) != '0);
`endif

endmodule
