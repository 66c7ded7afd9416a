module gsk_sched_drain_inv #(
    parameter int SESSION_COUNT = 2,
    parameter int NODE_COUNT = 4,
    parameter int PORT_COUNT = 2,
    parameter int QUEUE_W = 2,
    parameter int COUNT_W = 7,
    localparam int SESSION_W = $clog2(SESSION_COUNT),
    localparam int NODE_W = $clog2(NODE_COUNT)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_remove_valid,
    input logic [SESSION_W-1:0] i_remove_session,

    // the backlog is queue SESSION_COUNT
    input logic               i_append_valid,
    input logic [ NODE_W-1:0] i_append_node,
    input logic [QUEUE_W-1:0] i_append_queue,

    input logic [PORT_COUNT-1:0]                i_pick_valid,
    input logic [PORT_COUNT-1:0][SESSION_W-1:0] i_pick_session,
    input logic [PORT_COUNT-1:0][   NODE_W-1:0] i_pick_node,

    input logic              i_action_valid,
    input logic [NODE_W-1:0] i_action_node,

    input logic [PORT_COUNT-1:0]             i_commit_valid,
    input logic [PORT_COUNT-1:0][NODE_W-1:0] i_commit_node,

    // failed frames as they are put back or dropped
    input logic [PORT_COUNT-1:0]                i_return_valid,
    input logic [PORT_COUNT-1:0][SESSION_W-1:0] i_return_session,
    input logic [PORT_COUNT-1:0][   NODE_W-1:0] i_return_first,
    input logic [PORT_COUNT-1:0]                i_return_pair,
    input logic [PORT_COUNT-1:0][   NODE_W-1:0] i_return_second,

    input logic [SESSION_COUNT-1:0][COUNT_W-1:0] i_drain
);

  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [COUNT_W-1:0] count_t;

  // where every node is, and whether the last remove of that session
  // counted it
  logic     [   NODE_COUNT-1:0] linked_r;
  queue_t   [   NODE_COUNT-1:0] queue_r;
  logic     [   NODE_COUNT-1:0] queued_counted_r;
  logic     [   NODE_COUNT-1:0] flying_r;
  session_t [   NODE_COUNT-1:0] frame_session_r;
  logic     [   NODE_COUNT-1:0] frame_counted_r;
  logic     [   NODE_COUNT-1:0] linked_nxt;
  queue_t   [   NODE_COUNT-1:0] queue_nxt;
  logic     [   NODE_COUNT-1:0] queued_counted_nxt;
  logic     [   NODE_COUNT-1:0] flying_nxt;
  session_t [   NODE_COUNT-1:0] frame_session_nxt;
  logic     [   NODE_COUNT-1:0] frame_counted_nxt;
  count_t   [SESSION_COUNT-1:0] left;
  logic     [SESSION_COUNT-1:0] exact;

  always_comb begin
    for (int n = 0; n < NODE_COUNT; n++) begin
      logic linked;
      logic queued_counted;
      logic flying;
      logic frame_counted;
      queue_t queue;
      session_t frame_session;
      linked = linked_r[n];
      queue = queue_r[n];
      queued_counted = queued_counted_r[n];
      flying = flying_r[n];
      frame_session = frame_session_r[n];
      frame_counted = frame_counted_r[n];

      // a remove counts what its session holds in that cycle
      if (i_remove_valid && linked && queue == queue_t'(i_remove_session)) begin
        queued_counted = 1'b1;
      end
      if (i_remove_valid && flying && frame_session == i_remove_session) begin
        frame_counted = 1'b1;
      end

      // frame ends, and returns to the queue the node was last appended to
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (i_commit_valid[p] && i_commit_node[p] == NODE_W'(n)) begin
          flying = 1'b0;
        end
        if (i_return_valid[p] && (i_return_first[p] == NODE_W'(n)
            || (i_return_pair[p] && i_return_second[p] == NODE_W'(n)))) begin
          flying = 1'b0;
          if (queue_r[n] == queue_t'(i_return_session[p])) begin
            linked = 1'b1;
            queued_counted = frame_counted;
          end
        end
      end

      // pops
      for (int p = 0; p < PORT_COUNT; p++) begin
        if (i_pick_valid[p] && i_pick_node[p] == NODE_W'(n)) begin
          linked = 1'b0;
          flying = 1'b1;
          frame_session = i_pick_session[p];
          frame_counted = queued_counted;
        end
      end
      if (i_action_valid && i_action_node == NODE_W'(n)) begin
        linked = 1'b0;
      end

      // an append of a linked node is a takeover from its old queue
      if (i_append_valid && i_append_node == NODE_W'(n)) begin
        linked = 1'b1;
        queue = i_append_queue;
        queued_counted = 1'b0;
      end

      linked_nxt[n] = linked;
      queue_nxt[n] = queue;
      queued_counted_nxt[n] = linked && queued_counted;
      flying_nxt[n] = flying;
      frame_session_nxt[n] = frame_session;
      frame_counted_nxt[n] = flying && frame_counted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
      queued_counted_r <= '0;
      flying_r <= '0;
      frame_counted_r <= '0;
    end else begin
      linked_r <= linked_nxt;
      queued_counted_r <= queued_counted_nxt;
      flying_r <= flying_nxt;
      frame_counted_r <= frame_counted_nxt;
    end
    queue_r <= queue_nxt;
    frame_session_r <= frame_session_nxt;
  end

  // counted nodes still queued or in flight per session
  function automatic count_t count_left(input int s);
    count_t total;
    total = '0;
    for (int n = 0; n < NODE_COUNT; n++) begin
      total = total + count_t'(linked_r[n] && queue_r[n] == queue_t'(s) && queued_counted_r[n])
          + count_t'(flying_r[n] && frame_session_r[n] == session_t'(s) && frame_counted_r[n]);
    end
    return total;
  endfunction

  // The proof evaluates the registers of the current cycle. Simulation does
  // it once a cycle, on the falling edge, to keep the sum over every node
  // out of the event loop.
  for (genvar s = 0; s < SESSION_COUNT; s++) begin : g_left
`ifdef FORMAL
    always_comb left[s] = count_left(s);
`else
    always @(negedge i_clk) left[s] = count_left(s);
`endif
    assign exact[s] = i_drain[s] == left[s];
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < SESSION_COUNT; s++) begin
        assert (exact[s]);
      end
    end
  end
`else
  for (genvar s = 0; s < SESSION_COUNT; s++) begin : g_session_check
    drain_is_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) exact[s]);
  end
`endif

endmodule
