module gsk_sched_queues
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter int NUM_POPS = NUM_DONE_SOURCES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_append_valid,
    input node_t  i_append_node,
    input queue_t i_append_queue,

    input logic   [NUM_POPS-1:0] i_pop_valid,
    input queue_t [NUM_POPS-1:0] i_pop_queue,

    output node_t  [NUM_QUEUES-1:0] o_head,
    output qlen_t  [NUM_QUEUES-1:0] o_len,
    output queue_t [ NUM_NODES-1:0] o_node_queue
);

  node_t  [NUM_QUEUES-1:0] head_r;
  node_t  [NUM_QUEUES-1:0] head_nxt;
  node_t  [NUM_QUEUES-1:0] tail_r;
  node_t  [NUM_QUEUES-1:0] tail_nxt;
  qlen_t  [NUM_QUEUES-1:0] len_r;
  qlen_t  [NUM_QUEUES-1:0] len_nxt;
  logic   [NUM_QUEUES-1:0] pop_hit;
  logic   [NUM_QUEUES-1:0] append_hit;
  node_t  [ NUM_NODES-1:0] next_r;
  queue_t [ NUM_NODES-1:0] node_queue_r;

  assign o_head = head_r;
  assign o_len = len_r;
  assign o_node_queue = node_queue_r;

  // per queue update
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pop_hit[q] = 1'b0;
      for (int p = 0; p < NUM_POPS; p++) begin
        if (i_pop_valid[p] && i_pop_queue[p] == queue_t'(q)) begin
          pop_hit[q] = 1'b1;
        end
      end
      append_hit[q] = i_append_valid && i_append_queue == queue_t'(q);

      len_nxt[q] = len_r[q] + qlen_t'(append_hit[q]) - qlen_t'(pop_hit[q]);
      head_nxt[q] = head_r[q];
      tail_nxt[q] = tail_r[q];
      if (append_hit[q]) begin
        tail_nxt[q] = i_append_node;
      end
      if (append_hit[q] && (len_r[q] == '0 || (pop_hit[q] && len_r[q] == qlen_t'(1)))) begin
        head_nxt[q] = i_append_node;
      end else if (pop_hit[q]) begin
        head_nxt[q] = next_r[head_r[q]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      len_r  <= '0;
    end else begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      len_r  <= len_nxt;
    end
  end

  // links
  always_ff @(posedge i_clk) begin
    if (i_append_valid) begin
      node_queue_r[i_append_node] <= i_append_queue;
      if (len_r[i_append_queue] != '0) begin
        next_r[tail_r[i_append_queue]] <= i_append_node;
      end
    end
  end

`ifndef SYNTHESIS
  logic  [ NUM_NODES-1:0] linked_r;
  logic  [ NUM_NODES-1:0] linked_nxt;
  logic  [ NUM_NODES-1:0] leaving;
  qlen_t [NUM_QUEUES-1:0] member_count;

  always_comb begin
    leaving = '0;
    for (int p = 0; p < NUM_POPS; p++) begin
      if (i_pop_valid[p]) begin
        leaving[head_r[i_pop_queue[p]]] = 1'b1;
      end
    end
    linked_nxt = linked_r & ~leaving;
    if (i_append_valid) begin
      linked_nxt[i_append_node] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      linked_r <= linked_nxt;
    end
  end

  always_comb begin
    member_count = '0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (linked_r[n]) begin
        member_count[node_queue_r[n]] = member_count[node_queue_r[n]] + 1'b1;
      end
    end
  end

  append_not_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid |-> !linked_r[i_append_node] || leaving[i_append_node]);

  append_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid |-> int'(i_append_queue) < NUM_QUEUES);

  for (genvar p = 0; p < NUM_POPS; p++) begin : g_pop_check
    pop_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop_valid[p] |-> len_r[i_pop_queue[p]] != '0);

    for (genvar other = p + 1; other < NUM_POPS; other++) begin : g_distinct
      pops_on_distinct_queues :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pop_valid[p] && i_pop_valid[other] |-> i_pop_queue[p] != i_pop_queue[other]);
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_check
    count_matches_members :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) member_count[q] == len_r[q]);

    head_on_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] != '0 |-> linked_r[head_r[q]] && node_queue_r[head_r[q]] == queue_t'(q));

    tail_on_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] != '0 |-> linked_r[tail_r[q]] && node_queue_r[tail_r[q]] == queue_t'(q));

    single_node_is_head_and_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] == qlen_t'(1) |-> head_r[q] == tail_r[q]);

    long_queue_head_not_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      len_r[q] > qlen_t'(1) |-> head_r[q] != tail_r[q]);
  end
`endif

endmodule
