module gsk_sched_requeue
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frames rolled back at their end
    input logic [NUM_PORTS-1:0] i_return_valid,
    input sess_t [NUM_PORTS-1:0] i_session,
    input node_t [NUM_PORTS-1:0] i_first,
    input logic [NUM_PORTS-1:0] i_pair,
    // verilator lint_off UNUSEDSIGNAL
    // only the node of the frame behind is read
    input tx_req_t [NUM_PORTS-1:0] i_second,
    // verilator lint_on UNUSEDSIGNAL

    input queue_t [NUM_NODES-1:0] i_node_queue,

    // the return, one cycle after the frame end
    output logic   [NUM_PORTS-1:0] o_return_valid,
    output sess_t  [NUM_PORTS-1:0] o_return_session,
    output node_t  [NUM_PORTS-1:0] o_return_second,
    output logic   [NUM_PORTS-1:0] o_return_pair,
    output queue_t [NUM_PORTS-1:0] o_return_queue,

    // the nodes still on their queue
    output logic  [   NUM_PORTS-1:0]      o_requeue_valid,
    output node_t [   NUM_PORTS-1:0]      o_requeue_first,
    output logic  [   NUM_PORTS-1:0]      o_requeue_pair,
    output logic  [   NUM_PORTS-1:0][1:0] o_requeue_drop,
    output logic  [NUM_SESSIONS-1:0]      o_requeue_hit,
    output logic  [ NUM_ENTRIES-1:0]      o_returning
);

  logic   [NUM_PORTS-1:0] return_valid_r;
  sess_t  [NUM_PORTS-1:0] return_session_r;
  node_t  [NUM_PORTS-1:0] return_first_r;
  node_t  [NUM_PORTS-1:0] return_second_r;
  logic   [NUM_PORTS-1:0] return_pair_r;
  queue_t [NUM_PORTS-1:0] return_queue;
  queue_t [ NODE_PAD-1:0] node_queue_pad;

  // Aborted frames go back to their queue one cycle after the frame end, so
  // the end does not reach the take or the queue update.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= '0;
    end else begin
      return_valid_r <= i_return_valid;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      return_session_r[p] <= i_session[p];
      return_first_r[p] <= i_first[p];
      return_second_r[p] <= i_second[p].is_hseg ? hseg_node(
          1'(p), i_second[p].hslot
      ) : node_t'(i_second[p].entry);
      return_pair_r[p] <= i_pair[p];
    end
  end

  assign node_queue_pad = (NODE_PAD * QUEUE_W)'(i_node_queue);

  // A node that a takeover moved to another queue stays there. The check
  // is made in the cycle of the requeue, because a take in the cycle of
  // the frame end can move the very node that returns.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic keep_first;
      logic keep_second;
      return_queue[p] = queue_t'(return_session_r[p]);
      keep_first = node_queue_pad[return_first_r[p]] == return_queue[p];
      keep_second = return_pair_r[p] && node_queue_pad[return_second_r[p]] == return_queue[p];
      o_requeue_valid[p] = return_valid_r[p] && (keep_first || keep_second);
      o_requeue_first[p] = keep_first ? return_first_r[p] : return_second_r[p];
      o_requeue_pair[p] = keep_first && keep_second;
      o_requeue_drop[p] = return_valid_r[p] ? 2'(!keep_first) + 2'(return_pair_r[p] && !keep_second)
                                            : 2'b00;
    end
  end

  // entries on their way back to a queue
  always_comb begin
    o_returning = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (return_valid_r[p] && int'(return_first_r[p]) < NUM_ENTRIES) begin
        o_returning[return_first_r[p][ENTRY_W-1:0]] = 1'b1;
      end
    end
    o_requeue_hit = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (o_requeue_valid[p]) begin
        o_requeue_hit[return_session_r[p]] = 1'b1;
      end
    end
  end

  assign o_return_valid   = return_valid_r;
  assign o_return_session = return_session_r;
  assign o_return_second  = return_second_r;
  assign o_return_pair    = return_pair_r;
  assign o_return_queue   = return_queue;

endmodule
