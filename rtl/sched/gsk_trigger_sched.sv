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
    output logic                          o_done_valid,
    input  logic                          i_done_ready,
    output done_t                         o_done,

    input tpl_info_t [NUM_TEMPLATES-1:0] i_tpl_info,

    // send state from tcp transmit
    input logic     i_wnd_upd_valid,
    input wnd_upd_t i_wnd_upd,

    // fin or rst seen by tcp receive
    input logic  i_sess_close_valid,
    input sess_t i_sess_close,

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

  localparam int DONE_COUNT_W = $clog2(DONE_FIFO_DEPTH + 1);
  localparam int NEW_COUNT_W = $clog2(ISSUE_SLOTS + 1);
  localparam int ACTION_W = $clog2(NUM_QUEUES);
  localparam int DONE_ACTION = NUM_PORTS;

  // session table
  logic          [    NUM_SESSIONS-1:0]                   installed_r;
  logic          [    NUM_SESSIONS-1:0]                   closing_r;
  qlen_t         [    NUM_SESSIONS-1:0]                   drain_r;
  logic          [    NUM_SESSIONS-1:0]                   draining;
  logic          [    NUM_SESSIONS-1:0]                   port_r;
  ent_cnt_t      [    NUM_SESSIONS-1:0]                   entry_cap_r;
  block_cnt_t    [    NUM_SESSIONS-1:0]                   block_cap_r;
  cyc_t          [    NUM_SESSIONS-1:0]                   deadline_r;
  logic                                                   install;
  logic                                                   remove;

  // host segment slots
  logic          [  NUM_HSEG_NODES-1:0]                   hseg_valid_r;
  seg_len_t      [  NUM_HSEG_NODES-1:0]                   hseg_len_r;
  csum_t         [  NUM_HSEG_NODES-1:0]                   hseg_psum_r;
  logic          [  NUM_HSEG_NODES-1:0]                   hseg_release;
  logic          [  NUM_HSEG_NODES-1:0]                   free_pend_r;
  logic          [  NUM_HSEG_NODES-1:0]                   free_first;
  logic                                                   hseg_take;
  node_t                                                  hseg_in_node;

  // entry bookkeeping
  cyc_t          [     NUM_ENTRIES-1:0]                   expiry_r;
  logic          [     NUM_ENTRIES-1:0]                   expiry_en_r;
  logic          [     NUM_ENTRIES-1:0]                   stale;
  logic          [     NUM_ENTRIES-1:0]                   node_port_r;
  ent_cnt_t      [    NUM_SESSIONS-1:0]                   sess_ent_r;
  ent_cnt_t      [    NUM_SESSIONS-1:0]                   sess_ent_nxt;
  ent_cnt_t      [       NUM_PORTS-1:0]                   port_ent_r;
  ent_cnt_t      [       NUM_PORTS-1:0]                   port_ent_nxt;
  ent_cnt_t                                               total_ent_r;
  ent_cnt_t                                               total_ent_nxt;

  // queues
  logic                                                   append_valid;
  node_t                                                  append_node;
  sess_t                                                  append_session;
  queue_t                                                 append_queue;
  logic                                                   append_capped;
  logic                                                   append_fits;
  logic                                                   append_entry;
  logic          [NUM_DONE_SOURCES-1:0]                   pop_valid;
  queue_t        [NUM_DONE_SOURCES-1:0]                   pop_queue;
  node_t         [      NUM_QUEUES-1:0]                   head;
  qlen_t         [      NUM_QUEUES-1:0]                   queue_len;
  queue_t        [       NUM_NODES-1:0]                   node_queue;

  // heads, windows and readiness
  head_info_t    [    NUM_SESSIONS-1:0]                   head_info;
  head_kind_e                                             backlog_kind;
  seq_t          [    NUM_SESSIONS-1:0]                   issue_nxt;
  seq_t          [    NUM_SESSIONS-1:0]                   usable;
  logic          [    NUM_SESSIONS-1:0]                   token_ok;
  logic          [    NUM_SESSIONS-1:0]                   busy_r;
  logic          [    NUM_SESSIONS-1:0]                   event_now;
  logic          [    NUM_SESSIONS-1:0]                   hold_r;
  logic                                                   backlog_event;
  logic                                                   backlog_hold_r;
  logic          [    NUM_SESSIONS-1:0]                   send_ok;
  logic          [    NUM_SESSIONS-1:0]                   wnd_blocked;
  logic          [    NUM_SESSIONS-1:0]                   wnd_blocked_r;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] ready_r;
  logic          [      NUM_QUEUES-1:0]                   act_r;
  logic          [      NUM_QUEUES-1:0]                   act_nxt;

  // per port issue
  logic          [       NUM_PORTS-1:0]                   pick_valid;
  logic          [       NUM_PORTS-1:0]                   pick_fresh;
  logic          [       NUM_PORTS-1:0]                   pick_fire;
  logic          [       NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_grant;
  sess_t         [       NUM_PORTS-1:0]                   pick_session;
  tx_req_t       [       NUM_PORTS-1:0]                   pick_req;
  logic          [       NUM_PORTS-1:0]                   port_hold_r;
  logic          [       NUM_PORTS-1:0]                   issue_valid;
  logic          [       NUM_PORTS-1:0][ NEW_COUNT_W-1:0] new_count;
  logic          [       NUM_PORTS-1:0]                   end_valid;
  issue_slot_t   [       NUM_PORTS-1:0]                   end_slot;
  logic          [       NUM_PORTS-1:0]                   end_failed;
  abort_reason_e [       NUM_PORTS-1:0]                   end_reason;
  logic          [       NUM_PORTS-1:0]                   end_commit;
  logic          [       NUM_PORTS-1:0]                   end_rollback;
  logic          [       NUM_PORTS-1:0]                   take_valid;
  sess_t         [       NUM_PORTS-1:0]                   end_session;
  seq_t          [       NUM_PORTS-1:0]                   end_seq;
  seg_len_t      [       NUM_PORTS-1:0]                   end_len;
  sess_t         [       NUM_PORTS-1:0]                   issue_session;
  seg_len_t      [       NUM_PORTS-1:0]                   issue_len;

  // head actions
  logic                                                   action_valid;
  logic          [      NUM_QUEUES-1:0]                   action_grant;
  logic          [        ACTION_W-1:0]                   action_idx;
  logic                                                   action_fire;
  logic                                                   action_is_backlog;
  head_kind_e                                             action_kind;
  node_t                                                  action_node;
  // verilator lint_off UNUSEDSIGNAL
  // only the session and the active copy are read
  ent_status_t                                            action_status;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                   move_fire;

  // done events
  logic          [NUM_DONE_SOURCES-1:0]                   done_push;
  done_t         [NUM_DONE_SOURCES-1:0]                   done_data;
  logic          [    DONE_COUNT_W-1:0]                   done_count;
  logic                                                   done_room;

  // statistics
  logic          [       SST_COUNT-1:0][ STAT_PEND_W-1:0] stat_pend_r;
  logic          [       SST_COUNT-1:0][ STAT_PEND_W-1:0] stat_events;

  // session commands
  assign install = i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL;
  assign remove  = i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r <= '0;
      closing_r <= '0;
      drain_r <= '0;
      port_r <= '0;
      entry_cap_r <= '0;
      block_cap_r <= '0;
      deadline_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic popped;
        popped = 1'b0;
        for (int k = 0; k < NUM_DONE_SOURCES; k++) begin
          popped = popped || (pop_valid[k] && pop_queue[k] == queue_t'(s));
        end
        if (popped && draining[s]) begin
          drain_r[s] <= drain_r[s] - 1'b1;
        end
        if (i_sess_close_valid && i_sess_close == sess_t'(s)) begin
          closing_r[s] <= 1'b1;
        end
        if (i_sess_cmd_valid && i_sess_cmd.session == sess_t'(s)) begin
          if (install) begin
            installed_r[s] <= 1'b1;
            closing_r[s] <= 1'b0;
            port_r[s] <= i_sess_cmd.cfg.port;
            entry_cap_r[s] <= i_sess_cmd.cfg.entry_cap;
            block_cap_r[s] <= i_sess_cmd.cfg.block_cap;
            deadline_r[s] <= i_sess_cmd.cfg.deadline;
          end else if (remove) begin
            installed_r[s] <= 1'b0;
            drain_r[s] <= queue_len[s] - qlen_t'(popped);
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      draining[s] = drain_r[s] != '0;
    end
  end

  // appends in priority order
  assign move_fire = action_fire && action_kind == HEAD_MOVE;
  assign o_hseg_ready = !i_enq_valid && !(action_valid && done_room && action_kind == HEAD_MOVE);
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
    end else if (move_fire) begin
      append_valid = 1'b1;
      append_node = action_node;
      append_session = action_status.session;
      append_entry = 1'b1;
    end else if (hseg_take) begin
      append_valid = 1'b1;
      append_node = hseg_in_node;
      append_session = i_hseg.session;
    end
  end

  // caps apply to sessions that can still send
  assign append_capped = append_entry && installed_r[append_session]
      && !closing_r[append_session] && !draining[append_session];
  assign append_fits = sess_ent_r[append_session] < entry_cap_r[append_session]
      && port_ent_r[port_r[append_session]] < i_port_entry_cap[port_r[append_session]]
      && total_ent_r < ent_cnt_t'(NUM_ENTRIES) - ent_cnt_t'(i_entry_reserve);
  assign append_queue = (append_capped && !append_fits) ? queue_t'(BACKLOG_QUEUE)
                                                      : queue_t'(append_session);

  always_ff @(posedge i_clk) begin
    if (append_valid && append_entry) begin
      expiry_r[append_node[ENTRY_W-1:0]] <=
          i_ent_status[append_node[ENTRY_W-1:0]].arrival_cyc + deadline_r[append_session];
      expiry_en_r[append_node[ENTRY_W-1:0]] <= deadline_r[append_session] != '0;
      node_port_r[append_node[ENTRY_W-1:0]] <= port_r[append_session];
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      stale[e] = expiry_en_r[e] && cyc_before(expiry_r[e], i_cycle);
    end
  end

  // entry counts behind the caps
  always_comb begin
    sess_ent_nxt  = sess_ent_r;
    port_ent_nxt  = port_ent_r;
    total_ent_nxt = total_ent_r;
    if (append_valid && append_entry && append_queue != queue_t'(BACKLOG_QUEUE)) begin
      sess_ent_nxt[append_session] = sess_ent_nxt[append_session] + 1'b1;
      port_ent_nxt[port_r[append_session]] = port_ent_nxt[port_r[append_session]] + 1'b1;
      total_ent_nxt = total_ent_nxt + 1'b1;
    end
    for (int k = 0; k < NUM_DONE_SOURCES; k++) begin
      node_t popped;
      popped = head[pop_queue[k]];
      if (pop_valid[k] && pop_queue[k] != queue_t'(BACKLOG_QUEUE)
          && int'(popped) < NUM_ENTRIES) begin
        sess_ent_nxt[pop_queue[k][SESS_W-1:0]] = sess_ent_nxt[pop_queue[k][SESS_W-1:0]] - 1'b1;
        port_ent_nxt[node_port_r[popped[ENTRY_W-1:0]]] =
            port_ent_nxt[node_port_r[popped[ENTRY_W-1:0]]] - 1'b1;
        total_ent_nxt = total_ent_nxt - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_ent_r  <= '0;
      port_ent_r  <= '0;
      total_ent_r <= '0;
    end else begin
      sess_ent_r  <= sess_ent_nxt;
      port_ent_r  <= port_ent_nxt;
      total_ent_r <= total_ent_nxt;
    end
  end

  // pops
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      pop_valid[p] = end_commit[p];
      pop_queue[p] = queue_t'(end_session[p]);
    end
    pop_valid[DONE_ACTION] = action_fire;
    pop_queue[DONE_ACTION] = queue_t'(action_idx);
  end

  gsk_sched_queues u_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append_valid(append_valid),
      .i_append_node (append_node),
      .i_append_queue(append_queue),
      .i_pop_valid   (pop_valid),
      .i_pop_queue   (pop_queue),
      .o_head        (head),
      .o_len         (queue_len),
      .o_node_queue  (node_queue)
  );

  gsk_sched_head u_head (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_spec_en     (i_spec_en),
      .i_cycle       (i_cycle),
      .i_ent_status  (i_ent_status),
      .i_tpl_info    (i_tpl_info),
      .i_head        (head),
      .i_len         (queue_len),
      .i_node_queue  (node_queue),
      .i_hseg_len    (hseg_len_r),
      .i_stale       (stale),
      .i_installed   (installed_r),
      .i_closing     (closing_r),
      .i_draining    (draining),
      .i_port        (port_r),
      .o_head_info   (head_info),
      .o_backlog_kind(backlog_kind)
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
      .i_issue_session   (issue_session),
      .i_issue_len       (issue_len),
      .i_rollback_valid  (end_rollback),
      .i_rollback_session(end_session),
      .i_rollback_seq    (end_seq),
      .i_rollback_len    (end_len),
      .i_take_valid      (take_valid),
      .i_take_session    (end_session),
      .o_issue_nxt       (issue_nxt),
      .o_usable          (usable),
      .o_token_ok        (token_ok)
  );

  // Any change to a session holds its ready and action bits low for two
  // cycles, until the head information and the usable window behind them
  // have been recomputed.
  always_comb begin
    event_now = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      event_now[s] = (append_valid && append_queue == queue_t'(s))
          || (i_wnd_upd_valid && i_wnd_upd.session == sess_t'(s))
          || (i_sess_cmd_valid && i_sess_cmd.session == sess_t'(s))
          || (i_sess_close_valid && i_sess_close == sess_t'(s));
      event_now[s] = event_now[s] || (action_fire && action_grant[s]);
      for (int p = 0; p < NUM_PORTS; p++) begin
        event_now[s] = event_now[s] || (pick_fire[p] && pick_grant[p][s])
            || (end_valid[p] && end_session[p] == sess_t'(s));
      end
    end
    backlog_event = (append_valid && append_queue == queue_t'(BACKLOG_QUEUE))
        || (action_fire && action_is_backlog);
  end

  // readiness, a cycle ahead of the pick
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      // the kind, length and blocks are enough here
      head_info_t                 info;
      // verilator lint_on UNUSEDSIGNAL
      logic                       window_fits;
      logic                       blocks_fit;
      logic       [BLOCK_CNT_W:0] session_blocks;
      info = head_info[s];
      window_fits = !usable[s][SEQ_W-1] && usable[s] >= seq_t'(info.len);
      session_blocks = (BLOCK_CNT_W + 1)'(i_sess_blocks[s]) + (BLOCK_CNT_W + 1)'(info.blocks);
      blocks_fit = block_cnt_t'(info.blocks) <= i_free_blocks[port_r[s]]
          && session_blocks <= (BLOCK_CNT_W + 1)'(block_cap_r[s]);
      send_ok[s] = info.kind == HEAD_SEND && !busy_r[s] && !event_now[s] && !hold_r[s];
      wnd_blocked[s] = send_ok[s] && !window_fits;
      send_ok[s] = send_ok[s] && window_fits && blocks_fit && (info.is_hseg || token_ok[s]);
      act_nxt[s] = (info.kind == HEAD_RETIRE || info.kind == HEAD_UNLINK
                    || info.kind == HEAD_MOVE || info.kind == HEAD_DROP)
          && !busy_r[s] && !event_now[s] && !hold_r[s];
    end
    act_nxt[BACKLOG_QUEUE] = (backlog_kind == HEAD_RETIRE || backlog_kind == HEAD_UNLINK)
        && !backlog_event && !backlog_hold_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      backlog_hold_r <= 1'b0;
      ready_r <= '0;
      act_r <= '0;
      wnd_blocked_r <= '0;
      busy_r <= '0;
      port_hold_r <= '0;
    end else begin
      hold_r <= event_now;
      backlog_hold_r <= backlog_event;
      act_r <= act_nxt;
      wnd_blocked_r <= wnd_blocked;
      port_hold_r <= issue_valid;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          ready_r[p][s] <= send_ok[s] && port_r[s] == 1'(p);
        end
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (end_valid[p] && end_session[p] == sess_t'(s)) begin
            busy_r[s] <= 1'b0;
          end
          if (pick_fire[p] && pick_grant[p][s]) begin
            busy_r[s] <= 1'b1;
          end
        end
      end
    end
  end

  // room for every done event that can still arrive
  assign done_room = int'(done_count) <= DONE_FIFO_DEPTH - DONE_FIFO_SPARE;

  // per port pick and issue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic        [$clog2(NUM_SESSIONS)-1:0] grant_idx;
    logic                                   can_pick;
    // verilator lint_off UNUSEDSIGNAL
    // the picked head is read field by field, and its node index only in part
    node_t                                  node;
    ent_status_t                            status;
    head_info_t                             info;
    // verilator lint_on UNUSEDSIGNAL

    gsk_rr_arb #(
        .N(NUM_SESSIONS)
    ) u_pick_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ready_r[p]),
        .i_accept   (pick_fire[p]),
        .o_valid    (pick_valid[p]),
        .o_grant    (pick_grant[p]),
        .o_grant_idx(grant_idx)
    );

    assign pick_session[p] = sess_t'(grant_idx);
    assign node = head[grant_idx];
    assign status = i_ent_status[node[ENTRY_W-1:0]];
    assign info = head_info[grant_idx];

    // The ready bit is two cycles old, so the entry is checked again here in
    // case the dedup front has switched its copy or dropped it since.
    assign pick_fresh[p] = info.is_hseg || (!status.dead && !status.exact_pend
        && status.session == pick_session[p] && status.active_copy == info.copy
        && status.copy[info.copy].fields_in
        && !(status.copy[info.copy].vrd_known && !status.copy[info.copy].vrd_good));

    assign can_pick = !o_tx_req_valid[p] && int'(new_count[p]) < ISSUE_SLOTS && !port_hold_r[p]
        && done_room;
    assign pick_fire[p] = pick_valid[p] && can_pick && pick_fresh[p];

    always_comb begin
      pick_req[p] = '0;
      pick_req[p].is_hseg = info.is_hseg;
      pick_req[p].session = pick_session[p];
      pick_req[p].seq = issue_nxt[grant_idx];
      pick_req[p].len = info.len;
      if (info.is_hseg) begin
        pick_req[p].hslot = node[HSEG_SLOT_W-1:0];
        pick_req[p].hsum  = hseg_psum_r[node[HSEG_NODE_W-1:0]];
      end else begin
        pick_req[p].entry = node[ENTRY_W-1:0];
        pick_req[p].copy = info.copy;
        pick_req[p].tpl = status.tpl;
        pick_req[p].patch_cnt = status.patch_cnt;
      end
    end

    gsk_sched_port u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_pick_valid   (pick_fire[p]),
        .i_pick         (pick_req[p]),
        .o_tx_req_valid (o_tx_req_valid[p]),
        .o_tx_req       (o_tx_req[p]),
        .i_grant_valid  (i_grant_valid[p]),
        .i_grant        (i_grant[p]),
        .i_tx_start     (i_tx_start[p]),
        .i_tx_done_valid(i_tx_done_valid[p]),
        .i_tx_done      (i_tx_done[p]),
        .i_ns_time      (i_ns_time),
        .i_ent_status   (i_ent_status),
        .o_issue_valid  (issue_valid[p]),
        .o_new_count    (new_count[p]),
        .o_end_valid    (end_valid[p]),
        .o_end          (end_slot[p]),
        .o_end_failed   (end_failed[p]),
        .o_end_reason   (end_reason[p]),
        .o_wire_vrd     (o_wire_vrd[p])
    );

    assign issue_session[p] = o_tx_req[p].session;
    assign issue_len[p] = o_tx_req[p].len;
    assign end_session[p] = end_slot[p].req.session;
    assign end_seq[p] = end_slot[p].req.seq;
    assign end_len[p] = end_slot[p].req.len;
    assign end_commit[p] = end_valid[p] && !end_failed[p];
    assign end_rollback[p] = end_valid[p] && end_failed[p];
    assign take_valid[p] = end_commit[p] && !end_slot[p].req.is_hseg;

    // done event of the frame
    always_comb begin
      done_push[p] = end_valid[p] && !end_slot[p].req.is_hseg;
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

  // head actions
  gsk_rr_arb #(
      .N(NUM_QUEUES)
  ) u_action_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (act_r),
      .i_accept   (action_fire),
      .o_valid    (action_valid),
      .o_grant    (action_grant),
      .o_grant_idx(action_idx)
  );

  assign action_is_backlog = action_grant[BACKLOG_QUEUE];
  assign action_kind = action_is_backlog ? backlog_kind : head_info[action_idx[SESS_W-1:0]].kind;
  assign action_node = head[action_idx];
  assign action_status = i_ent_status[action_node[ENTRY_W-1:0]];
  assign action_fire = action_valid && done_room && !(action_kind == HEAD_MOVE && i_enq_valid);

  always_comb begin
    done_push[DONE_ACTION] = action_fire
        && (action_kind == HEAD_RETIRE || action_kind == HEAD_UNLINK);
    done_data[DONE_ACTION] = '0;
    done_data[DONE_ACTION].kind = action_kind == HEAD_RETIRE ? DONE_RETIRE : DONE_UNLINK;
    done_data[DONE_ACTION].entry = action_node[ENTRY_W-1:0];
    done_data[DONE_ACTION].copy = action_status.active_copy;
    done_data[DONE_ACTION].outcome = action_is_backlog ? OUT_BACKLOG
        : head_info[action_idx[SESS_W-1:0]].outcome;
    done_data[DONE_ACTION].port = port_r[action_idx[SESS_W-1:0]];
  end

  gsk_sched_done_fifo u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push),
      .i_data (done_data),
      .o_valid(o_done_valid),
      .i_ready(i_done_ready),
      .o_data (o_done),
      .o_count(done_count)
  );

  // host segment slots and their release
  always_comb begin
    hseg_release = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (end_commit[p] && end_slot[p].req.is_hseg) begin
        hseg_release[p*HSEG_SLOTS+int'(end_slot[p].req.hslot)] = 1'b1;
      end
    end
    if (action_fire && action_kind == HEAD_DROP) begin
      hseg_release[action_node[HSEG_NODE_W-1:0]] = 1'b1;
    end
    free_first = free_pend_r & ~(free_pend_r - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hseg_valid_r <= '0;
      free_pend_r <= '0;
      o_hseg_free_valid <= 1'b0;
      o_hseg_free <= '0;
    end else begin
      hseg_valid_r <= hseg_valid_r & ~hseg_release;
      if (hseg_take) begin
        hseg_valid_r[hseg_in_node[HSEG_NODE_W-1:0]] <= 1'b1;
      end
      free_pend_r <= (free_pend_r & ~free_first) | hseg_release;
      o_hseg_free_valid <= free_first != '0;
      o_hseg_free <= '0;
      for (int h = 0; h < NUM_HSEG_NODES; h++) begin
        if (free_first[h]) begin
          o_hseg_free.port <= (h / HSEG_SLOTS) != 0;
          o_hseg_free.slot <= HSEG_SLOT_W'(h % HSEG_SLOTS);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hseg_take) begin
      hseg_len_r[hseg_in_node[HSEG_NODE_W-1:0]]  <= i_hseg.len;
      hseg_psum_r[hseg_in_node[HSEG_NODE_W-1:0]] <= i_hseg.psum;
    end
  end

  // statistics, spread over later cycles when several land at once
  always_comb begin
    stat_events = '0;
    stat_events[SST_ENQ] = STAT_PEND_W'(i_enq_valid);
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
    stat_events[SST_WND_BLOCK] = STAT_PEND_W'(|(wnd_blocked & ~wnd_blocked_r));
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
  ent_cnt_t member_total;

  always_comb begin
    member_total = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      member_total = member_total + sess_ent_r[s];
    end
  end

  session_counts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    member_total == total_ent_r && port_ent_r[0] + port_ent_r[1] == total_ent_r);

  total_within_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_ent_r) <= NUM_ENTRIES);

  hseg_slot_free_on_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hseg_take |-> !hseg_valid_r[hseg_in_node[HSEG_NODE_W-1:0]]);

  stat_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat_pend_r[SST_COMMIT] < '1 && stat_pend_r[SST_ISSUE] < '1);

  move_changes_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    move_fire |-> queue_t'(action_status.session) != action_idx);

  action_not_on_busy_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_fire && !action_is_backlog |-> !busy_r[action_idx[SESS_W-1:0]]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    one_frame_per_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] |-> !busy_r[pick_session[p]]);

    picked_head_fits_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_fire[p] |-> !usable[pick_session[p]][SEQ_W-1]
                       && usable[pick_session[p]] >= seq_t'(pick_req[p].len));

    ended_frame_is_session_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_valid[p] |-> busy_r[end_session[p]] && queue_len[end_session[p]] != '0
        && head[end_session[p]] == (end_slot[p].req.is_hseg
           ? hseg_node(
        1'(p), end_slot[p].req.hslot
    ) : node_t'(end_slot[p].req.entry)));

    // the backlog has no say in the pick
    ready_session_is_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid[p] && g_port[p].can_pick && pick_fresh[p] |-> pick_fire[p]);
  end
`endif

endmodule
