module gsk_sched_ready
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // changes to a session
    input logic                                        i_sess_cmd_valid,
    input sess_t                                       i_sess_cmd_session,
    input logic                                        i_cmd_valid,
    input sess_t                                       i_cmd_session,
    input logic                                        i_sess_close_valid,
    input sess_t                                       i_sess_close,
    input logic                                        i_halt_valid,
    input sess_t                                       i_halt,
    input logic                                        i_release_valid,
    input sess_t                                       i_release,
    input logic   [   NUM_PORTS-1:0]                   i_pick_try,
    input logic   [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_pick_grant,
    input logic   [   NUM_PORTS-1:0]                   i_issue_valid,
    input sess_t  [   NUM_PORTS-1:0]                   i_issue_session,
    input logic   [   NUM_PORTS-1:0]                   i_end_valid,
    input sess_t  [   NUM_PORTS-1:0]                   i_end_session,
    input logic   [   NUM_PORTS-1:0]                   i_end_failed,
    input logic   [   NUM_PORTS-1:0]                   i_commit,
    input logic   [   NUM_PORTS-1:0]                   i_return_valid,
    input sess_t  [   NUM_PORTS-1:0]                   i_return_session,
    input logic   [   NUM_PORTS-1:0]                   i_return_pair,
    input logic                                        i_upd_valid,
    input sess_t                                       i_upd_session,
    input logic                                        i_action_take,
    input logic   [  NUM_QUEUES-1:0]                   i_action_grant,
    input logic                                        i_action_valid,
    input queue_t                                      i_action_queue,
    input logic                                        i_action_fire,
    input logic                                        i_take_valid,
    input logic   [NUM_SESSIONS-1:0]                   i_take_touch,
    input logic                                        i_hseg_valid,
    input sess_t                                       i_hseg_session,
    input logic                                        i_enq_valid,
    input sess_t                                       i_enq_session,
    input logic                                        i_append_backlog,

    // heads and the enqueue
    input qlen_t      [NUM_SESSIONS-1:0] i_len,
    input logic       [NUM_SESSIONS-1:0] i_over_cap,
    input logic                          i_enq_send,
    input logic                          i_enq_stale,
    // verilator lint_off UNUSEDSIGNAL
    // the kind and copy of the enqueued entry are used inside the head module
    input head_info_t                    i_enq_info,
    // verilator lint_on UNUSEDSIGNAL
    input head_info_t [NUM_SESSIONS-1:0] i_head_info_nxt,
    input logic       [NUM_SESSIONS-1:0] i_head_send,
    input head_info_t [NUM_SESSIONS-1:0] i_head_info,
    input head_kind_e                    i_backlog_kind,

    // session state
    input logic       [NUM_SESSIONS-1:0]                   i_installed,
    input logic       [NUM_SESSIONS-1:0]                   i_closing,
    input logic       [NUM_SESSIONS-1:0]                   i_draining,
    input logic       [NUM_SESSIONS-1:0]                   i_port,
    input block_cnt_t [NUM_SESSIONS-1:0]                   i_block_cap,
    input logic       [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_port_uncertain,
    input logic       [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_port_poisoned,
    // registered: a check in flight, a shrink waiting
    input logic       [NUM_SESSIONS-1:0]                   i_risk_busy,
    input logic       [NUM_SESSIONS-1:0]                   i_shrink_wait,
    input seq_t       [NUM_SESSIONS-1:0]                   i_usable,
    input logic       [NUM_SESSIONS-1:0]                   i_token_ok,
    input block_cnt_t [   NUM_PORTS-1:0]                   i_free_blocks,
    input block_cnt_t [NUM_SESSIONS-1:0]                   i_sess_blocks,

    output logic    [NUM_SESSIONS-1:0]                   o_failing,
    output logic    [NUM_SESSIONS-1:0]                   o_uncertain,
    output logic    [NUM_SESSIONS-1:0]                   o_poisoned,
    output flight_t [NUM_SESSIONS-1:0]                   o_flight,
    output logic    [NUM_SESSIONS-1:0]                   o_disturb,
    output logic    [NUM_SESSIONS-1:0]                   o_disturb_r,
    output logic    [NUM_SESSIONS-1:0]                   o_enq_kill,
    output logic    [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] o_ready,
    output logic    [  NUM_QUEUES-1:0]                   o_act,
    output logic    [NUM_SESSIONS-1:0]                   o_wnd_blocked,
    output logic    [NUM_SESSIONS-1:0]                   o_cap_wait,
    output logic    [   NUM_PORTS-1:0]                   o_port_hold
);

  logic    [NUM_SESSIONS-1:0]                   failing;
  logic    [NUM_SESSIONS-1:0]                   uncertain;
  logic    [NUM_SESSIONS-1:0]                   poisoned;
  flight_t [NUM_SESSIONS-1:0]                   flight_r;
  logic    [NUM_SESSIONS-1:0]                   enq_kill;
  logic    [NUM_SESSIONS-1:0]                   disturb;
  logic    [NUM_SESSIONS-1:0]                   event_now;
  logic    [NUM_SESSIONS-1:0]                   event_other;
  logic                                         backlog_event;
  logic    [NUM_SESSIONS-1:0]                   enq_head;
  logic    [NUM_SESSIONS-1:0]                   send_ok;
  logic    [NUM_SESSIONS-1:0]                   wnd_blocked;
  logic    [NUM_SESSIONS-1:0]                   cap_wait;
  logic    [  NUM_QUEUES-1:0]                   act_nxt;
  logic    [NUM_SESSIONS-1:0]                   hold_r;
  logic    [NUM_SESSIONS-1:0]                   enq_head_r;
  logic                                         enq_stale_r;
  logic    [NUM_SESSIONS-1:0]                   disturb_r;
  logic                                         backlog_hold_r;
  logic    [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] ready_r;
  logic    [  NUM_QUEUES-1:0]                   act_r;
  logic    [NUM_SESSIONS-1:0]                   wnd_blocked_r;
  logic    [NUM_SESSIONS-1:0]                   cap_wait_r;
  logic    [   NUM_PORTS-1:0]                   port_hold_r;

  // sessions with a frame failing in this cycle
  always_comb begin
    failing = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_end_valid[p] && i_end_failed[p]) begin
        failing[i_end_session[p]] = 1'b1;
      end
    end
  end

  // frames on the wire per session
  always_comb begin
    uncertain = '0;
    poisoned  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      uncertain = uncertain | i_port_uncertain[p];
      poisoned  = poisoned | i_port_poisoned[p];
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
          if (i_pick_try[p] && i_pick_grant[p][s] && !failing[s] && !enq_kill[s] && !i_take_touch[s]) begin
            count = count + 1'b1;
          end
          if (i_commit[p] && i_end_session[p] == sess_t'(s)) begin
            count = count - 1'b1;
          end
          // A returned frame counts until its requeue, so a removal in
          // between finds its entry either in flight or on the queue.
          if (i_return_valid[p] && i_return_session[p] == sess_t'(s)) begin
            count = count - 1'b1 - flight_t'(i_return_pair[p]);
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
      hseg_to = !i_take_valid && i_hseg_valid && i_hseg_session == sess_t'(s);
      disturb[s] = (i_sess_cmd_valid && i_sess_cmd_session == sess_t'(s))
          || (i_cmd_valid && i_cmd_session == sess_t'(s))
          || (i_sess_close_valid && i_sess_close == sess_t'(s))
          || (i_halt_valid && i_halt == sess_t'(s))
          || (i_release_valid && i_release == sess_t'(s));
      for (int p = 0; p < NUM_PORTS; p++) begin
        disturb[s] = disturb[s] || (i_pick_try[p] && i_pick_grant[p][s])
            || (i_issue_valid[p] && i_issue_session[p] == sess_t'(s))
            || (i_end_valid[p] && i_end_session[p] == sess_t'(s))
            || (i_return_valid[p] && i_return_session[p] == sess_t'(s));
      end
      event_other[s] = disturb[s] || (i_upd_valid && i_upd_session == sess_t'(s))
          || (i_action_take && i_action_grant[s])
          || (i_action_valid && i_action_queue == queue_t'(s))
          || i_take_touch[s] || (!i_enq_valid && hseg_to);
      event_now[s] = event_other[s] || (i_enq_valid && i_enq_session == sess_t'(s));
    end
    backlog_event = i_append_backlog
        || (i_action_take && i_action_grant[BACKLOG_QUEUE])
        || (i_action_fire && i_action_queue == queue_t'(BACKLOG_QUEUE));
  end

  // An enqueue into an empty queue is its own head in the cycle of the
  // append, so it can be ready one cycle later. Its stale check is
  // registered beside the ready bit and stops the pick instead.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      enq_head[s] = i_enq_valid && i_enq_session == sess_t'(s) && i_len[s] == '0
          && !i_over_cap[s] && i_enq_send && !event_other[s];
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

      info = i_head_info_nxt[s];
      active = i_installed[s] && !i_closing[s] && !i_draining[s];
      session_ok = !uncertain[s] && !poisoned[s] && !hold_r[s] && !i_risk_busy[s] && !i_shrink_wait[s];
      head_ok = i_head_send[s] && (info.is_hseg || i_token_ok[s]) && !event_now[s] &&
          fits_window(i_usable[s], info.len) &&
          fits_blocks(info.blocks, i_free_blocks[i_port[s]], i_sess_blocks[s], i_block_cap[s]);
      enq_ok = enq_head[s] && active && i_token_ok[s] && fits_window(i_usable[s], i_enq_info.len) &&
          fits_blocks(i_enq_info.blocks, i_free_blocks[i_port[s]], i_sess_blocks[s],
                      i_block_cap[s]);
      send_ok[s] = session_ok && (head_ok || enq_ok);

      // window and cap waits are reported from the registered head
      last = i_head_info[s];
      last_window = fits_window(i_usable[s], last.len);
      last_port_room = block_cnt_t'(last.blocks) <= i_free_blocks[i_port[s]];
      last_blocks = (BLOCK_CNT_W + 1)'(i_sess_blocks[s]) + (BLOCK_CNT_W + 1)'(last.blocks);
      wnd_blocked[s] = last.kind == HEAD_SEND && active && !uncertain[s] && !poisoned[s]
          && !i_risk_busy[s] && !i_shrink_wait[s] && (last.is_hseg || i_token_ok[s]) && !last_window && last_port_room
          && last_blocks <= (BLOCK_CNT_W + 1)'(i_block_cap[s]);
      cap_wait[s] = last.kind == HEAD_SEND && active && !uncertain[s] && !poisoned[s]
          && !i_risk_busy[s] && !i_shrink_wait[s] && (last.is_hseg || i_token_ok[s]) && last_window && last_port_room
          && last_blocks > (BLOCK_CNT_W + 1)'(i_block_cap[s]);

      act_nxt[s] = (info.kind == HEAD_RETIRE || info.kind == HEAD_UNLINK || info.kind == HEAD_DROP)
          && !event_now[s] && !hold_r[s] && !poisoned[s] && flight_r[s] == '0 && !i_risk_busy[s];
    end
    act_nxt[BACKLOG_QUEUE] = (i_backlog_kind == HEAD_RETIRE || i_backlog_kind == HEAD_UNLINK)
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
      enq_stale_r <= i_enq_stale;
      disturb_r <= disturb;
      backlog_hold_r <= backlog_event;
      act_r <= act_nxt;
      wnd_blocked_r <= wnd_blocked;
      cap_wait_r <= cap_wait;
      port_hold_r <= i_issue_valid;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          ready_r[p][s] <= send_ok[s] && i_port[s] == 1'(p);
        end
      end
    end
  end

  // the stale check of an enqueue is registered as one bit to keep it off
  // the fan-out to the sessions
  assign enq_kill = enq_stale_r ? enq_head_r : '0;

  assign o_failing = failing;
  assign o_uncertain = uncertain;
  assign o_poisoned = poisoned;
  assign o_flight = flight_r;
  assign o_enq_kill = enq_kill;
  assign o_disturb = disturb;
  assign o_disturb_r = disturb_r;
  assign o_ready = ready_r;
  assign o_act = act_r;
  assign o_wnd_blocked = wnd_blocked_r;
  assign o_cap_wait = cap_wait_r;
  assign o_port_hold = port_hold_r;

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    frames_in_flight_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(flight_r[s]) <= ISSUE_SLOTS);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    window_wait_is_never_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (wnd_blocked_r & ready_r[p]) == '0);
  end
`endif

endmodule
