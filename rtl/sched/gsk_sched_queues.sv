module gsk_sched_queues #(
    parameter int QUEUE_COUNT = gsk_sched_pkg::NUM_QUEUES,
    parameter int NODE_COUNT = gsk_sched_pkg::NUM_NODES,
    parameter int POP_COUNT = gsk_sched_pkg::NUM_POPS,
    parameter int RETURN_COUNT = gsk_pkg::NUM_PORTS,
    localparam int NODE_W = $clog2(NODE_COUNT),
    localparam int QUEUE_W = $clog2(QUEUE_COUNT),
    localparam int QLEN_W = $clog2(NODE_COUNT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // the node goes to the backlog instead of its session when over a cap
    input logic i_append_valid,
    input logic [NODE_W-1:0] i_append_node,
    input logic [QUEUE_W-1:0] i_append_queue,
    input logic i_append_backlog,
    // the same append decoded per queue, off the cap check's path
    input logic [QUEUE_COUNT-1:0] i_append_hit,

    input logic [POP_COUNT-1:0]                  i_pop_valid,
    input logic [POP_COUNT-1:0][QUEUE_COUNT-1:0] i_pop_select,
    input logic [POP_COUNT-1:0][     NODE_W-1:0] i_pop_node,

    // aborted frames go back to the front, the older one first
    input logic [RETURN_COUNT-1:0]              i_return_valid,
    input logic [RETURN_COUNT-1:0][QUEUE_W-1:0] i_return_queue,
    input logic [RETURN_COUNT-1:0][ NODE_W-1:0] i_return_first,
    input logic [RETURN_COUNT-1:0]              i_return_pair,
    input logic [RETURN_COUNT-1:0][ NODE_W-1:0] i_return_second,

    // a takeover node leaves its queue from any place, in a cycle in which
    // that queue is neither popped, returned to nor appended to
    input logic               i_take_valid,
    input logic [ NODE_W-1:0] i_take_node,
    input logic [QUEUE_W-1:0] i_take_queue,

    output logic [QUEUE_COUNT-1:0][ NODE_W-1:0] o_head,
    output logic [QUEUE_COUNT-1:0][ QLEN_W-1:0] o_len,
    output logic [ NODE_COUNT-1:0][QUEUE_W-1:0] o_node_queue,
    output logic [ NODE_COUNT-1:0]              o_linked
);

  // sizes of the product by default, smaller ones for the formal proof
  localparam int NUM_QUEUES = QUEUE_COUNT;
  localparam int NUM_NODES = NODE_COUNT;
  localparam int NUM_POPS = POP_COUNT;
  localparam int NUM_PORTS = RETURN_COUNT;
  localparam int BACKLOG_QUEUE = QUEUE_COUNT - 1;
  localparam int NODE_PAD = 1 << NODE_W;
  localparam int QUEUE_PAD = 1 << QUEUE_W;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [QLEN_W-1:0] qlen_t;

  node_t  [NUM_QUEUES-1:0] head_r;
  node_t  [NUM_QUEUES-1:0] head_nxt;
  node_t  [NUM_QUEUES-1:0] tail_r;
  node_t  [NUM_QUEUES-1:0] tail_nxt;
  qlen_t  [NUM_QUEUES-1:0] len_r;
  qlen_t  [NUM_QUEUES-1:0] len_nxt;
  node_t  [NUM_QUEUES-1:0] second_r;
  node_t  [NUM_QUEUES-1:0] second_nxt;
  node_t  [NUM_QUEUES-1:0] third;
  node_t  [NUM_QUEUES-1:0] rest_head;
  logic   [NUM_QUEUES-1:0] rest_empty;
  node_t  [ NUM_NODES-1:0] next_r;
  queue_t [ NUM_NODES-1:0] node_queue_r;
  queue_t [ NUM_NODES-1:0] node_queue;
  logic                    queue_wr_r;
  node_t                   queue_wr_node_r;
  queue_t                  queue_wr_queue_r;
  logic                    link_r;
  node_t  [ NUM_PORTS-1:0] return_rest;
  node_t                   link_from_r;
  node_t                   link_to_r;
  logic   [ NUM_NODES-1:0] linked_r;
  logic   [ NUM_NODES-1:0] linked_nxt;
  logic   [ NUM_NODES-1:0] leaving;
  node_t  [ NUM_NODES-1:0] next_now;
  logic   [ NUM_NODES-1:0] take_before;
  logic                    take_mid;
  node_t                   take_prev;
  node_t                   take_next;

  assign o_head = head_r;
  assign o_len = len_r;
  assign o_node_queue = node_queue;
  assign o_linked = linked_r;

  // Arrays are read through views padded to a power of two, so a read by
  // queue or node index stays in range.
  node_t [QUEUE_PAD-1:0] head_pad;
  qlen_t [QUEUE_PAD-1:0] len_pad;
  node_t [ NODE_PAD-1:0] next_pad;
  node_t [QUEUE_PAD-1:0] tail_pad;
  node_t [ NODE_PAD-1:0] next_now_pad;

  assign head_pad = (QUEUE_PAD * NODE_W)'(head_r);
  assign len_pad = (QUEUE_PAD * QLEN_W)'(len_r);
  assign next_pad = (NODE_PAD * NODE_W)'(next_r);
  assign tail_pad = (QUEUE_PAD * NODE_W)'(tail_r);
  assign next_now_pad = (NODE_PAD * NODE_W)'(next_now);

  queue_t append_queue;
  logic   append_nonempty;
  node_t  append_tail;

  // the queue of the append is read by its one-hot decode, which is ready
  // before the backlog choice
  always_comb begin
    append_queue = '0;
    append_nonempty = 1'b0;
    append_tail = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (i_append_hit[q]) begin
        append_queue = append_queue | queue_t'(q);
        append_nonempty = append_nonempty || len_r[q] != '0;
        append_tail = append_tail | tail_r[q];
      end
    end
  end

  // Each queue keeps the node after its head in second_r, so a pop loads that
  // register by its grant bit and no next pointer is read behind the pick.
  // The node after second_r is read from registered indices only, with the
  // link that is still pending taken from the link register.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      third[q] = link_r && link_from_r == second_r[q] ? link_to_r : next_pad[second_r[q]];
    end
  end

  // The node ahead of a taken node is found by matching the next pointers of
  // the linked nodes of its queue, the pending link included. Only that queue
  // is touched in the cycle, so the pointers read are current.
  always_comb begin
    for (int n = 0; n < NUM_NODES; n++) begin
      next_now[n] = link_r && link_from_r == node_t'(n) ? link_to_r : next_r[n];
      take_before[n] = linked_r[n] && node_queue[n] == i_take_queue
          && node_t'(n) != tail_pad[i_take_queue] && next_now[n] == i_take_node;
    end
    take_prev = '0;
    for (int n = 0; n < NUM_NODES; n++) begin
      take_prev = take_prev | (take_before[n] ? node_t'(n) : '0);
    end
    take_next = next_now_pad[i_take_node];
    take_mid = i_take_valid && i_take_node != head_pad[i_take_queue]
        && i_take_node != tail_pad[i_take_queue];
  end

  // per queue update: pop, then append at the tail, then returns at the front
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic  pop_hit;
      logic  append_hit;
      logic  return_hit;
      logic  pair;
      node_t first;
      node_t last;
      node_t returned_second;
      node_t after_pop;
      qlen_t kept;

      pop_hit   = 1'b0;
      after_pop = head_r[q];
      for (int k = 0; k < NUM_POPS; k++) begin
        if (i_pop_valid[k] && i_pop_select[k][q]) begin
          pop_hit   = 1'b1;
          after_pop = second_r[q];
        end
      end
      append_hit = i_append_hit[q];

      return_hit = 1'b0;
      pair = 1'b0;
      first = '0;
      last = '0;
      returned_second = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_return_valid[p] && i_return_queue[p] == queue_t'(q)) begin
          return_hit = 1'b1;
          pair = i_return_pair[p];
          first = i_return_first[p];
          returned_second = i_return_second[p];
          last = i_return_pair[p] ? i_return_second[p] : i_return_first[p];
        end
      end

      kept = len_r[q] - qlen_t'(pop_hit);
      rest_empty[q] = kept == '0 && !append_hit;
      rest_head[q] = kept == '0 ? i_append_node : after_pop;

      // A pop never meets a return, so the length moves by -1 to +3 and is
      // selected from sums of the registered length.
      if (pop_hit) begin
        len_nxt[q] = append_hit ? len_r[q] : len_r[q] - 1'b1;
      end else begin
        case ({
          append_hit, return_hit, pair
        })
          3'b000: len_nxt[q] = len_r[q];
          3'b100, 3'b010: len_nxt[q] = len_r[q] + 1'b1;
          3'b110, 3'b011: len_nxt[q] = len_r[q] + qlen_t'(2);
          3'b111: len_nxt[q] = len_r[q] + qlen_t'(3);
          default: len_nxt[q] = len_r[q];
        endcase
      end
      head_nxt[q] = return_hit ? first : rest_head[q];
      if (!return_hit && rest_empty[q]) begin
        head_nxt[q] = head_r[q];
      end
      // second_r is left at the appended node wherever the new length is below two
      if (return_hit) begin
        second_nxt[q] = pair ? returned_second : len_r[q] == '0 ? i_append_node : head_r[q];
      end else if (pop_hit) begin
        second_nxt[q] = len_r[q] > qlen_t'(2) ? third[q] : i_append_node;
      end else begin
        second_nxt[q] = len_r[q] > qlen_t'(1) ? second_r[q] : i_append_node;
      end

      tail_nxt[q] = tail_r[q];
      if (append_hit) begin
        tail_nxt[q] = i_append_node;
      end else if (return_hit && kept == '0) begin
        tail_nxt[q] = last;
      end

      // a take from the head acts as a pop, and one behind it closes the gap
      if (i_take_valid && i_take_queue == queue_t'(q)) begin
        len_nxt[q] = len_r[q] - 1'b1;
        if (i_take_node == head_r[q]) begin
          head_nxt[q]   = second_r[q];
          second_nxt[q] = third[q];
        end else if (i_take_node == second_r[q]) begin
          second_nxt[q] = third[q];
        end
        if (i_take_node == tail_r[q]) begin
          tail_nxt[q] = take_prev;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      second_r <= '0;
      tail_r   <= '0;
      len_r    <= '0;
    end else begin
      head_r   <= head_nxt;
      second_r <= second_nxt;
      tail_r   <= tail_nxt;
      len_r    <= len_nxt;
    end
  end

  // The link from the old tail to an appended node is written in the next
  // cycle to keep the append off the next-pointer write decode, and a pop in
  // that cycle reads it from the link register instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= i_append_valid && append_nonempty;
    end
    link_from_r <= append_tail;
    link_to_r   <= i_append_node;
  end

  // a queue that takes a return is never popped in the same cycle
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      return_rest[p] = len_pad[i_return_queue[p]] == '0 ? i_append_node
                                                        : head_pad[i_return_queue[p]];
    end
  end

  // The queue of an appended node is written a cycle late to keep the
  // append off the enables of the array, and read through the pending write
  // meanwhile.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r <= 1'b0;
    end else begin
      queue_wr_r <= i_append_valid;
    end
    queue_wr_node_r  <= i_append_node;
    queue_wr_queue_r <= append_queue;
  end

  always_comb begin
    node_queue = node_queue_r;
    if (queue_wr_r) begin
      node_queue[queue_wr_node_r] = queue_wr_queue_r;
    end
  end

  // a returned node is in no queue, so it is never the old tail linked here
  always_ff @(posedge i_clk) begin
    if (queue_wr_r) begin
      node_queue_r[queue_wr_node_r] <= queue_wr_queue_r;
    end
    if (link_r) begin
      next_r[link_from_r] <= link_to_r;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_return_valid[p]) begin
        if (i_return_pair[p]) begin
          next_r[i_return_first[p]]  <= i_return_second[p];
          next_r[i_return_second[p]] <= return_rest[p];
        end else begin
          next_r[i_return_first[p]] <= return_rest[p];
        end
      end
    end
    if (take_mid) begin
      next_r[take_prev] <= take_next;
    end
  end

  // nodes linked in a queue
  always_comb begin
    leaving = '0;
    for (int k = 0; k < NUM_POPS; k++) begin
      if (i_pop_valid[k] && i_pop_select[k] != '0) begin
        leaving[i_pop_node[k]] = 1'b1;
      end
    end
    if (i_take_valid) begin
      leaving[i_take_node] = 1'b1;
    end
    linked_nxt = linked_r & ~leaving;
    if (i_append_valid) begin
      linked_nxt[i_append_node] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_return_valid[p]) begin
        linked_nxt[i_return_first[p]] = 1'b1;
        if (i_return_pair[p]) begin
          linked_nxt[i_return_second[p]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      linked_r <= linked_nxt;
    end
  end

`ifndef SYNTHESIS
  qlen_t       [NUM_QUEUES-1:0] member_count;
  logic        [NUM_QUEUES-1:0] nonempty;
  node_t       [  NUM_POPS-1:0] selected_head;
  int unsigned                  append_count_r;
  int unsigned                  append_order_r [ NUM_NODES];
  logic        [ NUM_NODES-1:0] head_of_queue  [NUM_QUEUES];
  queue_t                       named_queue;

  assign named_queue = i_append_backlog ? queue_t'(BACKLOG_QUEUE) : i_append_queue;

  always_comb begin
    selected_head = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      nonempty[q] = len_r[q] != '0;
      for (int k = 0; k < NUM_POPS; k++) begin
        if (i_pop_select[k][q]) begin
          selected_head[k] = head_r[q];
        end
      end
    end
  end

  // append order of every node, kept by a returned node
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_count_r <= 0;
    end else if (i_append_valid) begin
      append_count_r <= append_count_r + 1;
      append_order_r[i_append_node] <= append_count_r;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_of_queue[q] = '0;
      if (len_r[q] != '0) begin
        head_of_queue[q][head_r[q]] = 1'b1;
      end
    end
  end

  always_comb begin
    member_count = '0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (linked_r[n]) begin
        member_count[node_queue[n]] = member_count[node_queue[n]] + 1'b1;
      end
    end
  end

  append_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid |-> !linked_r[i_append_node] || leaving[i_append_node]);

  take_of_linked_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> linked_r[i_take_node] && node_queue[i_take_node] == i_take_queue);

  // the taken node joins another queue in the same cycle
  take_moves_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> i_append_valid && i_append_node == i_take_node && !i_append_hit[i_take_queue]);

  take_finds_one_node_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid && i_take_node != head_r[i_take_queue] |-> $onehot(
      take_before
  ));

  append_hit_matches_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_hit == (i_append_valid ? NUM_QUEUES'(1) << named_queue : '0));

  append_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid |-> int'(named_queue) < NUM_QUEUES);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_return_check
    returned_node_not_linked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid[p] |-> !linked_r[i_return_first[p]]
        && (!i_return_pair[p] || !linked_r[i_return_second[p]]));

    returned_to_own_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid[p] |-> node_queue[i_return_first[p]] == i_return_queue[p]
        && (!i_return_pair[p] || node_queue[i_return_second[p]] == i_return_queue[p]));

    no_take_with_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid[p] && i_take_valid |-> i_return_queue[p] != i_take_queue);

    for (genvar k = 0; k < NUM_POPS; k++) begin : g_no_pop
      no_pop_with_return :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_return_valid[p] && i_pop_valid[k] |-> !i_pop_select[k][i_return_queue[p]]);
    end

    for (genvar other = p + 1; other < NUM_PORTS; other++) begin : g_distinct
      returns_on_distinct_queues :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_return_valid[p] && i_return_valid[other] |-> i_return_queue[p] != i_return_queue[other]);
    end
  end

  for (genvar k = 0; k < NUM_POPS; k++) begin : g_pop_check
    // a pick that is held back pops no queue
    pop_one_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid[k] |-> $onehot0(
        i_pop_select[k]
    ));

    no_pop_with_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid[k] && i_take_valid |-> !i_pop_select[k][i_take_queue]);

    pop_of_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid[k] && i_pop_select[k] != '0 |-> (i_pop_select[k] & ~nonempty) == '0
        && i_pop_node[k] == selected_head[k]);

    for (genvar other = k + 1; other < NUM_POPS; other++) begin : g_distinct
      pops_on_distinct_queues :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pop_valid[k] && i_pop_valid[other] |-> (i_pop_select[k] & i_pop_select[other]) == '0);
    end
  end

  for (genvar n = 0; n < NUM_NODES; n++) begin : g_node_check
    logic [NUM_QUEUES-1:0] heading;

    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        heading[q] = head_of_queue[q][n];
      end
    end

    // issue order is append order
    head_is_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      linked_r[n] |-> append_order_r[head_r[node_queue[n]]] <= append_order_r[n]);

    head_of_one_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(heading));
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    count_matches_members :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) member_count[q] == len_r[q]);

    head_on_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] != '0 |-> linked_r[head_r[q]] && node_queue[head_r[q]] == queue_t'(q));

    tail_on_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] != '0 |-> linked_r[tail_r[q]] && node_queue[tail_r[q]] == queue_t'(q));

    single_node_is_head_and_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] == qlen_t'(1) |-> head_r[q] == tail_r[q]);

    second_follows_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] > qlen_t'(1) |-> second_r[q] == (link_r && link_from_r == head_r[q] ? link_to_r
                                                                             : next_r[head_r[q]]));

    long_queue_head_not_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] > qlen_t'(1) |-> head_r[q] != tail_r[q]);
  end
`endif

endmodule
