module gsk_sched_entries
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cyc_t                            i_cycle,
    input logic [NUM_PORTS-1:0][ENTRY_W:0] i_port_entry_cap,
    input logic [  ENTRY_W-1:0]            i_entry_reserve,

    input logic     i_install_valid,
    input sess_t    i_install_session,
    input ent_cnt_t i_install_cap,

    input logic     [NUM_SESSIONS-1:0] i_installed,
    input logic     [NUM_SESSIONS-1:0] i_closing,
    input logic     [NUM_SESSIONS-1:0] i_draining,
    input logic     [NUM_SESSIONS-1:0] i_port,
    input ent_cnt_t [NUM_SESSIONS-1:0] i_entry_cap,
    input cyc_t     [NUM_SESSIONS-1:0] i_deadline,

    // verilator lint_off UNUSEDSIGNAL
    // only the busy bit, active copy and template are read
    input ent_status_t [NUM_ENTRIES-1:0] i_ent_status,
    // verilator lint_on UNUSEDSIGNAL

    // arrival cycle of the active copy, one cycle after the entry is named
    output entry_t o_arrival_entry,
    input  cyc_t   i_arrival,

    input logic   i_enq_valid,
    input entry_t i_enq_entry,
    input sess_t  i_enq_session,

    input logic i_append_valid,
    input logic i_append_entry,
    input entry_t i_append_slot,
    input sess_t i_append_session,
    // over a cap, decoded per session in parallel with the append
    input logic i_append_backlog,
    output logic [NUM_SESSIONS-1:0] o_over_cap,

    // entries that leave the counts
    input logic                   i_leave_valid,
    input sess_t                  i_leave_session,
    input entry_t                 i_leave_entry,
    input logic   [NUM_PORTS-1:0] i_sent_valid,
    input sess_t  [NUM_PORTS-1:0] i_sent_session,
    input entry_t [NUM_PORTS-1:0] i_sent_entry,

    // entries that end here, retired, unlinked or sent
    input logic   i_end_valid,
    input entry_t i_end_entry,

    output logic [  NUM_ENTRIES-1:0] o_stale,
    output logic [  NUM_ENTRIES-1:0] o_age_wait,
    output logic [NUM_TEMPLATES-1:0] o_tpl_held,
    output logic                     o_enq_stale
);

  cyc_t                         lead_r;
  cyc_t     [  NUM_ENTRIES-1:0] arrival_r;
  logic     [  NUM_ENTRIES-1:0] arrival_copy_r;
  logic     [  NUM_ENTRIES-1:0] arrival_named_r;
  logic     [  NUM_ENTRIES-1:0] arrival_new;
  logic     [  NUM_ENTRIES-1:0] arrival_moved;
  logic     [  NUM_ENTRIES-1:0] age_wait_r;
  logic                         read_valid;
  entry_t                       read_entry;
  logic                         read_valid_r;
  entry_t                       read_entry_r;
  sess_t                        read_session_r;
  sess_t                        new_session;
  logic                         read_single_r;
  logic                         read_deadline_on_r;
  logic                         read_deadline_huge_r;
  cyc_t                         enq_limit_r;
  cyc_t                         limit_lead_r;
  cyc_t     [ NUM_SESSIONS-1:0] sess_limit_r;
  logic     [ NUM_SESSIONS-1:0] sess_on_r;
  logic     [ NUM_SESSIONS-1:0] sess_huge_r;
  cyc_t                         enq_margin;
  logic                         enq_hit;
  cyc_t     [  NUM_ENTRIES-1:0] deadline_r;
  logic     [  NUM_ENTRIES-1:0] deadline_en_r;
  logic     [  NUM_ENTRIES-1:0] stale_r;
  logic     [  NUM_ENTRIES-1:0] node_port_r;
  logic                         stamp_counted_r;
  sess_t                        stamp_session_r;
  logic                         stamp_port_r;
  logic     [    NUM_PORTS-1:0] sent_r;
  logic                         leave_r;
  sess_t                        leave_session_r;
  logic                         leave_port_r;
  sess_t    [    NUM_PORTS-1:0] sent_session_r;
  logic     [    NUM_PORTS-1:0] sent_port_r;
  ent_cnt_t [ NUM_SESSIONS-1:0] sess_ent_r;
  ent_cnt_t [ NUM_SESSIONS-1:0] sess_ent_nxt;
  logic     [ NUM_SESSIONS-1:0] sess_room_r;
  logic     [ NUM_SESSIONS-1:0] sess_room2_r;
  logic     [    NUM_PORTS-1:0] port_fits;
  logic                         total_fits;
  ent_cnt_t [    NUM_PORTS-1:0] port_load;
  ent_cnt_t                     total_load;
  ent_cnt_t [    NUM_PORTS-1:0] port_ent_r;
  ent_cnt_t [    NUM_PORTS-1:0] port_ent_nxt;
  ent_cnt_t                     total_ent_r;
  ent_cnt_t                     total_ent_nxt;
  entry_t                       append_slot;
  logic     [  NUM_ENTRIES-1:0] member_r;
  logic                         deadline_wr_r;
  entry_t                       deadline_slot_r;
  cyc_t                         deadline_val_r;
  logic     [NUM_TEMPLATES-1:0] held_nxt;

  assign append_slot = i_append_slot;

  // The cap check of every session is prepared from registered counts, so an
  // append only selects it. The counts take an append one cycle late, so the
  // append of the last cycle is added here.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_load[p] = port_ent_r[p] + ent_cnt_t'(stamp_counted_r && stamp_port_r == 1'(p));
      port_fits[p] = port_load[p] < i_port_entry_cap[p];
    end
    total_load = total_ent_r + ent_cnt_t'(stamp_counted_r);
    total_fits = total_load < ent_cnt_t'(NUM_ENTRIES) - ent_cnt_t'(i_entry_reserve);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      logic sess_fits;
      sess_fits = (stamp_counted_r && stamp_session_r == sess_t'(s)) ? sess_room2_r[s]
                                                                     : sess_room_r[s];
      o_over_cap[s] = i_installed[s] && !i_closing[s] && !i_draining[s]
          && !(sess_fits && port_fits[i_port[s]] && total_fits);
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_counted_r <= 1'b0;
    end else begin
      stamp_counted_r <= i_append_valid && i_append_entry && !i_append_backlog;
    end
    stamp_session_r <= i_append_session;
    stamp_port_r    <= i_port[i_append_session];
  end

  // lowest set bit, found by a balanced tree to keep the read port shallow
  function automatic entry_t first_entry(input logic [NUM_ENTRIES-1:0] bits);
    logic   [NUM_ENTRIES-1:0] any;
    entry_t [NUM_ENTRIES-1:0] index;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      any[e]   = bits[e];
      index[e] = '0;
    end
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int n = 0; n < (NUM_ENTRIES >> (level + 1)); n++) begin
        index[n] = any[2*n] ? index[2*n] : (index[2*n+1] | entry_t'(1 << level));
        any[n]   = any[2*n] || any[2*n+1];
      end
    end
    return index[0];
  endfunction

  // Arrival reads. A new entry is named in its first busy cycle, ahead of
  // its enqueue one cycle later, and an entry whose active copy changed is
  // named again in a cycle without a new entry.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      arrival_new[e] = i_ent_status[e].busy && !arrival_named_r[e];
      arrival_moved[e] = i_ent_status[e].busy && arrival_named_r[e]
          && arrival_copy_r[e] != i_ent_status[e].active_copy;
    end
    read_valid = |arrival_new || |arrival_moved;
    read_entry = |arrival_new ? first_entry(arrival_new) : first_entry(arrival_moved);
  end

  assign o_arrival_entry = read_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      arrival_named_r <= '0;
      age_wait_r <= '0;
    end else begin
      read_valid_r <= read_valid;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (!i_ent_status[e].busy) begin
          arrival_named_r[e] <= 1'b0;
        end else if (read_valid && read_entry == entry_t'(e)) begin
          arrival_named_r[e] <= 1'b1;
        end
        age_wait_r[e] <= arrival_new[e] || arrival_moved[e]
            || (read_valid_r && read_entry_r == entry_t'(e));
      end
    end
  end

  // Latest fresh arrival of each session for an enqueue two cycles on, kept
  // per session so that the read of the new entry only selects it.
  always_ff @(posedge i_clk) begin
    limit_lead_r <= i_cycle + cyc_t'(STALE_AGE_LEAD_CYCLES + 2);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      sess_limit_r[s] <= limit_lead_r - i_deadline[s];
      sess_on_r[s] <= i_deadline[s] != '0;
      sess_huge_r[s] <= i_deadline[s][CYC_W-1:CYC_W-2] != '0;
    end
  end

  // The session of a single new entry is taken from the new bits
  // themselves, not from the encoded entry, to keep the enqueue limit short.
  // More than one new entry leaves the enqueue off the fast path.
  always_comb begin
    new_session = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      new_session = new_session | (arrival_new[e] ? i_ent_status[e].session : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_single_r <= 1'b0;
    end else begin
      read_single_r <= $onehot(arrival_new);
    end
  end

  always_ff @(posedge i_clk) begin
    read_entry_r <= read_entry;
    read_session_r <= new_session;
    read_deadline_on_r <= sess_on_r[new_session];
    read_deadline_huge_r <= sess_huge_r[new_session];
    enq_limit_r <= sess_limit_r[new_session];
    if (read_valid) begin
      arrival_copy_r[read_entry] <= i_ent_status[read_entry].active_copy;
    end
    if (read_valid_r) begin
      arrival_r[read_entry_r] <= i_arrival;
    end
  end

  // The stale bit of an entry lags its arrival by two cycles, so the head
  // waits from a copy change or a read until the bit has caught up, and the
  // bit is masked meanwhile because it may still hold the age of an older
  // copy or of the entry's last trigger.
  assign o_age_wait = age_wait_r;
  assign o_stale = stale_r & ~age_wait_r;

  // The age of every entry is taken at the offer that a ready bit of the
  // next cycle would make, so a stale bit stops every late offer.
  always_ff @(posedge i_clk) begin
    lead_r <= i_cycle + cyc_t'(STALE_AGE_LEAD_CYCLES);
  end

  // An enqueue that goes straight to its ready bit is offered a cycle
  // sooner, and its age is taken from the read port. The entry was named a
  // cycle before, with the deadline of its session, so the latest fresh
  // arrival is ready and the check is a sign test. The age of a new entry
  // is a few cycles, so a deadline of 2^22 cycles or more never stops it.
  // Any other enqueue with a deadline is kept off the fast path and offered
  // from its head once the stale bit holds.
  assign enq_hit = read_single_r && read_entry_r == i_enq_entry && read_session_r == i_enq_session;
  assign enq_margin = enq_limit_r - i_arrival;
  assign o_enq_stale = i_enq_valid && (enq_hit ? read_deadline_on_r && !read_deadline_huge_r
      && !enq_margin[CYC_W-1] && enq_margin != '0 : i_deadline[i_enq_session] != '0);

  // The deadline of an appended entry is written one cycle after the append
  // to keep the enqueue off the enables of the deadline array, and its stale
  // bit is taken from the new deadline in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_wr_r <= 1'b0;
    end else begin
      deadline_wr_r <= i_append_valid && i_append_entry;
    end
    deadline_slot_r <= append_slot;
    deadline_val_r  <= i_deadline[i_append_session];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_en_r <= '0;
      stale_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        logic deadline_on;
        cyc_t deadline;
        deadline_on = deadline_en_r[e];
        deadline = deadline_r[e];
        if (deadline_wr_r && deadline_slot_r == entry_t'(e)) begin
          deadline_on = deadline_val_r != '0;
          deadline = deadline_val_r;
        end
        stale_r[e] <= deadline_on && lead_r - arrival_r[e] >= deadline;
      end
      if (deadline_wr_r) begin
        deadline_en_r[deadline_slot_r] <= deadline_val_r != '0;
      end
      if (i_end_valid) begin
        deadline_en_r[i_end_entry] <= 1'b0;
        stale_r[i_end_entry] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_sent_valid[p]) begin
          deadline_en_r[i_sent_entry[p]] <= 1'b0;
          stale_r[i_sent_entry[p]] <= 1'b0;
        end
      end
      if (i_append_valid && i_append_entry) begin
        stale_r[append_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (deadline_wr_r) begin
      deadline_r[deadline_slot_r] <= deadline_val_r;
    end
    if (i_append_valid && i_append_entry) begin
      node_port_r[append_slot] <= i_port[i_append_session];
    end
  end

  // entry counts behind the caps
  always_comb begin
    sess_ent_nxt  = sess_ent_r;
    port_ent_nxt  = port_ent_r;
    total_ent_nxt = total_ent_r;
    if (stamp_counted_r) begin
      sess_ent_nxt[stamp_session_r] = sess_ent_nxt[stamp_session_r] + 1'b1;
      port_ent_nxt[stamp_port_r] = port_ent_nxt[stamp_port_r] + 1'b1;
      total_ent_nxt = total_ent_nxt + 1'b1;
    end
    if (leave_r) begin
      sess_ent_nxt[leave_session_r] = sess_ent_nxt[leave_session_r] - 1'b1;
      port_ent_nxt[leave_port_r] = port_ent_nxt[leave_port_r] - 1'b1;
      total_ent_nxt = total_ent_nxt - 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (sent_r[p]) begin
        sess_ent_nxt[sent_session_r[p]] = sess_ent_nxt[sent_session_r[p]] - 1'b1;
        port_ent_nxt[sent_port_r[p]] = port_ent_nxt[sent_port_r[p]] - 1'b1;
        total_ent_nxt = total_ent_nxt - 1'b1;
      end
    end
  end

  // A sent entry or one that a head action takes off leaves the counts a
  // cycle late, which only delays room. The port is taken at once, because a
  // move writes the entry's new port in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r  <= '0;
      leave_r <= 1'b0;
    end else begin
      sent_r  <= i_sent_valid;
      leave_r <= i_leave_valid;
    end
    leave_session_r <= i_leave_session;
    leave_port_r    <= node_port_r[i_leave_entry];
    for (int p = 0; p < NUM_PORTS; p++) begin
      sent_session_r[p] <= i_sent_session[p];
      sent_port_r[p] <= node_port_r[i_sent_entry[p]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_ent_r   <= '0;
      port_ent_r   <= '0;
      total_ent_r  <= '0;
      sess_room_r  <= '0;
      sess_room2_r <= '0;
    end else begin
      sess_ent_r  <= sess_ent_nxt;
      port_ent_r  <= port_ent_nxt;
      total_ent_r <= total_ent_nxt;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        ent_cnt_t cap;
        cap = (i_install_valid && i_install_session == sess_t'(s)) ? i_install_cap : i_entry_cap[s];
        sess_room_r[s]  <= sess_ent_nxt[s] < cap;
        sess_room2_r[s] <= sess_ent_nxt[s] + 1'b1 < cap;
      end
    end
  end

  // Templates named by the active copy of an entry on a session queue or on
  // the wire are held, so the order builder refuses to rewrite them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_r <= '0;
    end else begin
      if (i_leave_valid) begin
        member_r[i_leave_entry] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_sent_valid[p]) begin
          member_r[i_sent_entry[p]] <= 1'b0;
        end
      end
      if (i_append_valid && i_append_entry) begin
        member_r[append_slot] <= !i_append_backlog;
      end
    end
  end

  always_comb begin
    held_nxt = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (member_r[e]) begin
        held_nxt[i_ent_status[e].tpl] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tpl_held <= '0;
    end else begin
      o_tpl_held <= held_nxt;
    end
  end

`ifndef SYNTHESIS
  ent_cnt_t member_total;

  always_comb begin
    member_total = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      member_total = member_total + sess_ent_r[s];
    end
  end

  session_counts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    member_total == total_ent_r && port_ent_r[0] + port_ent_r[1] == total_ent_r);

  total_within_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(total_ent_r) <= NUM_ENTRIES);

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry_check
    held_entry_is_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) member_r[e] |-> i_ent_status[e].busy);

    held_template_is_reported :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) member_r[e] && $stable(
        i_ent_status[e].tpl
    ) |=> o_tpl_held[$past(
        i_ent_status[e].tpl
    )]);
  end

  arrival_read_for_busy_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_valid |-> i_ent_status[read_entry].busy);

  enqueue_without_arrival_is_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq_valid && !enq_hit && i_deadline[i_enq_session] != '0 |-> o_enq_stale);

  backlog_only_for_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid && i_append_backlog |-> i_append_entry);

  backlog_when_over_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append_valid && i_append_entry |-> i_append_backlog == o_over_cap[i_append_session]);
`endif

endmodule
