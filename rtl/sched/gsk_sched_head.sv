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

    input node_t    [    NUM_QUEUES-1:0] i_head,
    input qlen_t    [    NUM_QUEUES-1:0] i_len,
    input queue_t   [     NUM_NODES-1:0] i_node_queue,
    input seg_len_t [NUM_HSEG_NODES-1:0] i_hseg_len,
    input logic     [   NUM_ENTRIES-1:0] i_stale,

    input logic [NUM_SESSIONS-1:0] i_installed,
    input logic [NUM_SESSIONS-1:0] i_closing,
    input logic [NUM_SESSIONS-1:0] i_draining,
    input logic [NUM_SESSIONS-1:0] i_port,

    output head_info_t [NUM_SESSIONS-1:0] o_head_info,
    output head_kind_e                    o_backlog_kind
);

  node_sum_t  [   NUM_NODES-1:0] node_sum;
  logic       [ NUM_ENTRIES-1:0] spec_ok_r;
  head_info_t [NUM_SESSIONS-1:0] head_info_nxt;
  head_kind_e                    backlog_kind_nxt;

  // speculation test per entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spec_ok_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        cyc_t verdict_by;
        cyc_t fcs_at;
        verdict_by = i_ent_status[e].verdict_cyc + cyc_t'(SPEC_ABORT_CYCLES);
        fcs_at = i_cycle + cyc_t'(SPEC_LAG_CYCLES + SPEC_START_CYCLES) +
            fcs_cycles(seg_len_t'(i_tpl_info[i_ent_status[e].tpl].len));
        spec_ok_r[e] <= i_spec_en && cyc_before(verdict_by, fcs_at);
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
      tpl_info_t    tpl;
      status = i_ent_status[e];
      active = status.copy[status.active_copy];
      tpl = i_tpl_info[status.tpl];
      node_sum[e] = '0;
      node_sum[e].dead = status.dead;
      node_sum[e].move = i_node_queue[e] != queue_t'(status.session);
      node_sum[e].wait_state = status.exact_pend || (active.vrd_known && !active.vrd_good);
      node_sum[e].good = active.vrd_known && active.vrd_good;
      node_sum[e].malformed = status.malformed || status.patch_cnt > tpl.slots;
      node_sum[e].tpl_off = !tpl.enabled;
      node_sum[e].stale = i_stale[e];
      node_sum[e].send_ok = active.fields_in
          && (node_sum[e].good || (!active.vrd_known && spec_ok_r[e]));
      node_sum[e].copy = status.active_copy;
      node_sum[e].len = seg_len_t'(tpl.len);
    end
    for (int h = 0; h < NUM_HSEG_NODES; h++) begin
      node_sum[NUM_ENTRIES+h] = '0;
      node_sum[NUM_ENTRIES+h].is_hseg = 1'b1;
      node_sum[NUM_ENTRIES+h].good = 1'b1;
      node_sum[NUM_ENTRIES+h].send_ok = 1'b1;
      node_sum[NUM_ENTRIES+h].hseg_port = (h / HSEG_SLOTS) != 0;
      node_sum[NUM_ENTRIES+h].len = i_hseg_len[h];
    end
  end

  // session heads
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      node_sum_t sum;
      logic      session_off;
      outcome_e  session_outcome;
      logic      trigger_off;
      outcome_e  trigger_outcome;

      sum = node_sum[i_head[s]];

      session_off = i_draining[s] || !i_installed[s] || i_closing[s];
      if (i_draining[s]) begin
        session_outcome = OUT_REMOVED;
      end else if (!i_installed[s]) begin
        session_outcome = OUT_NO_SESSION;
      end else begin
        session_outcome = OUT_CLOSING;
      end

      trigger_off = session_off || sum.malformed || sum.tpl_off || sum.stale;
      if (session_off) begin
        trigger_outcome = session_outcome;
      end else if (sum.malformed) begin
        trigger_outcome = OUT_MALFORMED;
      end else if (sum.tpl_off) begin
        trigger_outcome = OUT_TPL_DISABLED;
      end else begin
        trigger_outcome = OUT_STALE;
      end

      head_info_nxt[s] = '0;
      head_info_nxt[s].is_hseg = sum.is_hseg;
      head_info_nxt[s].copy = sum.copy;
      head_info_nxt[s].len = sum.len;
      head_info_nxt[s].blocks = seg_blocks(sum.len);
      head_info_nxt[s].outcome = trigger_outcome;

      if (i_len[s] == '0) begin
        head_info_nxt[s].kind = HEAD_NONE;
      end else if (sum.is_hseg) begin
        head_info_nxt[s].kind = (session_off || sum.hseg_port != i_port[s]) ? HEAD_DROP : HEAD_SEND;
      end else if (sum.dead) begin
        head_info_nxt[s].kind = HEAD_UNLINK;
      end else if (sum.move) begin
        head_info_nxt[s].kind = HEAD_MOVE;
      end else if (sum.wait_state) begin
        head_info_nxt[s].kind = HEAD_WAIT;
      end else if (sum.good && trigger_off) begin
        head_info_nxt[s].kind = HEAD_RETIRE;
      end else if (sum.send_ok && !trigger_off) begin
        head_info_nxt[s].kind = HEAD_SEND;
      end else begin
        head_info_nxt[s].kind = HEAD_WAIT;
      end
    end
  end

  // backlog head
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // a backlog head needs only its dead and verdict bits
    node_sum_t sum;
    // verilator lint_on UNUSEDSIGNAL
    sum = node_sum[i_head[BACKLOG_QUEUE]];
    if (i_len[BACKLOG_QUEUE] == '0) begin
      backlog_kind_nxt = HEAD_NONE;
    end else if (sum.dead) begin
      backlog_kind_nxt = HEAD_UNLINK;
    end else if (sum.good && !sum.wait_state) begin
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
      o_head_info <= head_info_nxt;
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
