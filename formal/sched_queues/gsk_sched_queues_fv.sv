module gsk_sched_queues_fv #(
    parameter int QUEUE_COUNT = 3,
    parameter int NODE_COUNT = 4,
    parameter int RETURN_COUNT = 2,
    localparam int POP_COUNT = RETURN_COUNT + 1,
    localparam int FLIGHT_MAX = 2,
    localparam int NODE_W = $clog2(NODE_COUNT),
    localparam int QUEUE_W = $clog2(QUEUE_COUNT),
    localparam int QLEN_W = $clog2(NODE_COUNT + 1)
) (
    input logic i_clk,

    input logic               i_append_valid,
    input logic [ NODE_W-1:0] i_append_node,
    input logic [QUEUE_W-1:0] i_append_queue,
    input logic               i_append_backlog,

    input logic [POP_COUNT-1:0]              i_pop_valid,
    input logic [POP_COUNT-1:0][QUEUE_W-1:0] i_pop_queue,

    input logic [RETURN_COUNT-1:0]              i_return_valid,
    input logic [RETURN_COUNT-1:0][QUEUE_W-1:0] i_return_queue,

    // a takeover moves a queued node, or one on the wire, to another queue
    input logic               i_take_valid,
    input logic [QUEUE_W-1:0] i_take_queue,
    input logic [ NODE_W-1:0] i_take_index,
    input logic               i_away_valid,
    input logic [QUEUE_W-1:0] i_away_queue,
    input logic               i_away_slot,

    input logic               i_commit_valid,
    input logic [QUEUE_W-1:0] i_commit_queue
);

  localparam int BACKLOG = QUEUE_COUNT - 1;
  localparam int ACTION = POP_COUNT - 1;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [QLEN_W-1:0] qlen_t;

  logic                                       rst_n;
  logic                                       started_r;
  queue_t                                     append_target;
  logic   [ QUEUE_COUNT-1:0]                  append_hit;
  logic   [   POP_COUNT-1:0][QUEUE_COUNT-1:0] pop_select;
  node_t  [   POP_COUNT-1:0]                  pop_node;
  logic   [RETURN_COUNT-1:0]                  return_valid;
  node_t  [RETURN_COUNT-1:0]                  return_first;
  node_t  [RETURN_COUNT-1:0]                  return_second;
  logic   [RETURN_COUNT-1:0]                  return_pair;
  node_t                                      take_node;
  node_t                                      away_node;
  node_t  [ QUEUE_COUNT-1:0]                  head;
  qlen_t  [ QUEUE_COUNT-1:0]                  len;
  queue_t [  NODE_COUNT-1:0]                  node_queue;

  // reference: every queue as a list in issue order, and its frames on the
  // wire, oldest first
  node_t  [ QUEUE_COUNT-1:0][ NODE_COUNT-1:0] list_r;
  qlen_t  [ QUEUE_COUNT-1:0]                  list_len_r;
  node_t  [ QUEUE_COUNT-1:0][ FLIGHT_MAX-1:0] flight_r;
  logic   [ QUEUE_COUNT-1:0][            1:0] flight_len_r;
  logic   [ QUEUE_COUNT-1:0][ FLIGHT_MAX-1:0] away_r;
  logic   [ QUEUE_COUNT-1:0][ FLIGHT_MAX-1:0] away_nxt;
  node_t  [ QUEUE_COUNT-1:0][ NODE_COUNT-1:0] list_nxt;
  qlen_t  [ QUEUE_COUNT-1:0]                  list_len_nxt;
  node_t  [ QUEUE_COUNT-1:0][ FLIGHT_MAX-1:0] flight_nxt;
  logic   [ QUEUE_COUNT-1:0][            1:0] flight_len_nxt;
  logic   [  NODE_COUNT-1:0]                  listed;
  logic   [  NODE_COUNT-1:0]                  flying;
  logic   [  NODE_COUNT-1:0]                  flying_away;
  logic   [  NODE_COUNT-1:0][    QUEUE_W-1:0] owner;

  // reset in the first cycle only
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  gsk_sched_queues #(
      .QUEUE_COUNT (QUEUE_COUNT),
      .NODE_COUNT  (NODE_COUNT),
      .POP_COUNT   (POP_COUNT),
      .RETURN_COUNT(RETURN_COUNT)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_append_valid  (i_append_valid),
      .i_append_node   (i_append_node),
      .i_append_queue  (i_append_queue),
      .i_append_backlog(i_append_backlog),
      .i_append_hit    (append_hit),
      .i_pop_valid     (i_pop_valid),
      .i_pop_select    (pop_select),
      .i_pop_node      (pop_node),
      .i_return_valid  (return_valid),
      .i_return_queue  (i_return_queue),
      .i_return_first  (return_first),
      .i_return_pair   (return_pair),
      .i_return_second (return_second),
      .i_take_valid    (i_take_valid),
      .i_take_node     (take_node),
      .i_take_queue    (i_take_queue),
      .o_head          (head),
      .o_len           (len),
      .o_node_queue    (node_queue),
      .o_linked        ()
  );

  // the scheduler decodes the append once and pops the head it sees
  assign append_target = i_append_backlog ? queue_t'(BACKLOG) : i_append_queue;

  always_comb begin
    append_hit = '0;
    if (i_append_valid) begin
      append_hit[append_target] = 1'b1;
    end
    for (int k = 0; k < POP_COUNT; k++) begin
      pop_select[k] = '0;
      pop_select[k][i_pop_queue[k]] = i_pop_valid[k];
      pop_node[k] = head[i_pop_queue[k]];
    end
    // a frame whose node has moved to another queue is not returned
    for (int p = 0; p < RETURN_COUNT; p++) begin
      logic keep_first;
      logic keep_second;
      keep_first = !away_r[i_return_queue[p]][0];
      keep_second = flight_len_r[i_return_queue[p]] == 2'd2 && !away_r[i_return_queue[p]][1];
      return_valid[p] = i_return_valid[p] && (keep_first || keep_second);
      return_first[p]  = keep_first ? flight_r[i_return_queue[p]][0] : flight_r[i_return_queue[p]][1];
      return_second[p] = flight_r[i_return_queue[p]][1];
      return_pair[p] = keep_first && keep_second;
    end
    take_node = list_r[i_take_queue][i_take_index];
    away_node = flight_r[i_away_queue][i_away_slot];
  end

  // where every node is in the reference
  always_comb begin
    listed = '0;
    flying = '0;
    flying_away = '0;
    owner = '0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      for (int i = 0; i < NODE_COUNT; i++) begin
        if (i < int'(list_len_r[q])) begin
          listed[list_r[q][i]] = 1'b1;
          owner[list_r[q][i]]  = queue_t'(q);
        end
      end
      for (int i = 0; i < FLIGHT_MAX; i++) begin
        if (i < int'(flight_len_r[q]) && away_r[q][i]) begin
          flying_away[flight_r[q][i]] = 1'b1;
        end else if (i < int'(flight_len_r[q])) begin
          flying[flight_r[q][i]] = 1'b1;
          owner[flight_r[q][i]]  = queue_t'(q);
        end
      end
    end
  end

  // the uses the scheduler makes of its queues
  always_comb begin
    if (started_r) begin
      assume (int'(i_append_queue) < BACKLOG);
      for (int k = 0; k < POP_COUNT; k++) begin
        assume (int'(i_pop_queue[k]) < QUEUE_COUNT);
        assume (!i_pop_valid[k] || list_len_r[i_pop_queue[k]] != '0);
        if (k != ACTION) begin
          assume (!i_pop_valid[k] || (int'(i_pop_queue[k]) < BACKLOG
                  && int'(flight_len_r[i_pop_queue[k]]) < FLIGHT_MAX));
        end
        // a node whose old frame is still on the wire is never popped
        assume (!i_pop_valid[k] || !flying_away[head[i_pop_queue[k]]]);
        assume (!(i_pop_valid[k] && i_take_valid && i_pop_queue[k] == i_take_queue));
        for (int other = k + 1; other < POP_COUNT; other++) begin
          assume (!(i_pop_valid[k] && i_pop_valid[other] && i_pop_queue[k] == i_pop_queue[other]));
        end
        for (int p = 0; p < RETURN_COUNT; p++) begin
          assume (!(i_pop_valid[k] && i_return_valid[p] && i_pop_queue[k] == i_return_queue[p]));
        end
      end

      // a fresh node, or the node of a takeover to another queue
      assume (!i_append_valid || i_take_valid || i_away_valid
              || (!listed[i_append_node] && !flying[i_append_node]
                  && !flying_away[i_append_node]));
      assume (!(i_take_valid && i_away_valid));
      assume (!i_take_valid || (int'(i_take_queue) < QUEUE_COUNT
              && qlen_t'(i_take_index) < list_len_r[i_take_queue] && i_append_valid
              && i_append_node == take_node && append_target != i_take_queue));
      assume (!i_away_valid || (int'(i_away_queue) < BACKLOG
              && 32'(i_away_slot) < 32'(flight_len_r[i_away_queue])
              && !away_r[i_away_queue][i_away_slot] && i_append_valid
              && i_append_node == away_node && append_target != i_away_queue));

      // a failed frame returns with every later frame of its session
      for (int p = 0; p < RETURN_COUNT; p++) begin
        assume (int'(i_return_queue[p]) < BACKLOG);
        assume (!i_return_valid[p] || flight_len_r[i_return_queue[p]] != '0);
        assume (!(i_return_valid[p] && i_commit_valid && i_commit_queue == i_return_queue[p]));
        assume (!(i_return_valid[p] && i_take_valid && i_take_queue == i_return_queue[p]));
        assume (!(i_return_valid[p] && i_away_valid && i_away_queue == i_return_queue[p]));
        for (int other = p + 1; other < RETURN_COUNT; other++) begin
          assume (!(i_return_valid[p] && i_return_valid[other]
                    && i_return_queue[p] == i_return_queue[other]));
        end
      end
      assume (!i_commit_valid || (int'(i_commit_queue) < BACKLOG
              && flight_len_r[i_commit_queue] != '0 && !away_r[i_commit_queue][0]));
      assume (!(i_commit_valid && i_away_valid && i_commit_queue == i_away_queue && !i_away_slot));
    end
  end

  // reference update: takeover, commit, pop, return to the front, then append
  always_comb begin
    list_nxt = list_r;
    list_len_nxt = list_len_r;
    flight_nxt = flight_r;
    flight_len_nxt = flight_len_r;
    away_nxt = away_r;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (i_away_valid && i_away_queue == queue_t'(q)) begin
        away_nxt[q][i_away_slot] = 1'b1;
      end
      if (i_commit_valid && i_commit_queue == queue_t'(q)) begin
        flight_nxt[q][0] = flight_nxt[q][1];
        away_nxt[q][0] = away_nxt[q][1];
        away_nxt[q][1] = 1'b0;
        flight_len_nxt[q] = flight_len_nxt[q] - 1'b1;
      end
      if (i_take_valid && i_take_queue == queue_t'(q)) begin
        for (int i = 0; i + 1 < NODE_COUNT; i++) begin
          if (i >= int'(i_take_index)) begin
            list_nxt[q][i] = list_nxt[q][i+1];
          end
        end
        list_len_nxt[q] = list_len_nxt[q] - 1'b1;
      end
      for (int k = 0; k < POP_COUNT; k++) begin
        if (i_pop_valid[k] && i_pop_queue[k] == queue_t'(q)) begin
          if (k != ACTION) begin
            flight_nxt[q][flight_len_nxt[q][0]] = list_nxt[q][0];
            away_nxt[q][flight_len_nxt[q][0]] = 1'b0;
            flight_len_nxt[q] = flight_len_nxt[q] + 1'b1;
          end
          for (int i = 0; i + 1 < NODE_COUNT; i++) begin
            list_nxt[q][i] = list_nxt[q][i+1];
          end
          list_len_nxt[q] = list_len_nxt[q] - 1'b1;
        end
      end
      for (int p = 0; p < RETURN_COUNT; p++) begin
        if (return_valid[p] && i_return_queue[p] == queue_t'(q)) begin
          int back;
          back = return_pair[p] ? 2 : 1;
          for (int i = NODE_COUNT - 1; i >= 0; i--) begin
            if (i >= back) begin
              list_nxt[q][i] = list_nxt[q][i-back];
            end else if (i == 0) begin
              list_nxt[q][i] = return_first[p];
            end else begin
              list_nxt[q][i] = return_second[p];
            end
          end
          list_len_nxt[q] = list_len_nxt[q] + qlen_t'(back);
        end
        if (i_return_valid[p] && i_return_queue[p] == queue_t'(q)) begin
          flight_len_nxt[q] = '0;
          away_nxt[q] = '0;
        end
      end
      if (i_append_valid && append_target == queue_t'(q)) begin
        list_nxt[q][list_len_nxt[q]] = i_append_node;
        list_len_nxt[q] = list_len_nxt[q] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      list_r <= '0;
      list_len_r <= '0;
      flight_r <= '0;
      flight_len_r <= '0;
      away_r <= '0;
    end else begin
      list_r <= list_nxt;
      list_len_r <= list_len_nxt;
      flight_r <= flight_nxt;
      flight_len_r <= flight_len_nxt;
      away_r <= away_nxt;
    end
  end

  // proved properties
  always_comb begin
    if (started_r) begin
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        // nothing lost or duplicated
        assert (len[q] == list_len_r[q]);

        // issue order is append order
        assert (list_len_r[q] == '0 || head[q] == list_r[q][0]);
      end

      // no node in two queues: every node held is recorded on its one queue
      for (int n = 0; n < NODE_COUNT; n++) begin
        assert (!(listed[n] || flying[n]) || node_queue[n] == owner[n]);
      end
    end
  end

  // Invariants that make the properties inductive: the registers and links
  // of every queue follow the reference, and the reference holds every node
  // at most once.
  always_comb begin
    if (started_r) begin
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        assert (int'(list_len_r[q]) <= NODE_COUNT);
        assert (int'(flight_len_r[q]) <= (q == BACKLOG ? 0 : FLIGHT_MAX));
        assert (list_len_r[q] == '0 || u_dut.tail_r[q] == list_r[q][list_len_r[q]-1'b1]);
        assert (int'(list_len_r[q]) < 2 || u_dut.second_r[q] == list_r[q][1]);
        for (int i = 0; i + 1 < NODE_COUNT; i++) begin
          if (i + 1 < int'(list_len_r[q])) begin
            assert ((u_dut.link_r && u_dut.link_from_r == list_r[q][i] ? u_dut.link_to_r
                     : u_dut.next_r[list_r[q][i]]) == list_r[q][i+1]);
          end
        end
      end
      assert (!u_dut.link_r || listed[u_dut.link_to_r]);
      for (int n = 0; n < NODE_COUNT; n++) begin
        assert (u_dut.linked_r[n] == listed[n]);
        assert (!flying_away[n] || listed[n]);
      end
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        assert (away_r[q][0] == 1'b0 || flight_len_r[q] != '0);
        assert (away_r[q][1] == 1'b0 || flight_len_r[q] == 2'd2);
      end
      for (int a = 0; a < QUEUE_COUNT * (NODE_COUNT + FLIGHT_MAX); a++) begin
        for (int b = a + 1; b < QUEUE_COUNT * (NODE_COUNT + FLIGHT_MAX); b++) begin
          int qa;
          int qb;
          int ia;
          int ib;
          logic held_a;
          logic held_b;
          node_t node_a;
          node_t node_b;
          qa = a / (NODE_COUNT + FLIGHT_MAX);
          ia = a % (NODE_COUNT + FLIGHT_MAX);
          qb = b / (NODE_COUNT + FLIGHT_MAX);
          ib = b % (NODE_COUNT + FLIGHT_MAX);
          held_a = ia < NODE_COUNT ? ia < int'(list_len_r[qa])
                                   : ia - NODE_COUNT < int'(flight_len_r[qa]) && !away_r[qa][ia-NODE_COUNT];
          held_b = ib < NODE_COUNT ? ib < int'(list_len_r[qb])
                                   : ib - NODE_COUNT < int'(flight_len_r[qb]) && !away_r[qb][ib-NODE_COUNT];
          node_a = ia < NODE_COUNT ? list_r[qa][ia] : flight_r[qa][ia-NODE_COUNT];
          node_b = ib < NODE_COUNT ? list_r[qb][ib] : flight_r[qb][ib-NODE_COUNT];
          assert (!(held_a && held_b && node_a == node_b));
        end
      end
    end
  end

endmodule
