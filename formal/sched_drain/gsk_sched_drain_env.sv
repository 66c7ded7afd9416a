module gsk_sched_drain_env
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter int ENTRY_COUNT = 4,
    parameter int NODE_COUNT = 6,
    localparam int FLIGHT_MAX = ISSUE_SLOTS,
    localparam int BACKLOG = NUM_SESSIONS,
    localparam int ID_W = $clog2(NODE_COUNT),
    localparam int LEN_W = $clog2(NODE_COUNT + 1)
) (
    input logic i_clk,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,
    input logic      i_sess_close_valid,
    input sess_t     i_sess_close,
    input logic      i_halt_valid,
    input sess_t     i_halt,
    input logic      i_release_valid,
    input sess_t     i_release,

    // one append a cycle: a fresh node, or a takeover of an entry
    input logic              i_enq_valid,
    input logic   [ID_W-1:0] i_enq_node,
    input queue_t            i_enq_queue,
    input logic              i_take_valid,
    input logic   [ID_W-1:0] i_take_node,
    input queue_t            i_take_queue,

    input logic   [NUM_SESSIONS-1:0] i_pick,
    input logic   [NUM_SESSIONS-1:0] i_end_valid,
    input logic   [NUM_SESSIONS-1:0] i_end_failed,
    input logic                      i_action_valid,
    input queue_t                    i_action_queue,
    input logic   [        ID_W-1:0] i_action_node
);

  typedef logic [ID_W-1:0] id_t;
  typedef logic [LEN_W-1:0] len_t;

  logic                                       rst_n;
  logic                                       started_r;

  // session queues in issue order, the backlog as a set, frames on the
  // wire per session oldest first, and failed frames on their way back
  id_t     [NUM_SESSIONS-1:0][NODE_COUNT-1:0] list_r;
  len_t    [NUM_SESSIONS-1:0]                 len_r;
  logic    [  NODE_COUNT-1:0]                 backlog_r;
  queue_t  [  NODE_COUNT-1:0]                 node_queue_r;
  id_t     [NUM_SESSIONS-1:0][FLIGHT_MAX-1:0] flight_r;
  logic    [NUM_SESSIONS-1:0][           1:0] flight_len_r;
  logic    [NUM_SESSIONS-1:0]                 return_valid_r;
  id_t     [NUM_SESSIONS-1:0]                 return_first_r;
  id_t     [NUM_SESSIONS-1:0]                 return_second_r;
  logic    [NUM_SESSIONS-1:0]                 return_pair_r;
  logic    [ ENTRY_COUNT-1:0]                 late_r;
  id_t     [NUM_SESSIONS-1:0][NODE_COUNT-1:0] list_nxt;
  len_t    [NUM_SESSIONS-1:0]                 len_nxt;
  logic    [  NODE_COUNT-1:0]                 backlog_nxt;
  queue_t  [  NODE_COUNT-1:0]                 node_queue_nxt;
  id_t     [NUM_SESSIONS-1:0][FLIGHT_MAX-1:0] flight_nxt;
  logic    [NUM_SESSIONS-1:0][           1:0] flight_len_nxt;
  logic    [ ENTRY_COUNT-1:0]                 late_nxt;

  // where every node is
  logic    [  NODE_COUNT-1:0]                 listed;
  logic    [  NODE_COUNT-1:0]                 flying;
  logic    [  NODE_COUNT-1:0]                 returning;
  sess_t   [  NODE_COUNT-1:0]                 frame_session;
  logic    [  NODE_COUNT-1:0]                 busy;

  // the inputs of the session table
  logic                                       remove;
  logic                                       append_valid;
  id_t                                        append_node;
  queue_t                                     append_queue;
  queue_t                                     take_from;
  logic                                       take_linked;
  logic                                       take_head;
  logic                                       take_late;
  logic    [NUM_SESSIONS-1:0]                 commit;
  logic    [NUM_SESSIONS-1:0]                 failing;
  logic    [NUM_SESSIONS-1:0]                 keep_first;
  logic    [NUM_SESSIONS-1:0]                 keep_second;
  logic    [NUM_SESSIONS-1:0]                 requeue;
  logic    [NUM_SESSIONS-1:0][           1:0] drop;
  sess_t   [NUM_SESSIONS-1:0]                 port_session;
  qlen_t   [NUM_SESSIONS-1:0]                 queue_len;
  flight_t [NUM_SESSIONS-1:0]                 flight;
  logic    [NUM_SESSIONS-1:0]                 draining;
  id_t                                        action_node;
  id_t     [NUM_SESSIONS-1:0]                 pick_node;
  id_t     [NUM_SESSIONS-1:0]                 commit_node;

  // reset in the first cycle only
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  gsk_sched_session u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_sess_cmd_valid  (i_sess_cmd_valid),
      .i_sess_cmd        (i_sess_cmd),
      .i_sess_close_valid(i_sess_close_valid),
      .i_sess_close      (i_sess_close),
      .i_halt_valid      (i_halt_valid),
      .i_halt            (i_halt),
      .i_release_valid   (i_release_valid),
      .i_release         (i_release),
      .i_action_pop      (i_action_valid),
      .i_action_queue    (i_action_queue),
      .i_take_valid      (i_take_valid),
      .i_take_session    (sess_t'(take_from)),
      .i_take_head       (take_head),
      .i_take_linked     (take_linked),
      .i_take_late       (take_late),
      .i_commit          (commit),
      .i_commit_session  (port_session),
      .i_drop            (drop),
      .i_drop_session    (port_session),
      .i_queue_len       (queue_len),
      .i_requeue         (requeue),
      .i_flight          (flight),
      .o_installed       (),
      .o_closing         (),
      .o_draining        (draining),
      .o_port            (),
      .o_entry_cap       (),
      .o_block_cap       (),
      .o_deadline        (),
      .o_cmd             (),
      .o_cmd_session     ()
  );

  gsk_sched_drain_inv #(
      .SESSION_COUNT(NUM_SESSIONS),
      .NODE_COUNT   (NODE_COUNT),
      .PORT_COUNT   (NUM_SESSIONS),
      .QUEUE_W      (QUEUE_W),
      .COUNT_W      (QLEN_W)
  ) u_inv (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_remove_valid  (remove),
      .i_remove_session(i_sess_cmd.session),
      .i_append_valid  (append_valid),
      .i_append_node   (append_node),
      .i_append_queue  (append_queue),
      .i_pick_valid    (i_pick),
      .i_pick_session  (port_session),
      .i_pick_node     (pick_node),
      .i_action_valid  (i_action_valid),
      .i_action_node   (action_node),
      .i_commit_valid  (commit),
      .i_commit_node   (commit_node),
      .i_return_valid  (return_valid_r),
      .i_return_session(port_session),
      .i_return_first  (return_first_r),
      .i_return_pair   (return_pair_r),
      .i_return_second (return_second_r),
      .i_drain         (u_dut.drain_r)
  );

  // each session ends its frames on a port of its own
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      port_session[s] = sess_t'(s);
    end
  end

  always_comb begin
    listed = backlog_r;
    flying = '0;
    returning = '0;
    frame_session = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int i = 0; i < NODE_COUNT; i++) begin
        if (i < int'(len_r[s])) begin
          listed[list_r[s][i]] = 1'b1;
        end
      end
      for (int i = 0; i < FLIGHT_MAX; i++) begin
        if (i < int'(flight_len_r[s])) begin
          flying[flight_r[s][i]] = 1'b1;
          frame_session[flight_r[s][i]] = sess_t'(s);
        end
      end
      if (return_valid_r[s]) begin
        returning[return_first_r[s]] = 1'b1;
        frame_session[return_first_r[s]] = sess_t'(s);
        if (return_pair_r[s]) begin
          returning[return_second_r[s]] = 1'b1;
          frame_session[return_second_r[s]] = sess_t'(s);
        end
      end
    end
    busy = listed | flying | returning;
  end

  // scheduler glue as in gsk_trigger_sched
  always_comb begin
    remove = i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE;
    append_valid = i_enq_valid || i_take_valid;
    append_node = i_take_valid ? i_take_node : i_enq_node;
    append_queue = i_take_valid ? i_take_queue : i_enq_queue;
    take_from = node_queue_r[i_take_node];
    take_linked = listed[i_take_node];
    take_head = take_linked && len_r[take_from[0]] != '0 && list_r[take_from[0]][0] == i_take_node;
    take_late = late_r[i_take_node[$clog2(ENTRY_COUNT)-1:0]] &&
        !(remove && queue_t'(i_sess_cmd.session) == take_from);
    action_node = i_action_queue == queue_t'(BACKLOG) ? i_action_node
                                                       : list_r[i_action_queue[0]][0];
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      pick_node[s] = list_r[s][0];
      commit_node[s] = flight_r[s][0];
      commit[s] = i_end_valid[s] && !i_end_failed[s];
      failing[s] = i_end_valid[s] && i_end_failed[s];
      keep_first[s] = node_queue_r[return_first_r[s]] == queue_t'(s);
      keep_second[s] = return_pair_r[s] && node_queue_r[return_second_r[s]] == queue_t'(s);
      requeue[s] = return_valid_r[s] && (keep_first[s] || keep_second[s]);
      drop[s] = return_valid_r[s] ? 2'(!keep_first[s]) + 2'(return_pair_r[s] && !keep_second[s])
                                  : 2'b00;
      queue_len[s] = qlen_t'(len_r[s]);
      flight[s] = flight_t'(flight_len_r[s])
          + (return_valid_r[s] ? 2'd1 + flight_t'(return_pair_r[s]) : 2'd0);
    end
  end

  // the rules the scheduler keeps
  always_comb begin
    if (started_r) begin
      assume (!i_sess_cmd_valid || int'(i_sess_cmd.session) < NUM_SESSIONS);

      // A fresh node is in no queue and has no frame. Only entries are taken
      // or go to the backlog, and a take moves an entry linked in a session
      // queue or with a frame at a port to another queue.
      assume (!(i_enq_valid && i_take_valid));
      assume (!i_enq_valid || (int'(i_enq_node) < NODE_COUNT && !busy[i_enq_node]
              && int'(i_enq_queue) <= BACKLOG
              && (int'(i_enq_node) < ENTRY_COUNT || int'(i_enq_queue) < BACKLOG)));
      assume (!i_take_valid || (int'(i_take_node) < ENTRY_COUNT && int'(take_from) < BACKLOG
              && (take_linked || flying[i_take_node]) && int'(i_take_queue) <= BACKLOG
              && i_take_queue != take_from && !return_valid_r[take_from[0]]
              && !i_action_valid));

      // An entry changes its active copy once, so a take never leads back to
      // the session of its frame on the wire.
      assume (!i_take_valid || !(flying[i_take_node] || returning[i_take_node])
              || queue_t'(frame_session[i_take_node]) != i_take_queue);

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        // a draining session issues nothing, and a node whose frame is at a
        // port waits at the head
        assume (!i_pick[s] || (len_r[s] != '0 && int'(flight_len_r[s]) < FLIGHT_MAX
                && !draining[s] && !busy_away(
            list_r[s][0]
        ) && !return_valid_r[s] && !failing[s] &&
            !(i_take_valid && (take_from == queue_t'(s) || i_take_queue == queue_t'(s))) &&
            !(i_action_valid && i_action_queue == queue_t'(s))));
        // frames end oldest first and a failure returns every later frame
        assume (!i_end_valid[s] || flight_len_r[s] != '0);
      end

      // a head action waits for every frame of its session
      assume (!i_action_valid || int'(i_action_queue) <= BACKLOG);
      assume (!i_action_valid || i_action_queue != queue_t'(BACKLOG)
              || (int'(i_action_node) < NODE_COUNT && backlog_r[i_action_node]
                  && !busy_away(
          i_action_node
      )));
      assume (!i_action_valid || i_action_queue == queue_t'(BACKLOG)
              || (len_r[i_action_queue[0]] != '0 && flight[i_action_queue[0]] == '0
                  && !flying[list_r[i_action_queue[0]][0]]
                  && !returning[list_r[i_action_queue[0]][0]]));
    end
  end

  function automatic logic busy_away(input id_t node);
    return flying[node] || returning[node];
  endfunction

  // model update: ends, returns, pops, then the append
  always_comb begin
    list_nxt = list_r;
    len_nxt = len_r;
    backlog_nxt = backlog_r;
    node_queue_nxt = node_queue_r;
    flight_nxt = flight_r;
    flight_len_nxt = flight_len_r;
    late_nxt = late_r;

    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (commit[s]) begin
        flight_nxt[s][0]  = flight_r[s][1];
        flight_len_nxt[s] = flight_len_r[s] - 1'b1;
      end
      if (failing[s]) begin
        flight_len_nxt[s] = '0;
      end

      // a take leaves from any place of the old queue
      if (i_take_valid && take_linked && take_from == queue_t'(s)) begin
        for (int i = 0; i + 1 < NODE_COUNT; i++) begin
          if (i >= int'(take_index(s))) begin
            list_nxt[s][i] = list_nxt[s][i+1];
          end
        end
        len_nxt[s] = len_nxt[s] - 1'b1;
      end
      if (i_pick[s] || (i_action_valid && i_action_queue == queue_t'(s))) begin
        if (i_pick[s]) begin
          flight_nxt[s][flight_len_nxt[s][0]] = list_r[s][0];
          flight_len_nxt[s] = flight_len_nxt[s] + 1'b1;
        end
        for (int i = 0; i + 1 < NODE_COUNT; i++) begin
          list_nxt[s][i] = list_nxt[s][i+1];
        end
        len_nxt[s] = len_nxt[s] - 1'b1;
      end

      // nodes still recorded on the session go back to its front
      if (requeue[s]) begin
        int back;
        back = keep_first[s] && keep_second[s] ? 2 : 1;
        for (int i = NODE_COUNT - 1; i >= 0; i--) begin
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

    if (i_take_valid && take_linked && take_from == queue_t'(BACKLOG)) begin
      backlog_nxt[i_take_node] = 1'b0;
    end
    if (i_action_valid && i_action_queue == queue_t'(BACKLOG)) begin
      backlog_nxt[i_action_node] = 1'b0;
    end

    // late marks as gsk_trigger_sched keeps them
    if (remove) begin
      for (int e = 0; e < ENTRY_COUNT; e++) begin
        if (node_queue_r[e] == queue_t'(i_sess_cmd.session)) begin
          late_nxt[e] = 1'b0;
        end
      end
    end
    if (append_valid && append_queue == queue_t'(BACKLOG)) begin
      backlog_nxt[append_node] = 1'b1;
    end else if (append_valid) begin
      list_nxt[append_queue[0]][len_nxt[append_queue[0]]] = append_node;
      len_nxt[append_queue[0]] = len_nxt[append_queue[0]] + 1'b1;
      if (int'(append_node) < ENTRY_COUNT) begin
        late_nxt[append_node] = draining[append_queue[0]]
            || (remove && i_sess_cmd.session == sess_t'(append_queue[0]));
      end
    end
    if (append_valid) begin
      node_queue_nxt[append_node] = append_queue;
    end
  end

  function automatic len_t take_index(input int s);
    len_t index;
    index = '0;
    for (int i = NODE_COUNT - 1; i >= 0; i--) begin
      if (i < int'(len_r[s]) && list_r[s][i] == i_take_node) begin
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
      return_valid_r <= '0;
      late_r <= '0;
    end else begin
      list_r <= list_nxt;
      len_r <= len_nxt;
      backlog_r <= backlog_nxt;
      node_queue_r <= node_queue_nxt;
      flight_r <= flight_nxt;
      flight_len_r <= flight_len_nxt;
      return_valid_r <= failing;
      late_r <= late_nxt;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        return_first_r[s]  <= flight_r[s][0];
        return_second_r[s] <= flight_r[s][1];
        return_pair_r[s]   <= flight_len_r[s] == 2'd2;
      end
    end
  end

  // the cases the drain count has to get right
  always_comb begin
    if (started_r) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        cover (remove && i_sess_cmd.session == sess_t'(s) && len_r[s] != '0 && flight[s] != '0);
        cover (requeue[s] && u_dut.drain_r[s] != '0);
        cover (drop[s] != '0 && u_dut.drain_r[s] == qlen_t'(drop[s]) && !remove);
        cover (commit[s] && listed[commit_node[s]] && u_dut.drain_r[s] == qlen_t'(1) && !remove);
        cover (i_action_valid && i_action_queue == queue_t'(s) && u_dut.drain_r[s] == '0
               && u_dut.removing_r[s]);
      end
      cover (i_take_valid && take_linked && take_late && u_dut.drain_r[take_from[0]] != '0);
    end
  end

  // Invariants that make the property inductive: the model holds every node
  // once, the reference follows it, and while a drain is counted every
  // frame of the session is counted, the counted nodes lead the queue and
  // the late marks are exactly the entries not counted.
  always_comb begin
    if (started_r) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        assert (int'(len_r[s]) <= NODE_COUNT);
        assert (int'(flight_len_r[s]) <= FLIGHT_MAX);
        assert (!return_valid_r[s] || flight_len_r[s] == '0);
        for (int i = 0; i < NODE_COUNT; i++) begin
          if (i < int'(len_r[s])) begin
            assert (int'(list_r[s][i]) < NODE_COUNT);
            assert (node_queue_r[list_r[s][i]] == queue_t'(s));
            assert (!backlog_r[list_r[s][i]]);
            if (u_dut.drain_r[s] != '0 && int'(list_r[s][i]) < ENTRY_COUNT) begin
              assert (late_r[list_r[s][i][$clog2(ENTRY_COUNT)-1:0]] ==
                      !u_inv.queued_counted_r[list_r[s][i]]);
            end
            for (int j = i + 1; j < NODE_COUNT; j++) begin
              if (j < int'(len_r[s])) begin
                assert (list_r[s][i] != list_r[s][j]);
                assert (!u_inv.queued_counted_r[list_r[s][j]]
                        || u_inv.queued_counted_r[list_r[s][i]]);
              end
            end
            for (int other = s + 1; other < NUM_SESSIONS; other++) begin
              for (int j = 0; j < NODE_COUNT; j++) begin
                if (j < int'(len_r[other])) begin
                  assert (list_r[s][i] != list_r[other][j]);
                end
              end
            end
          end
        end
      end

      for (int a = 0; a < NUM_SESSIONS * 2 * FLIGHT_MAX; a++) begin
        assert (!frame_held(a) || int'(frame_node(a)) < NODE_COUNT);
        for (int b = a + 1; b < NUM_SESSIONS * 2 * FLIGHT_MAX; b++) begin
          if (frame_held(a) && frame_held(b)) begin
            assert (frame_node(a) != frame_node(b));
          end
        end
      end

      for (int n = 0; n < NODE_COUNT; n++) begin
        assert (!backlog_r[n] || (n < ENTRY_COUNT && node_queue_r[n] == queue_t'(BACKLOG)));
        if (flying[n] || returning[n]) begin
          assert (listed[n] ? n < ENTRY_COUNT && node_queue_r[n] != queue_t'(frame_session[n])
                            : node_queue_r[n] == queue_t'(frame_session[n]));
          assert (u_inv.frame_session_r[n] == frame_session[n]);
          assert (u_dut.drain_r[frame_session[n]] == '0 || u_inv.frame_counted_r[n]);
          if (!listed[n] && n < ENTRY_COUNT) begin
            assert (u_dut.drain_r[frame_session[n]] == '0 || !late_r[n]);
          end
        end
        if (listed[n] || flying[n] || returning[n]) begin
          assert (u_inv.queue_r[n] == node_queue_r[n]);
        end
        assert (u_inv.linked_r[n] == listed[n]);
        assert (u_inv.flying_r[n] == (flying[n] || returning[n]));
        assert (!u_inv.queued_counted_r[n] || (u_inv.linked_r[n] && !backlog_r[n]));
        assert (!u_inv.frame_counted_r[n] || u_inv.flying_r[n]);
      end
    end
  end

  // frame places: the flight slots of every session, then its return
  function automatic logic frame_held(input int place);
    int s;
    int i;
    s = place / (2 * FLIGHT_MAX);
    i = place % (2 * FLIGHT_MAX);
    if (i < FLIGHT_MAX) begin
      return i < int'(flight_len_r[s]);
    end
    return return_valid_r[s] && (i == FLIGHT_MAX || return_pair_r[s]);
  endfunction

  function automatic id_t frame_node(input int place);
    int s;
    int i;
    s = place / (2 * FLIGHT_MAX);
    i = place % (2 * FLIGHT_MAX);
    if (i < FLIGHT_MAX) begin
      return flight_r[s][i];
    end
    return i == FLIGHT_MAX ? return_first_r[s] : return_second_r[s];
  endfunction

endmodule
