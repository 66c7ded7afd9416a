module gsk_trigger_sched
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                            i_spec_en,
    input logic                            i_risk_en,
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
    output logic  [NUM_SESSIONS-1:0] o_unoffered,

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
    input  logic      [NUM_PORTS-1:0] i_tx_commit,
    input  logic      [NUM_PORTS-1:0] i_tx_done_valid,
    input  tx_done_t  [NUM_PORTS-1:0] i_tx_done,
    output wire_vrd_t [NUM_PORTS-1:0] o_wire_vrd,

    // risk check per port
    output logic         [NUM_PORTS-1:0] o_risk_chk_valid,
    output risk_req_t    [NUM_PORTS-1:0] o_risk_chk,
    input  logic         [NUM_PORTS-1:0] i_risk_vrd_valid,
    input  risk_vrd_t    [NUM_PORTS-1:0] i_risk_vrd,
    output logic         [NUM_PORTS-1:0] o_risk_shrink_valid,
    output risk_shrink_t [NUM_PORTS-1:0] o_risk_shrink,
    input  logic         [NUM_PORTS-1:0] i_risk_shrink_ready,

    output logic [SST_COUNT-1:0] o_stat
);

  import gsk_sched_pkg::*;

  localparam int DONE_ACTION = NUM_PORTS;

  // session table
  logic         [    NUM_SESSIONS-1:0]                   installed_r;
  logic         [    NUM_SESSIONS-1:0]                   closing_r;
  logic         [    NUM_SESSIONS-1:0]                   draining;
  logic         [    NUM_SESSIONS-1:0]                   port_r;
  ent_cnt_t     [    NUM_SESSIONS-1:0]                   entry_cap_r;
  block_cnt_t   [    NUM_SESSIONS-1:0]                   block_cap_r;
  cyc_t         [    NUM_SESSIONS-1:0]                   deadline_r;
  logic                                                  install;
  logic                                                  cmd_r;
  sess_t                                                 cmd_session_r;

  // host segment slots
  seg_len_t     [  NUM_HSEG_NODES-1:0]                   hseg_len_r;
  csum_t        [  NUM_HSEG_NODES-1:0]                   hseg_psum_r;
  logic         [       NUM_PORTS-1:0]                   hseg_sent;
  logic         [       NUM_PORTS-1:0][ HSEG_SLOT_W-1:0] hseg_sent_slot;
  logic                                                  hseg_take;

  // entry bookkeeping
  logic         [     NUM_ENTRIES-1:0]                   stale_r;
  logic         [     NUM_ENTRIES-1:0]                   age_wait;
  logic         [       NUM_PORTS-1:0]                   sent_valid;

  // queues
  logic                                                  append_valid;
  node_t                                                 append_node;
  sess_t                                                 append_session;
  logic                                                  append_entry;
  logic         [        NUM_POPS-1:0]                   pop_valid;
  logic         [        NUM_POPS-1:0][  NUM_QUEUES-1:0] pop_select;
  node_t        [        NUM_POPS-1:0]                   pop_node;
  logic                                                  append_backlog;
  logic         [    NUM_SESSIONS-1:0]                   over_cap;
  logic         [      NUM_QUEUES-1:0]                   append_hit;
  logic         [       NUM_PORTS-1:0]                   return_valid;
  queue_t       [       NUM_PORTS-1:0]                   return_queue;
  node_t        [      NUM_QUEUES-1:0]                   head;
  qlen_t        [      NUM_QUEUES-1:0]                   queue_len;
  queue_t       [       NUM_NODES-1:0]                   node_queue;
  logic         [       NUM_NODES-1:0]                   linked;
  logic         [       NUM_PORTS-1:0]                   return_valid_r;
  sess_t        [       NUM_PORTS-1:0]                   return_session_r;
  node_t        [       NUM_PORTS-1:0]                   return_second_r;
  logic         [       NUM_PORTS-1:0]                   return_pair_r;
  logic         [     NUM_ENTRIES-1:0]                   returning;
  logic         [    NUM_SESSIONS-1:0]                   requeue_hit;
  logic         [       NUM_PORTS-1:0]                   requeue_valid;
  node_t        [       NUM_PORTS-1:0]                   requeue_first;
  logic         [       NUM_PORTS-1:0]                   requeue_pair;
  logic         [       NUM_PORTS-1:0][             1:0] requeue_drop;

  // takeovers to another session
  logic         [     NUM_ENTRIES-1:0]                   on_port_r;
  logic                                                  take_valid_r;
  entry_t                                                take_entry_r;
  queue_t                                                take_from_r;
  logic                                                  take_ready;
  logic                                                  take_go;
  logic                                                  take_linked;
  logic                                                  take_head;
  logic         [    NUM_SESSIONS-1:0]                   take_touch;
  logic                                                  take_late;

  // heads, windows and readiness
  head_info_t   [    NUM_SESSIONS-1:0]                   head_info;
  pick_fact_t   [     NUM_ENTRIES-1:0]                   pick_fact;
  head_kind_e                                            backlog_kind;
  node_why_e    [     NUM_ENTRIES-1:0]                   node_why;
  seq_t         [    NUM_SESSIONS-1:0]                   issue_nxt;
  seq_t         [    NUM_SESSIONS-1:0]                   usable;
  logic         [    NUM_SESSIONS-1:0]                   token_ok;
  logic                                                  upd_valid;
  sess_t                                                 upd_session;
  flight_t      [    NUM_SESSIONS-1:0]                   flight_r;
  logic         [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_uncertain;
  logic         [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_poisoned;
  logic         [    NUM_SESSIONS-1:0]                   uncertain;
  logic         [    NUM_SESSIONS-1:0]                   poisoned;
  logic         [    NUM_SESSIONS-1:0]                   enq_kill;
  logic                                                  enq_send;
  logic         [    NUM_SESSIONS-1:0]                   head_send;
  head_info_t                                            enq_info;
  logic                                                  enq_stale;
  head_info_t   [    NUM_SESSIONS-1:0]                   head_info_nxt;
  logic         [    NUM_SESSIONS-1:0]                   disturb;
  logic         [    NUM_SESSIONS-1:0]                   disturb_r;
  logic         [    NUM_SESSIONS-1:0]                   wnd_blocked_r;
  logic         [    NUM_SESSIONS-1:0]                   cap_wait_r;
  logic         [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] ready_r;
  logic         [      NUM_QUEUES-1:0]                   act_r;

  // per port issue
  logic         [       NUM_PORTS-1:0]                   pick_try;
  logic         [       NUM_PORTS-1:0]                   pick_fire;
  logic         [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_block;
  logic         [    NUM_SESSIONS-1:0]                   failing;
  logic         [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_grant;
  sess_t        [       NUM_PORTS-1:0]                   pick_session;
  node_t        [       NUM_PORTS-1:0]                   pick_node;
  tx_req_t      [       NUM_PORTS-1:0]                   pick_req;
  logic         [       NUM_PORTS-1:0]                   port_hold_r;
  logic         [       NUM_PORTS-1:0]                   issue_valid;
  logic         [       NUM_PORTS-1:0]                   issue_order;
  logic         [       NUM_PORTS-1:0]                   end_valid;
  issue_slot_t  [       NUM_PORTS-1:0]                   end_slot;
  logic         [       NUM_PORTS-1:0]                   end_failed;
  logic         [       NUM_PORTS-1:0]                   end_cancelled;
  logic         [       NUM_PORTS-1:0]                   end_pair;
  logic         [       NUM_PORTS-1:0]                   end_second_issued;
  tx_req_t      [       NUM_PORTS-1:0]                   end_second;
  logic         [       NUM_PORTS-1:0]                   end_commit;
  logic         [       NUM_PORTS-1:0]                   end_rollback;
  sess_t        [       NUM_PORTS-1:0]                   end_session;
  node_t        [       NUM_PORTS-1:0]                   end_node;
  sess_t        [       NUM_PORTS-1:0]                   issue_session;
  seq_t         [       NUM_PORTS-1:0]                   offer_seq;
  seg_len_t     [       NUM_PORTS-1:0]                   offer_len;
  seq_t         [       NUM_PORTS-1:0]                   end_seq;
  entry_t       [       NUM_PORTS-1:0]                   end_entry;

  // risk check
  logic         [       NUM_PORTS-1:0]                   pick_check;
  logic         [       NUM_PORTS-1:0]                   end_dropped;
  logic         [    NUM_SESSIONS-1:0]                   risk_busy;
  logic         [    NUM_SESSIONS-1:0]                   shrink_wait;
  logic         [     NUM_ENTRIES-1:0]                   rejected;
  logic         [     NUM_ENTRIES-1:0]                   reject_copy;
  risk_reason_e [     NUM_ENTRIES-1:0]                   reject_reason;

  // head actions, chosen in one cycle and carried out in the next
  logic         [      NUM_QUEUES-1:0]                   action_grant;
  logic                                                  action_take;
  // verilator lint_off UNUSEDSIGNAL
  // the session and port of an action are read inside its module
  action_t                                               action_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                  action_fire;
  logic                                                  action_counted;

  // done events
  logic         [NUM_DONE_SOURCES-1:0]                   done_push;
  done_t        [NUM_DONE_SOURCES-1:0]                   done_data;
  logic                                                  frame_done_room;
  logic                                                  action_done_room;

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

  // pops, one per port and the head action
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pop_valid[p]  = pick_try[p];
      pop_select[p] = {1'b0, pick_grant[p] & ~pick_block[p]};
      pop_node[p]   = pick_node[p];
    end
    pop_valid[POP_ACTION] = action_fire;
    pop_select[POP_ACTION] = '0;
    pop_select[POP_ACTION][action_r.queue_id] = 1'b1;
    pop_node[POP_ACTION] = action_r.node;
  end

  gsk_sched_requeue u_requeue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_return_valid  (return_valid),
      .i_session       (end_session),
      .i_first         (end_node),
      .i_pair          (end_pair),
      .i_second        (end_second),
      .i_node_queue    (node_queue),
      .o_return_valid  (return_valid_r),
      .o_return_session(return_session_r),
      .o_return_second (return_second_r),
      .o_return_pair   (return_pair_r),
      .o_return_queue  (return_queue),
      .o_requeue_valid (requeue_valid),
      .o_requeue_first (requeue_first),
      .o_requeue_pair  (requeue_pair),
      .o_requeue_drop  (requeue_drop),
      .o_requeue_hit   (requeue_hit),
      .o_returning     (returning)
  );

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

  gsk_sched_append u_append (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ent_status    (i_ent_status),
      .i_enq_valid     (i_enq_valid),
      .i_enq           (i_enq),
      .i_remove_valid  (i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE),
      .i_remove_session(i_sess_cmd.session),
      .i_linked        (linked),
      .i_on_port       (on_port_r),
      .i_returning     (returning),
      .i_node_queue    (node_queue),
      .i_head          (head),
      .i_return_valid  (return_valid_r),
      .i_return_session(return_session_r),
      .i_hseg_valid    (i_hseg_valid),
      .i_hseg          (i_hseg),
      .i_over_cap      (over_cap),
      .i_draining      (draining),
      .o_hseg_ready    (o_hseg_ready),
      .o_hseg_take     (hseg_take),
      .o_append_valid  (append_valid),
      .o_append_node   (append_node),
      .o_append_session(append_session),
      .o_append_entry  (append_entry),
      .o_append_hit    (append_hit),
      .o_take_valid    (take_valid_r),
      .o_take_entry    (take_entry_r),
      .o_take_from     (take_from_r),
      .o_take_ready    (take_ready),
      .o_take_go       (take_go),
      .o_take_linked   (take_linked),
      .o_take_head     (take_head),
      .o_take_touch    (take_touch),
      .o_take_late     (take_late)
  );

  assign append_backlog = append_hit[BACKLOG_QUEUE];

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
      .i_risk_en      (i_risk_en),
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
      .i_rejected     (rejected),
      .i_reject_copy  (reject_copy),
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
      .i_rollback_valid  (return_valid & ~end_dropped),
      .i_rollback_session(end_session),
      .i_rollback_seq    (end_seq),
      .o_upd_valid       (upd_valid),
      .o_upd_session     (upd_session),
      .o_issue_nxt       (issue_nxt),
      .o_usable          (usable),
      .o_token_ok        (token_ok)
  );

  gsk_sched_ready u_ready (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sess_cmd_valid  (i_sess_cmd_valid),
      .i_sess_cmd_session(i_sess_cmd.session),
      .i_cmd_valid       (cmd_r),
      .i_cmd_session     (cmd_session_r),
      .i_sess_close_valid(i_sess_close_valid),
      .i_sess_close      (i_sess_close),
      .i_halt_valid      (i_halt_valid),
      .i_halt            (i_halt),
      .i_release_valid   (i_release_valid),
      .i_release         (i_release),
      .i_pick_try        (pick_try),
      .i_pick_grant      (pick_grant),
      .i_issue_valid     (issue_valid),
      .i_issue_session   (issue_session),
      .i_end_valid       (end_valid),
      .i_end_session     (end_session),
      .i_end_failed      (end_failed),
      .i_commit          (end_commit),
      .i_return_valid    (return_valid_r),
      .i_return_session  (return_session_r),
      .i_return_pair     (return_pair_r),
      .i_upd_valid       (upd_valid),
      .i_upd_session     (upd_session),
      .i_action_take     (action_take),
      .i_action_grant    (action_grant),
      .i_action_valid    (action_r.valid),
      .i_action_queue    (action_r.queue_id),
      .i_action_fire     (action_fire),
      .i_take_valid      (take_valid_r),
      .i_take_touch      (take_touch),
      .i_hseg_valid      (i_hseg_valid),
      .i_hseg_session    (i_hseg.session),
      .i_enq_valid       (i_enq_valid),
      .i_enq_session     (i_enq.session),
      .i_append_backlog  (append_backlog),
      .i_len             (queue_len[NUM_SESSIONS-1:0]),
      .i_over_cap        (over_cap),
      .i_enq_send        (enq_send),
      .i_enq_stale       (enq_stale),
      .i_enq_info        (enq_info),
      .i_head_info_nxt   (head_info_nxt),
      .i_head_send       (head_send),
      .i_head_info       (head_info),
      .i_backlog_kind    (backlog_kind),
      .i_installed       (installed_r),
      .i_closing         (closing_r),
      .i_draining        (draining),
      .i_port            (port_r),
      .i_block_cap       (block_cap_r),
      .i_port_uncertain  (port_uncertain),
      .i_port_poisoned   (port_poisoned),
      .i_risk_busy       (risk_busy),
      .i_shrink_wait     (shrink_wait),
      .i_usable          (usable),
      .i_token_ok        (token_ok),
      .i_free_blocks     (i_free_blocks),
      .i_sess_blocks     (i_sess_blocks),
      .o_failing         (failing),
      .o_uncertain       (uncertain),
      .o_poisoned        (poisoned),
      .o_flight          (flight_r),
      .o_disturb         (disturb),
      .o_disturb_r       (disturb_r),
      .o_enq_kill        (enq_kill),
      .o_ready           (ready_r),
      .o_act             (act_r),
      .o_wnd_blocked     (wnd_blocked_r),
      .o_cap_wait        (cap_wait_r),
      .o_port_hold       (port_hold_r)
  );

  assign o_wnd_blocked = wnd_blocked_r;

  // per port pick and issue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gsk_sched_pick #(
        .PORT(p)
    ) u_pick (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_spec_en          (i_spec_en),
        .i_risk_en          (i_risk_en),
        .i_ready            (ready_r[p]),
        .i_head             (head[NUM_SESSIONS-1:0]),
        .i_head_info        (head_info),
        .i_issue_nxt        (issue_nxt),
        .i_pick_fact        (pick_fact),
        .i_hseg_psum        (hseg_psum_r),
        .i_failing          (failing),
        .i_enq_kill         (enq_kill),
        .i_take_touch       (take_touch),
        .i_port_hold        (port_hold_r[p]),
        .i_done_room        (frame_done_room),
        .o_pick_grant       (pick_grant[p]),
        .o_pick_session     (pick_session[p]),
        .o_pick_node        (pick_node[p]),
        .o_pick             (pick_req[p]),
        .o_pick_block       (pick_block[p]),
        .o_pick_try         (pick_try[p]),
        .o_pick_fire        (pick_fire[p]),
        .o_pick_check       (pick_check[p]),
        .i_risk_vrd_valid   (i_risk_vrd_valid[p]),
        .i_risk_vrd         (i_risk_vrd[p]),
        .o_tx_req_valid     (o_tx_req_valid[p]),
        .o_tx_req           (o_tx_req[p]),
        .i_grant_valid      (i_grant_valid[p]),
        .i_grant            (i_grant[p]),
        .i_tx_start         (i_tx_start[p]),
        .i_tx_commit        (i_tx_commit[p]),
        .i_tx_done_valid    (i_tx_done_valid[p]),
        .i_tx_done          (i_tx_done[p]),
        .i_ns_time          (i_ns_time),
        .i_ent_status       (i_ent_status),
        .i_stale            (stale_r),
        .o_issue_valid      (issue_valid[p]),
        .o_end_valid        (end_valid[p]),
        .o_end              (end_slot[p]),
        .o_end_failed       (end_failed[p]),
        .o_end_cancelled    (end_cancelled[p]),
        .o_end_dropped      (end_dropped[p]),
        .o_end_pair         (end_pair[p]),
        .o_end_second       (end_second[p]),
        .o_end_second_issued(end_second_issued[p]),
        .o_uncertain        (port_uncertain[p]),
        .o_poisoned         (port_poisoned[p]),
        .o_wire_vrd         (o_wire_vrd[p]),
        .o_done_valid       (done_push[p]),
        .o_done             (done_data[p])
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
    assign return_valid[p] = end_rollback[p] && !end_slot[p].poison;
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
      .i_risk_reason (reject_reason),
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

  gsk_sched_done u_done (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_push             (done_push),
      .i_data             (done_data),
      .o_frame_room       (frame_done_room),
      .o_action_room      (action_done_room),
      .o_done_valid       (o_done_valid),
      .i_frame_done_ready (i_frame_done_ready),
      .i_action_done_ready(i_action_done_ready),
      .o_done             (o_done),
      .o_commit_wait      (o_commit_wait)
  );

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

  gsk_sched_risk u_risk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pick_fire   (pick_fire),
      .i_pick_check  (pick_check),
      .i_pick        (pick_req),
      .o_chk_valid   (o_risk_chk_valid),
      .o_chk         (o_risk_chk),
      .i_vrd_valid   (i_risk_vrd_valid),
      .i_vrd         (i_risk_vrd),
      .i_end_valid   (end_valid),
      .i_end_failed  (end_failed),
      .i_end         (end_slot),
      .i_enq_valid   (i_enq_valid),
      .i_enq_entry   (i_enq.entry),
      .o_shrink_valid(o_risk_shrink_valid),
      .o_shrink      (o_risk_shrink),
      .i_shrink_ready(i_risk_shrink_ready),
      .o_busy        (risk_busy),
      .o_unoffered   (o_unoffered),
      .o_shrink_wait (shrink_wait),
      .o_rejected    (rejected),
      .o_reject_copy (reject_copy),
      .o_reason      (reject_reason)
  );

  gsk_sched_stats u_stats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enq_valid     (i_enq_valid),
      .i_issue_valid   (issue_valid),
      .i_issue_order   (issue_order),
      .i_commit        (end_commit),
      .i_rollback      (end_rollback & ~end_dropped),
      .i_retire_valid  (done_push[DONE_ACTION] && done_data[DONE_ACTION].kind == DONE_RETIRE),
      .i_retire_outcome(done_data[DONE_ACTION].outcome),
      .i_wnd_blocked   (wnd_blocked_r),
      .i_cap_wait      (cap_wait_r),
      .o_stat          (o_stat)
  );

`ifndef SYNTHESIS
  action_without_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_fire && action_r.queue_id != queue_t'(BACKLOG_QUEUE)
      |-> flight_r[action_r.queue_id[SESS_W-1:0]] == '0);

  take_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_go && action_fire));

  // a rejected copy is never offered again
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_reject_check
    rejected_copy_not_picked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] && !pick_req[p].is_hseg
        |-> !(rejected[pick_req[p].entry] && reject_copy[pick_req[p].entry] == pick_req[p].copy));
  end

  risk_retire_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_push[DONE_ACTION] && done_data[DONE_ACTION].kind == DONE_RETIRE
      && done_data[DONE_ACTION].outcome == OUT_RISK
      |-> done_data[DONE_ACTION].risk_reason != RISK_NONE
        && rejected[done_data[DONE_ACTION].entry]);

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    head_send_is_send_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_send[s] == (head_info_nxt[s].kind == HEAD_SEND));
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
      return_valid[p] && !end_dropped[p] |-> issue_nxt[end_session[p]] == end_seq[p]
        + seq_t'(end_slot[p].req.len) + (end_second_issued[p] ? seq_t'(end_second[p].len) : '0));

    // an order dropped at its verdict was never issued
    dropped_order_not_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_valid[p] && end_dropped[p] |-> issue_nxt[end_session[p]] == end_seq[p]);

    // a session with a check in flight is held back
    check_in_flight_holds_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] |-> !risk_busy[pick_session[p]]);

    no_action_during_check :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action_fire && action_r.queue_id != queue_t'(BACKLOG_QUEUE)
        |-> !risk_busy[action_r.queue_id[SESS_W-1:0]]);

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

    // a frame is marked unoffered up to the first cycle of its offer
    offer_follows_unoffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_tx_req_valid[p]
    ) |-> o_unoffered[o_tx_req[p].session]);

    issued_frame_is_certain_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid[p] |-> !poisoned[issue_session[p]]);

    cancelled_frame_fails :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid[p] && end_cancelled[p] |-> end_failed[p]);

    ended_frame_was_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid[p] && !end_slot[p].poison |-> flight_r[end_session[p]] != '0);

  end
`endif

endmodule
