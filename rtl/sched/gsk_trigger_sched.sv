module gsk_trigger_sched
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_spec_en,
    input logic [NUM_PORTS-1:0][ENTRY_W:0] i_port_entry_cap,
    input logic [  ENTRY_W-1:0]            i_entry_reserve,
    input cyc_t                            i_cycle,
    input ts_t                             i_ns_time,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,

    // dedup front
    input  logic                          i_enq_valid,
    input  enq_t                          i_enq,
    input  ent_status_t [NUM_ENTRIES-1:0] i_ent_status,
    output entry_t                        o_arrival_entry,
    input  cyc_t                          i_arrival,
    output logic                          o_done_valid,
    input  logic                          i_frame_done_ready,
    input  logic                          i_action_done_ready,
    output done_t                         o_done,
    output logic        [NUM_ENTRIES-1:0] o_commit_wait,

    input tpl_info_t [NUM_TEMPLATES-1:0] i_tpl_info,

    // send state from tcp transmit
    input logic     i_wnd_upd_valid,
    input wnd_upd_t i_wnd_upd,

    // fin or rst seen by tcp receive
    input logic  i_sess_close_valid,
    input sess_t i_sess_close,

    // retry limit and completed removal from the retransmit manager
    input  logic                     i_halt_valid,
    input  sess_t                    i_halt,
    input  logic                     i_release_valid,
    input  sess_t                    i_release,
    output logic  [NUM_SESSIONS-1:0] o_wnd_blocked,

    // templates named by queued orders
    output logic [NUM_TEMPLATES-1:0] o_tpl_held,

    // retransmit buffer room
    input block_cnt_t [NUM_PORTS-1:0]    i_free_blocks,
    input block_cnt_t [NUM_SESSIONS-1:0] i_sess_blocks,

    // host session segments
    input  logic       i_hseg_valid,
    output logic       o_hseg_ready,
    input  hseg_t      i_hseg,
    output logic       o_hseg_free_valid,
    output hseg_free_t o_hseg_free,

    // per port new-segment class
    output logic      [NUM_PORTS-1:0] o_tx_req_valid,
    output tx_req_t   [NUM_PORTS-1:0] o_tx_req,
    input  logic      [NUM_PORTS-1:0] i_grant_valid,
    input  grant_t    [NUM_PORTS-1:0] i_grant,
    input  logic      [NUM_PORTS-1:0] i_tx_start,
    input  logic      [NUM_PORTS-1:0] i_tx_done_valid,
    input  tx_done_t  [NUM_PORTS-1:0] i_tx_done,
    output wire_vrd_t [NUM_PORTS-1:0] o_wire_vrd,

    output logic [SST_COUNT-1:0] o_stat
);

  import gsk_sched_pkg::*;

  localparam int FRAME_COUNT_W = $clog2(FRAME_DONE_DEPTH + 1);
  localparam int ACTION_COUNT_W = $clog2(ACTION_DONE_DEPTH + 1);
  localparam int NEW_COUNT_W = $clog2(ISSUE_SLOTS + 1);
  localparam int DONE_ACTION = NUM_PORTS;
  localparam int TAKE_WAIT_MAX = 6;

  // session table
  logic          [    NUM_SESSIONS-1:0]                   installed_r;
  logic          [    NUM_SESSIONS-1:0]                   closing_r;
  logic          [    NUM_SESSIONS-1:0]                   draining;
  logic          [    NUM_SESSIONS-1:0]                   port_r;
  ent_cnt_t      [    NUM_SESSIONS-1:0]                   entry_cap_r;
  block_cnt_t    [    NUM_SESSIONS-1:0]                   block_cap_r;
  cyc_t          [    NUM_SESSIONS-1:0]                   deadline_r;
  logic                                                   install;
  logic                                                   cmd_r;
  sess_t                                                  cmd_session_r;

  // host segment slots
  seg_len_t      [  NUM_HSEG_NODES-1:0]                   hseg_len_r;
  csum_t         [  NUM_HSEG_NODES-1:0]                   hseg_psum_r;
  logic          [       NUM_PORTS-1:0]                   hseg_sent;
  logic          [       NUM_PORTS-1:0][ HSEG_SLOT_W-1:0] hseg_sent_slot;
  logic                                                   hseg_take;
  node_t                                                  hseg_in_node;

  // entry bookkeeping
  logic          [     NUM_ENTRIES-1:0]                   stale_r;
  logic          [     NUM_ENTRIES-1:0]                   age_wait;
  logic                                                   enq_r;
  logic          [       NUM_PORTS-1:0]                   sent_valid;

  // queues
  logic                                                   append_valid;
  node_t                                                  append_node;
  sess_t                                                  append_session;
  logic                                                   append_entry;
  logic          [        NUM_POPS-1:0]                   pop_valid;
  logic          [        NUM_POPS-1:0][  NUM_QUEUES-1:0] pop_select;
  node_t         [        NUM_POPS-1:0]                   pop_node;
  logic                                                   append_backlog;
  logic          [    NUM_SESSIONS-1:0]                   over_cap;
  logic          [      NUM_QUEUES-1:0]                   append_hit;
  logic          [       NUM_PORTS-1:0]                   return_valid;
  queue_t        [       NUM_PORTS-1:0]                   return_queue;
  node_t         [      NUM_QUEUES-1:0]                   head;
  qlen_t         [      NUM_QUEUES-1:0]                   queue_len;
  queue_t        [       NUM_NODES-1:0]                   node_queue;
  logic          [       NUM_NODES-1:0]                   linked;
  logic          [       NUM_PORTS-1:0]                   return_valid_r;
  sess_t         [       NUM_PORTS-1:0]                   return_session_r;
  node_t         [       NUM_PORTS-1:0]                   return_first_r;
  node_t         [       NUM_PORTS-1:0]                   return_second_r;
  logic          [       NUM_PORTS-1:0]                   return_pair_r;
  logic          [     NUM_ENTRIES-1:0]                   returning;
  logic          [    NUM_SESSIONS-1:0]                   requeue_hit;
  logic          [       NUM_PORTS-1:0]                   requeue_valid;
  node_t         [       NUM_PORTS-1:0]                   requeue_first;
  logic          [       NUM_PORTS-1:0]                   requeue_pair;
  logic          [       NUM_PORTS-1:0][             1:0] requeue_drop;
  queue_t        [        NODE_PAD-1:0]                   node_queue_pad;

  // takeovers to another session
  logic          [     NUM_ENTRIES-1:0]                   on_port_r;
  logic          [     NUM_ENTRIES-1:0]                   take_want;
  logic          [     NUM_ENTRIES-1:0]                   take_next;
  entry_t                                                 take_pick;
  logic                                                   take_valid_r;
  entry_t                                                 take_entry_r;
  queue_t                                                 take_from_r;
  sess_t                                                  take_session_r;
  logic                                                   take_returning;
  logic                                                   take_ready;
  logic                                                   take_go;
  logic                                                   take_linked;
  logic                                                   take_head;
  logic          [    NUM_SESSIONS-1:0]                   take_touch;
  logic          [     NUM_ENTRIES-1:0]                   late_r;
  logic                                                   take_late;

  // heads, windows and readiness
  head_info_t    [    NUM_SESSIONS-1:0]                   head_info;
  pick_fact_t    [     NUM_ENTRIES-1:0]                   pick_fact;
  head_kind_e                                             backlog_kind;
  node_why_e     [     NUM_ENTRIES-1:0]                   node_why;
  seq_t          [    NUM_SESSIONS-1:0]                   issue_nxt;
  seq_t          [    NUM_SESSIONS-1:0]                   usable;
  logic          [    NUM_SESSIONS-1:0]                   token_ok;
  logic                                                   upd_valid;
  sess_t                                                  upd_session;
  flight_t       [    NUM_SESSIONS-1:0]                   flight_r;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_uncertain;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_poisoned;
  logic          [    NUM_SESSIONS-1:0]                   uncertain;
  logic          [    NUM_SESSIONS-1:0]                   poisoned;
  logic          [    NUM_SESSIONS-1:0]                   event_now;
  logic          [    NUM_SESSIONS-1:0]                   event_other;
  logic          [    NUM_SESSIONS-1:0]                   enq_head;
  logic          [    NUM_SESSIONS-1:0]                   enq_head_r;
  logic                                                   enq_stale_r;
  logic          [    NUM_SESSIONS-1:0]                   enq_kill;
  logic                                                   enq_send;
  logic          [    NUM_SESSIONS-1:0]                   head_send;
  // verilator lint_off UNUSEDSIGNAL
  // the kind and copy of the enqueued entry are used inside the head module
  head_info_t                                             enq_info;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                   enq_stale;
  logic          [    NUM_SESSIONS-1:0]                   cap_wait;
  head_info_t    [    NUM_SESSIONS-1:0]                   head_info_nxt;
  logic          [    NUM_SESSIONS-1:0]                   disturb;
  logic          [    NUM_SESSIONS-1:0]                   disturb_r;
  logic          [    NUM_SESSIONS-1:0]                   hold_r;
  logic                                                   backlog_event;
  logic                                                   backlog_hold_r;
  logic          [    NUM_SESSIONS-1:0]                   send_ok;
  logic          [    NUM_SESSIONS-1:0]                   wnd_blocked;
  logic          [    NUM_SESSIONS-1:0]                   wnd_blocked_r;
  logic          [    NUM_SESSIONS-1:0]                   cap_wait_r;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] ready_r;
  logic          [      NUM_QUEUES-1:0]                   act_r;
  logic          [      NUM_QUEUES-1:0]                   act_nxt;

  // per port issue
  logic          [       NUM_PORTS-1:0]                   pick_valid;
  logic          [       NUM_PORTS-1:0]                   pick_try;
  logic          [       NUM_PORTS-1:0]                   pick_fire;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_block;
  logic          [    NUM_SESSIONS-1:0]                   failing;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_grant;
  sess_t         [       NUM_PORTS-1:0]                   pick_session;
  node_t         [       NUM_PORTS-1:0]                   pick_node;
  tx_req_t       [       NUM_PORTS-1:0]                   pick_req;
  logic          [       NUM_PORTS-1:0]                   port_hold_r;
  logic          [       NUM_PORTS-1:0]                   issue_valid;
  logic          [       NUM_PORTS-1:0]                   issue_order;
  logic          [       NUM_PORTS-1:0][ NEW_COUNT_W-1:0] new_count;
  logic          [       NUM_PORTS-1:0]                   end_valid;
  issue_slot_t   [       NUM_PORTS-1:0]                   end_slot;
  logic          [       NUM_PORTS-1:0]                   end_failed;
  logic          [       NUM_PORTS-1:0]                   end_cancelled;
  abort_reason_e [       NUM_PORTS-1:0]                   end_reason;
  logic          [       NUM_PORTS-1:0]                   end_pair;
  logic          [       NUM_PORTS-1:0]                   end_second_issued;
  tx_req_t       [       NUM_PORTS-1:0]                   end_second;
  logic          [       NUM_PORTS-1:0]                   end_commit;
  logic          [       NUM_PORTS-1:0]                   end_rollback;
  sess_t         [       NUM_PORTS-1:0]                   end_session;
  node_t         [       NUM_PORTS-1:0]                   end_node;
  sess_t         [       NUM_PORTS-1:0]                   issue_session;
  seq_t          [       NUM_PORTS-1:0]                   offer_seq;
  seg_len_t      [       NUM_PORTS-1:0]                   offer_len;
  seq_t          [       NUM_PORTS-1:0]                   end_seq;
  entry_t        [       NUM_PORTS-1:0]                   end_entry;

  // head actions, chosen in one cycle and carried out in the next
  logic          [      NUM_QUEUES-1:0]                   action_grant;
  logic                                                   action_take;
  // verilator lint_off UNUSEDSIGNAL
  // the session and port of an action are read inside its module
  action_t                                                action_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                   action_fire;
  logic                                                   action_counted;

  // done events
  logic          [NUM_DONE_SOURCES-1:0]                   done_push;
  done_t         [NUM_DONE_SOURCES-1:0]                   done_data;
  logic                                                   frame_done_valid;
  logic                                                   frame_done_pop;
  done_t                                                  frame_done;
  logic          [   FRAME_COUNT_W-1:0]                   frame_done_count;
  logic                                                   frame_done_room;
  logic                                                   action_done_valid;
  logic                                                   action_done_pop;
  done_t                                                  action_done;
  logic          [  ACTION_COUNT_W-1:0]                   action_done_count;
  logic                                                   action_done_room;
  logic                                                   done_fire;
  logic                                                   frame_done_valid_nxt;
  done_t                                                  frame_done_nxt;
  logic                                                   action_done_valid_nxt;
  done_t                                                  action_done_nxt;
  logic          [     NUM_ENTRIES-1:0]                   commit_wait_r;
  logic          [     NUM_ENTRIES-1:0]                   commit_push;
  logic          [     NUM_ENTRIES-1:0]                   commit_pop;

  // statistics
  logic          [       SST_COUNT-1:0][ STAT_PEND_W-1:0] stat_pend_r;
  logic          [       SST_COUNT-1:0][ STAT_PEND_W-1:0] stat_events;

  assign install = i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL;

  gsk_sched_session u_session (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sess_cmd_valid  (i_sess_cmd_valid),
      .i_sess_cmd        (i_sess_cmd),
      .i_sess_close_valid(i_sess_close_valid),
      .i_sess_close      (i_sess_close),
      .i_halt_valid      (i_halt_valid),
      .i_halt            (i_halt),
      .i_release_valid   (i_release_valid),
      .i_release         (i_release),
      .i_action_pop      (action_fire),
      .i_action_queue    (action_r.queue_id),
      .i_take_valid      (take_go),
      .i_take_session    (take_from_r[SESS_W-1:0]),
      .i_take_head       (take_head),
      .i_take_linked     (take_linked),
      .i_take_late       (take_late),
      .i_commit          (end_commit),
      .i_commit_session  (end_session),
      .i_drop            (requeue_drop),
      .i_drop_session    (return_session_r),
      .i_queue_len       (queue_len[NUM_SESSIONS-1:0]),
      .i_requeue         (requeue_hit),
      .i_flight          (flight_r),
      .o_installed       (installed_r),
      .o_closing         (closing_r),
      .o_draining        (draining),
      .o_port            (port_r),
      .o_entry_cap       (entry_cap_r),
      .o_block_cap       (block_cap_r),
      .o_deadline        (deadline_r),
      .o_cmd             (cmd_r),
      .o_cmd_session     (cmd_session_r)
  );

  // appends in priority order
  assign o_hseg_ready = !i_enq_valid && !take_valid_r;
  assign hseg_take = i_hseg_valid && o_hseg_ready;
  assign hseg_in_node = hseg_node(i_hseg.port, i_hseg.slot);

  always_comb begin
    append_valid = 1'b0;
    append_node = '0;
    append_session = '0;
    append_entry = 1'b0;
    if (i_enq_valid) begin
      append_valid = 1'b1;
      append_node = node_t'(i_enq.entry);
      append_session = i_enq.session;
      append_entry = 1'b1;
    end else if (take_go) begin
      append_valid = 1'b1;
      append_node = node_t'(take_entry_r);
      append_session = take_session_r;
      append_entry = 1'b1;
    end else if (hseg_take) begin
      append_valid = 1'b1;
      append_node = hseg_in_node;
      append_session = i_hseg.session;
    end
  end

  // Queue of the append, decoded per source and session in parallel with the
  // priority choice among the sources. The enqueue is chosen last, so the
  // valid bit passes one multiplexer only.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic enq_to;
      logic other_to;
      enq_to = i_enq.session == sess_t'(s) && !over_cap[s];
      other_to = take_valid_r ? take_ready && take_session_r == sess_t'(s) && !over_cap[s]
                              : i_hseg_valid && i_hseg.session == sess_t'(s);
      append_hit[s] = i_enq_valid ? enq_to : other_to;
    end
    append_hit[BACKLOG_QUEUE] = i_enq_valid ? over_cap[i_enq.session]
                                            : take_ready && over_cap[take_session_r];
  end

  assign append_backlog = append_hit[BACKLOG_QUEUE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_r <= 1'b0;
    end else begin
      enq_r <= i_enq_valid;
    end
  end

  // an entry counts until its order is sent or a head action takes it off
  // its session queue
  assign action_counted = action_fire && action_r.queue_id != queue_t'(BACKLOG_QUEUE)
      && int'(action_r.node) < NUM_ENTRIES && action_r.kind != HEAD_DROP;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sent
    assign sent_valid[p] = end_commit[p] && !end_slot[p].req.is_hseg;
  end

  gsk_sched_entries u_entries (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cycle          (i_cycle),
      .i_port_entry_cap (i_port_entry_cap),
      .i_entry_reserve  (i_entry_reserve),
      .i_install_valid  (install),
      .i_install_session(i_sess_cmd.session),
      .i_install_cap    (i_sess_cmd.cfg.entry_cap),
      .i_installed      (installed_r),
      .i_closing        (closing_r),
      .i_draining       (draining),
      .i_port           (port_r),
      .i_entry_cap      (entry_cap_r),
      .i_deadline       (deadline_r),
      .i_ent_status     (i_ent_status),
      .o_arrival_entry  (o_arrival_entry),
      .i_arrival        (i_arrival),
      .i_enq_valid      (i_enq_valid),
      .i_enq_entry      (i_enq.entry),
      .i_enq_session    (i_enq.session),
      .i_append_valid   (append_valid),
      .i_append_entry   (append_entry),
      .i_append_slot    (append_node[ENTRY_W-1:0]),
      .i_append_session (append_session),
      .i_append_backlog (append_backlog),
      .o_over_cap       (over_cap),
      .i_leave_valid    (action_counted || take_go),
      .i_leave_session  (take_go ? take_from_r[SESS_W-1:0] : action_r.queue_id[SESS_W-1:0]),
      .i_leave_entry    (take_go ? take_entry_r : action_r.node[ENTRY_W-1:0]),
      .i_sent_valid     (sent_valid),
      .i_sent_session   (end_session),
      .i_sent_entry     (end_entry),
      .i_end_valid      (done_push[DONE_ACTION]),
      .i_end_entry      (action_r.node[ENTRY_W-1:0]),
      .o_stale          (stale_r),
      .o_age_wait       (age_wait),
      .o_tpl_held       (o_tpl_held),
      .o_enq_stale      (enq_stale)
  );

  // pops and returns
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pop_valid[p] = pick_try[p];
      pop_select[p] = {1'b0, pick_grant[p] & ~pick_block[p]};
      pop_node[p] = pick_node[p];
      return_valid[p] = end_rollback[p] && !end_slot[p].poison;
      return_queue[p] = queue_t'(return_session_r[p]);
    end

    // A node that a takeover moved to another queue stays there. The check
    // is made in the cycle of the requeue, because a take in the cycle of
    // the frame end can move the very node that returns.
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic keep_first;
      logic keep_second;
      keep_first = node_queue_pad[return_first_r[p]] == return_queue[p];
      keep_second = return_pair_r[p] && node_queue_pad[return_second_r[p]] == return_queue[p];
      requeue_valid[p] = return_valid_r[p] && (keep_first || keep_second);
      requeue_first[p] = keep_first ? return_first_r[p] : return_second_r[p];
      requeue_pair[p] = keep_first && keep_second;
      requeue_drop[p] = return_valid_r[p] ? 2'(!keep_first) + 2'(return_pair_r[p] && !keep_second)
                                          : 2'b00;
    end
    pop_valid[POP_ACTION] = action_fire;
    pop_select[POP_ACTION] = '0;
    pop_select[POP_ACTION][action_r.queue_id] = 1'b1;
    pop_node[POP_ACTION] = action_r.node;
  end

  assign node_queue_pad = (NODE_PAD * QUEUE_W)'(node_queue);

  // Aborted frames go back to their queue one cycle after the frame end, so
  // the end does not reach the take or the queue update.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= '0;
    end else begin
      return_valid_r <= return_valid;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      return_session_r[p] <= end_session[p];
      return_first_r[p] <= end_node[p];
      return_second_r[p] <= end_second[p].is_hseg ? hseg_node(
          1'(p), end_second[p].hslot
      ) : node_t'(end_second[p].entry);
      return_pair_r[p] <= end_pair[p];
    end
  end

  // entries on their way back to a queue
  always_comb begin
    returning = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (return_valid_r[p] && int'(return_first_r[p]) < NUM_ENTRIES) begin
        returning[return_first_r[p][ENTRY_W-1:0]] = 1'b1;
      end
    end
    requeue_hit = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (requeue_valid[p]) begin
        requeue_hit[return_session_r[p]] = 1'b1;
      end
    end
  end

  gsk_sched_queues u_queues (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_append_valid  (append_valid),
      .i_append_node   (append_node),
      .i_append_queue  (queue_t'(append_session)),
      .i_append_backlog(append_backlog),
      .i_append_hit    (append_hit),
      .i_pop_valid     (pop_valid),
      .i_pop_select    (pop_select),
      .i_pop_node      (pop_node),
      .i_return_valid  (requeue_valid),
      .i_return_queue  (return_queue),
      .i_return_first  (requeue_first),
      .i_return_pair   (requeue_pair),
      .i_return_second (return_second_r),
      .i_take_valid    (take_go && take_linked),
      .i_take_node     (node_t'(take_entry_r)),
      .i_take_queue    (take_from_r),
      .o_head          (head),
      .o_len           (queue_len),
      .o_node_queue    (node_queue),
      .o_linked        (linked)
  );

  // Takeovers to another session. The entry leaves its old queue from any
  // place, or its failed frame is left at the port, and it joins the tail of
  // its new session's queue as soon as the append is free. One is chosen
  // per cycle and carried out from a register.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      take_want[e] = i_ent_status[e].busy && !i_ent_status[e].dead
          && (linked[e] || on_port_r[e] || returning[e])
          && node_queue[e] != queue_t'(BACKLOG_QUEUE)
          && node_queue[e] != queue_t'(i_ent_status[e].session);
    end
    take_next = take_want;
    if (take_valid_r) begin
      take_next[take_entry_r] = 1'b0;
    end
    take_pick = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (take_next[e]) begin
        take_pick = entry_t'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
    end else if (!take_valid_r || take_go || !take_want[take_entry_r]) begin
      take_valid_r <= |take_next;
    end
    if (!take_valid_r || take_go || !take_want[take_entry_r]) begin
      take_entry_r   <= take_pick;
      take_from_r    <= node_queue[take_pick];
      take_session_r <= i_ent_status[take_pick].session;
    end
  end

  // A take waits for an enqueue and for a requeue to its old queue, and a
  // head action that meets it is dropped.
  always_comb begin
    take_returning = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      take_returning = take_returning
          || (return_valid_r[p] && queue_t'(return_session_r[p]) == take_from_r);
    end
    take_ready = take_valid_r && take_want[take_entry_r] && !take_returning;
    take_go = take_ready && !i_enq_valid;
    take_linked = linked[node_t'(take_entry_r)];
    take_head = take_linked && head[take_from_r[SESS_W-1:0]] == node_t'(take_entry_r);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      take_touch[s] = take_valid_r && (take_from_r == queue_t'(s) || take_session_r == sess_t'(s));
    end
  end

  // Entries that joined a session queue while its removal was in progress
  // are not in the drain count. A remove counts every entry then in the
  // queue, so it clears their marks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE
            && node_queue[e] == queue_t'(i_sess_cmd.session)) begin
          late_r[e] <= 1'b0;
        end
      end
      if (append_valid && append_entry && !append_backlog) begin
        late_r[append_node[ENTRY_W-1:0]] <= draining[append_session]
            || (i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE
                && i_sess_cmd.session == append_session);
      end
    end
  end

  assign take_late = late_r[take_entry_r] && !(i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE
      && queue_t'(i_sess_cmd.session) == take_from_r);

  // entries with a frame at a port, from the pick to the frame's end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_port_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_valid[p] && !end_slot[p].req.is_hseg) begin
          on_port_r[end_entry[p]] <= 1'b0;
        end
        if (pick_fire[p] && !pick_req[p].is_hseg) begin
          on_port_r[pick_req[p].entry] <= 1'b1;
        end
      end
    end
  end

  gsk_sched_head u_head (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_spec_en      (i_spec_en),
      .i_cycle        (i_cycle),
      .i_ent_status   (i_ent_status),
      .i_tpl_info     (i_tpl_info),
      .i_enq_valid    (i_enq_valid),
      .i_enq_entry    (i_enq.entry),
      .i_enq_session  (i_enq.session),
      .i_head         (head),
      .i_len          (queue_len),
      .i_node_queue   (node_queue),
      .i_hseg_len     (hseg_len_r),
      .i_stale        (stale_r),
      .i_age_wait     (age_wait),
      .i_on_port      (on_port_r),
      .i_installed    (installed_r),
      .i_closing      (closing_r),
      .i_draining     (draining),
      .i_port         (port_r),
      .o_head_info_nxt(head_info_nxt),
      .o_enq_send     (enq_send),
      .o_head_send    (head_send),
      .o_enq_info     (enq_info),
      .o_head_info    (head_info),
      .o_pick_fact    (pick_fact),
      .o_backlog_kind (backlog_kind),
      .o_why          (node_why)
  );

  gsk_sched_window u_window (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_install_valid   (install),
      .i_install_session (i_sess_cmd.session),
      .i_install_cfg     (i_sess_cmd.cfg),
      .i_wnd_upd_valid   (i_wnd_upd_valid),
      .i_wnd_upd         (i_wnd_upd),
      .i_issue_valid     (issue_valid),
      .i_issue_order     (issue_order),
      .i_issue_session   (issue_session),
      .i_issue_seq       (offer_seq),
      .i_issue_len       (offer_len),
      .i_rollback_valid  (return_valid),
      .i_rollback_session(end_session),
      .i_rollback_seq    (end_seq),
      .o_upd_valid       (upd_valid),
      .o_upd_session     (upd_session),
      .o_issue_nxt       (issue_nxt),
      .o_usable          (usable),
      .o_token_ok        (token_ok)
  );

  // sessions with a frame failing in this cycle
  always_comb begin
    failing = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (end_valid[p] && end_failed[p]) begin
        failing[end_session[p]] = 1'b1;
      end
    end
  end

  // frames on the wire per session
  always_comb begin
    uncertain = '0;
    poisoned  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      uncertain = uncertain | port_uncertain[p];
      poisoned  = poisoned | port_poisoned[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        flight_t count;
        count = flight_r[s];
        // a pick counts by its grant bit, with the session's own block
        // applied late, so the frame end does not pass through the pick
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (pick_try[p] && pick_grant[p][s] && !failing[s] && !enq_kill[s] && !take_touch[s]) begin
            count = count + 1'b1;
          end
          if (end_commit[p] && end_session[p] == sess_t'(s)) begin
            count = count - 1'b1;
          end
          // A returned frame counts until its requeue, so a removal in
          // between finds its entry either in flight or on the queue.
          if (return_valid_r[p] && return_session_r[p] == sess_t'(s)) begin
            count = count - 1'b1 - flight_t'(return_pair_r[p]);
          end
        end
        flight_r[s] <= count;
      end
    end
  end

  // Any change to a session holds its ready and action bits low until the
  // queue and the usable window behind them have been updated. The appends
  // other than an enqueue are found per source, with i_enq_valid applied
  // last, as in the append decode.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic hseg_to;
      hseg_to = !take_valid_r && i_hseg_valid && i_hseg.session == sess_t'(s);
      disturb[s] = (i_sess_cmd_valid && i_sess_cmd.session == sess_t'(s))
          || (cmd_r && cmd_session_r == sess_t'(s))
          || (i_sess_close_valid && i_sess_close == sess_t'(s))
          || (i_halt_valid && i_halt == sess_t'(s))
          || (i_release_valid && i_release == sess_t'(s));
      for (int p = 0; p < NUM_PORTS; p++) begin
        disturb[s] = disturb[s] || (pick_try[p] && pick_grant[p][s])
            || (issue_valid[p] && issue_session[p] == sess_t'(s))
            || (end_valid[p] && end_session[p] == sess_t'(s))
            || (return_valid_r[p] && return_session_r[p] == sess_t'(s));
      end
      event_other[s] = disturb[s] || (upd_valid && upd_session == sess_t'(s))
          || (action_take && action_grant[s]) || (action_r.valid && action_r.queue_id == queue_t'(s))
          || take_touch[s] || (!i_enq_valid && hseg_to);
      event_now[s] = event_other[s] || (i_enq_valid && i_enq.session == sess_t'(s));
    end
    backlog_event = append_hit[BACKLOG_QUEUE]
        || (action_take && action_grant[BACKLOG_QUEUE])
        || (action_fire && action_r.queue_id == queue_t'(BACKLOG_QUEUE));
  end

  // An enqueue into an empty queue is its own head in the cycle of the
  // append, so it can be ready one cycle later. Its stale check is
  // registered beside the ready bit and stops the pick instead.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      enq_head[s] = i_enq_valid && i_enq.session == sess_t'(s) && queue_len[s] == '0
          && !over_cap[s] && enq_send && !event_other[s];
    end
  end

  // readiness, a cycle ahead of the pick
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      // the kind, length and blocks are enough here
      head_info_t                 info;
      head_info_t                 last;
      // verilator lint_on UNUSEDSIGNAL
      logic                       active;
      logic                       session_ok;
      logic                       head_ok;
      logic                       enq_ok;
      logic                       last_window;
      logic                       last_port_room;
      logic       [BLOCK_CNT_W:0] last_blocks;

      info = head_info_nxt[s];
      active = installed_r[s] && !closing_r[s] && !draining[s];
      session_ok = !uncertain[s] && !poisoned[s] && !hold_r[s];
      head_ok = head_send[s] && (info.is_hseg || token_ok[s]) && !event_now[s] &&
          fits_window(usable[s], info.len) &&
          fits_blocks(info.blocks, i_free_blocks[port_r[s]], i_sess_blocks[s], block_cap_r[s]);
      enq_ok = enq_head[s] && active && token_ok[s] && fits_window(usable[s], enq_info.len) &&
          fits_blocks(enq_info.blocks, i_free_blocks[port_r[s]], i_sess_blocks[s], block_cap_r[s]);
      send_ok[s] = session_ok && (head_ok || enq_ok);

      // window and cap waits are reported from the registered head
      last = head_info[s];
      last_window = fits_window(usable[s], last.len);
      last_port_room = block_cnt_t'(last.blocks) <= i_free_blocks[port_r[s]];
      last_blocks = (BLOCK_CNT_W + 1)'(i_sess_blocks[s]) + (BLOCK_CNT_W + 1)'(last.blocks);
      wnd_blocked[s] = last.kind == HEAD_SEND && active && !uncertain[s] && !poisoned[s]
          && (last.is_hseg || token_ok[s]) && !last_window && last_port_room
          && last_blocks <= (BLOCK_CNT_W + 1)'(block_cap_r[s]);
      cap_wait[s] = last.kind == HEAD_SEND && active && !uncertain[s] && !poisoned[s]
          && (last.is_hseg || token_ok[s]) && last_window && last_port_room
          && last_blocks > (BLOCK_CNT_W + 1)'(block_cap_r[s]);

      act_nxt[s] = (info.kind == HEAD_RETIRE || info.kind == HEAD_UNLINK || info.kind == HEAD_DROP)
          && !event_now[s] && !hold_r[s] && !poisoned[s] && flight_r[s] == '0;
    end
    act_nxt[BACKLOG_QUEUE] = (backlog_kind == HEAD_RETIRE || backlog_kind == HEAD_UNLINK)
        && !backlog_event && !backlog_hold_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      enq_head_r <= '0;
      enq_stale_r <= 1'b0;
      disturb_r <= '0;
      backlog_hold_r <= 1'b0;
      ready_r <= '0;
      act_r <= '0;
      wnd_blocked_r <= '0;
      cap_wait_r <= '0;
      port_hold_r <= '0;
    end else begin
      hold_r <= event_now;
      enq_head_r <= enq_head;
      enq_stale_r <= enq_stale;
      disturb_r <= disturb;
      backlog_hold_r <= backlog_event;
      act_r <= act_nxt;
      wnd_blocked_r <= wnd_blocked;
      cap_wait_r <= cap_wait;
      port_hold_r <= issue_valid;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          ready_r[p][s] <= send_ok[s] && port_r[s] == 1'(p);
        end
      end
    end
  end

  assign o_wnd_blocked = wnd_blocked_r;

  // the stale check of an enqueue is registered as one bit to keep it off
  // the fan-out to the sessions
  assign enq_kill = enq_stale_r ? enq_head_r : '0;

  // room for every done event that can still arrive
  assign frame_done_room = int'(frame_done_count) <= FRAME_DONE_DEPTH - FRAME_DONE_SPARE;
  assign action_done_room = int'(action_done_count) <= ACTION_DONE_DEPTH - ACTION_DONE_SPARE;

  // per port pick and issue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic       [$clog2(NUM_SESSIONS)-1:0] grant_idx;
    logic                                  can_pick;
    logic                                  behind_failure;
    // verilator lint_off UNUSEDSIGNAL
    // the picked head is read field by field
    head_info_t                            info;
    // verilator lint_on UNUSEDSIGNAL
    seq_t                                  seq;

    gsk_rr_arb #(
        .N(NUM_SESSIONS)
    ) u_pick_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ready_r[p]),
        .i_accept   (pick_try[p]),
        .o_valid    (pick_valid[p]),
        .o_grant    (pick_grant[p]),
        .o_grant_idx(grant_idx)
    );

    // The picked head is selected by the one-hot grant from registered
    // per-session facts. Only the copy, template and patch count of an
    // order are read by its entry index, because they do not reach the
    // ready bit.
    assign pick_session[p] = sess_t'(grant_idx);
    always_comb begin
      pick_node[p] = '0;
      info = '0;
      seq = '0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        pick_node[p] = pick_node[p] | (pick_grant[p][s] ? head[s] : '0);
        info = info | (pick_grant[p][s] ? head_info[s] : '0);
        seq = seq | (pick_grant[p][s] ? issue_nxt[s] : '0);
      end
    end

    // A frame of the session failing now rolls issue_nxt back under the
    // pick, a stale enqueue is not offered, and a queue that a takeover is
    // about to change is not popped. All are applied per session, so the
    // queue pop needs no reduction over the grant.
    assign pick_block[p] = pick_grant[p] & (failing | enq_kill | take_touch);
    assign behind_failure = |(pick_grant[p] & failing);

    assign can_pick = !o_tx_req_valid[p] && int'(new_count[p]) < ISSUE_SLOTS && !port_hold_r[p]
        && frame_done_room;
    assign pick_try[p] = pick_valid[p] && can_pick;
    assign pick_fire[p] = pick_try[p] && !(|pick_block[p]);

    always_comb begin
      pick_req[p] = '0;
      pick_req[p].is_hseg = info.is_hseg;
      pick_req[p].session = pick_session[p];
      pick_req[p].seq = seq;
      pick_req[p].len = info.len;
      if (info.is_hseg) begin
        pick_req[p].hslot = pick_node[p][HSEG_SLOT_W-1:0];
        pick_req[p].hsum  = hseg_psum_r[p*HSEG_SLOTS+int'(pick_node[p][HSEG_SLOT_W-1:0])];
      end else begin
        pick_req[p].entry = pick_node[p][ENTRY_W-1:0];
        pick_req[p].copy = pick_fact[pick_node[p][ENTRY_W-1:0]].copy;
        pick_req[p].tpl = pick_fact[pick_node[p][ENTRY_W-1:0]].tpl;
        pick_req[p].patch_cnt = pick_fact[pick_node[p][ENTRY_W-1:0]].patch_cnt;
      end
    end

    gsk_sched_port u_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_pick_valid       (pick_fire[p]),
        .i_pick             (pick_req[p]),
        .o_tx_req_valid     (o_tx_req_valid[p]),
        .o_tx_req           (o_tx_req[p]),
        .i_grant_valid      (i_grant_valid[p]),
        .i_grant            (i_grant[p]),
        .i_tx_start         (i_tx_start[p]),
        .i_tx_done_valid    (i_tx_done_valid[p]),
        .i_tx_done          (i_tx_done[p]),
        .i_ns_time          (i_ns_time),
        .i_ent_status       (i_ent_status),
        .i_stale            (stale_r),
        .o_issue_valid      (issue_valid[p]),
        .o_new_count        (new_count[p]),
        .o_end_valid        (end_valid[p]),
        .o_end              (end_slot[p]),
        .o_end_failed       (end_failed[p]),
        .o_end_cancelled    (end_cancelled[p]),
        .o_end_reason       (end_reason[p]),
        .o_end_pair         (end_pair[p]),
        .o_end_second       (end_second[p]),
        .o_end_second_issued(end_second_issued[p]),
        .o_uncertain        (port_uncertain[p]),
        .o_poisoned         (port_poisoned[p]),
        .o_wire_vrd         (o_wire_vrd[p])
    );

    assign issue_session[p] = o_tx_req[p].session;
    assign issue_order[p] = !o_tx_req[p].is_hseg;
    assign offer_seq[p] = o_tx_req[p].seq;
    assign offer_len[p] = o_tx_req[p].len;
    assign end_session[p] = end_slot[p].req.session;
    assign end_seq[p] = end_slot[p].req.seq;
    assign end_entry[p] = end_slot[p].req.entry;
    assign end_node[p] = end_slot[p].req.is_hseg ? hseg_node(
        1'(p), end_slot[p].req.hslot
    ) : node_t'(end_slot[p].req.entry);
    assign end_commit[p] = end_valid[p] && !end_failed[p];
    assign end_rollback[p] = end_valid[p] && end_failed[p];

    // A frame cancelled before its start character is rolled back like an
    // aborted one but gives no done event, because only a frame aborted on
    // the wire is reported to the host.
    always_comb begin
      done_push[p] = end_valid[p] && !end_slot[p].req.is_hseg && !end_cancelled[p];
      done_data[p] = '0;
      done_data[p].kind = end_failed[p] ? DONE_ABORT : DONE_SENT;
      done_data[p].entry = end_slot[p].req.entry;
      done_data[p].copy = end_slot[p].req.copy;
      done_data[p].outcome = OUT_SENT;
      done_data[p].abort_reason = end_reason[p];
      done_data[p].port = 1'(p);
      done_data[p].seq = end_slot[p].req.seq;
      done_data[p].ts_order = end_slot[p].ts_order;
    end
  end

  gsk_sched_action u_action (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_request     (act_r),
      .i_done_room   (action_done_room),
      .i_ns_time     (i_ns_time),
      .i_stall       (take_ready),
      .i_head        (head),
      .i_len         (queue_len),
      .i_head_info   (head_info),
      .i_backlog_kind(backlog_kind),
      .i_why         (node_why),
      .i_disturb     (disturb_r),
      .i_disturb_now (disturb),
      .i_ent_status  (i_ent_status),
      .i_installed   (installed_r),
      .i_closing     (closing_r),
      .i_draining    (draining),
      .i_port        (port_r),
      .o_take        (action_take),
      .o_grant       (action_grant),
      .o_action      (action_r),
      .o_fire        (action_fire),
      .o_done_valid  (done_push[DONE_ACTION]),
      .o_done        (done_data[DONE_ACTION])
  );

  // Entries whose commit waits in the done fifo or at the dedup front are
  // exported, so that a later copy of the ID is not taken as a standby copy
  // while the dedup front cannot yet take the commit.
  always_comb begin
    commit_push = '0;
    for (int source = 0; source < NUM_DONE_SOURCES; source++) begin
      if (done_push[source] && done_data[source].kind inside {DONE_SENT, DONE_RETIRE}) begin
        commit_push[done_data[source].entry] = 1'b1;
      end
    end
    commit_pop = '0;
    if (done_fire && o_done.kind inside {DONE_SENT, DONE_RETIRE}) begin
      commit_pop[o_done.entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_wait_r <= '0;
    end else begin
      commit_wait_r <= (commit_wait_r | commit_push) & ~commit_pop;
    end
  end

  assign o_commit_wait = commit_wait_r;

  gsk_sched_done_fifo #(
      .NUM_IN(NUM_PORTS),
      .DEPTH (FRAME_DONE_DEPTH)
  ) u_frame_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push[NUM_PORTS-1:0]),
      .i_data (done_data[NUM_PORTS-1:0]),
      .o_valid(frame_done_valid),
      .i_ready(frame_done_pop),
      .o_data (frame_done),
      .o_count(frame_done_count),

      .o_valid_nxt(frame_done_valid_nxt),
      .o_data_nxt (frame_done_nxt)
  );

  gsk_sched_done_fifo #(
      .NUM_IN(1),
      .DEPTH (ACTION_DONE_DEPTH)
  ) u_action_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push[DONE_ACTION]),
      .i_data (done_data[DONE_ACTION]),
      .o_valid(action_done_valid),
      .i_ready(action_done_pop),
      .o_data (action_done),
      .o_count(action_done_count),

      .o_valid_nxt(action_done_valid_nxt),
      .o_data_nxt (action_done_nxt)
  );

  // A frame done is offered ahead of a waiting action done and takes its
  // place, because the dedup front takes the two kinds on separate readies.
  // The choice is made on the heads of the next cycle and registered, so
  // o_done leaves straight from a register. Behind the clock tree of the
  // whole unit the fifo read mux does not fit in the output budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= frame_done_valid_nxt || action_done_valid_nxt;
    end
    o_done <= frame_done_valid_nxt ? frame_done_nxt : action_done_nxt;
  end
  assign frame_done_pop = frame_done_valid && i_frame_done_ready;
  assign action_done_pop = !frame_done_valid && action_done_valid && i_action_done_ready;
  assign done_fire = frame_done_pop || action_done_pop;

  // host segment slots and their release
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hseg_end
    assign hseg_sent[p] = end_commit[p] && end_slot[p].req.is_hseg;
    assign hseg_sent_slot[p] = end_slot[p].req.hslot;
  end

  gsk_sched_hseg u_hseg (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (hseg_take),
      .i_hseg      (i_hseg),
      .i_sent_valid(hseg_sent),
      .i_sent_slot (hseg_sent_slot),
      .i_drop_valid(action_fire && action_r.kind == HEAD_DROP),
      .i_drop_node (action_r.node[HSEG_NODE_W-1:0]),
      .o_len       (hseg_len_r),
      .o_psum      (hseg_psum_r),
      .o_free_valid(o_hseg_free_valid),
      .o_free      (o_hseg_free)
  );

  // statistics, spread over later cycles when several land at once
  always_comb begin
    stat_events = '0;
    stat_events[SST_ENQ] = STAT_PEND_W'(enq_r);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (issue_valid[p]) begin
        if (o_tx_req[p].is_hseg) begin
          stat_events[SST_HSEG_ISSUE] = stat_events[SST_HSEG_ISSUE] + 1'b1;
        end else begin
          stat_events[SST_ISSUE] = stat_events[SST_ISSUE] + 1'b1;
        end
      end
      stat_events[SST_COMMIT]   = stat_events[SST_COMMIT] + STAT_PEND_W'(end_commit[p]);
      stat_events[SST_ROLLBACK] = stat_events[SST_ROLLBACK] + STAT_PEND_W'(end_rollback[p]);
    end
    if (done_push[DONE_ACTION] && done_data[DONE_ACTION].kind == DONE_RETIRE) begin
      case (done_data[DONE_ACTION].outcome)
        OUT_BACKLOG: stat_events[SST_BACKLOG] = STAT_PEND_W'(1);
        OUT_STALE: stat_events[SST_STALE] = STAT_PEND_W'(1);
        OUT_MALFORMED: stat_events[SST_MALFORMED] = STAT_PEND_W'(1);
        OUT_NO_SESSION: stat_events[SST_NO_SESSION] = STAT_PEND_W'(1);
        OUT_TPL_DISABLED: stat_events[SST_TPL_DISABLED] = STAT_PEND_W'(1);
        default: ;
      endcase
    end
    stat_events[SST_WND_BLOCK] = STAT_PEND_W'(|wnd_blocked_r);
    stat_events[SST_CAP_WAIT]  = STAT_PEND_W'(|cap_wait_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_pend_r <= '0;
    end else begin
      for (int i = 0; i < SST_COUNT; i++) begin
        stat_pend_r[i] <= stat_pend_r[i] + stat_events[i] - STAT_PEND_W'(stat_pend_r[i] != '0);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SST_COUNT; i++) begin
      o_stat[i] = stat_pend_r[i] != '0;
    end
  end

`ifndef SYNTHESIS
  commit_wait_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_push & commit_wait_r) == '0);

  commit_pop_was_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_pop & ~commit_wait_r) == '0);

  frame_done_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done_valid |-> frame_done.kind inside {DONE_SENT, DONE_ABORT});

  action_done_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_done_valid |-> action_done.kind inside {DONE_RETIRE, DONE_UNLINK});

  frame_done_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done_valid && !frame_done_pop |=> o_done_valid && $stable(
      o_done
  ));

  done_is_fifo_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid == (frame_done_valid || action_done_valid)
      && (!o_done_valid || o_done == (frame_done_valid ? frame_done : action_done)));

  action_done_held_or_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !done_fire |=> o_done_valid && ($stable(
      o_done
  ) || frame_done_valid));

  stat_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat_pend_r[SST_COMMIT] < '1 && stat_pend_r[SST_ISSUE] < '1);

  action_without_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_fire && action_r.queue_id != queue_t'(BACKLOG_QUEUE)
      |-> flight_r[action_r.queue_id[SESS_W-1:0]] == '0);

  take_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_go && action_fire));

  take_session_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_go |-> i_ent_status[take_entry_r].session == take_session_r
      && node_queue[take_entry_r] == take_from_r);

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry_check
    // the bound behind the join window of the interface specification
    takeover_joins_soon :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        take_want[e]
    ) |-> ##[1:TAKE_WAIT_MAX] !take_want[e]);
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    head_send_is_send_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_send[s] == (head_info_nxt[s].kind == HEAD_SEND));

    frames_in_flight_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(flight_r[s]) <= ISSUE_SLOTS);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    // a node whose earlier frame is still at a port is not picked again
    never_picked_twice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] && !pick_req[p].is_hseg |-> !on_port_r[pick_req[p].entry]);

    never_behind_uncertain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] |-> !uncertain[pick_session[p]] && !poisoned[pick_session[p]]);

    // the host-segment sum is read from this port's slots only
    picked_host_segment_of_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] && pick_req[p].is_hseg |-> int'(pick_node[p]) >= NUM_ENTRIES + p * HSEG_SLOTS
        && int'(pick_node[p]) < NUM_ENTRIES + (p + 1) * HSEG_SLOTS);

    picked_head_fits_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] |-> !usable[pick_session[p]][SEQ_W-1]
                       && usable[pick_session[p]] >= seq_t'(pick_req[p].len));

    // only the last issued frame of a session, with the poisoned frame
    // granted behind it, can roll back
    rollback_by_aborted_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_valid[p] |-> issue_nxt[end_session[p]] == end_seq[p] + seq_t'(end_slot[p].req.len)
        + (end_second_issued[p] ? seq_t'(end_second[p].len) : '0));

    // no take, head action or pick meets a requeue on its queue
    requeue_alone_on_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_valid_r[p] |-> !(take_go && take_linked && take_from_r == return_queue[p])
        && !(action_fire && action_r.queue_id == return_queue[p]));

    for (genvar k = 0; k < NUM_PORTS; k++) begin : g_requeue_pick
      requeue_not_picked :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        return_valid_r[p] |-> !(pick_try[k] && pick_grant[k][return_session_r[p]]));
    end

    issued_frame_is_certain_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid[p] |-> !poisoned[issue_session[p]]);

    window_wait_is_never_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (wnd_blocked_r & ready_r[p]) == '0);

    cancelled_frame_fails :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid[p] && end_cancelled[p] |-> end_failed[p]);

    ended_frame_was_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid[p] && !end_slot[p].poison |-> flight_r[end_session[p]] != '0);

    // the backlog has no say in the pick
    ready_session_is_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid[p] && g_port[p].can_pick && !g_port[p].behind_failure
        && !(|(pick_grant[p] & (enq_kill | take_touch)))
        |-> pick_fire[p]);
  end
`endif

endmodule
