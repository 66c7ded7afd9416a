module tb_gsk_dedup;
  import gsk_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  // a header event follows its start character by 16 or 17 cycles
  localparam int START_LEAD_MAX = 19;
  localparam int FEED_SPACING = 16;
  localparam int FP_GENERATIONS = 5;
  localparam real FP_TARGET = 0.1;

  typedef struct {
    trig_id_t    id;
    sess_t       session;
    tpl_t        tpl;
    logic [2:0]  patch_cnt;
    logic        malformed;
    bit          good;
    vrd_reason_e reason;
    bit          send_fields;
    int          fld_delay;
    int          vrd_delay;
    longint      earliest;
  } frame_t;

  typedef struct {
    exact_req_t req;
    longint     due;
  } xreq_t;

  typedef struct {
    sess_t session;
    ts_t   ts;
  } copy_seen_t;

  logic                             clk;
  logic                             rst_n;
  longint                           cycle;
  int                               seed = 1;
  string                            test_name = "unit";

  // dut ports
  trig_id_t       [  NUM_FEEDS-1:0] hdr_id;
  logic           [  NUM_FEEDS-1:0] hdr_valid;
  trig_hdr_t      [  NUM_FEEDS-1:0] hdr;
  logic           [  NUM_FEEDS-1:0] fld_valid;
  patches_t       [  NUM_FEEDS-1:0] fld;
  logic           [  NUM_FEEDS-1:0] vrd_valid;
  verdict_t       [  NUM_FEEDS-1:0] vrd;
  logic           [           31:0] gen_period;
  logic                             enq_valid;
  enq_t                             enq;
  ent_status_t    [NUM_ENTRIES-1:0] status;
  logic                             done_valid;
  logic                             frame_done_ready;
  logic                             action_done_ready;
  logic                             done_ready;
  logic           [NUM_ENTRIES-1:0] commit_wait;
  done_t                            done;
  logic                             fld_rd_valid;
  entry_t                           fld_rd_entry;
  logic                             fld_rd_copy;
  patches_t                         fld_rd_data;
  logic           [  NUM_PORTS-1:0] risk_rd_valid;
  entry_t         [  NUM_PORTS-1:0] risk_rd_entry;
  logic           [  NUM_PORTS-1:0] risk_rd_copy;
  patches_t       [  NUM_PORTS-1:0] risk_rd_data;
  entry_t                           arrival_entry;
  cyc_t                             arrival;
  logic                             xlkp_valid;
  logic                             xlkp_ready;
  exact_req_t                       xlkp;
  logic                             xlkp_rsp_valid;
  exact_rsp_t                       xlkp_rsp;
  logic                             xins_valid;
  logic                             xins_ready;
  exact_req_t                       xins;
  logic                             xins_rsp_valid;
  exact_ins_rsp_t                   xins_rsp;
  logic                             xscrub_valid;
  logic                             xscrub_ready;
  gen_tag_t                         xscrub_tag;
  logic                             xscrub_busy;
  logic                             xinit_done;
  logic                             trig_rpt_valid;
  logic                             trig_rpt_ready;
  trig_rpt_t                        trig_rpt;
  logic                             sent_rpt_valid;
  trig_rpt_t                        sent_rpt;
  logic                             abort_rpt_valid;
  abort_rpt_t                       abort_rpt;
  logic                             init_done;
  gen_tag_t                         gen_tag;
  logic           [  DST_COUNT-1:0] stat;

  gsk_dedup u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hdr_id         (hdr_id),
      .i_hdr_valid      (hdr_valid),
      .i_hdr            (hdr),
      .i_fld_valid      (fld_valid),
      .i_fld            (fld),
      .i_vrd_valid      (vrd_valid),
      .i_vrd            (vrd),
      .i_gen_period     (gen_period),
      .i_ns_time        ('0),
      .o_enq_valid      (enq_valid),
      .o_enq            (enq),
      .o_ent_status     (status),
      .i_done_valid       (done_valid),
      .o_frame_done_ready (frame_done_ready),
      .o_action_done_ready(action_done_ready),
      .i_done             (done),
      .i_commit_wait    (commit_wait),
      .i_fld_rd_valid   (fld_rd_valid),
      .i_fld_rd_entry   (fld_rd_entry),
      .i_fld_rd_copy    (fld_rd_copy),
      .o_fld_rd_data    (fld_rd_data),
      .i_risk_fld_rd_valid(risk_rd_valid),
      .i_risk_fld_rd_entry(risk_rd_entry),
      .i_risk_fld_rd_copy (risk_rd_copy),
      .o_risk_fld_rd_data (risk_rd_data),
      .i_arrival_entry  (arrival_entry),
      .o_arrival        (arrival),
      .o_xlkp_valid     (xlkp_valid),
      .i_xlkp_ready     (xlkp_ready),
      .o_xlkp           (xlkp),
      .i_xlkp_rsp_valid (xlkp_rsp_valid),
      .i_xlkp_rsp       (xlkp_rsp),
      .o_xins_valid     (xins_valid),
      .i_xins_ready     (xins_ready),
      .o_xins           (xins),
      .i_xins_rsp_valid (xins_rsp_valid),
      .i_xins_rsp       (xins_rsp),
      .o_xscrub_valid   (xscrub_valid),
      .i_xscrub_ready   (xscrub_ready),
      .o_xscrub_tag     (xscrub_tag),
      .i_xscrub_busy    (xscrub_busy),
      .i_xinit_done     (xinit_done),
      .o_trig_rpt_valid (trig_rpt_valid),
      .i_trig_rpt_ready (trig_rpt_ready),
      .o_trig_rpt       (trig_rpt),
      .o_sent_rpt_valid (sent_rpt_valid),
      .o_sent_rpt       (sent_rpt),
      .o_abort_rpt_valid(abort_rpt_valid),
      .o_abort_rpt      (abort_rpt),
      .o_init_done      (init_done),
      .o_gen_tag        (gen_tag),
      .o_stat           (stat)
  );

  // the ready that applies to the offered done
  assign done_ready = done.kind inside {DONE_SENT, DONE_ABORT} ? frame_done_ready :
      action_done_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------
  // knobs of the current phase
  int         ready_pct = 100;
  int         xlkp_lat_max = 6;
  int         sched_run = 1;
  int         spec_pct = 30;
  int         retire_pct = 10;
  int         rpt_ready_pct = 100;
  bit         traffic_on = 1'b1;

  // ---------------------------------------------------------------------
  // reference model, transaction level
  bit         good_any            [trig_id_t];
  int         commits             [trig_id_t];
  int         overloads           [trig_id_t];
  int         xreports            [trig_id_t];
  bit         force_full          [trig_id_t];
  bit         force_overflow      [trig_id_t];
  bit         relaxed             [trig_id_t];
  bit         may_drop            [trig_id_t];
  longint     overload_reports;
  longint     overload_base;
  longint     ovl_drop_base;
  bit         committed_ids       [trig_id_t];
  copy_seen_t seen                [NUM_FEEDS] [trig_id_t];
  trig_rpt_t  expect_trig         [        $];
  abort_rpt_t expect_abort        [        $];
  int         checks_enq;
  int         checks_trig;
  int         checks_abort;
  int         checks_fld;
  int         checks_risk_fld     [NUM_PORTS];
  int         checks_risk_beside;
  int         checks_risk_rpt;
  int         checks_risk_abort;
  int         checks_outcome;
  int         checks_scrub;
  longint     stat_count          [DST_COUNT];
  longint     stat_base           [DST_COUNT];
  longint     done_commits;
  longint     done_retires;
  longint     fp_new;
  longint     fp_hit;
  bit         fp_count_on;

  function automatic bit pct(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic trig_id_t random_id();
    return {$urandom(), $urandom()};
  endfunction

  longint   gen_at_commit[trig_id_t];
  longint   generation;
  gen_tag_t gen_tag_seen;

  // generations counted from the tag output, which wraps
  always @(posedge clk) begin
    if (!rst_n) begin
      generation   <= 0;
      gen_tag_seen <= '0;
    end else if (gen_tag != gen_tag_seen) begin
      generation   <= generation + 1;
      gen_tag_seen <= gen_tag;
    end
  end

  // ---------------------------------------------------------------------
  // feed drivers
  frame_t feed_q   [NUM_FEEDS] [$];
  longint feed_free[NUM_FEEDS];
  bit     feed_busy[NUM_FEEDS];

  task automatic drive_feed(input int feed);
    frame_t frame;
    longint start;
    forever begin
      @(posedge clk);
      hdr_valid[feed] <= 1'b0;
      fld_valid[feed] <= 1'b0;
      vrd_valid[feed] <= 1'b0;
      if (feed_q[feed].size() == 0 || !traffic_on) begin
        feed_busy[feed] = 1'b0;
        continue;
      end
      if (cycle < feed_q[feed][0].earliest || cycle < feed_free[feed]) begin
        continue;
      end
      feed_busy[feed] = 1'b1;
      frame = feed_q[feed].pop_front();
      start = cycle;
      hdr_valid[feed] <= 1'b1;
      hdr_id[feed] <= frame.id;
      hdr[feed].id <= frame.id;
      hdr[feed].session <= frame.session;
      hdr[feed].tpl <= frame.tpl;
      hdr[feed].patch_cnt <= frame.patch_cnt;
      hdr[feed].malformed <= frame.malformed;
      hdr[feed].ts_arrival <= {32'(feed), 32'(cycle)};
      hdr[feed].start_cyc <= CYC_W'(cycle - longint'($urandom_range(START_LEAD_MAX, 16)));
      hdr[feed].verdict_cyc <= CYC_W'(cycle + 40);
      if (committed_ids.exists(frame.id) && generation > gen_at_commit[frame.id] + 1) begin
        relaxed[frame.id] = 1'b1;
      end
      // a resend inside the window meets the first copy's entry, so that copy's header stays
      if (!seen[feed].exists(
              frame.id
          ) || relaxed.exists(
              frame.id
          ) || force_full.exists(
              frame.id
          ) || force_overflow.exists(
              frame.id
          )) begin
        seen[feed][frame.id] = '{session: frame.session, ts: {32'(feed), 32'(cycle)}};
      end
      if (frame.good) begin
        good_any[frame.id] = 1'b1;
      end
      if (!commits.exists(frame.id)) begin
        commits[frame.id] = 0;
      end
      @(posedge clk);
      hdr_valid[feed] <= 1'b0;
      repeat (frame.fld_delay - 1) @(posedge clk);
      if (frame.send_fields) begin
        fld_valid[feed] <= 1'b1;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          fld[feed][slot] <= {frame.id[31:0], 8'(feed), 8'(slot), frame.id[47:32]};
        end
      end
      @(posedge clk);
      fld_valid[feed] <= 1'b0;
      repeat (frame.vrd_delay - 1) @(posedge clk);
      vrd_valid[feed]  <= 1'b1;
      // the ID port is held only in the header cycle and the next one
      hdr_id[feed]     <= trig_id_t'({$urandom(), $urandom()});
      vrd[feed].good   <= frame.good;
      vrd[feed].reason <= frame.good ? VRD_GOOD : frame.reason;
      feed_free[feed] = (start + FEED_SPACING > cycle + 1) ? start + FEED_SPACING : cycle + 1;
      // a window that may have closed around the header makes the copy free to commit again
      if (committed_ids.exists(frame.id) && generation > gen_at_commit[frame.id] + 1) begin
        relaxed[frame.id] = 1'b1;
        seen[feed][frame.id] = '{session: frame.session, ts: {32'(feed), 32'(start)}};
      end
    end
  endtask

  // one trigger, copies on the feeds chosen with skews from now
  task automatic send_trigger(input trig_id_t id, input bit on_a, input bit on_b, input int skew_a,
                              input int skew_b, input bit good_a, input bit good_b);
    frame_t frame;
    frame.id = id;
    frame.session = sess_t'($urandom());
    frame.tpl = tpl_t'($urandom());
    frame.patch_cnt = 3'($urandom_range(4, 0));
    frame.malformed = pct(5);
    frame.reason = VRD_FCS;
    frame.fld_delay = $urandom_range(4, 1);
    frame.vrd_delay = $urandom_range(12, 1);
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      if (feed == 0 ? on_a : on_b) begin
        frame.good = feed == 0 ? good_a : good_b;
        frame.send_fields = frame.good || pct(50);
        frame.reason = frame.good ? VRD_GOOD : vrd_reason_e'($urandom_range(7, 1));
        frame.earliest = cycle + (feed == 0 ? skew_a : skew_b);
        frame.fld_delay = $urandom_range(4, 1);
        frame.vrd_delay = $urandom_range(12, 1);
        feed_q[feed].push_back(frame);
      end
    end
  endtask

  task automatic wait_feeds_idle();
    do begin
      @(posedge clk);
    end while (feed_q[0].size() != 0 || feed_q[1].size() != 0 || feed_busy[0] || feed_busy[1]);
  endtask

  // ---------------------------------------------------------------------
  // exact table, behavioural
  gen_tag_t xtable         [trig_id_t];
  xreq_t    xlkp_q         [        $];
  xreq_t    xins_q         [        $];
  int       scrub_left;
  gen_tag_t scrub_tag_r;

  bit       count_check_on;
  int       count_inserts;
  int       count_closes;
  gen_tag_t count_tag;

  function automatic bit tag_live(input gen_tag_t tag, input gen_tag_t cur);
    return tag == cur || tag == cur - 2'd1;
  endfunction

  always @(posedge clk) begin
    xlkp_rsp_valid <= 1'b0;
    xins_rsp_valid <= 1'b0;
    if (!rst_n) begin
      xlkp_q.delete();
      xins_q.delete();
      xtable.delete();
      scrub_left = 0;
      xscrub_busy  <= 1'b0;
      xscrub_ready <= 1'b0;
      xlkp_ready   <= 1'b0;
      xins_ready   <= 1'b0;
    end else begin
      if (xlkp_valid && xlkp_ready) begin
        xlkp_q.push_back('{req: xlkp, due: cycle + $urandom_range(xlkp_lat_max, 1)});
      end
      if (xins_valid && xins_ready) begin
        xins_q.push_back('{req: xins, due: cycle + $urandom_range(4, 1)});
      end
      if (xlkp_q.size() != 0 && cycle >= xlkp_q[0].due) begin
        xreq_t request;
        exact_result_e result;
        request = xlkp_q.pop_front();
        if (xtable.exists(
                request.req.id
            ) && tag_live(
                xtable[request.req.id], request.req.cur_tag
            )) begin
          result = EXACT_FOUND;
        end else if (force_full.exists(request.req.id)) begin
          result = EXACT_FULL;
        end else if (force_overflow.exists(request.req.id)) begin
          result = EXACT_OVERFLOW;
        end else begin
          result = EXACT_NEW;
        end
        xlkp_rsp_valid  <= 1'b1;
        xlkp_rsp.entry  <= request.req.entry;
        xlkp_rsp.result <= result;
      end
      if (xins_valid && xins_ready && count_check_on) begin
        if (xins.cur_tag != count_tag) begin
          if (count_inserts != GEN_INSERTS) begin
            $fatal(1, "generation of tag %0d closed after %0d inserts", count_tag, count_inserts);
          end
          count_closes++;
          count_inserts = 0;
          count_tag = xins.cur_tag;
        end
        count_inserts++;
      end
      if (xins_q.size() != 0 && cycle >= xins_q[0].due) begin
        xreq_t request;
        request = xins_q.pop_front();
        xtable[request.req.id] = request.req.cur_tag;
        xins_rsp_valid <= 1'b1;
        xins_rsp.entry <= request.req.entry;
        xins_rsp.overflowed <= 1'b0;
      end

      // scrub, checking that nothing in flight still counts the tag as live
      if (xscrub_valid && xscrub_ready) begin
        foreach (xlkp_q[i]) begin
          if (tag_live(xscrub_tag, xlkp_q[i].req.cur_tag)) begin
            $fatal(1, "scrub of tag %0d while a lookup with tag %0d is in flight", xscrub_tag,
                   xlkp_q[i].req.cur_tag);
          end
        end
        foreach (xins_q[i]) begin
          if (xins_q[i].req.cur_tag == xscrub_tag) begin
            $fatal(1, "scrub of tag %0d while an insert of that tag is in flight", xscrub_tag);
          end
        end
        if (xlkp_valid && tag_live(xscrub_tag, xlkp.cur_tag)) begin
          $fatal(1, "scrub of tag %0d while a lookup with tag %0d waits", xscrub_tag, xlkp.cur_tag);
        end
        checks_scrub++;
        scrub_left  = $urandom_range(60, 4);
        scrub_tag_r = xscrub_tag;
        xscrub_busy <= 1'b1;
      end else if (scrub_left > 0) begin
        scrub_left--;
        if (scrub_left == 0) begin
          foreach (xtable[id]) begin
            if (xtable[id] == scrub_tag_r) begin
              xtable.delete(id);
            end
          end
          xscrub_busy <= 1'b0;
        end
      end
      xscrub_ready <= pct(ready_pct) && !xscrub_busy && scrub_left == 0;
      xlkp_ready   <= pct(ready_pct);
      xins_ready   <= pct(ready_pct);
    end
  end

  // ---------------------------------------------------------------------
  // scheduler, behavioural
  bit linked     [NUM_ENTRIES];
  int spec_copy  [NUM_ENTRIES];
  int hold       [NUM_ENTRIES];
  int entry_order[          $];

  function automatic bit copy_is_good(input copy_status_t copy);
    return copy.vrd_known && copy.vrd_good;
  endfunction

  function automatic bit copy_is_bad(input copy_status_t copy);
    return copy.vrd_known && !copy.vrd_good;
  endfunction

  function automatic void accept_done(input done_t accepted);
    trig_id_t   id;
    trig_rpt_t  report;
    abort_rpt_t abort;
    id = u_dut.u_table.id_r[accepted.entry];
    case (accepted.kind)
      DONE_SENT, DONE_RETIRE: begin
        done_commits++;
        done_retires += accepted.kind == DONE_RETIRE;
        commits[id]++;
        committed_ids[id] = 1'b1;
        gen_at_commit[id] = generation;
        report = '0;
        report.id = id;
        report.session = seen[accepted.copy][id].session;
        report.outcome = accepted.kind == DONE_SENT ? OUT_SENT : accepted.outcome;
        if (accepted.kind == DONE_RETIRE && accepted.outcome == OUT_RISK) begin
          report.risk_reason = accepted.risk_reason;
        end
        report.feed = accepted.copy;
        report.port = accepted.port;
        report.seq = accepted.seq;
        report.ts_arrival = seen[accepted.copy][id].ts;
        report.ts_order = accepted.ts_order;
        expect_trig.push_back(report);
        linked[accepted.entry] = 1'b0;
      end
      DONE_UNLINK: begin
        linked[accepted.entry] = 1'b0;
      end
      default: begin
        abort = '0;
        abort.id = id;
        abort.session = seen[accepted.copy][id].session;
        abort.port = accepted.port;
        abort.feed = accepted.copy;
        abort.reason = accepted.abort_reason;
        if (accepted.abort_reason == ABORT_RISK) begin
          abort.risk_reason = accepted.risk_reason;
        end
        abort.vrd_reason = status[accepted.entry].copy[accepted.copy].vrd_reason;
        abort.seq = accepted.seq;
        abort.ts_order = accepted.ts_order;
        expect_abort.push_back(abort);
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      foreach (linked[entry]) begin
        linked[entry] = 1'b0;
        spec_copy[entry] = -1;
      end
      entry_order.delete();
    end else begin
      if (enq_valid) begin
        if (linked[enq.entry] || !status[enq.entry].busy) begin
          $fatal(1, "enqueue of entry %0d that is linked or free", enq.entry);
        end
        linked[enq.entry] = 1'b1;
        spec_copy[enq.entry] = -1;
        hold[enq.entry] = $urandom_range(6, 0);
        entry_order.push_back(enq.entry);
        checks_enq++;
      end

      if (done_valid && done_ready) begin
        accept_done(done);
        done_valid <= 1'b0;
      end

      // A waiting retire or unlink gives way to a sent or abort done, as the
      // scheduler's frame dones go ahead of its action dones.
      if ((!(done_valid && !done_ready) || !(done.kind inside {DONE_SENT, DONE_ABORT}))
          && sched_run != 0) begin
        done_t next;
        bit found;
        bit frame_only;
        frame_only = done_valid && !done_ready;
        found = 1'b0;
        next  = '0;
        for (int i = 0; i < entry_order.size() && !found; i++) begin
          int entry;
          ent_status_t entry_status;
          entry = entry_order[i];
          if (!linked[entry]) begin
            entry_order.delete(i);
            i--;
            continue;
          end
          entry_status = status[entry];
          if (done_valid && done.entry == entry) begin
            continue;
          end
          if (hold[entry] > 0) begin
            hold[entry]--;
            continue;
          end
          if (spec_copy[entry] >= 0) begin
            if (copy_is_good(entry_status.copy[spec_copy[entry]])) begin
              next.kind = DONE_SENT;
              next.copy = 1'(spec_copy[entry]);
              found = 1'b1;
            end else if (copy_is_bad(entry_status.copy[spec_copy[entry]])) begin
              next.kind = DONE_ABORT;
              next.copy = 1'(spec_copy[entry]);
              next.abort_reason = pct(30) ? ABORT_RISK : ABORT_VERDICT;
              spec_copy[entry] = -1;
              found = 1'b1;
            end
          end else if (entry_status.dead) begin
            next.kind = DONE_UNLINK;
            found = 1'b1;
          end else if (!entry_status.exact_pend &&
                       entry_status.copy[entry_status.active_copy].fields_in) begin
            if (copy_is_good(entry_status.copy[entry_status.active_copy])) begin
              next.kind = pct(retire_pct) ? DONE_RETIRE : DONE_SENT;
              next.copy = entry_status.active_copy;
              next.outcome = entry_status.malformed ? OUT_MALFORMED :
                  pct(25) ? OUT_RISK : OUT_STALE;
              found = 1'b1;
            end else if (!entry_status.copy[entry_status.active_copy].vrd_known && pct(
                    spec_pct
                )) begin
              spec_copy[entry] = entry_status.active_copy;
            end
          end
          if (found && frame_only && !(next.kind inside {DONE_SENT, DONE_ABORT})) begin
            found = 1'b0;
            next  = '0;
          end
          if (found) begin
            // a reject reason in every done, which only OUT_RISK and
            // ABORT_RISK may carry into their reports
            next.risk_reason = risk_reason_e'($urandom_range(7, 0));
            if ((next.kind == DONE_RETIRE && next.outcome == OUT_RISK) ||
                (next.kind == DONE_ABORT && next.abort_reason == ABORT_RISK)) begin
              next.risk_reason = risk_reason_e'($urandom_range(7, 1));
            end
            next.entry = entry_t'(entry);
            next.port = 1'($urandom());
            next.seq = $urandom();
            next.ts_order = {$urandom(), $urandom()};
          end
        end
        if (found) begin
          done_valid <= 1'b1;
          done <= next;
        end
      end
    end
  end

  // the behavioural scheduler holds one commit at a time, the one it offers
  always_comb begin
    commit_wait = '0;
    if (done_valid && done.kind inside {DONE_SENT, DONE_RETIRE}) begin
      commit_wait[done.entry] = 1'b1;
    end
  end

  function automatic void check_trig_report(input trig_rpt_t report);
    checks_trig++;
    case (report.outcome)
      OUT_OVERLOAD: begin
        if (!seen[report.feed].exists(
                report.id
            ) || seen[report.feed][report.id].ts != report.ts_arrival ||
                seen[report.feed][report.id].session != report.session ||
                report.ts_order != '0) begin
          $fatal(1, "overload report for id %h does not match its header", report.id);
        end
        overloads[report.id]++;
        overload_reports++;
      end
      OUT_EXACT_FULL, OUT_POSSIBLE_DUP: begin
        if ((report.outcome == OUT_EXACT_FULL && !force_full.exists(
                report.id
            )) || (report.outcome == OUT_POSSIBLE_DUP && !force_overflow.exists(
                report.id
            )) || seen[report.feed][report.id].ts != report.ts_arrival ||
                seen[report.feed][report.id].session != report.session) begin
          $fatal(1, "unexpected exact-table report %s for id %h", report.outcome.name(),
                 report.id);
        end
        xreports[report.id]++;
      end
      default: begin
        int found;
        found = -1;
        checks_risk_rpt += report.outcome == OUT_RISK;
        foreach (expect_trig[i]) begin
          if (expect_trig[i] == report) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          foreach (expect_trig[i]) begin
            if (expect_trig[i].id == report.id) begin
              $display("expected %p", expect_trig[i]);
            end
          end
          $display("got %p", report);
          $fatal(1, "trigger report for id %h outcome %s not expected", report.id,
                 report.outcome.name());
        end
        expect_trig.delete(found);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // output monitors
  always @(posedge clk) begin
    trig_rpt_ready <= pct(rpt_ready_pct);
    if (rst_n) begin
      for (int index = 0; index < DST_COUNT; index++) begin
        stat_count[index] += stat[index];
      end
      if (fp_count_on) begin
        fp_new += stat[DST_NEW];
        fp_hit += stat[DST_BLOOM_HIT];
      end
      if (stat[DST_HEADERS] != (stat[DST_NEW] + stat[DST_ATTACH] + stat[DST_SAME_FEED] +
                                stat[DST_DUP_COMPARE] + stat[DST_OVERLOAD])) begin
        $fatal(1, "a header event without exactly one outcome");
      end
    end
    if (rst_n && trig_rpt_valid && trig_rpt.outcome == OUT_SENT) begin
      $fatal(1, "sent report for id %h in the queue of unsent reports", trig_rpt.id);
    end
    if (rst_n && sent_rpt_valid && sent_rpt.outcome != OUT_SENT) begin
      $fatal(1, "report %s for id %h on the sent report port", sent_rpt.outcome.name(),
             sent_rpt.id);
    end
    if (rst_n && sent_rpt_valid && abort_rpt_valid) begin
      $fatal(1, "sent and abort reports in the same cycle");
    end
    if (rst_n && trig_rpt_valid && trig_rpt_ready) begin
      check_trig_report(trig_rpt);
    end
    if (rst_n && sent_rpt_valid) begin
      check_trig_report(sent_rpt);
    end
    if (rst_n && abort_rpt_valid) begin
      int found;
      found = -1;
      checks_abort++;
      checks_risk_abort += abort_rpt.reason == ABORT_RISK;
      foreach (expect_abort[i]) begin
        if (expect_abort[i] == abort_rpt) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        $fatal(1, "abort report for id %h not expected", abort_rpt.id);
      end
      expect_abort.delete(found);
    end
  end

  // unit latency: enqueue three cycles after the header, fields_in one
  // cycle after the fields event, feed B one cycle later behind feed A
  typedef struct {
    trig_id_t id;
    longint   due;
  } enq_due_t;

  localparam int ENQ_LATENCY = 3;

  enq_due_t                      enq_due_q      [$];
  logic        [  NUM_FEEDS-1:0] fld_seen_r     [3];
  logic                          both_hdr_r     [3];
  ent_status_t [NUM_ENTRIES-1:0] status_last_r;
  int                            checks_latency;

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_due_q.delete();
      for (int age = 0; age < 3; age++) begin
        fld_seen_r[age] <= '0;
        both_hdr_r[age] <= 1'b0;
      end
      status_last_r <= '0;
    end else begin
      if (hdr_valid[0]) begin
        enq_due_q.push_back('{id: hdr[0].id, due: cycle + ENQ_LATENCY});
      end
      if (hdr_valid[1]) begin
        enq_due_q.push_back('{id: hdr[1].id, due: cycle + ENQ_LATENCY + longint'(hdr_valid[0])});
      end
      while (enq_due_q.size() != 0 && enq_due_q[0].due < cycle) begin
        void'(enq_due_q.pop_front());
      end
      if (enq_valid) begin
        if (enq_due_q.size() == 0 || enq_due_q[0].due != cycle ||
            enq_due_q[0].id != u_dut.u_table.id_r[enq.entry]) begin
          $fatal(1, "enqueue of entry %0d at cycle %0d is not %0d cycles after its header",
                 enq.entry, cycle, ENQ_LATENCY);
        end
        checks_latency++;
      end

      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        for (int copy = 0; copy < NUM_FEEDS; copy++) begin
          if (status[entry].busy && status[entry].copy[copy].fields_in &&
              !(status_last_r[entry].busy && status_last_r[entry].copy[copy].fields_in)) begin
            bit prompt;
            prompt = fld_seen_r[0][copy] && !(copy == 1 && both_hdr_r[1]);
            prompt = prompt || (copy == 1 && fld_seen_r[1][1] && both_hdr_r[2]);
            if (!prompt) begin
              $fatal(1, "fields_in of entry %0d copy %0d at cycle %0d is late", entry, copy, cycle);
            end
            checks_latency++;
          end
        end
      end
      fld_seen_r[0] <= fld_valid;
      fld_seen_r[1] <= fld_seen_r[0];
      fld_seen_r[2] <= fld_seen_r[1];
      both_hdr_r[0] <= hdr_valid[0] && hdr_valid[1];
      both_hdr_r[1] <= both_hdr_r[0];
      both_hdr_r[2] <= both_hdr_r[1];
      status_last_r <= status;
    end
  end

  // arrival reads, as the scheduler does them on an append: the start
  // cycle that the active copy's header carried
  longint   compare_cycle        [NUM_FEEDS][trig_id_t];
  cyc_t     start_cycle          [NUM_FEEDS][trig_id_t];
  int       header_count         [NUM_FEEDS][trig_id_t];
  bit       arrival_check_r;
  trig_id_t arrival_id_r;
  logic     arrival_copy_r;
  longint   arrival_cycle_r;
  int       checks_arrival;

  always @(posedge clk) begin
    arrival_check_r <= 1'b0;
    if (!rst_n) begin
      compare_cycle[0].delete();
      compare_cycle[1].delete();
      start_cycle[0].delete();
      start_cycle[1].delete();
      header_count[0].delete();
      header_count[1].delete();
    end else begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (hdr_valid[feed]) begin
          compare_cycle[feed][hdr[feed].id] = cycle + 1 + ((feed == 1 && hdr_valid[0]) ? 1 : 0);
          start_cycle[feed][hdr[feed].id] = hdr[feed].start_cyc;
          header_count[feed][hdr[feed].id] = header_count[feed].exists(hdr[feed].id) ?
              header_count[feed][hdr[feed].id] + 1 : 1;
        end
      end
      if (arrival_check_r && header_count[arrival_copy_r].exists(
              arrival_id_r
          ) && header_count[arrival_copy_r][arrival_id_r] == 1 &&
              arrival_cycle_r > compare_cycle[arrival_copy_r][arrival_id_r]) begin
        if (arrival != start_cycle[arrival_copy_r][arrival_id_r]) begin
          $fatal(1, "arrival of id %h copy %0d is %0d, its start cycle is %0d", arrival_id_r,
                 arrival_copy_r, arrival, start_cycle[arrival_copy_r][arrival_id_r]);
        end
        checks_arrival++;
      end
      begin
        int entry;
        entry = $urandom_range(NUM_ENTRIES - 1, 0);
        arrival_entry <= entry_t'(entry);
        if (status[arrival_entry].busy) begin
          arrival_check_r <= 1'b1;
          arrival_id_r    <= u_dut.u_table.id_r[arrival_entry];
          arrival_copy_r  <= status[arrival_entry].active_copy;
          arrival_cycle_r <= cycle;
        end
      end
    end
  end

  // field store reads, as the order builder and the risk check would do
  // them, the risk ports often on the builder's entry in the same cycle
  bit       fld_check_r;
  entry_t   fld_entry_r;
  logic     fld_copy_r;
  patches_t fld_expect_r;

  bit       fld_check_rr;

  logic     [NUM_PORTS-1:0] risk_check_r;
  entry_t   [NUM_PORTS-1:0] risk_entry_r;
  logic     [NUM_PORTS-1:0] risk_copy_r;
  patches_t [NUM_PORTS-1:0] risk_expect_r;
  logic     [NUM_PORTS-1:0] risk_check_rr;
  entry_t   [NUM_PORTS-1:0] risk_entry_rr;
  logic     [NUM_PORTS-1:0] risk_copy_rr;
  patches_t [NUM_PORTS-1:0] risk_expect_rr;

  function automatic patches_t fields_of(input int entry, input int copy);
    trig_id_t id;
    patches_t fields;
    id = u_dut.u_table.id_r[entry];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      fields[slot] = {id[31:0], 8'(copy), 8'(slot), id[47:32]};
    end
    return fields;
  endfunction

  function automatic bit readable(input int entry, input int copy);
    return status[entry].busy && status[entry].copy[copy].fields_in;
  endfunction

  always @(posedge clk) begin
    bit builder_read;
    int builder_entry;
    int builder_copy;
    fld_rd_valid  <= 1'b0;
    fld_check_r   <= 1'b0;
    fld_check_rr  <= fld_check_r;
    risk_rd_valid <= '0;
    risk_check_r  <= '0;
    risk_check_rr <= risk_check_r;
    risk_entry_rr <= risk_entry_r;
    risk_copy_rr  <= risk_copy_r;
    risk_expect_rr <= risk_expect_r;
    builder_read = 1'b0;
    builder_entry = 0;
    builder_copy = 0;
    if (rst_n) begin
      if (fld_check_rr) begin
        if (fld_rd_data != fld_expect_r) begin
          $fatal(1, "field store entry %0d copy %0d holds %h", fld_entry_r, fld_copy_r,
                 fld_rd_data);
        end
        checks_fld++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (risk_check_rr[port]) begin
          if (risk_rd_data[port] !== risk_expect_rr[port]) begin
            $fatal(1, "risk port %0d read of entry %0d copy %0d gave %h", port,
                   risk_entry_rr[port], risk_copy_rr[port], risk_rd_data[port]);
          end
          checks_risk_fld[port]++;
        end
      end
      if (fld_check_rr && risk_check_rr == '1) begin
        checks_risk_beside++;
      end
      begin
        int entry;
        int copy;
        entry = $urandom_range(NUM_ENTRIES - 1, 0);
        copy  = $urandom_range(1, 0);
        if (readable(entry, copy) && !fld_check_r && !fld_check_rr) begin
          builder_read = 1'b1;
          builder_entry = entry;
          builder_copy = copy;
          fld_rd_valid <= 1'b1;
          fld_rd_entry <= entry_t'(entry);
          fld_rd_copy  <= 1'(copy);
          fld_check_r  <= 1'b1;
          fld_entry_r  <= entry_t'(entry);
          fld_copy_r   <= 1'(copy);
          fld_expect_r <= fields_of(entry, copy);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        int entry;
        int copy;
        int start;
        entry = -1;
        copy  = $urandom_range(1, 0);
        if (builder_read && pct(40)) begin
          entry = builder_entry;
          copy  = builder_copy;
        end else begin
          start = $urandom_range(NUM_ENTRIES - 1, 0);
          for (int step = 0; step < NUM_ENTRIES && entry < 0; step++) begin
            if (readable((start + step) % NUM_ENTRIES, copy)) begin
              entry = (start + step) % NUM_ENTRIES;
            end
          end
        end
        if (entry >= 0 && pct(80)) begin
          risk_rd_valid[port] <= 1'b1;
          risk_rd_entry[port] <= entry_t'(entry);
          risk_rd_copy[port]  <= 1'(copy);
          risk_check_r[port]  <= 1'b1;
          risk_entry_r[port]  <= entry_t'(entry);
          risk_copy_r[port]   <= 1'(copy);
          risk_expect_r[port] <= fields_of(entry, copy);
        end else if (pct(50)) begin
          // the address of a port left idle moves, and its data must not matter
          risk_rd_entry[port] <= entry_t'($urandom_range(NUM_ENTRIES - 1, 0));
          risk_rd_copy[port]  <= 1'($urandom_range(1, 0));
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // phase control
  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    xinit_done <= 1'b0;
    repeat (20) @(posedge clk);
    xinit_done <= 1'b1;
    while (!init_done) @(posedge clk);
  endtask

  function automatic void clear_model();
    good_any.delete();
    commits.delete();
    overloads.delete();
    may_drop.delete();
    overload_reports = 0;
    done_commits = 0;
    done_retires = 0;
    stat_base = stat_count;
    overload_base = stat_count[DST_OVERLOAD];
    ovl_drop_base = stat_count[DST_OVL_DROP];
    xreports.delete();
    relaxed.delete();
    committed_ids.delete();
    gen_at_commit.delete();
    expect_trig.delete();
    expect_abort.delete();
    feed_q[0].delete();
    feed_q[1].delete();
    seen[0].delete();
    seen[1].delete();
  endfunction

  task automatic drain();
    int idle;
    wait_feeds_idle();
    idle = 0;
    while (idle < 50) begin
      bit busy;
      @(posedge clk);
      busy = done_valid || trig_rpt_valid || sent_rpt_valid || abort_rpt_valid || xlkp_valid ||
          xins_valid;
      foreach (status[entry]) begin
        busy |= status[entry].busy;
      end
      idle = busy ? 0 : idle + 1;
    end
  endtask

  // every first valid copy ends in one order or one report
  task automatic check_outcomes(input string phase);
    int dropped;
    dropped = 0;
    foreach (commits[id]) begin
      int limit;
      limit = relaxed.exists(id) ? 2 : 1;
      if (commits[id] > limit) begin
        $fatal(1, "%s: id %h committed %0d times", phase, id, commits[id]);
      end
      if (!good_any.exists(id)) begin
        if (commits[id] != 0 || xreports.exists(id)) begin
          $fatal(1, "%s: id %h without a good copy has an outcome", phase, id);
        end
      end else if (force_full.exists(id) || force_overflow.exists(id)) begin
        // a full or overflow report records nothing, so each copy may report
        if (commits[id] != 1 || !xreports.exists(id) || xreports[id] > NUM_FEEDS) begin
          $fatal(1, "%s: id %h with full buckets has %0d commits", phase, id, commits[id]);
        end
      end else if (may_drop.exists(
              id
          ) && !overloads.exists(
              id
          ) && commits[id] == 0 && !xreports.exists(
              id
          )) begin
        dropped++;
      end else if (!overloads.exists(id) && !relaxed.exists(id)) begin
        if (commits[id] + (xreports.exists(id) ? xreports[id] : 0) != 1) begin
          $fatal(1, "%s: id %h has %0d commits and %0d reports", phase, id, commits[id],
                 xreports.exists(id) ? xreports[id] : 0);
        end
      end
      checks_outcome++;
    end
    if (expect_trig.size() != 0 || expect_abort.size() != 0) begin
      $fatal(1, "%s: %0d trigger and %0d abort reports missing", phase, expect_trig.size(),
             expect_abort.size());
    end
    if (dropped > stat_count[DST_OVL_DROP] - ovl_drop_base ||
        stat_count[DST_OVERLOAD] - overload_base !=
        overload_reports + stat_count[DST_OVL_DROP] - ovl_drop_base) begin
      $fatal(1, "%s: %0d overloads, %0d reported, %0d dropped, %0d ids without an outcome", phase,
             stat_count[DST_OVERLOAD] - overload_base, overload_reports,
             stat_count[DST_OVL_DROP] - ovl_drop_base, dropped);
    end
    check_entry_counters(phase);
    $display("%s: %0d ids checked", phase, commits.size());
  endtask

  // every allocated entry ends as a commit, an exact-table duplicate, an
  // exact-table report or a drop, and is counted once
  task automatic check_entry_counters(input string phase);
    longint delta[DST_COUNT];
    foreach (delta[index]) delta[index] = stat_count[index] - stat_base[index];
    if (delta[DST_COMMIT] != done_commits || delta[DST_RETIRE] != done_retires) begin
      $fatal(1, "%s: DST_COMMIT %0d and DST_RETIRE %0d for %0d commits and %0d retires", phase,
             delta[DST_COMMIT], delta[DST_RETIRE], done_commits, done_retires);
    end
    if (delta[DST_NEW] != delta[DST_COMMIT] + delta[DST_DUP_EXACT] + delta[DST_EXACT_FULL] +
        delta[DST_POSSIBLE_DUP] + delta[DST_DROP]) begin
      $fatal(1, "%s: %0d entries allocated, %0d commits, %0d exact duplicates, %0d full, %0d possible duplicates, %0d drops",
             phase, delta[DST_NEW], delta[DST_COMMIT], delta[DST_DUP_EXACT],
             delta[DST_EXACT_FULL], delta[DST_POSSIBLE_DUP], delta[DST_DROP]);
    end
  endtask

  task automatic phase_skews();
    // same cycle, then one copy ahead by 1 to 8 cycles either way
    for (int skew = -8; skew <= 8; skew++) begin
      trig_id_t id;
      id = random_id();
      send_trigger(id, 1, 1, skew < 0 ? -skew : 0, skew > 0 ? skew : 0, 1, 1);
      wait_feeds_idle();
      repeat ($urandom_range(30, 0)) @(posedge clk);
    end
    drain();
    check_outcomes("skews");
  endtask

  task automatic phase_bad_copies();
    spec_pct = 100;
    for (int round = 0; round < 40; round++) begin
      trig_id_t id;
      int skew;
      id   = random_id();
      skew = $urandom_range(8, 0);
      case (round % 4)
        0: send_trigger(id, 1, 1, 0, skew, 0, 1);
        1: send_trigger(id, 1, 1, skew, 0, 1, 0);
        2: send_trigger(id, 1, 1, 0, skew, 0, 0);
        default: send_trigger(id, 1, 0, 0, 0, 0, 0);
      endcase
      wait_feeds_idle();
      repeat ($urandom_range(20, 0)) @(posedge clk);
    end
    drain();
    spec_pct = 30;
    check_outcomes("bad copies");
  endtask

  task automatic phase_resend();
    trig_id_t ids[$];
    for (int round = 0; round < 30; round++) begin
      ids.push_back(random_id());
      send_trigger(ids[$], 1, 1, 0, $urandom_range(8, 0), 1, 1);
      repeat (20) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (40) @(posedge clk);
    foreach (ids[i]) begin
      send_trigger(ids[i], pct(70), 1, $urandom_range(3, 0), $urandom_range(3, 0), 1, 1);
      repeat ($urandom_range(10, 0)) @(posedge clk);
    end
    drain();
    check_outcomes("resend");
  endtask

  // a copy that arrives right after its committed entry is freed must be
  // caught by the Bloom filter and the exact table
  function automatic bit id_live(input trig_id_t id);
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (status[entry].busy && u_dut.u_table.id_r[entry] == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic phase_release_race();
    trig_id_t twice;
    twice = random_id();
    sched_run = 0;
    send_trigger(twice, 1, 0, 0, 0, 1, 0);
    send_trigger(twice, 1, 0, 0, 0, 1, 0);
    wait_feeds_idle();
    sched_run = 1;
    drain();
    for (int round = 0; round < 20; round++) begin
      trig_id_t id;
      id = random_id();
      send_trigger(id, 1, 0, 0, 0, 1, 0);
      while (!commits.exists(id) || commits[id] == 0) @(posedge clk);
      while (id_live(id)) @(posedge clk);
      send_trigger(id, 0, 1, 0, 0, 1, 1);
      wait_feeds_idle();
    end
    drain();
    check_outcomes("release race");
  endtask

  // a committed id whose exact insert found full buckets is known to the
  // bloom filter only, so a later copy gets the exact table's full or
  // overflow answer
  task automatic phase_exact_answers();
    trig_id_t ids[$];
    for (int round = 0; round < 24; round++) begin
      ids.push_back(random_id());
      send_trigger(ids[$], 1, 0, 0, 0, 1, 0);
      repeat (20) @(posedge clk);
    end
    drain();
    rpt_ready_pct = 15;
    foreach (ids[i]) begin
      if (i % 2 == 0) begin
        force_full[ids[i]] = 1'b1;
      end else begin
        force_overflow[ids[i]] = 1'b1;
      end
      xtable.delete(ids[i]);
      send_trigger(ids[i], 1, 1, 0, $urandom_range(8, 0), pct(50), 1);
      wait_feeds_idle();
    end
    drain();
    rpt_ready_pct = 100;
    check_outcomes("exact answers");
  endtask

  task automatic phase_overload();
    sched_run = 0;
    for (int round = 0; round < NUM_ENTRIES + 12; round++) begin
      send_trigger(random_id(), 1, pct(60), 0, $urandom_range(8, 0), 1, pct(80));
      repeat (9) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (50) @(posedge clk);
    if (stat_count[DST_OVERLOAD] == 0) begin
      $fatal(1, "overload: no overload seen with the table full");
    end
    sched_run = 1;
    drain();
    check_outcomes("overload");
  endtask

  // A host that drains slowly loses no report. A host that stops loses
  // overload reports only, each one counted.
  task automatic phase_host_stall();
    longint drops_before;
    sched_run = 0;
    rpt_ready_pct = 25;
    for (int round = 0; round < NUM_ENTRIES + 60; round++) begin
      // sent and retired reports join the overloads for the last rounds
      if (round == NUM_ENTRIES + 30) sched_run = 1;
      send_trigger(random_id(), 1, pct(60), 0, $urandom_range(8, 0), 1, pct(80));
      repeat (9) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (200) @(posedge clk);
    if (stat_count[DST_OVL_DROP] != ovl_drop_base) begin
      $fatal(1, "host stall: %0d overload reports dropped with the host draining",
             stat_count[DST_OVL_DROP] - ovl_drop_base);
    end
    drops_before  = stat_count[DST_OVL_DROP];
    // with the host stopped the retires stall, the table fills and overloads
    // follow, while sent dones would still free their entries
    rpt_ready_pct = 0;
    retire_pct = 100;
    for (int round = 0, extra = 0; round < 400 && extra < 10; round++) begin
      trig_id_t id;
      id = random_id();
      may_drop[id] = 1'b1;
      send_trigger(id, 1, pct(60), 0, $urandom_range(8, 0), 1, pct(80));
      repeat (9) @(posedge clk);
      if (stat_count[DST_OVL_DROP] != drops_before) extra++;
    end
    wait_feeds_idle();
    repeat (50) @(posedge clk);
    if (stat_count[DST_OVL_DROP] == drops_before) begin
      $fatal(1, "host stall: no overload report dropped with the host stopped");
    end
    rpt_ready_pct = 100;
    retire_pct = 10;
    sched_run = 1;
    drain();
    check_outcomes("host stall");
  endtask

  // A copy that meets an entry whose commit waits for report room is a
  // duplicate, never a standby copy. Only a retire can wait for that room.
  task automatic phase_held_commit();
    trig_id_t held_id;
    longint attach_before;
    longint dup_before;
    rpt_ready_pct = 0;
    retire_pct = 100;
    spec_pct = 0;
    for (int round = 0; round < 12; round++) begin
      send_trigger(random_id(), 1, 0, 0, 0, 1, 0);
      repeat (20) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (100) @(posedge clk);
    if (!(done_valid && !done_ready && done.kind == DONE_RETIRE)) begin
      $fatal(1, "held commit: no retire waits for report room");
    end
    held_id = u_dut.u_table.id_r[done.entry];
    attach_before = stat_count[DST_ATTACH];
    dup_before = stat_count[DST_DUP_COMPARE];
    send_trigger(held_id, 0, 1, 0, 0, 1, 1);
    wait_feeds_idle();
    repeat (10) @(posedge clk);
    if (stat_count[DST_ATTACH] != attach_before || stat_count[DST_DUP_COMPARE] != dup_before + 1) begin
      $fatal(1, "held commit: copy of %h counted %0d attached and %0d duplicate", held_id,
             stat_count[DST_ATTACH] - attach_before, stat_count[DST_DUP_COMPARE] - dup_before);
    end
    rpt_ready_pct = 100;
    retire_pct = 10;
    spec_pct = 30;
    drain();
    check_outcomes("held commit");
  endtask

  // With the host stopped and a retire waiting for report room, sent dones
  // are still taken, their reports leave and their entries are freed.
  task automatic phase_sent_past_stall();
    trig_id_t sent_ids[$];
    rpt_ready_pct = 0;
    retire_pct = 100;
    spec_pct = 0;
    for (int round = 0; round < 12; round++) begin
      send_trigger(random_id(), 1, 0, 0, 0, 1, 0);
      repeat (20) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (100) @(posedge clk);
    if (!(done_valid && !done_ready && done.kind == DONE_RETIRE)) begin
      $fatal(1, "sent past stall: no retire waits for report room");
    end

    retire_pct = 0;
    for (int round = 0; round < 4; round++) begin
      trig_id_t id;
      id = random_id();
      sent_ids.push_back(id);
      send_trigger(id, 1, 0, 0, 0, 1, 0);
      repeat (20) @(posedge clk);
    end
    wait_feeds_idle();
    repeat (200) @(posedge clk);
    if (!trig_rpt_valid) begin
      $fatal(1, "sent past stall: no unsent report waits for the host");
    end
    foreach (sent_ids[i]) begin
      if (!commits.exists(sent_ids[i]) || commits[sent_ids[i]] != 1) begin
        $fatal(1, "sent past stall: id %h was not sent while the host was stopped", sent_ids[i]);
      end
      foreach (expect_trig[j]) begin
        if (expect_trig[j].id == sent_ids[i]) begin
          $fatal(1, "sent past stall: the sent report of id %h did not leave", sent_ids[i]);
        end
      end
      foreach (status[entry]) begin
        if (status[entry].busy && u_dut.u_table.id_r[entry] == sent_ids[i]) begin
          $fatal(1, "sent past stall: entry %0d of sent id %h is still held", entry, sent_ids[i]);
        end
      end
    end

    rpt_ready_pct = 100;
    retire_pct = 10;
    spec_pct = 30;
    drain();
    check_outcomes("sent past stall");
  endtask

  task automatic phase_swaps();
    trig_id_t ids[$];
    gen_period <= 32'd400;
    xlkp_lat_max = 60;
    ready_pct = 60;
    for (int round = 0; round < 300; round++) begin
      if (ids.size() != 0 && pct(40)) begin
        trig_id_t old_id;
        old_id = ids[$urandom_range(ids.size()-1, 0)];
        if (committed_ids.exists(
                old_id
            ) && !relaxed.exists(
                old_id
            ) && generation <= gen_at_commit[old_id] + 1) begin
          send_trigger(old_id, 1, pct(50), 0, $urandom_range(8, 0), 1, 1);
        end
      end else begin
        ids.push_back(random_id());
        send_trigger(ids[$], pct(90), 1, $urandom_range(8, 0), $urandom_range(8, 0), pct(90), 1);
      end
      repeat ($urandom_range(20, 4)) @(posedge clk);
    end
    drain();
    if (stat_count[DST_SWAP] < 3) begin
      $fatal(1, "swaps: only %0d swaps", stat_count[DST_SWAP]);
    end
    gen_period <= '0;
    xlkp_lat_max = 6;
    ready_pct = 100;
    check_outcomes("swaps");
  endtask

  task automatic phase_random(input int triggers);
    ready_pct = 70;
    rpt_ready_pct = 60;
    gen_period <= 32'd2000;
    for (int round = 0; round < triggers; round++) begin
      send_trigger(random_id(), pct(92), pct(92), $urandom_range(8, 0), $urandom_range(8, 0), pct(85
                   ), pct(85));
      repeat ($urandom_range(14, 1)) @(posedge clk);
    end
    drain();
    gen_period <= '0;
    ready_pct = 100;
    rpt_ready_pct = 100;
    check_outcomes("random");
  endtask

  task automatic phase_reset_in_traffic();
    for (int round = 0; round < 40; round++) begin
      send_trigger(random_id(), 1, 1, $urandom_range(8, 0), $urandom_range(8, 0), 1, 1);
      repeat ($urandom_range(12, 2)) @(posedge clk);
    end
    traffic_on = 1'b0;
    reset_dut($urandom_range(4, 1));
    traffic_on = 1'b1;
    // the first header after reset is taken at once
    send_trigger(random_id(), 1, 1, 0, 0, 1, 1);
    drain();
    check_outcomes("after reset");
  endtask

  task automatic phase_false_positives();
    sched_run = 1;
    spec_pct = 0;
    retire_pct = 0;
    fp_new = 0;
    fp_hit = 0;
    while (stat_count[DST_SWAP] < FP_GENERATIONS) begin
      fp_count_on = stat_count[DST_SWAP] >= 1;
      send_trigger(random_id(), 1, 0, 0, 0, 1, 0);
      send_trigger(random_id(), 0, 1, 0, 0, 1, 1);
      repeat (FEED_SPACING) @(posedge clk);
      while (feed_q[0].size() > 2 || feed_q[1].size() > 2) @(posedge clk);
    end
    fp_count_on = 1'b0;
    drain();
    $display("false positives: %0d bloom hits in %0d first copies", fp_hit, fp_new);
    $display("FIGURE bloom_exact_path_fraction %0.4f %% target %0.1f",
             100.0 * real'(fp_hit) / real'(fp_new), FP_TARGET);
    if (fp_new < 4096 || 100.0 * real'(fp_hit) / real'(fp_new) > FP_TARGET) begin
      $fatal(1, "bloom exact-path fraction %0d of %0d over target", fp_hit, fp_new);
    end
    check_outcomes("false positives");
  endtask

  // Closes by count alone, with dones in bursts so that commits land in the
  // cycles around each close. Every generation must hold exactly
  // GEN_INSERTS exact inserts, counted by the tag they carry.
  task automatic phase_count_closes(input int generations);
    int total;
    gen_period <= '0;
    spec_pct = 0;
    count_check_on = 1'b1;
    count_inserts = 0;
    count_closes = 0;
    count_tag = gen_tag;
    total = 0;
    while (total < generations * GEN_INSERTS + 100) begin
      int burst;
      burst = $urandom_range(60, 40);
      sched_run = 0;
      for (int index = 0; index < burst; index += 2) begin
        send_trigger(random_id(), 1, 0, 0, 0, 1, 0);
        send_trigger(random_id(), 0, 1, 0, $urandom_range(8, 0), 1, 1);
      end
      wait_feeds_idle();
      repeat (20) @(posedge clk);
      sched_run = 1;
      drain();
      total = 0;
      foreach (commits[id]) total += commits[id];
    end
    count_check_on = 1'b0;
    if (count_closes != total / GEN_INSERTS || count_inserts != total % GEN_INSERTS ||
        stat_count[DST_SWAP] != count_closes) begin
      $fatal(1, "count closes: %0d commits, %0d closes, %0d swaps, %0d inserts in the open one",
             total, count_closes, stat_count[DST_SWAP], count_inserts);
    end
    $display("count closes: %0d commits, %0d closes", total, count_closes);
    spec_pct = 30;
    check_outcomes("count closes");
  endtask

  // Closes by period alone, with light traffic. After the first close the
  // tag must change exactly every gen_period cycles.
  longint swap_cycles[$];

  always @(posedge clk) begin
    if (rst_n && gen_tag != gen_tag_seen) begin
      swap_cycles.push_back(cycle);
    end
  end

  task automatic phase_period_closes(input int period, input int closes);
    gen_period <= 32'(period);
    swap_cycles.delete();
    while (swap_cycles.size() < closes + 1) begin
      send_trigger(random_id(), 1, pct(50), 0, $urandom_range(8, 0), 1, 1);
      repeat ($urandom_range(80, 20)) @(posedge clk);
    end
    for (int index = 1; index < swap_cycles.size(); index++) begin
      if (swap_cycles[index] - swap_cycles[index-1] != period) begin
        $fatal(1, "period closes: swaps at cycles %0d and %0d with a period of %0d",
               swap_cycles[index-1], swap_cycles[index], period);
      end
    end
    gen_period <= '0;
    drain();
    $display("period closes: %0d swaps %0d cycles apart", swap_cycles.size(), period);
    check_outcomes("period closes");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));
    cycle = 0;
    rst_n = 1'b0;
    hdr_valid = '0;
    fld_valid = '0;
    vrd_valid = '0;
    hdr = '0;
    fld = '0;
    vrd = '0;
    gen_period = '0;
    xinit_done = 1'b0;
    done = '0;
    fld_rd_valid = 1'b0;
    fld_rd_entry = '0;
    arrival_entry = '0;
    fld_rd_copy = 1'b0;
    risk_rd_valid = '0;
    risk_rd_entry = '0;
    risk_rd_copy = '0;
    fp_count_on = 1'b0;
    count_check_on = 1'b0;
    feed_free[0] = 0;
    feed_free[1] = 0;
    fork
      drive_feed(0);
      drive_feed(1);
    join_none
    reset_dut(4);

    if (test_name == "count") begin
      phase_count_closes(3);
      phase_period_closes(1000, 5);
      if (checks_outcome == 0 || checks_enq == 0 || checks_trig == 0 || checks_latency == 0) begin
        $fatal(1, "not every check ran");
      end
    end else if (test_name == "fp") begin
      phase_false_positives();
      if (checks_outcome == 0 || checks_enq == 0 || checks_trig == 0 || checks_latency == 0) begin
        $fatal(1, "not every check ran");
      end
    end else begin
      phase_skews();
      phase_bad_copies();
      phase_resend();
      phase_release_race();
      phase_exact_answers();
      phase_overload();
      phase_host_stall();
      phase_held_commit();
      phase_sent_past_stall();
      phase_swaps();
      phase_reset_in_traffic();
      phase_random(1500);
      if (checks_outcome == 0 || checks_enq == 0 || checks_trig == 0 || checks_abort == 0 ||
          checks_fld == 0 || checks_scrub == 0 || checks_latency == 0 || checks_arrival == 0 ||
          checks_risk_fld[0] == 0 || checks_risk_fld[1] == 0 || checks_risk_beside == 0 ||
          checks_risk_rpt == 0 || checks_risk_abort == 0 ||
          stat_count[DST_TAKEOVER] == 0 ||
          stat_count[DST_SAME_FEED] == 0 || stat_count[DST_DUP_COMPARE] == 0 ||
          stat_count[DST_DUP_EXACT] == 0 || stat_count[DST_BLOOM_HIT] == 0 ||
          stat_count[DST_EXACT_FULL] == 0 || stat_count[DST_POSSIBLE_DUP] == 0) begin
        $fatal(1, "not every check ran: enq %0d trig %0d abort %0d fld %0d scrub %0d", checks_enq,
               checks_trig, checks_abort, checks_fld, checks_scrub);
      end
    end
    for (
        dedup_stat_e index = dedup_stat_e'(0); index < DST_COUNT; index = dedup_stat_e'(index + 1)
    ) begin
      $display("stat %s %0d", index.name(), stat_count[index]);
    end
    $display("latency checks %0d, arrival checks %0d", checks_latency, checks_arrival);
    $display("risk port reads %0d and %0d, %0d beside a builder read, %0d OUT_RISK and %0d %s",
             checks_risk_fld[0], checks_risk_fld[1], checks_risk_beside, checks_risk_rpt,
             checks_risk_abort, "ABORT_RISK reports");
    $display("PASS");
    $finish;
  end

endmodule
