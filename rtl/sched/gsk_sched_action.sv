module gsk_sched_action
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_QUEUES-1:0] i_request,
    input logic                  i_done_room,
    input ts_t                   i_ns_time,
    // a takeover that needs the cycle
    input logic                  i_stall,

    input node_t        [  NUM_QUEUES-1:0] i_head,
    input qlen_t        [  NUM_QUEUES-1:0] i_len,
    input head_info_t   [NUM_SESSIONS-1:0] i_head_info,
    input head_kind_e                      i_backlog_kind,
    input node_why_e    [ NUM_ENTRIES-1:0] i_why,
    input risk_reason_e [ NUM_ENTRIES-1:0] i_risk_reason,
    input logic         [NUM_SESSIONS-1:0] i_disturb,
    input logic         [NUM_SESSIONS-1:0] i_disturb_now,
    // verilator lint_off UNUSEDSIGNAL
    // only the session and the active copy are read
    input ent_status_t  [ NUM_ENTRIES-1:0] i_ent_status,
    // verilator lint_on UNUSEDSIGNAL

    input logic [NUM_SESSIONS-1:0] i_installed,
    input logic [NUM_SESSIONS-1:0] i_closing,
    input logic [NUM_SESSIONS-1:0] i_draining,
    input logic [NUM_SESSIONS-1:0] i_port,

    output logic                     o_take,
    output logic    [NUM_QUEUES-1:0] o_grant,
    output action_t                  o_action,
    output logic                     o_fire,
    output logic                     o_done_valid,
    output done_t                    o_done
);

  localparam int ACTION_W = $clog2(NUM_QUEUES);

  logic                    valid;
  logic    [ ACTION_W-1:0] index;
  action_t                 pick;
  action_t                 action_r;
  choice_t                 choice_r;

  // queues are read through views padded to a power of two
  node_t   [QUEUE_PAD-1:0] head_pad;
  qlen_t   [QUEUE_PAD-1:0] len_pad;

  assign head_pad = (QUEUE_PAD * NODE_W)'(i_head);
  assign len_pad  = (QUEUE_PAD * QLEN_W)'(i_len);

  gsk_rr_arb #(
      .N(NUM_QUEUES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_request),
      .i_accept   (o_take),
      .o_valid    (valid),
      .o_grant    (o_grant),
      .o_grant_idx(index)
  );

  // One action is chosen every other cycle. The room for a done is checked
  // when the kind is known, so a retire that finds no room is dropped and
  // chosen again later, while drops of other queues go on.
  assign o_take = valid && !choice_r.valid;

  // choice, then kind and outcome of the chosen head a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choice_r <= '0;
    end else begin
      choice_r.valid <= o_take;
      choice_r.backlog <= o_grant[BACKLOG_QUEUE];
      choice_r.queue_id <= queue_t'(index);
      choice_r.node <= head_pad[index];
    end
  end

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // the session and the active copy are read
    ent_status_t status;
    // verilator lint_on UNUSEDSIGNAL
    sess_t       session;
    node_why_e   why;
    session = choice_r.queue_id[SESS_W-1:0];
    why = i_why[choice_r.node[ENTRY_W-1:0]];
    pick = '0;
    pick.queue_id = choice_r.queue_id;
    pick.node = choice_r.node;
    status = i_ent_status[choice_r.node[ENTRY_W-1:0]];
    pick.copy = status.active_copy;
    // the backlog queue holds entries of every session, so its port comes from the entry
    pick.port = choice_r.backlog ? i_port[status.session] : i_port[session];
    if (choice_r.backlog) begin
      pick.kind = i_backlog_kind;
      pick.outcome = OUT_BACKLOG;
    end else begin
      // the trigger's own fault first, then the session, then the rest
      pick.kind = i_head_info[session].kind;
      if (why == WHY_MALFORMED) begin
        pick.outcome = OUT_MALFORMED;
      end else if (i_draining[session]) begin
        pick.outcome = OUT_REMOVED;
      end else if (!i_installed[session]) begin
        pick.outcome = OUT_NO_SESSION;
      end else if (i_closing[session]) begin
        pick.outcome = OUT_CLOSING;
      end else begin
        case (why)
          WHY_TPL_OFF: pick.outcome = OUT_TPL_DISABLED;
          WHY_RISK: pick.outcome = OUT_RISK;
          default: pick.outcome = OUT_STALE;
        endcase
      end
    end
    if (pick.outcome == OUT_RISK) begin
      pick.risk_reason = i_risk_reason[choice_r.node[ENTRY_W-1:0]];
    end
    pick.valid = choice_r.valid && (((pick.kind == HEAD_RETIRE || pick.kind == HEAD_UNLINK)
        && i_done_room) || pick.kind == HEAD_DROP)
        && (choice_r.backlog || !(i_disturb[session] || i_disturb_now[session]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_r <= '0;
    end else begin
      action_r <= pick;
    end
  end

  assign o_action = action_r;

  // A change to the session between the choice and the action, or a
  // takeover that is ready in the same cycle, drops the action, and the
  // queue is chosen again once its head has been evaluated anew. Only a pick,
  // a returned frame or this action can change the head of a queue that
  // holds an action, and the first two disturb the session.
  assign o_fire   = action_r.valid && !i_stall;

  always_comb begin
    o_done_valid = o_fire && (action_r.kind == HEAD_RETIRE || action_r.kind == HEAD_UNLINK);
    o_done = '0;
    o_done.kind = action_r.kind == HEAD_RETIRE ? DONE_RETIRE : DONE_UNLINK;
    o_done.entry = action_r.node[ENTRY_W-1:0];
    o_done.copy = action_r.copy;
    o_done.outcome = action_r.outcome;
    o_done.risk_reason = action_r.kind == HEAD_RETIRE ? action_r.risk_reason : RISK_NONE;
    o_done.port = action_r.port;
    o_done.ts_order = i_ns_time;
  end

`ifndef SYNTHESIS
  done_only_on_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> o_fire && action_r.valid);

  fired_head_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fire |-> head_pad[action_r.queue_id] == action_r.node && len_pad[action_r.queue_id] != '0);

  fire_only_for_actions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fire |-> action_r.kind inside {HEAD_RETIRE, HEAD_UNLINK, HEAD_DROP});

  // a drop never waits for room in the done FIFO
  drop_without_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    choice_r.valid && pick.kind == HEAD_DROP && (choice_r.backlog
      || !(i_disturb[choice_r.queue_id[SESS_W-1:0]] || i_disturb_now[choice_r.queue_id[SESS_W-1:0]]))
      |=> action_r.valid);

  // a retire or unlink is carried out only with room for its done
  done_action_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_r.valid && action_r.kind inside {HEAD_RETIRE, HEAD_UNLINK} |-> $past(
      i_done_room
  ));

  chosen_action_was_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> |(o_grant & i_request));

  backlog_only_retires_or_unlinks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fire && action_r.queue_id == queue_t'(BACKLOG_QUEUE)
      |-> action_r.kind == HEAD_RETIRE || action_r.kind == HEAD_UNLINK);
`endif

endmodule
