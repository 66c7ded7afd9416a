module gsk_sched_append
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // only the busy, dead and session fields are read
    input ent_status_t [NUM_ENTRIES-1:0] i_ent_status,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          i_enq_valid,
    input enq_t                          i_enq,
    input logic                          i_remove_valid,
    input sess_t                         i_remove_session,

    // where each entry is
    input logic   [  NUM_NODES-1:0] i_linked,
    input logic   [NUM_ENTRIES-1:0] i_on_port,
    input logic   [NUM_ENTRIES-1:0] i_returning,
    input queue_t [  NUM_NODES-1:0] i_node_queue,
    input node_t  [ NUM_QUEUES-1:0] i_head,
    input logic   [  NUM_PORTS-1:0] i_return_valid,
    input sess_t  [  NUM_PORTS-1:0] i_return_session,

    input logic i_hseg_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the length and sum are kept in the host-segment slots
    input hseg_t i_hseg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_SESSIONS-1:0] i_over_cap,

    input logic [NUM_SESSIONS-1:0] i_draining,

    output logic o_hseg_ready,
    output logic o_hseg_take,
    output logic o_append_valid,
    output node_t o_append_node,
    output sess_t o_append_session,
    output logic o_append_entry,
    output logic [NUM_QUEUES-1:0] o_append_hit,

    output logic                      o_take_valid,
    output entry_t                    o_take_entry,
    output queue_t                    o_take_from,
    output logic                      o_take_ready,
    output logic                      o_take_go,
    output logic                      o_take_linked,
    output logic                      o_take_head,
    output logic   [NUM_SESSIONS-1:0] o_take_touch,
    output logic                      o_take_late
);

  localparam int TAKE_WAIT_MAX = 6;

  logic   [NUM_ENTRIES-1:0] take_want;
  logic   [NUM_ENTRIES-1:0] take_next;
  entry_t                   take_pick;
  logic                     take_valid_r;
  entry_t                   take_entry_r;
  queue_t                   take_from_r;
  sess_t                    take_session_r;
  logic                     take_returning;
  logic                     take_ready;
  logic                     take_go;
  logic                     take_linked;
  logic   [NUM_ENTRIES-1:0] late_r;
  node_t                    hseg_in_node;
  logic                     append_valid;
  node_t                    append_node;
  sess_t                    append_session;
  logic                     append_entry;
  logic                     append_backlog;

  // appends in priority order
  assign o_hseg_ready = !i_enq_valid && !take_valid_r;
  assign o_hseg_take  = i_hseg_valid && o_hseg_ready;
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
    end else if (o_hseg_take) begin
      append_valid = 1'b1;
      append_node = hseg_in_node;
      append_session = i_hseg.session;
    end
  end

  assign o_append_valid = append_valid;
  assign o_append_node = append_node;
  assign o_append_session = append_session;
  assign o_append_entry = append_entry;

  // Queue of the append, decoded per source and session in parallel with the
  // priority choice among the sources. The enqueue is chosen last, so the
  // valid bit passes one multiplexer only.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic enq_to;
      logic other_to;
      enq_to = i_enq.session == sess_t'(s) && !i_over_cap[s];
      other_to = take_valid_r ? take_ready && take_session_r == sess_t'(s) && !i_over_cap[s]
                              : i_hseg_valid && i_hseg.session == sess_t'(s);
      o_append_hit[s] = i_enq_valid ? enq_to : other_to;
    end
    o_append_hit[BACKLOG_QUEUE] = i_enq_valid ? i_over_cap[i_enq.session]
                                              : take_ready && i_over_cap[take_session_r];
  end

  assign append_backlog = o_append_hit[BACKLOG_QUEUE];

  // Takeovers to another session. The entry leaves its old queue from any
  // place, or its failed frame is left at the port, and it joins the tail of
  // its new session's queue as soon as the append is free. One is chosen
  // per cycle, lowest entry first, and carried out from a register.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      take_want[e] = i_ent_status[e].busy && !i_ent_status[e].dead
          && (i_linked[e] || i_on_port[e] || i_returning[e])
          && i_node_queue[e] != queue_t'(BACKLOG_QUEUE)
          && i_node_queue[e] != queue_t'(i_ent_status[e].session);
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
      take_from_r    <= i_node_queue[take_pick];
      take_session_r <= i_ent_status[take_pick].session;
    end
  end

  // A take waits for an enqueue and for a requeue to its old queue, and a
  // head action that meets it is dropped.
  always_comb begin
    take_returning = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      take_returning = take_returning
          || (i_return_valid[p] && queue_t'(i_return_session[p]) == take_from_r);
    end
    take_ready = take_valid_r && take_want[take_entry_r] && !take_returning;
    take_go = take_ready && !i_enq_valid;
    take_linked = i_linked[node_t'(take_entry_r)];
    o_take_head = take_linked && i_head[take_from_r[SESS_W-1:0]] == node_t'(take_entry_r);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      o_take_touch[s] = take_valid_r && (take_from_r == queue_t'(s) || take_session_r == sess_t'(s));
    end
  end

  assign o_take_valid  = take_valid_r;
  assign o_take_entry  = take_entry_r;
  assign o_take_from   = take_from_r;
  assign o_take_ready  = take_ready;
  assign o_take_go     = take_go;
  assign o_take_linked = take_linked;

  // Entries that joined a session queue while its removal was in progress
  // are not in the drain count. A remove counts every entry then in the
  // queue, so it clears their marks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_remove_valid && i_node_queue[e] == queue_t'(i_remove_session)) begin
          late_r[e] <= 1'b0;
        end
      end
      if (append_valid && append_entry && !append_backlog) begin
        late_r[append_node[ENTRY_W-1:0]] <= i_draining[append_session]
            || (i_remove_valid && i_remove_session == append_session);
      end
    end
  end

  assign o_take_late = late_r[take_entry_r] && !(i_remove_valid
      && queue_t'(i_remove_session) == take_from_r);

`ifndef SYNTHESIS
  take_session_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_go |-> i_ent_status[take_entry_r].session == take_session_r
      && i_node_queue[take_entry_r] == take_from_r);

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry_check
    // the bound behind the join window of the interface specification
    takeover_joins_soon :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        take_want[e]
    ) |-> ##[1:TAKE_WAIT_MAX] !take_want[e]);
  end
`endif

endmodule
