module gsk_sched_take_env
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter int FEED_GAP = 8,
    localparam int TAKE_WAIT_MAX = 6,
    localparam int RUN_W = $clog2(TAKE_WAIT_MAX + 1),
    localparam int GAP_W = $clog2(FEED_GAP + 1),
    localparam int USED_NODES = NUM_ENTRIES + NUM_PORTS,
    localparam int LEN_W = $clog2(USED_NODES + 1)
) (
    input logic i_clk,

    // dedup front: entry changes, and the feed behind each enqueue and takeover
    input logic                          i_enq_valid,
    input enq_t                          i_enq,
    input logic                          i_enq_feed,
    input ent_status_t [NUM_ENTRIES-1:0] i_status,
    input logic        [NUM_ENTRIES-1:0] i_alloc,
    input logic        [NUM_ENTRIES-1:0] i_free,
    input logic        [NUM_ENTRIES-1:0] i_kill,
    input logic                          i_switch_valid,
    input entry_t                        i_switch_entry,
    input sess_t                         i_switch_session,
    input logic                          i_switch_feed,

    // host segments, in slot 0 of each port
    input logic  i_hseg_valid,
    input hseg_t i_hseg,

    // picks, frame ends and head actions
    input logic   [NUM_SESSIONS-1:0] i_pick,
    input logic   [NUM_SESSIONS-1:0] i_end_valid,
    input logic   [NUM_SESSIONS-1:0] i_end_failed,
    input logic   [   NUM_NODES-1:0] i_linger_end,
    input logic                      i_action_valid,
    input queue_t                    i_action_queue,
    input entry_t                    i_action_entry,

    // the entry caps of the sessions
    input logic [NUM_SESSIONS-1:0] i_over_cap
);

  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [LEN_W-1:0] len_t;

  logic                                            rst_n;
  logic                                            started_r;

  // entries as the dedup front keeps them
  logic        [ NUM_ENTRIES-1:0]                  busy_r;
  logic        [ NUM_ENTRIES-1:0]                  dead_r;
  logic        [ NUM_ENTRIES-1:0]                  active_r;
  logic        [ NUM_ENTRIES-1:0]                  switched_r;
  logic        [ NUM_ENTRIES-1:0]                  enqueued_r;
  logic        [ NUM_ENTRIES-1:0]                  held_r;
  sess_t       [ NUM_ENTRIES-1:0]                  session_r;
  logic        [ NUM_ENTRIES-1:0]                  seen_active_r;
  logic        [ NUM_ENTRIES-1:0]                  switch_feed_r;
  sess_t       [ NUM_ENTRIES-1:0]                  seen_session_r;
  ent_status_t [ NUM_ENTRIES-1:0]                  ent_status;
  gap_t        [   NUM_FEEDS-1:0]                  enq_gap_r;
  gap_t        [   NUM_FEEDS-1:0]                  switch_gap_r;

  // nodes: session queues in order, the backlog, frames at the ports per
  // session oldest first, poisoned frames still at a port, failed frames
  // on their way back
  node_t       [NUM_SESSIONS-1:0][ USED_NODES-1:0] list_r;
  len_t        [NUM_SESSIONS-1:0]                  len_r;
  logic        [ NUM_ENTRIES-1:0]                  backlog_r;
  queue_t      [   NUM_NODES-1:0]                  queue_r;
  node_t       [NUM_SESSIONS-1:0][ISSUE_SLOTS-1:0] flight_r;
  logic        [NUM_SESSIONS-1:0][ISSUE_SLOTS-1:0] flight_copy_r;
  logic        [NUM_SESSIONS-1:0][            1:0] flight_len_r;
  logic        [   NUM_NODES-1:0]                  linger_r;
  logic        [NUM_SESSIONS-1:0]                  return_valid_r;
  node_t       [NUM_SESSIONS-1:0]                  return_first_r;
  node_t       [NUM_SESSIONS-1:0]                  return_second_r;
  logic        [NUM_SESSIONS-1:0]                  return_pair_r;
  logic        [   NUM_PORTS-1:0]                  hseg_held_r;

  node_t       [NUM_SESSIONS-1:0][ USED_NODES-1:0] list_nxt;
  len_t        [NUM_SESSIONS-1:0]                  len_nxt;
  logic        [ NUM_ENTRIES-1:0]                  backlog_nxt;
  queue_t      [   NUM_NODES-1:0]                  queue_nxt;
  node_t       [NUM_SESSIONS-1:0][ISSUE_SLOTS-1:0] flight_nxt;
  logic        [NUM_SESSIONS-1:0][ISSUE_SLOTS-1:0] flight_copy_nxt;
  logic        [NUM_SESSIONS-1:0][            1:0] flight_len_nxt;
  logic        [   NUM_NODES-1:0]                  linger_nxt;
  logic        [ NUM_ENTRIES-1:0]                  leave;
  logic        [   NUM_PORTS-1:0]                  hseg_leave;

  logic        [   NUM_NODES-1:0]                  listed;
  logic        [   NUM_NODES-1:0]                  at_port;
  logic        [NUM_SESSIONS-1:0]                  failing;
  logic        [NUM_SESSIONS-1:0]                  keep_first;
  logic        [NUM_SESSIONS-1:0]                  keep_second;

  // what the take logic does
  logic                                            take_valid;
  entry_t                                          take_entry;
  queue_t                                          take_from;
  sess_t                                           take_session;
  logic                                            take_go;
  logic                                            take_ready;
  logic        [NUM_SESSIONS-1:0]                  take_touch;
  node_t                                           take_node;
  logic                                            append_valid;
  node_t                                           append_node;
  sess_t                                           append_session;
  logic                                            append_backlog;
  logic        [  NUM_QUEUES-1:0]                  append_hit;
  logic        [ NUM_ENTRIES-1:0]                  returning;
  sess_t       [   NUM_PORTS-1:0]                  return_session;
  logic                                            hseg_ready;

  // the property
  logic        [ NUM_ENTRIES-1:0]                  take_want;
  logic        [ NUM_ENTRIES-1:0][      RUN_W-1:0] run_r;

  // reset in the first cycle only
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      ent_status[e] = i_status[e];
      ent_status[e].busy = busy_r[e];
      ent_status[e].dead = dead_r[e];
      ent_status[e].active_copy = active_r[e];
      ent_status[e].session = session_r[e];
    end
  end

  // each session returns its frames on a port of its own
  always_comb begin
    returning = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      return_session[p] = sess_t'(p);
      if (return_valid_r[p] && int'(return_first_r[p]) < NUM_ENTRIES) begin
        returning[return_first_r[p][ENTRY_W-1:0]] = 1'b1;
      end
    end
  end

  // the late marks and the head of a take are not part of the bound
  gsk_sched_append u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_ent_status    (ent_status),
      .i_enq_valid     (i_enq_valid),
      .i_enq           (i_enq),
      .i_remove_valid  (1'b0),
      .i_remove_session('0),
      .i_linked        (listed),
      .i_on_port       (at_port[NUM_ENTRIES-1:0]),
      .i_returning     (returning),
      .i_node_queue    (queue_r),
      .i_head          ('0),
      .i_return_valid  (return_valid_r),
      .i_return_session(return_session),
      .i_hseg_valid    (i_hseg_valid),
      .i_hseg          (i_hseg),
      .i_over_cap      (i_over_cap),
      .i_draining      ('0),
      .o_hseg_ready    (hseg_ready),
      .o_hseg_take     (),
      .o_append_valid  (append_valid),
      .o_append_node   (append_node),
      .o_append_session(append_session),
      .o_append_entry  (),
      .o_append_hit    (append_hit),
      .o_take_valid    (take_valid),
      .o_take_entry    (take_entry),
      .o_take_from     (take_from),
      .o_take_ready    (take_ready),
      .o_take_go       (take_go),
      .o_take_linked   (),
      .o_take_head     (),
      .o_take_touch    (take_touch),
      .o_take_late     ()
  );

  assign append_backlog = append_hit[BACKLOG_QUEUE];
  assign take_node = node_t'(take_entry);
  assign take_want = u_dut.take_want;
  assign take_session = u_dut.take_session_r;

  // dedup front
  always_comb begin
    if (started_r) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        // an entry is allocated when free and freed once the scheduler is
        // done with it
        assume (!i_alloc[e] || !busy_r[e]);
        assume (!i_free[e] || (busy_r[e] && !held_r[e] && !leave[e] && !i_alloc[e]));
        assume (!i_kill[e] || busy_r[e]);
      end

      // enqueued once per allocation, with the active copy's session
      assume (!i_enq_valid || (busy_r[i_enq.entry] && !enqueued_r[i_enq.entry]
              && !held_r[i_enq.entry] && i_enq.session == session_r[i_enq.entry]
              && !i_free[i_enq.entry] && !i_alloc[i_enq.entry]));

      // the active copy turns bad and the other copy takes over, once
      assume (!i_switch_valid || (busy_r[i_switch_entry] && !dead_r[i_switch_entry]
              && !switched_r[i_switch_entry] && !i_free[i_switch_entry]
              && !i_alloc[i_switch_entry] && !i_kill[i_switch_entry]));

      // Each enqueue follows a header event and each takeover a verdict of
      // one feed. The events of a feed are far more than FEED_GAP cycles
      // apart, because payload byte 11 is frame byte 53 or later.
      assume (!i_enq_valid || enq_gap_r[i_enq_feed] == '0);
      assume (!i_switch_valid || switch_gap_r[i_switch_feed] == '0);

      // host segments use slot 0 of each port
      assume (!i_hseg_valid || (i_hseg.slot == '0 && !hseg_held_r[i_hseg.port]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= '0;
      dead_r <= '0;
      switched_r <= '0;
      enqueued_r <= '0;
      held_r <= '0;
      enq_gap_r <= '0;
      switch_gap_r <= '0;
    end else begin
      for (int f = 0; f < NUM_FEEDS; f++) begin
        if (enq_gap_r[f] != '0) begin
          enq_gap_r[f] <= enq_gap_r[f] - 1'b1;
        end
        if (switch_gap_r[f] != '0) begin
          switch_gap_r[f] <= switch_gap_r[f] - 1'b1;
        end
      end
      if (i_enq_valid) begin
        enq_gap_r[i_enq_feed] <= gap_t'(FEED_GAP - 1);
      end
      if (i_switch_valid) begin
        switch_gap_r[i_switch_feed] <= gap_t'(FEED_GAP - 1);
      end

      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_alloc[e]) begin
          busy_r[e] <= 1'b1;
          dead_r[e] <= 1'b0;
          switched_r[e] <= 1'b0;
          enqueued_r[e] <= 1'b0;
          active_r[e] <= i_status[e].active_copy;
          session_r[e] <= i_status[e].session;
        end
        if (i_free[e]) begin
          busy_r[e] <= 1'b0;
        end
        if (i_kill[e]) begin
          dead_r[e] <= 1'b1;
        end
        if (i_switch_valid && i_switch_entry == entry_t'(e)) begin
          switched_r[e] <= 1'b1;
          switch_feed_r[e] <= i_switch_feed;
          active_r[e] <= !active_r[e];
          session_r[e] <= i_switch_session;
        end
        if (leave[e]) begin
          held_r[e] <= 1'b0;
        end
        if (i_enq_valid && i_enq.entry == entry_t'(e)) begin
          enqueued_r[e] <= 1'b1;
          held_r[e] <= 1'b1;
        end
      end
    end
  end

  // the status as the scheduler registered it for the pick
  always_ff @(posedge i_clk) begin
    seen_active_r  <= active_r;
    seen_session_r <= session_r;
  end

  // where every node is
  always_comb begin
    listed  = '0;
    at_port = linger_r;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      listed[e] = backlog_r[e];
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int i = 0; i < USED_NODES; i++) begin
        if (i < int'(len_r[s])) begin
          listed[list_r[s][i]] = 1'b1;
        end
      end
      for (int i = 0; i < ISSUE_SLOTS; i++) begin
        if (i < int'(flight_len_r[s])) begin
          at_port[flight_r[s][i]] = 1'b1;
        end
      end
    end
  end

  // Picks, frame ends, head actions and requeues follow the rules of
  // gsk_trigger_sched. A node whose frame is at a port waits at any head.
  always_comb begin
    if (started_r) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        assume (!i_pick[s] || (len_r[s] != '0 && !at_port[list_r[s][0]]
                && int'(flight_len_r[s]) < ISSUE_SLOTS && !return_valid_r[s] && !take_touch[s]
                && !failing[s]));

        // the ready bit of an order was formed from the status of the cycle
        // before, with the entry on the queue of its session
        if (i_pick[s] && int'(list_r[s][0]) < NUM_ENTRIES) begin
          assume (seen_session_r[list_r[s][0]] == sess_t'(s));
        end
        assume (!i_end_valid[s] || flight_len_r[s] != '0);

        // The old frame of an entry that took over carries the bad copy, and
        // the MAC sends no FCS behind a bad verdict.
        if (i_end_valid[s] && !i_end_failed[s] && int'(flight_r[s][0]) < NUM_ENTRIES) begin
          assume (flight_copy_r[s][0] == active_r[flight_r[s][0]]);
        end
      end
      for (int n = 0; n < NUM_NODES; n++) begin
        assume (!i_linger_end[n] || linger_r[n]);
      end

      // one head action, never beside a ready take, a requeue or a frame of
      // its session, or on a queue that is picked
      if (i_action_valid && int'(i_action_queue) < NUM_SESSIONS) begin
        assume (len_r[i_action_queue] != '0 && !at_port[list_r[i_action_queue][0]]
                && flight_len_r[i_action_queue] == '0 && !return_valid_r[i_action_queue]
                && !i_pick[i_action_queue] && !take_ready);
      end
      if (i_action_valid && int'(i_action_queue) >= NUM_SESSIONS) begin
        assume (i_action_queue == queue_t'(BACKLOG_QUEUE) && backlog_r[i_action_entry]
                && !at_port[i_action_entry] && !take_ready);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      failing[s] = i_end_valid[s] && i_end_failed[s];
      keep_first[s] = queue_r[return_first_r[s]] == queue_t'(s);
      keep_second[s] = return_pair_r[s] && queue_r[return_second_r[s]] == queue_t'(s);
    end
  end

  // model update: take, pops, requeue at the front, append at the tail
  always_comb begin
    list_nxt = list_r;
    len_nxt = len_r;
    backlog_nxt = backlog_r;
    queue_nxt = queue_r;
    flight_nxt = flight_r;
    flight_copy_nxt = flight_copy_r;
    flight_len_nxt = flight_len_r;
    linger_nxt = linger_r & ~i_linger_end;
    leave = '0;
    hseg_leave = '0;

    for (int s = 0; s < NUM_SESSIONS; s++) begin
      // a take leaves from any place of its old queue
      if (take_go && listed[take_node] && queue_r[take_node] == queue_t'(s)) begin
        for (int i = 0; i + 1 < USED_NODES; i++) begin
          if (i >= int'(take_index(s))) begin
            list_nxt[s][i] = list_nxt[s][i+1];
          end
        end
        len_nxt[s] = len_nxt[s] - 1'b1;
      end

      // oldest frame ends, a failure takes the later frame with it
      if (i_end_valid[s] && !i_end_failed[s]) begin
        if (int'(flight_r[s][0]) < NUM_ENTRIES) begin
          leave[flight_r[s][0][ENTRY_W-1:0]] = 1'b1;
        end else begin
          hseg_leave[hseg_port(flight_r[s][0])] = 1'b1;
        end
        flight_nxt[s][0] = flight_r[s][1];
        flight_copy_nxt[s][0] = flight_copy_r[s][1];
        flight_len_nxt[s] = flight_len_r[s] - 1'b1;
      end
      if (failing[s]) begin
        flight_len_nxt[s] = '0;
        if (flight_len_r[s] == 2'd2) begin
          linger_nxt[flight_r[s][1]] = 1'b1;
        end
      end

      // pick and head action pop the head
      if (i_pick[s] || (i_action_valid && i_action_queue == queue_t'(s))) begin
        if (i_pick[s]) begin
          flight_nxt[s][flight_len_nxt[s][0]] = list_r[s][0];
          flight_copy_nxt[s][flight_len_nxt[s][0]] =
              int'(list_r[s][0]) < NUM_ENTRIES ? seen_active_r[list_r[s][0][ENTRY_W-1:0]] : 1'b0;
          flight_len_nxt[s] = flight_len_nxt[s] + 1'b1;
        end else if (int'(list_r[s][0]) < NUM_ENTRIES) begin
          leave[list_r[s][0][ENTRY_W-1:0]] = 1'b1;
        end else begin
          hseg_leave[hseg_port(list_r[s][0])] = 1'b1;
        end
        for (int i = 0; i + 1 < USED_NODES; i++) begin
          list_nxt[s][i] = list_nxt[s][i+1];
        end
        len_nxt[s] = len_nxt[s] - 1'b1;
      end

      // returned nodes still recorded on the session go back to its front
      if (return_valid_r[s] && (keep_first[s] || keep_second[s])) begin
        int back;
        back = keep_first[s] && keep_second[s] ? 2 : 1;
        for (int i = USED_NODES - 1; i >= 0; i--) begin
          if (i >= back) begin
            list_nxt[s][i] = list_nxt[s][i-back];
          end else if (i == 0) begin
            list_nxt[s][i] = keep_first[s] ? return_first_r[s] : return_second_r[s];
          end else begin
            list_nxt[s][i] = return_second_r[s];
          end
        end
        len_nxt[s] = len_nxt[s] + len_t'(back);
      end
    end

    if (i_action_valid && i_action_queue == queue_t'(BACKLOG_QUEUE)) begin
      backlog_nxt[i_action_entry] = 1'b0;
      leave[i_action_entry] = 1'b1;
    end

    if (append_valid && append_backlog) begin
      backlog_nxt[append_node[ENTRY_W-1:0]] = 1'b1;
    end else if (append_valid) begin
      list_nxt[append_session][len_nxt[append_session]] = append_node;
      len_nxt[append_session] = len_nxt[append_session] + 1'b1;
    end
    if (append_valid) begin
      queue_nxt[append_node] = append_backlog ? queue_t'(BACKLOG_QUEUE) : queue_t'(append_session);
    end
  end

  function automatic logic hseg_port(input node_t node);
    return int'(node) >= NUM_ENTRIES + HSEG_SLOTS;
  endfunction

  function automatic len_t take_index(input int s);
    len_t index;
    index = '0;
    for (int i = USED_NODES - 1; i >= 0; i--) begin
      if (i < int'(len_r[s]) && list_r[s][i] == take_node) begin
        index = len_t'(i);
      end
    end
    return index;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      len_r <= '0;
      backlog_r <= '0;
      flight_len_r <= '0;
      linger_r <= '0;
      return_valid_r <= '0;
      hseg_held_r <= '0;
    end else begin
      list_r <= list_nxt;
      len_r <= len_nxt;
      backlog_r <= backlog_nxt;
      queue_r <= queue_nxt;
      flight_r <= flight_nxt;
      flight_copy_r <= flight_copy_nxt;
      flight_len_r <= flight_len_nxt;
      linger_r <= linger_nxt;
      return_valid_r <= failing;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        return_first_r[s]  <= flight_r[s][0];
        return_second_r[s] <= flight_r[s][1];
        return_pair_r[s]   <= flight_len_r[s] == 2'd2;
      end
      hseg_held_r <= hseg_held_r & ~hseg_leave;
      if (i_hseg_valid && hseg_ready) begin
        hseg_held_r[i_hseg.port] <= 1'b1;
      end
    end
  end

  // the waits the bound has to cover
  always_comb begin
    if (started_r) begin
      cover (take_go && int'(run_r[take_node[ENTRY_W-1:0]]) == TAKE_WAIT_MAX - 1);
      cover (take_ready && i_enq_valid);
      cover (take_valid && take_want[take_entry] && !take_ready);
      cover (take_go && at_port[take_node] && !listed[take_node]);
      cover (take_go && listed[take_node] && take_node != list_r[queue_r[take_node][0]][0]);
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        for (int other = e + 1; other < NUM_ENTRIES; other++) begin
          cover (take_want[e] && take_want[other]);
        end
      end
    end
  end

  // Invariants of the model: every node is held in one place, a frame whose
  // node is queued again belongs to an entry that took over, and returned
  // frames have left the port.
  function automatic logic used_node(input node_t node);
    return int'(node) < NUM_ENTRIES || node == hseg_node(1'b0, '0) || node == hseg_node(1'b1, '0);
  endfunction

  function automatic logic node_held(input node_t node);
    if (int'(node) < NUM_ENTRIES) begin
      return held_r[node[ENTRY_W-1:0]] && busy_r[node[ENTRY_W-1:0]];
    end
    return hseg_held_r[hseg_port(node)];
  endfunction

  always_comb begin
    if (started_r) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        assert (int'(len_r[s]) <= USED_NODES);
        assert (int'(flight_len_r[s]) <= ISSUE_SLOTS);
        assert (!return_valid_r[s] || flight_len_r[s] == '0);
        for (int i = 0; i < USED_NODES; i++) begin
          if (i < int'(len_r[s])) begin
            assert (used_node(list_r[s][i]) && node_held(list_r[s][i]));
            assert (queue_r[list_r[s][i]] == queue_t'(s));
            assert (int'(list_r[s][i]) >= NUM_ENTRIES || !backlog_r[list_r[s][i][ENTRY_W-1:0]]);
            for (int j = i + 1; j < USED_NODES; j++) begin
              if (j < int'(len_r[s])) begin
                assert (list_r[s][i] != list_r[s][j]);
              end
            end
            for (int other = s + 1; other < NUM_SESSIONS; other++) begin
              for (int j = 0; j < USED_NODES; j++) begin
                if (j < int'(len_r[other])) begin
                  assert (list_r[s][i] != list_r[other][j]);
                end
              end
            end
          end
        end
        for (int i = 0; i < ISSUE_SLOTS; i++) begin
          if (i < int'(flight_len_r[s])) begin
            assert (used_node(flight_r[s][i]) && node_held(flight_r[s][i]));
            assert (!linger_r[flight_r[s][i]]);
            if (int'(flight_r[s][i]) < NUM_ENTRIES) begin
              assert (switched_r[flight_r[s][i]]
                      || flight_copy_r[s][i] == active_r[flight_r[s][i][ENTRY_W-1:0]]);
              assert (flight_copy_r[s][i] != active_r[flight_r[s][i][ENTRY_W-1:0]]
                      || session_r[flight_r[s][i]] == sess_t'(s));
              assert (listed[flight_r[s][i]] ? queue_r[flight_r[s][i]] != queue_t'(s)
                      && flight_copy_r[s][i] != active_r[flight_r[s][i][ENTRY_W-1:0]]
                      : queue_r[flight_r[s][i]] == queue_t'(s));
            end else begin
              assert (!listed[flight_r[s][i]] && queue_r[flight_r[s][i]] == queue_t'(s));
            end
            for (int other = 0; other < NUM_SESSIONS; other++) begin
              for (int j = 0; j < ISSUE_SLOTS; j++) begin
                if ((other > s || (other == s && j > i)) && j < int'(flight_len_r[other])) begin
                  assert (flight_r[s][i] != flight_r[other][j]);
                end
              end
            end
          end
        end
        if (return_valid_r[s]) begin
          assert (used_node(return_first_r[s]) && node_held(return_first_r[s]));
          assert (!at_port[return_first_r[s]]);
          assert (!listed[return_first_r[s]] || queue_r[return_first_r[s]] != queue_t'(s));
          assert (int'(return_first_r[s]) < NUM_ENTRIES
                  || queue_r[return_first_r[s]] == queue_t'(s));
          if (return_pair_r[s]) begin
            assert (used_node(return_second_r[s]) && node_held(return_second_r[s]));
            assert (return_second_r[s] != return_first_r[s]);
            assert (!listed[return_second_r[s]] || queue_r[return_second_r[s]] != queue_t'(s));
            assert (int'(return_second_r[s]) < NUM_ENTRIES
                    || queue_r[return_second_r[s]] == queue_t'(s));
          end
        end
      end
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        // a queued entry is on the queue of its session until it takes over
        assert (!held_r[e] || switched_r[e] || queue_r[e] == queue_t'(BACKLOG_QUEUE)
                || queue_r[e] == queue_t'(session_r[e]));
        assert (!backlog_r[e] || (held_r[e] && busy_r[e] && queue_r[e] == queue_t'(BACKLOG_QUEUE)));
        assert (!held_r[e] || (busy_r[e] && enqueued_r[e]));
        assert (!at_port[e] || held_r[e]);
      end
      for (int n = 0; n < NUM_NODES; n++) begin
        assert (!linger_r[n] || (used_node(node_t'(n)) && node_held(node_t'(n))));
      end

      // the registered take is that of a wanting entry as it now stands
      if (take_valid && take_want[take_entry]) begin
        assert (take_from == queue_r[take_entry]);
        assert (take_session == session_r[take_entry]);
      end
      // An entry wants a take from the cycle after its takeover until the
      // take, so the gap of the feed behind the takeover counts its wait.
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        assert (!take_want[e] || int'(switch_gap_r[switch_feed_r[e]]) == FEED_GAP - 1 - int'(run_r[e]));
        assert (!take_want[e] || switched_r[e]);
        for (int other = e + 1; other < NUM_ENTRIES; other++) begin
          assert (!(take_want[e] && take_want[other]) || (switch_feed_r[e] != switch_feed_r[other]
                  && run_r[e] != run_r[other]));
        end
        assert (int'(run_r[e]) <= TAKE_WAIT_MAX);
      end
    end
  end

  // takeover_joins_soon: no entry wants a take for more than TAKE_WAIT_MAX
  // cycles in a row
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (!rst_n || !take_want[e]) begin
        run_r[e] <= '0;
      end else if (int'(run_r[e]) < TAKE_WAIT_MAX) begin
        run_r[e] <= run_r[e] + 1'b1;
      end
    end
  end

  always_comb begin
    if (started_r) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        assert (!(take_want[e] && int'(run_r[e]) == TAKE_WAIT_MAX));
      end
    end
  end

endmodule
