module tb_gsk_trigger_sched;
  import gsk_pkg::*;
  import gsk_risk_pkg::*;

  localparam int WATCHDOG_CYCLES = 800000;
  localparam int NS_STEP = 3;
  localparam int NO_CYCLE = 32'h7fff_ffff;
  localparam int FREE_DELAY = 3;
  localparam int FIXED_FRAME_BYTES = 62;
  localparam int ABORT_CYCLES = 4;
  localparam int MODEL_GAP_CYCLES = 2;
  localparam int THROUGHPUT_CYCLES = 200000;
  localparam int REFILL_CYCLES = 64;

  typedef enum int {
    FATE_SENT,
    FATE_RETIRE,
    FATE_UNLINK
  } fate_e;

  // what the dedup model will do with one trigger, in absolute cycles
  typedef struct {
    int       session;
    int       session1;
    int       tpl;
    int       tpl1;
    int       patch_cnt;
    bit       malformed;
    int       fields0;
    int       verdict0;
    bit       good0;
    bit       has_copy1;
    int       present1;
    int       fields1;
    int       verdict1;
    bit       good1;
    int       exact_until;
    bit       exact_found;
    int       promise;
    fate_e    fate;
    outcome_e outcome;
    bit       unordered;
    bit       stale_ok;
    int       enq_at;
    bit       enq_on_abort;
  } plan_t;

  typedef struct {
    bit      is_new;
    tx_req_t req;
    int      start_at;
    int      end_at;
    int      end_plan;
    bit      committed;
    bit      started;
    bit      fail;
    bit      doomed;
    ts_t     ts;
  } frame_t;

  logic clk;
  logic rst_n;
  int cycle;
  int seed = 1;
  int checks;
  int errors;

  // dut ports
  logic spec_en;
  logic [NUM_PORTS-1:0][ENTRY_W:0] port_entry_cap;
  logic [ENTRY_W-1:0] entry_reserve;
  cyc_t cyc;
  ts_t ns_time;
  logic sess_cmd_valid;
  sess_cmd_t sess_cmd;
  logic enq_valid;
  enq_t enq;
  ent_status_t [NUM_ENTRIES-1:0] ent_status;
  cyc_t [NUM_ENTRIES-1:0] ent_arrival_r;
  entry_t arrival_entry;
  cyc_t arrival;
  logic done_valid;
  logic frame_done_ready;
  logic action_done_ready;
  logic done_ready;
  logic [NUM_ENTRIES-1:0] commit_wait;
  done_t done;
  tpl_info_t [NUM_TEMPLATES-1:0] tpl_info;
  logic wnd_upd_valid;
  wnd_upd_t wnd_upd;
  logic sess_close_valid;
  sess_t sess_close;
  logic halt_valid;
  sess_t halt;
  logic release_valid;
  sess_t release_session;
  logic [NUM_SESSIONS-1:0] wnd_blocked;
  logic [NUM_SESSIONS-1:0] unoffered;
  logic [NUM_TEMPLATES-1:0] tpl_held;
  block_cnt_t [NUM_PORTS-1:0] free_blocks;
  block_cnt_t [NUM_SESSIONS-1:0] sess_blocks;
  logic hseg_valid;
  logic hseg_ready;
  hseg_t hseg;
  logic hseg_free_valid;
  hseg_free_t hseg_free;
  logic [NUM_PORTS-1:0] tx_req_valid;
  tx_req_t [NUM_PORTS-1:0] tx_req;
  logic [NUM_PORTS-1:0] grant_valid;
  grant_t [NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0] tx_start;
  logic [NUM_PORTS-1:0] tx_commit;
  logic [NUM_PORTS-1:0] tx_done_valid;
  tx_done_t [NUM_PORTS-1:0] tx_done;
  wire_vrd_t [NUM_PORTS-1:0] wire_vrd;
  logic [SST_COUNT-1:0] stat;
  logic risk_en;
  logic [NUM_PORTS-1:0] risk_chk_valid;
  risk_req_t [NUM_PORTS-1:0] risk_chk;
  logic [NUM_PORTS-1:0] risk_vrd_valid;
  risk_vrd_t [NUM_PORTS-1:0] risk_vrd;
  logic [NUM_PORTS-1:0] risk_shrink_valid;
  risk_shrink_t [NUM_PORTS-1:0] risk_shrink;
  logic [NUM_PORTS-1:0] risk_shrink_ready;

  gsk_trigger_sched dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_spec_en         (spec_en),
      .i_risk_en         (risk_en),
      .i_port_entry_cap  (port_entry_cap),
      .i_entry_reserve   (entry_reserve),
      .i_cycle           (cyc),
      .i_ns_time         (ns_time),
      .i_sess_cmd_valid  (sess_cmd_valid),
      .i_sess_cmd        (sess_cmd),
      .i_enq_valid       (enq_valid),
      .i_enq             (enq),
      .i_ent_status      (ent_status),
      .o_arrival_entry   (arrival_entry),
      .i_arrival         (arrival),
      .o_done_valid      (done_valid),
      .i_frame_done_ready (frame_done_ready),
      .i_action_done_ready(action_done_ready),
      .o_done            (done),
      .o_commit_wait     (commit_wait),
      .i_tpl_info        (tpl_info),
      .i_wnd_upd_valid   (wnd_upd_valid),
      .i_wnd_upd         (wnd_upd),
      .i_sess_close_valid(sess_close_valid),
      .i_sess_close      (sess_close),
      .i_halt_valid      (halt_valid),
      .i_halt            (halt),
      .i_release_valid   (release_valid),
      .i_release         (release_session),
      .o_wnd_blocked     (wnd_blocked),
      .o_unoffered       (unoffered),
      .o_tpl_held        (tpl_held),
      .i_free_blocks     (free_blocks),
      .i_sess_blocks     (sess_blocks),
      .i_hseg_valid      (hseg_valid),
      .o_hseg_ready      (hseg_ready),
      .i_hseg            (hseg),
      .o_hseg_free_valid (hseg_free_valid),
      .o_hseg_free       (hseg_free),
      .o_tx_req_valid    (tx_req_valid),
      .o_tx_req          (tx_req),
      .i_grant_valid     (grant_valid),
      .i_grant           (grant),
      .i_tx_start        (tx_start),
      .i_tx_commit       (tx_commit),
      .i_tx_done_valid   (tx_done_valid),
      .i_tx_done         (tx_done),
      .o_wire_vrd        (wire_vrd),
      .o_risk_chk_valid  (risk_chk_valid),
      .o_risk_chk        (risk_chk),
      .i_risk_vrd_valid  (risk_vrd_valid),
      .i_risk_vrd        (risk_vrd),
      .o_risk_shrink_valid(risk_shrink_valid),
      .o_risk_shrink     (risk_shrink),
      .i_risk_shrink_ready(risk_shrink_ready),
      .o_stat            (stat)
  );

  // the drain proof's reference count, checked against the scheduler's drain
  bind gsk_trigger_sched gsk_sched_drain_inv #(
      .SESSION_COUNT(gsk_pkg::NUM_SESSIONS),
      .NODE_COUNT   (gsk_sched_pkg::NUM_NODES),
      .PORT_COUNT   (gsk_pkg::NUM_PORTS),
      .QUEUE_W      (gsk_sched_pkg::QUEUE_W),
      .COUNT_W      (gsk_sched_pkg::QLEN_W)
  ) u_drain_inv (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_remove_valid  (i_sess_cmd_valid && i_sess_cmd.op == gsk_pkg::SCMD_REMOVE),
      .i_remove_session(i_sess_cmd.session),
      .i_append_valid  (append_valid),
      .i_append_node   (append_node),
      .i_append_queue  (append_backlog ? gsk_sched_pkg::queue_t'(gsk_sched_pkg::BACKLOG_QUEUE)
                                       : gsk_sched_pkg::queue_t'(append_session)),
      .i_pick_valid    (pick_fire),
      .i_pick_session  (pick_session),
      .i_pick_node     (pick_node),
      .i_action_valid  (action_fire),
      .i_action_node   (action_r.node),
      .i_commit_valid  (end_commit),
      .i_commit_node   (end_node),
      .i_return_valid  (return_valid_r),
      .i_return_session(return_session_r),
      .i_return_first  (u_requeue.return_first_r),
      .i_return_pair   (return_pair_r),
      .i_return_second (return_second_r),
      .i_drain         (u_session.drain_r)
  );

  // knobs set by each test
  int grant_pct;
  int abort_pct;
  int other_pct;
  int done_ready_pct;
  int action_ready_pct;
  int ack_pct;
  int window_bytes;
  bit ack_enable;
  bit enq_hold;

  // dedup model
  plan_t plan[NUM_ENTRIES];
  bit ent_busy[NUM_ENTRIES];
  bit ent_active[NUM_ENTRIES];
  bit ent_switched[NUM_ENTRIES];
  bit ent_dead[NUM_ENTRIES];
  bit ent_final[NUM_ENTRIES];
  int ent_free_at[NUM_ENTRIES];
  int ent_arrival[NUM_ENTRIES];
  int ent_aborts[NUM_ENTRIES];
  int first_grant[NUM_ENTRIES];
  int start_age[NUM_ENTRIES];
  seq_t sent_seq[NUM_ENTRIES];
  ts_t sent_ts[NUM_ENTRIES];
  int sent_port[NUM_ENTRIES];
  int enq_fifo[$];
  int finals;
  int sent_count;
  int retire_count[outcome_e];
  int unlink_count;
  int abort_count;

  // session, tcp and retransmit models
  bit installed[NUM_SESSIONS];
  bit removing[NUM_SESSIONS];
  bit sess_port[NUM_SESSIONS];
  int block_cap[NUM_SESSIONS];
  int sess_deadline[NUM_SESSIONS];
  int install_block_cap;
  int last_offer_age[NUM_SESSIONS];
  seq_t snd_una[NUM_SESSIONS];
  seq_t snd_nxt[NUM_SESSIONS];
  seq_t snd_edge[NUM_SESSIONS];
  seq_t model_issue[NUM_SESSIONS];
  int held_blocks[NUM_SESSIONS];
  int unacked_blocks[NUM_SESSIONS][$];
  seq_t unacked_end[NUM_SESSIONS][$];
  int port_free[NUM_PORTS];
  wnd_upd_t wnd_fifo[$];
  int order_list[NUM_SESSIONS][$];
  int session_sends[NUM_SESSIONS];

  // host segments, tagged 1000 + port * 4 + slot in the order lists
  bit hslot_busy[NUM_PORTS][HSEG_SLOTS];
  seg_len_t hslot_len[NUM_PORTS][HSEG_SLOTS];
  hseg_t hseg_fifo[$];
  int hseg_sent;

  // mac model
  frame_t frames[NUM_PORTS][$];
  int wire_free_at[NUM_PORTS];
  int max_new_outstanding[NUM_PORTS];
  int grant_log[$];
  bit doom_next_grant[NUM_SESSIONS];
  int fail_end[NUM_SESSIONS];
  bit offer_seen[NUM_PORTS];
  int pipelined[NUM_PORTS];
  bit tight_wire;
  int meas_start;
  int meas_end;
  int wire_cycles[NUM_PORTS];
  int fail_pairs;

  // queue cases that only some timings reach
  int return_append_hits;
  int link_pop_hits;
  int take_at_end_hits;
  int take_cycle[NUM_ENTRIES];
  int end_cycle[NUM_ENTRIES];
  bit end_cancel[NUM_ENTRIES];

  `include "tb_sched_risk.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
      $fatal(1, "mismatch");
    end
  endfunction

  function automatic int blocks_of(input int len);
    return (len + SEG_DESC_BYTES + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function automatic int frame_cycles(input int len);
    return (FIXED_FRAME_BYTES + ((len < 6) ? 6 : len) + 3) / 4;
  endfunction

  // expected end of a trigger, from the order of outcomes in the specification
  function automatic void predict(input int e, input bit session_removed,
                                  input bit session_closing);
    int copy;
    int session;
    int tpl;
    plan_t p;
    p = plan[e];
    copy = -1;
    if (p.good0) begin
      copy = 0;
    end else if (p.has_copy1 && p.present1 <= p.verdict0 && p.good1) begin
      copy = 1;
    end
    session = (copy == 1) ? p.session1 : p.session;
    tpl = (copy == 1) ? p.tpl1 : p.tpl;
    plan[e].outcome = OUT_SENT;
    if (p.exact_found || copy < 0) begin
      plan[e].fate = FATE_UNLINK;
    end else if (p.malformed || p.patch_cnt > int'(tpl_info[tpl].slots)) begin
      plan[e].fate = FATE_RETIRE;
      plan[e].outcome = OUT_MALFORMED;
    end else if (session_removed || removing[session]) begin
      plan[e].fate = FATE_RETIRE;
      plan[e].outcome = OUT_REMOVED;
    end else if (!installed[session]) begin
      plan[e].fate = FATE_RETIRE;
      plan[e].outcome = OUT_NO_SESSION;
    end else if (session_closing) begin
      plan[e].fate = FATE_RETIRE;
      plan[e].outcome = OUT_CLOSING;
    end else if (!tpl_info[tpl].enabled) begin
      plan[e].fate = FATE_RETIRE;
      plan[e].outcome = OUT_TPL_DISABLED;
    end else begin
      plan[e].fate = FATE_SENT;
    end
  endfunction

  function automatic int free_entry();
    int start;
    start = $urandom_range(NUM_ENTRIES - 1, 0);
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      int e;
      e = (start + i) % NUM_ENTRIES;
      if (!ent_busy[e] && ent_free_at[e] <= cycle) begin
        return e;
      end
    end
    return -1;
  endfunction

  // a trigger with a good first copy, enqueued after a few cycles
  function automatic plan_t simple_plan(input int session, input int tpl);
    plan_t p;
    p.fate = FATE_SENT;
    p.outcome = OUT_SENT;
    p.malformed = 1'b0;
    p.good1 = 1'b0;
    p.exact_found = 1'b0;
    p.unordered = 1'b0;
    p.session = session;
    p.session1 = session;
    p.tpl = tpl;
    p.tpl1 = tpl;
    p.stale_ok = 1'b0;
    p.enq_at = 0;
    p.enq_on_abort = 1'b0;
    p.patch_cnt = 0;
    p.fields0 = cycle + 2;
    p.verdict0 = cycle + 4;
    p.good0 = 1'b1;
    p.has_copy1 = 1'b0;
    p.present1 = NO_CYCLE;
    p.fields1 = NO_CYCLE;
    p.verdict1 = NO_CYCLE;
    p.exact_until = 0;
    p.promise = cycle + 4;
    return p;
  endfunction

  function automatic plan_t random_plan(input int session);
    plan_t p;
    p = simple_plan(session, $urandom_range(NUM_TEMPLATES - 1, 0));
    p.patch_cnt = $urandom_range(4, 0);
    p.malformed = $urandom_range(99, 0) < 3;
    p.fields0 = cycle + $urandom_range(6, 1);
    p.verdict0 = p.fields0 + $urandom_range(30, 1);
    p.promise = p.verdict0 + $urandom_range(3, 0);
    p.good0 = $urandom_range(99, 0) >= 10;
    if ($urandom_range(99, 0) < 40) begin
      p.has_copy1 = 1'b1;
      p.present1 = cycle + $urandom_range(12, 0);
      p.fields1 = p.present1 + $urandom_range(6, 1);
      p.verdict1 = p.fields1 + $urandom_range(30, 1);
      p.good1 = $urandom_range(99, 0) >= 10;
      if ($urandom_range(99, 0) < 30) begin
        p.tpl1 = $urandom_range(NUM_TEMPLATES - 1, 0);
      end
    end
    if ($urandom_range(99, 0) < 10) begin
      p.exact_until = cycle + $urandom_range(20, 3);
      p.exact_found = $urandom_range(99, 0) < 30;
    end
    return p;
  endfunction

  // allocate an entry for a plan and queue its enqueue
  function automatic int add_trigger(input plan_t p);
    int e;
    e = free_entry();
    if (e < 0) begin
      return -1;
    end
    plan[e] = p;
    ent_busy[e] = 1'b1;
    ent_active[e] = 1'b0;
    ent_switched[e] = 1'b0;
    ent_dead[e] = 1'b0;
    ent_final[e] = 1'b0;
    ent_aborts[e] = 0;
    first_grant[e] = -1;
    ent_arrival[e] = cycle;
    risk_new_trigger(e);
    predict(e, 1'b0, 1'b0);
    enq_fifo.push_back(e);
    return e;
  endfunction

  // model of one copy as the dedup front exports it
  function automatic copy_status_t copy_view(input int e, input int k);
    copy_status_t c;
    plan_t p;
    p = plan[e];
    c = '0;
    if (k == 0) begin
      c.present   = 1'b1;
      c.fields_in = cycle >= p.fields0;
      c.vrd_known = cycle >= p.verdict0;
      c.vrd_good  = c.vrd_known && p.good0;
    end else if (p.has_copy1 && cycle >= p.present1) begin
      c.present   = 1'b1;
      c.fields_in = cycle >= p.fields1;
      c.vrd_known = cycle >= p.verdict1;
      c.vrd_good  = c.vrd_known && p.good1;
    end
    c.vrd_reason = (c.vrd_known && !c.vrd_good) ? VRD_FCS : VRD_GOOD;
    return c;
  endfunction

  // the second copy arrives when it becomes present
  function automatic int copy_arrival(input int e, input int k);
    return k == 0 ? ent_arrival[e] : plan[e].present1;
  endfunction

  function automatic ent_status_t status_view(input int e);
    ent_status_t st;
    copy_status_t c0;
    copy_status_t c1;
    plan_t p;
    st = '0;
    if (!ent_busy[e]) begin
      return st;
    end
    p = plan[e];
    c0 = copy_view(e, 0);
    c1 = copy_view(e, 1);
    st.busy = 1'b1;
    st.copy[0] = c0;
    st.copy[1] = c1;
    st.exact_pend = cycle < p.exact_until;
    st.active_copy = ent_active[e];
    st.dead = ent_dead[e];
    st.session = sess_t'(ent_active[e] ? p.session1 : p.session);
    st.tpl = tpl_t'(ent_active[e] ? p.tpl1 : p.tpl);
    st.patch_cnt = PATCH_CNT_W'(p.patch_cnt);
    st.malformed = p.malformed;
    st.verdict_cyc = cyc_t'(ent_active[e] ? p.verdict1 : p.promise);
    return st;
  endfunction

  // copy switch and death, as the dedup front decides them
  function automatic void dedup_step(input int e);
    copy_status_t active;
    copy_status_t other;
    plan_t p;
    p = plan[e];
    if (!ent_busy[e] || ent_dead[e]) begin
      return;
    end
    if (p.exact_found && cycle >= p.exact_until) begin
      ent_dead[e] = 1'b1;
      return;
    end
    active = copy_view(e, int'(ent_active[e]));
    other  = copy_view(e, int'(!ent_active[e]));
    if (active.vrd_known && !active.vrd_good) begin
      if (other.present && !(other.vrd_known && !other.vrd_good) && !ent_switched[e]) begin
        ent_active[e]   = !ent_active[e];
        ent_switched[e] = 1'b1;
      end else begin
        ent_dead[e] = 1'b1;
      end
    end
  endfunction

  // An entry marked to meet an abort is enqueued in the cycle after a
  // failing frame of its session ends, which is the cycle of its requeue.
  // The frame may already be settled when this runs.
  function automatic bit enq_timed(input int e);
    if (!plan[e].enq_on_abort) begin
      return 1'b1;
    end
    if (fail_end[plan[e].session] + 1 == cycle) begin
      return 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (frames[p][i]) begin
        if (frames[p][i].is_new && frames[p][i].started && frames[p][i].fail
            && frames[p][i].end_plan + 1 == cycle
            && int'(frames[p][i].req.session) == plan[e].session) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  task automatic reset_models();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ent_busy[e] = 1'b0;
      ent_dead[e] = 1'b0;
      ent_final[e] = 1'b0;
      ent_free_at[e] = 0;
    end
    enq_fifo.delete();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      installed[s] = 1'b0;
      removing[s] = 1'b0;
      sess_port[s] = 1'b0;
      sess_deadline[s] = 0;
      last_offer_age[s] = -1;
      held_blocks[s] = 0;
      unacked_blocks[s].delete();
      unacked_end[s].delete();
      order_list[s].delete();
      session_sends[s]   = 0;
      doom_next_grant[s] = 1'b0;
      fail_end[s] = -2;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_free[p] = NUM_BLOCKS;
      frames[p].delete();
      wire_free_at[p] = 0;
      max_new_outstanding[p] = 0;
      offer_seen[p] = 1'b0;
      pipelined[p] = 0;
      wire_cycles[p] = 0;
      for (int h = 0; h < HSEG_SLOTS; h++) begin
        hslot_busy[p][h] = 1'b0;
      end
    end
    wnd_fifo.delete();
    hseg_fifo.delete();
    grant_log.delete();
    finals = 0;
    fail_pairs = 0;
    return_append_hits = 0;
    link_pop_hits = 0;
    take_at_end_hits = 0;
    sent_count = 0;
    unlink_count = 0;
    abort_count = 0;
    hseg_sent = 0;
    retire_count.delete();
    risk_reset();
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    sess_cmd_valid <= 1'b0;
    sess_close_valid <= 1'b0;
    halt_valid <= 1'b0;
    release_valid <= 1'b0;
    enq_valid <= 1'b0;
    hseg_valid <= 1'b0;
    grant_valid <= '0;
    tx_start <= '0;
    tx_commit <= '0;
    tx_done_valid <= '0;
    wnd_upd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic install(input int s, input bit port, input int window, input int entry_cap,
                         input int deadline, input int rate, input int burst);
    sess_cfg_t cfg;
    seq_t start;
    start = $urandom();
    cfg = '0;
    cfg.port = port;
    cfg.snd_una = start;
    cfg.snd_nxt = start;
    cfg.snd_wnd_raw = 16'(window);
    cfg.snd_wscale = 4'd0;
    cfg.mss = 16'd1460;
    // a rate and burst of zero ask for the fastest bucket
    cfg.token_rate = (rate == 0 && burst == 0) ? 8'd255 : 8'(rate);
    cfg.token_burst = (rate == 0 && burst == 0) ? 8'd255 : 8'(burst);
    cfg.deadline = cyc_t'(deadline);
    cfg.entry_cap = (ENTRY_W + 1)'(entry_cap);
    cfg.block_cap = block_cnt_t'(install_block_cap);
    @(negedge clk);
    sess_cmd_valid = 1'b1;
    sess_cmd.op = SCMD_INSTALL;
    sess_cmd.session = sess_t'(s);
    sess_cmd.cfg = cfg;
    installed[s] = 1'b1;
    sess_port[s] = port;
    block_cap[s] = install_block_cap;
    sess_deadline[s] = deadline;
    snd_una[s] = start;
    snd_nxt[s] = start;
    snd_edge[s] = start + seq_t'(window);
    model_issue[s] = start;
    @(negedge clk);
    sess_cmd_valid = 1'b0;
  endtask

  task automatic remove(input int s);
    @(negedge clk);
    sess_cmd_valid = 1'b1;
    sess_cmd.op = SCMD_REMOVE;
    sess_cmd.session = sess_t'(s);
    installed[s] = 1'b0;
    removing[s] = 1'b1;
    @(negedge clk);
    sess_cmd_valid = 1'b0;
  endtask

  // the retransmit manager completes a removal
  task automatic release_removed(input int s);
    @(negedge clk);
    release_valid = 1'b1;
    release_session = sess_t'(s);
    installed[s] = 1'b0;
    removing[s] = 1'b0;
    @(negedge clk);
    release_valid = 1'b0;
  endtask

  task automatic close_session(input int s);
    @(negedge clk);
    sess_close_valid = 1'b1;
    sess_close = sess_t'(s);
    @(negedge clk);
    sess_close_valid = 1'b0;
  endtask

  // peer opens the window so that the right edge reaches edge_bytes past snd_una
  function automatic void open_window(input int s, input int bytes);
    wnd_upd_t u;
    seq_t edge_new;
    edge_new = snd_una[s] + seq_t'(bytes);
    if (seq_lt(snd_edge[s], edge_new)) begin
      snd_edge[s] = edge_new;
    end
    u.session   = sess_t'(s);
    u.snd_una   = snd_una[s];
    u.snd_wnd   = snd_edge[s] - snd_una[s];
    u.snd_nxt   = snd_nxt[s];
    u.una_moved = 1'b0;
    wnd_fifo.push_back(u);
  endfunction

  task automatic add_hseg(input int s, input int len);
    hseg_t h;
    int slot;
    bit port;
    port = sess_port[s];
    slot = -1;
    while (slot < 0) begin
      for (int k = 0; k < HSEG_SLOTS; k++) begin
        if (!hslot_busy[port][k] && slot < 0) begin
          slot = k;
        end
      end
      if (slot < 0) begin
        @(posedge clk);
      end
    end
    hslot_busy[port][slot] = 1'b1;
    hslot_len[port][slot] = seg_len_t'(len);
    h.port = port;
    h.session = sess_t'(s);
    h.slot = HSEG_SLOT_W'(slot);
    h.len = seg_len_t'(len);
    h.psum = csum_t'($urandom());
    hseg_fifo.push_back(h);
  endtask

  task automatic wait_quiet(input int limit);
    int idle;
    idle = 0;
    while (idle < 60) begin
      @(posedge clk);
      idle++;
      if (enq_fifo.size() != 0 || hseg_fifo.size() != 0 || done_valid || wnd_fifo.size() != 0) begin
        idle = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (frames[p].size() != 0 || tx_req_valid[p] || risk_wait[p].size() != 0
            || risk_shrink_valid[p]) begin
          idle = 0;
        end
      end
      check(limit-- > 0, "traffic did not settle");
    end
  endtask

  // every trigger has reached its final done
  task automatic check_all_final();
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      check(!ent_busy[e] || ent_final[e], $sformatf("entry %0d never finished", e));
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      check(order_list[s].size() == 0, $sformatf(
            "session %0d still expects %0d sends", s, order_list[s].size()));
    end
  endtask

  task automatic set_templates();
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      tpl_info[t].enabled = (t % 17) != 5;
      tpl_info[t].len = TPL_LEN_W'($urandom_range(256, 1));
      tpl_info[t].slots = PATCH_CNT_W'($urandom_range(4, 1));
    end
  endtask

  // cycle and time
  always @(posedge clk) begin
    cycle <= cycle + 1;
    cyc <= cyc_t'(cycle + 1);
    ns_time <= ns_time + ts_t'(NS_STEP);
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // the dedup front takes sent and abort dones on their own ready
  assign done_ready = done.kind inside {DONE_SENT, DONE_ABORT} ? frame_done_ready :
      action_done_ready;

  // A waiting frame done is held. A waiting action done stays until taken
  // or until a frame done takes its place.
  done_t done_last;
  bit done_waited;

  always @(posedge clk) begin
    if (rst_n && done_waited) begin
      check(done_valid && (done == done_last || (!(done_last.kind inside {DONE_SENT, DONE_ABORT})
                                                 && done.kind inside {DONE_SENT, DONE_ABORT})),
            $sformatf("waiting done of entry %0d kind %0d withdrawn", done_last.entry,
                      done_last.kind));
    end
    done_waited = rst_n && done_valid && !done_ready;
    done_last = done;
  end

  // dedup model: status, enqueue and done handling
  always @(posedge clk) begin
    if (!rst_n) begin
      ent_status <= '0;
      enq_valid <= 1'b0;
      frame_done_ready <= 1'b0;
      action_done_ready <= 1'b0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        dedup_step(e);
        if (ent_final[e] && ent_busy[e] && cycle >= ent_free_at[e]) begin
          ent_busy[e] = 1'b0;
        end
      end

      if (enq_valid && plan[enq.entry].fate == FATE_SENT && !plan[enq.entry].unordered) begin
        order_list[enq.session].push_back(int'(enq.entry));
      end
      enq_valid <= 1'b0;
      // the dedup front enqueues an entry after its first busy cycle
      if (enq_fifo.size() != 0 && !enq_hold && ent_status[enq_fifo[0]].busy
          && cycle >= plan[enq_fifo[0]].enq_at && enq_timed(enq_fifo[0])
          && ($urandom_range(99, 0) < 70 || plan[enq_fifo[0]].enq_at != 0
              || plan[enq_fifo[0]].enq_on_abort)) begin
        int e;
        e = enq_fifo.pop_front();
        enq_valid   <= 1'b1;
        enq.entry   <= entry_t'(e);
        enq.session <= sess_t'(plan[e].session);
      end

      if (done_valid && done_ready) begin
        int e;
        e = int'(done.entry);
        risk_done_seen(done);
        check(ent_busy[e] && !ent_final[e], $sformatf("done for idle entry %0d", e));
        check(commit_wait[e] == (done.kind inside {DONE_SENT, DONE_RETIRE}),
              $sformatf("entry %0d commit wait %0b at a done of kind %0d", e, commit_wait[e],
                        done.kind));
        case (done.kind)
          DONE_SENT: begin
            check(plan[e].fate == FATE_SENT, $sformatf("entry %0d sent, fate %0d", e, plan[e].fate
                  ));
            check(copy_view(e, int'(done.copy)).vrd_good, "sent copy not good");
            check(
                done.seq == sent_seq[e] && done.ts_order == sent_ts[e]
                  && int'(done.port) == sent_port[e],
                "sent done sequence, time or port");
            sent_count++;
          end
          DONE_RETIRE: begin
            if (plan[e].stale_ok && done.outcome == OUT_STALE) begin
              plan[e].fate = FATE_RETIRE;
              plan[e].outcome = OUT_STALE;
            end
            if (done.outcome == OUT_STALE) begin
              int age;
              age = int'(cyc - cyc_t'(copy_arrival(e, int'(done.copy))));
              check(age + 2 > sess_deadline[ent_status[e].session], $sformatf(
                    "entry %0d retired stale %0d cycles after its arrival, deadline %0d",
                    e,
                    age,
                    sess_deadline[ent_status[e].session]
                    ));
            end
            check(plan[e].fate == FATE_RETIRE && plan[e].outcome == done.outcome, $sformatf(
                  "entry %0d retired %s, expected fate %0d %s",
                  e,
                  done.outcome.name(),
                  plan[e].fate,
                  plan[e].outcome.name()
                  ));
            check(copy_view(e, int'(done.copy)).vrd_good && done.copy == ent_active[e],
                  "retire before a good verdict of the active copy");
            check(
                done.ts_order >= ts_t'(NS_STEP * (done.copy ? plan[e].verdict1 : plan[e].verdict0))
                  && done.ts_order <= ns_time,
                $sformatf(
                "entry %0d retired with decision time %0d, verdict at %0d, now %0d",
                e,
                done.ts_order,
                NS_STEP * (done.copy ? plan[e].verdict1 : plan[e].verdict0),
                ns_time
                ));
            retire_count[done.outcome]++;
          end
          DONE_UNLINK: begin
            check(plan[e].fate == FATE_UNLINK && ent_dead[e], $sformatf("entry %0d unlinked", e));
            unlink_count++;
          end
          default: begin
            check(ent_aborts[e] > 0, $sformatf("abort of entry %0d not seen at the mac", e));
            ent_aborts[e]--;
            abort_count++;
          end
        endcase
        if (done.kind != DONE_ABORT) begin
          ent_final[e]   = 1'b1;
          ent_free_at[e] = cycle + FREE_DELAY;
          finals++;
        end
      end
      frame_done_ready <= $urandom_range(99, 0) < done_ready_pct;
      action_done_ready <= $urandom_range(99, 0) < action_ready_pct;

      for (int e = 0; e < NUM_ENTRIES; e++) begin
        ent_status[e] <= status_view(e);
        ent_arrival_r[e] <= ent_busy[e] ? cyc_t'(copy_arrival(e, int'(ent_active[e]))) : '0;
      end
    end
  end

  // the dedup front answers an arrival read in the next cycle
  always @(posedge clk) begin
    arrival <= ent_arrival_r[arrival_entry];
  end

  // host segments and their release
  always @(posedge clk) begin
    if (!rst_n) begin
      hseg_valid <= 1'b0;
    end else begin
      if (hseg_valid && hseg_ready) begin
        void'(hseg_fifo.pop_front());
        if (installed[hseg.session] && sess_port[hseg.session] == hseg.port) begin
          order_list[hseg.session].push_back(1000 + int'(hseg.port) * HSEG_SLOTS + int'(hseg.slot));
        end
      end
      hseg_valid <= hseg_fifo.size() != 0;
      if (hseg_fifo.size() != 0) begin
        hseg <= hseg_fifo[0];
      end
      if (hseg_free_valid) begin
        check(hslot_busy[hseg_free.port][hseg_free.slot], "free of an idle host slot");
        hslot_busy[hseg_free.port][hseg_free.slot] = 1'b0;
      end
    end
  end

  // tcp transmit and peer: window updates, acks and retransmit room
  always @(posedge clk) begin
    if (!rst_n) begin
      wnd_upd_valid <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (ack_enable && installed[s] && unacked_end[s].size() != 0 && $urandom_range(
                999, 0
            ) < ack_pct) begin
          while (unacked_end[s].size() != 0) begin
            snd_una[s] = unacked_end[s].pop_front();
            port_free[sess_port[s]] += unacked_blocks[s][0];
            held_blocks[s] -= unacked_blocks[s].pop_front();
          end
          open_window(s, window_bytes);
        end
      end
      wnd_upd_valid <= 1'b0;
      if (wnd_fifo.size() != 0) begin
        wnd_upd_valid <= 1'b1;
        wnd_upd <= wnd_fifo.pop_front();
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        free_blocks[p] <= block_cnt_t'(port_free[p]);
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        sess_blocks[s] <= block_cnt_t'(held_blocks[s]);
      end
    end
  end

  // mac model per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    always @(posedge clk) begin
      if (!rst_n) begin
        grant_valid[p] <= 1'b0;
        tx_start[p] <= 1'b0;
        tx_commit[p] <= 1'b0;
        tx_done_valid[p] <= 1'b0;
      end else begin
        int new_count;
        grant_valid[p] <= 1'b0;
        tx_start[p] <= 1'b0;
        tx_commit[p] <= 1'b0;
        tx_done_valid[p] <= 1'b0;

        // grants this cycle
        if (grant_valid[p]) begin
          frame_t f;
          f = '{default: 0};
          f.is_new = grant[p].class_id == CLS_NEW;
          f.start_at = cycle + (tight_wire ? 1 : $urandom_range(3, 1));
          if (f.is_new) begin
            tx_req_t r;
            int s;
            int blocks;
            r = tx_req[p];
            f.req = r;
            s = int'(r.session);
            blocks = blocks_of(int'(r.len));
            f.doomed = doom_next_grant[s];
            doom_next_grant[s] = 1'b0;
            check(tx_req_valid[p], "grant without an offer");
            check(installed[s] && sess_port[s] == p, "offer for a session not on this port");
            check(f.doomed || r.seq == model_issue[s], $sformatf(
                  "session %0d seq %0h, expected %0h", s, r.seq, model_issue[s]));
            check(seq_le(r.seq + seq_t'(r.len), snd_edge[s]), "segment beyond the send window");
            check(blocks <= port_free[p] && held_blocks[s] + blocks <= block_cap[s],
                  "segment without retransmit room");
            if (r.is_hseg) begin
              check(r.len == hslot_len[p][r.hslot], "host segment length");
            end else begin
              int e;
              e = int'(r.entry);
              if (first_grant[e] < 0) begin
                first_grant[e] = cycle;
              end
              check(ent_busy[e] && !ent_final[e], "offer of an idle entry");
              check(int'(r.len) == int'(tpl_info[r.copy?plan[e].tpl1 : plan[e].tpl].len),
                    "order length is not the template's");
              // the active copy may switch between the pick and the grant
              check(int'(r.tpl) == (r.copy ? plan[e].tpl1 : plan[e].tpl)
                    && (r.copy == ent_active[e] || ent_switched[e]), "order template or copy");
              check(spec_en || copy_view(e, int'(r.copy)).vrd_good,
                    "store-and-forward issue before a good verdict");

              check(copy_view(e, int'(r.copy)).fields_in, "issue before the fields are in");
            end
            if (!f.doomed) begin
              model_issue[s] += seq_t'(r.len);
            end
            port_free[p] -= blocks;
            held_blocks[s] += blocks;
            grant_log.push_back(s);
          end
          frames[p].push_back(f);
        end

        new_count = 0;
        for (int i = 0; i < frames[p].size(); i++) begin
          if (frames[p][i].is_new) begin
            new_count++;
          end
        end
        if (new_count > max_new_outstanding[p]) begin
          max_new_outstanding[p] = new_count;
        end
        check(frames[p].size() <= 2, "more than two granted frames");

        // the done went out last cycle: settle the frame
        if (tx_done_valid[p]) begin
          frame_t f;
          f = frames[p].pop_front();
          wire_free_at[p] = cycle + 1;
          if (f.is_new) begin
            int s;
            s = int'(f.req.session);
            check(f.fail || !f.doomed, "frame behind a failed frame of its session was sent");
            if (f.fail && !f.doomed) begin
              risk_log_fail(s, f.req.is_hseg ? -1 : int'(f.req.entry));
              if (f.started) begin
                fail_end[s] = f.end_plan;
              end
              // every later frame of the session must follow it off the wire
              model_issue[s] = f.req.seq;
              for (int i = 0; i < frames[p].size(); i++) begin
                if (frames[p][i].is_new && int'(frames[p][i].req.session) == s) begin
                  frames[p][i].doomed = 1'b1;
                end
              end
              if (tx_req_valid[p] && !grant_valid[p] && int'(tx_req[p].session) == s) begin
                doom_next_grant[s] = 1'b1;
              end
            end
            if (f.fail) begin
              port_free[p] += blocks_of(int'(f.req.len));
              held_blocks[s] -= blocks_of(int'(f.req.len));
              if (!f.req.is_hseg && f.started) begin
                ent_aborts[f.req.entry]++;
              end
            end else begin
              int item;
              item = f.req.is_hseg ? 1000 + p * HSEG_SLOTS + int'(f.req.hslot) : int'(f.req.entry);
              if (f.req.is_hseg || !plan[f.req.entry].unordered) begin
                check(order_list[s].size() != 0 && order_list[s][0] == item, $sformatf(
                      "session %0d sent %0d out of order", s, item));
                void'(order_list[s].pop_front());
              end
              session_sends[s]++;
              if (!f.req.is_hseg) begin
                risk_frame_sent(p, int'(f.req.entry));
                sent_seq[f.req.entry]  = f.req.seq;
                sent_ts[f.req.entry]   = f.ts;
                sent_port[f.req.entry] = p;
              end
              if (f.req.is_hseg) begin
                hseg_sent++;
              end
              snd_nxt[s] += seq_t'(f.req.len);
              unacked_end[s].push_back(snd_nxt[s]);
              unacked_blocks[s].push_back(blocks_of(int'(f.req.len)));
              wnd_fifo.push_back('{session: sess_t'(s), snd_una: snd_una[s],
                                 snd_wnd: snd_edge[s] - snd_una[s], snd_nxt: snd_nxt[s],
                                 una_moved: 1'b0});
            end
          end
        end

        // Frame on the wire. The start is committed a cycle before the
        // verdict is checked and the start pulse goes out, as the MAC does
        // in its preamble cycle.
        if (frames[p].size() != 0) begin
          frame_t f;
          f = frames[p][0];
          if (!f.started && !f.fail && !f.committed && cycle + 1 >= f.start_at
              && cycle + 1 >= wire_free_at[p]) begin
            tx_commit[p] <= 1'b1;
            f.committed = 1'b1;
            frames[p][0] = f;
          end else if (!f.started && !f.fail && f.committed) begin
            if (f.is_new && wire_vrd[p].known && !wire_vrd[p].good) begin
              tx_done_valid[p] <= 1'b1;
              tx_done[p] <= '{
                  class_id: CLS_NEW,
                  aborted: 1'b0,
                  cancelled: 1'b1,
                  reason: wire_vrd[p].risk ? ABORT_RISK : ABORT_VERDICT
              };
              f.fail   = 1'b1;
              f.end_at = cycle;
            end else begin
              tx_start[p] <= 1'b1;
              if (f.is_new) begin
                risk_start_seen(p, f.req);
              end
              if (f.is_new && !f.req.is_hseg && !copy_view(
                      int'(f.req.entry), int'(f.req.copy)
                  ).vrd_known) begin
                check(int'(status_view(int'(f.req.entry)
                      ).verdict_cyc) + ABORT_CYCLES < cycle + 1 + frame_cycles(int'(f.req.len)),
                      "speculative start with the verdict after the fcs");
              end
              f.started = 1'b1;
              // age of the start character, which is on the pins with the pulse
              if (f.is_new && !f.req.is_hseg) begin
                start_age[f.req.entry] = int'(cyc - cyc_t'(copy_arrival(
                    int'(f.req.entry), int'(f.req.copy)))) + 1;
              end
              f.ts = ns_time + ts_t'(NS_STEP);
              if (f.is_new && cycle >= meas_start && cycle < meas_end) begin
                wire_cycles[p] += frame_cycles(int'(f.req.len)) + MODEL_GAP_CYCLES;
              end
              f.end_at = cycle + (f.is_new ? frame_cycles(int'(f.req.len)) : 20);
              f.end_plan = f.end_at;
              f.fail   = f.is_new && $urandom_range(99, 0) < abort_pct;
              if (f.is_new && !f.req.is_hseg && risk_abort_once[f.req.entry]) begin
                f.fail = 1'b1;
                risk_abort_once[f.req.entry] = 1'b0;
              end
              // a planned failure with more orders of the session queued, so
              // the next frame is offered or granted behind it by its end
              if (f.is_new && fail_pairs > 0 && order_list[f.req.session].size() > 2) begin
                f.fail = 1'b1;
                fail_pairs--;
              end
            end
            frames[p][0] = f;
          end else if (f.started && cycle >= f.end_at && !tx_done_valid[p]) begin
            abort_reason_e reason;
            bit risk_abort;
            risk_abort = 1'b0;
            if (f.is_new) begin
              check(wire_vrd[p].known || f.fail || spec_en, "verdict unknown at the fcs");
              // the good reason of a bad verdict is a late or poison mark
              check(!(wire_vrd[p].known && !wire_vrd[p].good && !wire_vrd[p].risk
                      && wire_vrd[p].reason == VRD_GOOD), $sformatf(
                    "session %0d: started frame marked late or poisoned", f.req.session));
              if (!(wire_vrd[p].known && wire_vrd[p].good)) begin
                f.fail = 1'b1;
                risk_abort = wire_vrd[p].risk;
              end
            end
            reason = risk_abort ? ABORT_RISK : f.fail ? ABORT_UNDERRUN : ABORT_VERDICT;
            tx_done_valid[p] <= 1'b1;
            tx_done[p] <= '{
                class_id: f.is_new ? CLS_NEW : CLS_RETX,
                aborted: f.fail,
                cancelled: 1'b0,
                reason: reason
            };
            f.end_at = NO_CYCLE;
            frames[p][0] = f;
          end
        end

        // A new offer may follow frames of its session still on the wire
        // only when their outcome is certain.
        if (grant_valid[p] && grant[p].class_id == CLS_NEW) begin
          offer_seen[p] = 1'b0;
        end else if (tx_req_valid[p] && !offer_seen[p]) begin
          tx_req_t r;
          bit behind;
          r = tx_req[p];
          offer_seen[p] = 1'b1;
          risk_offer_seen(p, r);
          if (!r.is_hseg && sess_deadline[r.session] != 0) begin
            int age;
            age = int'(cyc - cyc_t'(copy_arrival(int'(r.entry), int'(r.copy))));
            last_offer_age[r.session] = age;
            check(age <= sess_deadline[r.session], $sformatf(
                  "session %0d offered an order %0d cycles after its arrival, deadline %0d",
                  r.session,
                  age,
                  sess_deadline[r.session]
                  ));
          end
          behind = 1'b0;
          for (int i = 0; i < frames[p].size(); i++) begin
            frame_t f;
            f = frames[p][i];
            if (f.is_new && f.req.session == r.session && !f.doomed) begin
              behind = 1'b1;
              check(f.req.is_hseg || copy_view(int'(f.req.entry), int'(f.req.copy)).vrd_good,
                    $sformatf("session %0d issued behind a frame with an open verdict", r.session));
            end
          end
          if (behind) begin
            pipelined[p]++;
          end
        end

        // next grant
        if (frames[p].size() < 2 && !grant_valid[p]) begin
          if (tx_req_valid[p] && $urandom_range(99, 0) < grant_pct) begin
            grant_valid[p] <= 1'b1;
            grant[p].class_id <= CLS_NEW;
          end else if ($urandom_range(999, 0) < other_pct) begin
            grant_valid[p] <= 1'b1;
            grant[p].class_id <= CLS_RETX;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dut.requeue_valid[p] && dut.requeue_pair[p] && dut.append_hit[dut.return_queue[p]]) begin
          return_append_hits++;
        end
        if (dut.end_valid[p] && dut.end_failed[p] && !dut.end_slot[p].req.is_hseg) begin
          end_cycle[dut.end_entry[p]]  = cycle;
          end_cancel[dut.end_entry[p]] = dut.end_cancelled[p];
        end
        if (dut.take_go && !dut.take_linked && dut.return_valid[p] && !dut.end_slot[p].req.is_hseg
            && dut.end_entry[p] == dut.take_entry_r) begin
          take_at_end_hits++;
        end
      end
      if (dut.take_go) begin
        take_cycle[dut.take_entry_r] = cycle;
      end
      for (int q = 0; q < gsk_sched_pkg::NUM_QUEUES; q++) begin
        for (int k = 0; k < gsk_sched_pkg::NUM_POPS; k++) begin
          if (dut.pop_valid[k] && dut.pop_select[k][q] && dut.u_queues.link_r
              && int'(dut.u_queues.len_r[q]) > 2
              && dut.u_queues.second_r[q] == dut.u_queues.link_from_r) begin
            link_pop_hits++;
          end
        end
      end
    end
  end

  `include "tb_sched_tests.svh"

endmodule
