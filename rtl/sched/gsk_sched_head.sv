module gsk_sched_head
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_spec_en,
    input logic i_risk_en,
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
    // entries whose copy failed its risk check
    input logic     [   NUM_ENTRIES-1:0] i_rejected,
    input logic     [   NUM_ENTRIES-1:0] i_reject_copy,

    input logic [NUM_SESSIONS-1:0] i_installed,
    input logic [NUM_SESSIONS-1:0] i_closing,
    input logic [NUM_SESSIONS-1:0] i_draining,
    input logic [NUM_SESSIONS-1:0] i_port,

    output head_info_t [NUM_SESSIONS-1:0] o_head_info_nxt,
    output logic                          o_enq_send,
    output logic       [NUM_SESSIONS-1:0] o_head_send,
    output head_info_t                    o_enq_info,
    output head_info_t [NUM_SESSIONS-1:0] o_head_info,
    output pick_fact_t [ NUM_ENTRIES-1:0] o_pick_fact,
    output head_kind_e                    o_backlog_kind,
    output node_why_e  [ NUM_ENTRIES-1:0] o_why
);

  // template facts of each entry, looked up when its template changes
  logic       [  NUM_ENTRIES-1:0]                  tpl_copy_r;
  logic       [  NUM_ENTRIES-1:0]                  facts_valid_r;
  logic       [  NUM_ENTRIES-1:0]                  facts_on_r;
  logic       [  NUM_ENTRIES-1:0]                  lookup_need;
  logic       [ LOOKUP_PORTS-1:0][NUM_ENTRIES-1:0] lookup_grant;
  tpl_t       [ LOOKUP_PORTS-1:0]                  lookup_tpl;
  logic       [ LOOKUP_PORTS-1:0][NUM_ENTRIES-1:0] lookup_grant_r;
  tpl_t       [ LOOKUP_PORTS-1:0]                  lookup_tpl_r;
  tpl_info_t  [ LOOKUP_PORTS-1:0]                  lookup_info;
  tpl_info_t  [NUM_TEMPLATES-1:0]                  tpl_info_r;
  seg_len_t   [  NUM_ENTRIES-1:0]                  len_now;
  logic       [  NUM_ENTRIES-1:0][PATCH_CNT_W-1:0] slots_now;
  logic       [  NUM_ENTRIES-1:0]                  facts_on_now;
  tpl_t       [  NUM_ENTRIES-1:0]                  tpl_r;
  logic       [  NUM_ENTRIES-1:0]                  tpl_on_r;
  seg_len_t   [  NUM_ENTRIES-1:0]                  tpl_len_r;
  logic       [  NUM_ENTRIES-1:0][PATCH_CNT_W-1:0] tpl_slots_r;
  logic       [  NUM_ENTRIES-1:0][PATCH_CNT_W-1:0] patch_cnt_r;
  cyc_t       [  NUM_ENTRIES-1:0]                  verdict_r;
  cyc_t                                            cycle_ahead_r;
  logic       [  NUM_ENTRIES-1:0]                  same_now;
  logic       [  NUM_ENTRIES-1:0]                  same_r;
  logic       [  NUM_ENTRIES-1:0]                  spec_ok_r;
  logic       [  NUM_ENTRIES-1:0]                  risk_ok_r;

  node_sum_t  [    NUM_NODES-1:0]                  node_sum;
  head_info_t [ NUM_SESSIONS-1:0]                  head_info_reg;
  logic       [  NUM_ENTRIES-1:0]                  send_queued;
  logic       [    NUM_NODES-1:0]                  node_send;
  logic       [     NODE_PAD-1:0]                  node_send_pad;
  sess_t      [  NUM_ENTRIES-1:0]                  enq_session;
  logic       [ NUM_SESSIONS-1:0]                  enq_empty;
  logic       [  NUM_ENTRIES-1:0]                  retire_ok;
  logic       [  NUM_ENTRIES-1:0]                  dead;
  head_info_t [ NUM_SESSIONS-1:0]                  head_info_nxt;
  node_sum_t  [     NODE_PAD-1:0]                  node_sum_pad;
  head_kind_e                                      backlog_kind_nxt;

  // Only the enable of each entry's template is read every cycle. The
  // length and slot count of a busy entry are looked up on a few shared
  // ports when its template changes, and again when it is enabled, because a
  // template can be rewritten only while it is disabled.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      lookup_need[e] = i_ent_status[e].busy && (!facts_valid_r[e] || tpl_r[e] != i_ent_status[e].tpl
          || (tpl_on_r[e] && !facts_on_now[e]));
    end
  end

  // Needs in any entry below each entry, by a prefix tree.
  function automatic logic [NUM_ENTRIES-1:0] any_below(input logic [NUM_ENTRIES-1:0] bits);
    logic [NUM_ENTRIES-1:0] seen;
    seen = bits << 1;
    for (int span = 1; span < NUM_ENTRIES; span = span * 2) begin
      seen = seen | (seen << span);
    end
    return seen;
  endfunction

  function automatic logic [NUM_ENTRIES-1:0] reverse(input logic [NUM_ENTRIES-1:0] bits);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      reverse[e] = bits[NUM_ENTRIES-1-e];
    end
  endfunction

  // The template of the first entry that needs a lookup is found by a
  // balanced tree beside the grant, so the table read does not wait for the
  // one-hot grant.
  function automatic tpl_t first_tpl(input logic [NUM_ENTRIES-1:0] bits,
                                     input tpl_t [NUM_ENTRIES-1:0] tpls);
    logic [NUM_ENTRIES-1:0] any;
    tpl_t [NUM_ENTRIES-1:0] value;
    any   = bits;
    value = tpls;
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int n = 0; n < (NUM_ENTRIES >> (level + 1)); n++) begin
        value[n] = any[2*n] ? value[2*n] : value[2*n+1];
        any[n]   = any[2*n] || any[2*n+1];
      end
    end
    return value[0];
  endfunction

  // lookup ports, the lowest and the highest entry that needs one
  always_comb begin
    tpl_t [NUM_ENTRIES-1:0] tpls;
    tpl_t [NUM_ENTRIES-1:0] tpls_down;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      tpls[e] = i_ent_status[e].tpl;
      tpls_down[e] = i_ent_status[NUM_ENTRIES-1-e].tpl;
    end
    lookup_grant[0] = lookup_need & ~any_below(lookup_need);
    lookup_grant[1] = lookup_need & ~reverse(any_below(reverse(lookup_need)));
    lookup_tpl[0]   = first_tpl(lookup_need, tpls);
    lookup_tpl[1]   = first_tpl(reverse(lookup_need), tpls_down);
  end

  // The table is read in the cycle after the grant, from registered
  // indices and a registered copy of the template facts, because both the
  // template index and the facts arrive late. The entry takes the facts
  // straight from the read in that cycle, so they are current one cycle
  // after the change, and registers them. A copy one cycle old is safe
  // because the enable is read live and an enable starts a new lookup.
  always_ff @(posedge i_clk) begin
    tpl_info_r <= i_tpl_info;
  end

  always_comb begin
    for (int l = 0; l < LOOKUP_PORTS; l++) begin
      lookup_info[l] = tpl_info_r[lookup_tpl_r[l]];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      len_now[e] = tpl_len_r[e];
      slots_now[e] = tpl_slots_r[e];
      facts_on_now[e] = facts_on_r[e];
      for (int l = 0; l < LOOKUP_PORTS; l++) begin
        if (lookup_grant_r[l][e]) begin
          len_now[e] = seg_len_t'(lookup_info[l].len);
          slots_now[e] = lookup_info[l].slots;
          facts_on_now[e] = lookup_info[l].enabled;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_grant_r <= '0;
      facts_valid_r <= '0;
      facts_on_r <= '0;
    end else begin
      lookup_grant_r <= lookup_grant;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        facts_on_r[e] <= facts_on_now[e] && (tpl_on_r[e] || lookup_grant_r[0][e] || lookup_grant_r[1][e]);
        if (lookup_grant[0][e] || lookup_grant[1][e]) begin
          facts_valid_r[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_tpl_r <= lookup_tpl;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int l = 0; l < LOOKUP_PORTS; l++) begin
        if (lookup_grant[l][e]) begin
          tpl_r[e] <= lookup_tpl[l];
        end
      end
      tpl_len_r[e] <= len_now[e];
      tpl_slots_r[e] <= slots_now[e];
      tpl_copy_r[e] <= i_ent_status[e].active_copy;
      tpl_on_r[e] <= i_tpl_info[i_ent_status[e].tpl].enabled;
      patch_cnt_r[e] <= i_ent_status[e].patch_cnt;
      verdict_r[e] <= i_ent_status[e].verdict_cyc;
    end
    cycle_ahead_r <= i_cycle + cyc_t'(SPEC_LAG_CYCLES + SPEC_START_CYCLES);
  end

  // A pick in the next cycle takes the copy, template and patch count that
  // its ready bit was computed from.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      o_pick_fact[e].copy = tpl_copy_r[e];
      o_pick_fact[e].tpl = tpl_r[e];
      o_pick_fact[e].patch_cnt = patch_cnt_r[e];
    end
  end

  // The registered facts hold only while the active copy, its template and
  // its verdict cycle are those they were taken from, so an entry reused or
  // switched to its other copy waits until they catch up.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      same_now[e] = tpl_copy_r[e] == i_ent_status[e].active_copy && !lookup_need[e]
          && verdict_r[e] == i_ent_status[e].verdict_cyc;
    end
  end

  // speculation test
  // An order offered before its risk verdict needs that verdict in time as
  // well, which the check's fixed latency gives for every length.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_r <= '0;
      spec_ok_r <= '0;
      risk_ok_r <= '0;
    end else begin
      same_r <= same_now;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        spec_ok_r[e] <= i_spec_en && cyc_before(
            verdict_r[e] + cyc_t'(SPEC_ABORT_CYCLES), cycle_ahead_r + cyc_t'(fcs_cycles(len_now[e]))
        );
        risk_ok_r[e] <= !i_spec_en || !i_risk_en || risk_in_time(len_now[e]);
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
      send = active.fields_in && (good || spec) && risk_ok_r[e];

      if (status.malformed || status.patch_cnt > slots_now[e]) begin
        why = WHY_MALFORMED;
      end else if (!tpl_on_r[e]) begin
        why = WHY_TPL_OFF;
      end else if (i_rejected[e] && i_reject_copy[e] == status.active_copy) begin
        why = WHY_RISK;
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

      node_sum[e].len = len_now[e];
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
      node_sum[NUM_ENTRIES+h].len = i_hseg_len[h];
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
    o_enq_info.len = len_now[i_enq_entry];
    o_enq_info.blocks = seg_blocks(len_now[i_enq_entry]);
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
      head_info_nxt[s].len = sum.len;
      head_info_nxt[s].blocks = seg_blocks(sum.len);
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
  for (genvar l = 0; l < LOOKUP_PORTS; l++) begin : g_lookup_check
    lookup_grant_one_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_grant[l]));

    lookup_grant_needed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_grant[l] & ~lookup_need) == '0);
  end

  lookup_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_need != '0 |-> lookup_grant[0] != '0);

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
