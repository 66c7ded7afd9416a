module gsk_sched_head
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_spec_en,
    input cyc_t i_cycle,

    input ent_status_t [  NUM_ENTRIES-1:0] i_ent_status,
    input tpl_info_t   [NUM_TEMPLATES-1:0] i_tpl_info,

    // an enqueue into an empty queue is evaluated in its own cycle
    input logic   i_enq_valid,
    input entry_t i_enq_entry,
    input sess_t  i_enq_session,

    input node_t    [    NUM_QUEUES-1:0] i_head,
    input qlen_t    [    NUM_QUEUES-1:0] i_len,
    input queue_t   [     NUM_NODES-1:0] i_node_queue,
    input seg_len_t [NUM_HSEG_NODES-1:0] i_hseg_len,
    input logic     [   NUM_ENTRIES-1:0] i_stale,
    input logic     [   NUM_ENTRIES-1:0] i_age_wait,
    // entries whose earlier frame has not yet ended at a port
    input logic     [   NUM_ENTRIES-1:0] i_on_port,

    input logic [NUM_SESSIONS-1:0] i_installed,
    input logic [NUM_SESSIONS-1:0] i_closing,
    input logic [NUM_SESSIONS-1:0] i_draining,
    input logic [NUM_SESSIONS-1:0] i_port,

    output head_info_t [NUM_SESSIONS-1:0] o_head_info_nxt,
    output logic                          o_enq_send,
    output logic       [NUM_SESSIONS-1:0] o_head_send,
    output head_info_t                    o_enq_info,
    output head_info_t [NUM_SESSIONS-1:0] o_head_info,
    output head_kind_e                    o_backlog_kind,
    output node_why_e  [ NUM_ENTRIES-1:0] o_why
);

  // template facts of each entry, one cycle behind the status
  logic        [ NUM_ENTRIES-1:0]                  tpl_copy_r;
  tpl_t        [ NUM_ENTRIES-1:0]                  tpl_r;
  logic        [ NUM_ENTRIES-1:0]                  tpl_on_r;
  seg_len_t    [ NUM_ENTRIES-1:0]                  tpl_len_r;
  seg_blocks_t [ NUM_ENTRIES-1:0]                  tpl_blocks_r;
  logic        [ NUM_ENTRIES-1:0][PATCH_CNT_W-1:0] tpl_slots_r;
  fcs_cyc_t    [ NUM_ENTRIES-1:0]                  fcs_r;
  cyc_t        [ NUM_ENTRIES-1:0]                  verdict_r;
  cyc_t                                            cycle_ahead_r;
  logic        [ NUM_ENTRIES-1:0]                  same_now;
  logic        [ NUM_ENTRIES-1:0]                  same_r;
  logic        [ NUM_ENTRIES-1:0]                  spec_ok_r;

  node_sum_t   [   NUM_NODES-1:0]                  node_sum;
  head_info_t  [NUM_SESSIONS-1:0]                  head_info_reg;
  logic        [ NUM_ENTRIES-1:0]                  send_queued;
  logic        [   NUM_NODES-1:0]                  node_send;
  logic        [    NODE_PAD-1:0]                  node_send_pad;
  sess_t       [ NUM_ENTRIES-1:0]                  enq_session;
  logic        [NUM_SESSIONS-1:0]                  enq_empty;
  logic        [ NUM_ENTRIES-1:0]                  retire_ok;
  logic        [ NUM_ENTRIES-1:0]                  dead;
  head_info_t  [NUM_SESSIONS-1:0]                  head_info_nxt;
  node_sum_t   [    NODE_PAD-1:0]                  node_sum_pad;
  head_kind_e                                      backlog_kind_nxt;

  // template lookup
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      tpl_info_t tpl;
      tpl = i_tpl_info[i_ent_status[e].tpl];
      tpl_copy_r[e] <= i_ent_status[e].active_copy;
      tpl_r[e] <= i_ent_status[e].tpl;
      tpl_on_r[e] <= tpl.enabled;
      tpl_len_r[e] <= seg_len_t'(tpl.len);
      tpl_blocks_r[e] <= seg_blocks(seg_len_t'(tpl.len));
      tpl_slots_r[e] <= tpl.slots;
      fcs_r[e] <= fcs_cycles(seg_len_t'(tpl.len));
      verdict_r[e] <= i_ent_status[e].verdict_cyc;
    end
    cycle_ahead_r <= i_cycle + cyc_t'(SPEC_LAG_CYCLES + SPEC_START_CYCLES);
  end

  // The registered facts hold only while the active copy, its template and
  // its verdict cycle are those they were taken from, so an entry reused or
  // switched to its other copy waits until they catch up.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      same_now[e] = tpl_copy_r[e] == i_ent_status[e].active_copy
          && tpl_r[e] == i_ent_status[e].tpl && verdict_r[e] == i_ent_status[e].verdict_cyc;
    end
  end

  // speculation test
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_r <= '0;
      spec_ok_r <= '0;
    end else begin
      same_r <= same_now;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        spec_ok_r[e] <= i_spec_en &&
            cyc_before(verdict_r[e] + cyc_t'(SPEC_ABORT_CYCLES), cycle_ahead_r + cyc_t'(fcs_r[e]));
      end
    end
  end

  // node summaries
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      // verilator lint_off UNUSEDSIGNAL
      // the summary takes a few fields of each status
      ent_status_t  status;
      copy_status_t active;
      // verilator lint_on UNUSEDSIGNAL
      logic         good;
      logic         hold;
      logic         spec;
      logic         send;
      node_why_e    why;
      logic         on_queue;

      status = i_ent_status[e];
      on_queue = queue_t'(status.session) == i_node_queue[e];
      active = status.copy[status.active_copy];
      good = active.vrd_known && active.vrd_good;
      hold = status.exact_pend || (active.vrd_known && !active.vrd_good) || !same_now[e];
      spec = !active.vrd_known && spec_ok_r[e] && same_r[e];
      send = active.fields_in && (good || spec);

      if (status.malformed || status.patch_cnt > tpl_slots_r[e]) begin
        why = WHY_MALFORMED;
      end else if (!tpl_on_r[e]) begin
        why = WHY_TPL_OFF;
      end else if (i_stale[e]) begin
        why = WHY_STALE;
      end else begin
        why = WHY_NONE;
      end
      o_why[e] = why;
      dead[e] = status.dead && !i_on_port[e];
      retire_ok[e] = good && !hold && !i_on_port[e];

      // as the head of the queue it is enqueued to, which matches its session
      send_queued[e] = !status.dead && !hold && send && why == WHY_NONE;
      node_send[e] = send_queued[e] && on_queue && !i_age_wait[e] && !i_on_port[e];
      enq_session[e] = status.session;

      node_sum[e].copy = status.active_copy;
      node_sum[e].len = tpl_len_r[e];
      node_sum[e].blocks = tpl_blocks_r[e];
      node_sum[e].tpl = tpl_r[e];
      node_sum[e].patch_cnt = status.patch_cnt;
      // A takeover node waits for the frame of its failed copy to end, and
      // for its move while it is still on its old session's queue.
      if (i_on_port[e]) begin
        node_sum[e].code = NODE_WAIT;
      end else if (status.dead) begin
        node_sum[e].code = NODE_UNLINK;
      end else if (!on_queue || hold || i_age_wait[e]) begin
        node_sum[e].code = NODE_WAIT;
      end else if (good && why != WHY_NONE) begin
        node_sum[e].code = NODE_GOOD_OFF;
      end else if (good && send) begin
        node_sum[e].code = NODE_GOOD_SEND;
      end else if (good) begin
        node_sum[e].code = NODE_GOOD_WAIT;
      end else if (send && why == WHY_NONE) begin
        node_sum[e].code = NODE_SPEC_SEND;
      end else begin
        node_sum[e].code = NODE_WAIT;
      end

    end
    for (int h = 0; h < NUM_HSEG_NODES; h++) begin
      node_sum[NUM_ENTRIES+h].code = (h / HSEG_SLOTS) != 0 ? NODE_HSEG_1 : NODE_HSEG_0;
      node_sum[NUM_ENTRIES+h].copy = 1'b0;
      node_sum[NUM_ENTRIES+h].len = i_hseg_len[h];
      node_sum[NUM_ENTRIES+h].blocks = seg_blocks(i_hseg_len[h]);
      node_sum[NUM_ENTRIES+h].tpl = '0;
      node_sum[NUM_ENTRIES+h].patch_cnt = '0;
      node_send[NUM_ENTRIES+h] = 1'b1;
    end
  end

  // Node summaries are padded to a power of two, so a read by node index
  // stays in range. The padding reads as a waiting node.
  assign node_sum_pad  = (NODE_PAD * $bits(node_sum_t))'(node_sum);
  assign node_send_pad = NODE_PAD'(node_send);

  // A send head is found from one bit per node, apart from the full kind, to
  // keep the ready bits short. A host segment on the other port is dropped.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic hseg;
      logic hseg_port;
      logic other_port;
      hseg = int'(i_head[s]) >= NUM_ENTRIES;
      hseg_port = 1'((i_head[s] - node_t'(NUM_ENTRIES)) >> HSEG_SLOT_W);
      other_port = hseg && hseg_port != i_port[s];
      o_head_send[s] = node_send_pad[i_head[s]] && i_len[s] != '0 && !other_port
          && !i_draining[s] && i_installed[s] && !i_closing[s];
    end
  end

  // The entry of an enqueue is summarized on its own, so the session heads
  // do not wait for the enqueue to be decoded.
  always_comb begin
    o_enq_send = send_queued[i_enq_entry] && enq_session[i_enq_entry] == i_enq_session;
    o_enq_info = '0;
    o_enq_info.kind = HEAD_SEND;
    o_enq_info.copy = node_sum[i_enq_entry].copy;
    o_enq_info.len = node_sum[i_enq_entry].len;
    o_enq_info.blocks = node_sum[i_enq_entry].blocks;
    o_enq_info.tpl = node_sum[i_enq_entry].tpl;
    o_enq_info.patch_cnt = node_sum[i_enq_entry].patch_cnt;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      enq_empty[s] = i_enq_valid && i_enq_session == sess_t'(s) && i_len[s] == '0;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      node_sum_t  sum;
      logic       off;
      head_kind_e kind;

      sum = node_sum_pad[i_head[s]];
      off = i_draining[s] || !i_installed[s] || i_closing[s];

      case (sum.code)
        NODE_UNLINK: kind = HEAD_UNLINK;
        NODE_GOOD_OFF: kind = HEAD_RETIRE;
        NODE_GOOD_SEND: kind = off ? HEAD_RETIRE : HEAD_SEND;
        NODE_GOOD_WAIT: kind = off ? HEAD_RETIRE : HEAD_WAIT;
        NODE_SPEC_SEND: kind = off ? HEAD_WAIT : HEAD_SEND;
        NODE_HSEG_0: kind = (off || i_port[s]) ? HEAD_DROP : HEAD_SEND;
        NODE_HSEG_1: kind = (off || !i_port[s]) ? HEAD_DROP : HEAD_SEND;
        default: kind = HEAD_WAIT;
      endcase
      if (i_len[s] == '0) begin
        kind = HEAD_NONE;
      end

      head_info_nxt[s].kind = kind;
      head_info_nxt[s].is_hseg = sum.code == NODE_HSEG_0 || sum.code == NODE_HSEG_1;
      head_info_nxt[s].copy = sum.copy;
      head_info_nxt[s].len = sum.len;
      head_info_nxt[s].blocks = sum.blocks;
      head_info_nxt[s].tpl = sum.tpl;
      head_info_nxt[s].patch_cnt = sum.patch_cnt;
    end
  end

  assign o_head_info_nxt = head_info_nxt;

  // the registered head takes the enqueued entry into an empty queue
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      head_info_reg[s] = head_info_nxt[s];
      if (enq_empty[s]) begin
        head_info_reg[s] = o_enq_info;
        if (!o_enq_send || i_draining[s] || !i_installed[s] || i_closing[s]) begin
          head_info_reg[s].kind = HEAD_WAIT;
        end
      end
    end
  end

  // backlog head
  always_comb begin
    entry_t entry;
    entry = i_head[BACKLOG_QUEUE][ENTRY_W-1:0];
    if (i_len[BACKLOG_QUEUE] == '0) begin
      backlog_kind_nxt = HEAD_NONE;
    end else if (dead[entry]) begin
      backlog_kind_nxt = HEAD_UNLINK;
    end else if (retire_ok[entry]) begin
      backlog_kind_nxt = HEAD_RETIRE;
    end else begin
      backlog_kind_nxt = HEAD_WAIT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_head_info <= '0;
      o_backlog_kind <= HEAD_NONE;
    end else begin
      o_head_info <= head_info_reg;
      o_backlog_kind <= backlog_kind_nxt;
    end
  end

`ifndef SYNTHESIS
  never_hseg_in_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_len[BACKLOG_QUEUE] != '0 |-> int'(i_head[BACKLOG_QUEUE]) < NUM_ENTRIES);

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_head_check
    linked_entry_is_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_len[s] != '0 && int'(i_head[s]) < NUM_ENTRIES |-> i_ent_status[i_head[s][ENTRY_W-1:0]].busy);
  end
`endif

endmodule
