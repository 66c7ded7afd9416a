module gsk_dedup_table
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
#(
    // fewer entries only for the formal proof
    parameter int ENTRIES = NUM_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // header event in the compare stage
    input  logic                      i_cmp_valid,
    input  logic                      i_cmp_feed,
    input  trig_id_t                  i_cmp_id,
    input  trig_id_t  [NUM_FEEDS-1:0] i_feed_id,
    input  copy_hdr_t                 i_cmp_copy,
    input  logic                      i_cmp_parity,
    output cmp_kind_e                 o_cmp_kind,
    output entry_t                    o_cmp_entry,

    // fields and verdict events after the input register
    input  logic     [NUM_FEEDS-1:0] i_fld_valid,
    input  logic     [NUM_FEEDS-1:0] i_vrd_valid,
    input  verdict_t [NUM_FEEDS-1:0] i_vrd,
    output logic     [NUM_FEEDS-1:0] o_fld_wr_valid,
    output entry_t   [NUM_FEEDS-1:0] o_fld_wr_entry,

    // bloom result of a new entry
    input logic   i_new_valid,
    input entry_t i_new_entry,
    input logic   i_new_hit,

    // exact table and bloom responses
    input logic       i_xrsp_valid,
    input exact_rsp_t i_xrsp,
    input logic       i_xins_rsp_valid,
    input entry_t     i_xins_rsp_entry,
    input logic       i_bloom_landed,
    input entry_t     i_bloom_landed_entry,

    // scheduler done, already accepted
    input logic       i_done_fire,
    input done_kind_e i_done_kind,
    input entry_t     i_done_entry,
    input logic       i_done_copy,
    input logic       i_done_parity,

    // commits the scheduler has made and not yet handed over
    input logic [ENTRIES-1:0] i_commit_wait,

    // report owed after an exact-table full or overflow answer
    output logic     o_xrpt_valid,
    output logic     o_xrpt_pend,
    output entry_t   o_xrpt_entry,
    output logic     o_xrpt_copy,
    output outcome_e o_xrpt_outcome,
    input  logic     i_xrpt_accept,

    // takeover reads the new active copy's header word
    output logic      o_tko_rd_valid,
    output entry_t    o_tko_rd_entry,
    output logic      o_tko_rd_copy,
    input  copy_hdr_t i_tko_rd_data,

    output logic o_takeover,
    output logic o_dup_exact,
    output logic o_drop,

    output trig_id_t    [ENTRIES-1:0] o_ids,
    output logic        [ENTRIES-1:0] o_op_parity,
    output ent_status_t [ENTRIES-1:0] o_status
);

  typedef logic [ENTRIES-1:0] vec_t;

  function automatic vec_t lowest_one(input vec_t value);
    vec_t below;
    below = value;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return value & ~(below << 1);
  endfunction

  function automatic entry_t onehot_index(input vec_t onehot);
    entry_t index;
    index = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (onehot[entry]) begin
        index = index | entry_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic vec_t decode(input entry_t index);
    vec_t onehot;
    onehot = '0;
    onehot[index] = 1'b1;
    return onehot;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the helpers take a copy's status whole and read only its verdict bits
  function automatic logic copy_bad(input copy_status_t copy);
    return copy.vrd_known && !copy.vrd_good;
  endfunction

  function automatic logic copy_good(input copy_status_t copy);
    return copy.vrd_known && copy.vrd_good;
  endfunction

  function automatic logic copy_alive(input copy_status_t copy);
    return copy.present && !copy_bad(copy);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // entry state
  trig_id_t    [  ENTRIES-1:0] id_r;
  ent_status_t [  ENTRIES-1:0] status_r;
  ent_status_t [  ENTRIES-1:0] status_nxt;
  vec_t                        committed_r;
  vec_t                        committed_nxt;
  xrpt_e       [  ENTRIES-1:0] xrpt_r;
  xrpt_e       [  ENTRIES-1:0] xrpt_nxt;
  vec_t                        xlkp_out_r;
  vec_t                        xlkp_out_nxt;
  vec_t                        unlinked_r;
  vec_t                        unlinked_nxt;
  vec_t                        outcome_r;
  vec_t                        outcome_nxt;
  vec_t                        bloom_landed_r;
  vec_t                        bloom_landed_nxt;
  vec_t                        xins_landed_r;
  vec_t                        xins_landed_nxt;
  vec_t                        tko_pend_r;
  vec_t                        tko_pend_nxt;
  vec_t                        op_parity_r;
  vec_t                        op_parity_nxt;
  vec_t                        free_vec;

  // compare
  vec_t        [NUM_FEEDS-1:0] id_equal_r;
  logic        [NUM_FEEDS-1:0] feed_is_cmp;
  vec_t                        match;
  vec_t                        idle;
  vec_t                        feed_present;
  logic                        hit;
  logic                        hit_committed;
  logic                        hit_present;
  vec_t                        free_onehot;
  cmp_kind_e                   cmp_kind;
  vec_t                        target_onehot;
  entry_t                      target_entry;
  logic                        target_valid;
  vec_t                        alloc_vec;
  vec_t                        attach_vec;

  // per-feed frame in progress
  logic        [NUM_FEEDS-1:0] cur_valid_r;
  entry_t      [NUM_FEEDS-1:0] cur_entry_r;
  logic        [NUM_FEEDS-1:0] cur_valid_nxt;
  entry_t      [NUM_FEEDS-1:0] cur_entry_nxt;
  logic        [NUM_FEEDS-1:0] forward;
  logic        [NUM_FEEDS-1:0] event_valid;
  vec_t        [NUM_FEEDS-1:0] event_onehot;
  entry_t      [NUM_FEEDS-1:0] event_entry;
  vec_t        [NUM_FEEDS-1:0] fld_vec;
  vec_t        [NUM_FEEDS-1:0] vrd_vec;

  // takeover and reports
  vec_t                        tko_req;
  logic                        tko_any;
  vec_t                        tko_grant;
  entry_t                      tko_idx;
  logic                        tko_rd_valid_r;
  entry_t                      tko_rd_entry_r;
  logic                        tko_rd_copy_r;
  vec_t                        tko_rd_grant_r;
  logic                        tko_valid_r;
  vec_t                        tko_grant_r;
  logic                        tko_copy_r;
  vec_t                        tko_apply;
  vec_t                        xrpt_req;
  vec_t                        xrpt_req_nxt;
  logic                        xrpt_pend_r;
  logic                        xrpt_any;
  vec_t                        xrpt_grant;
  entry_t                      xrpt_idx;
  vec_t                        xrpt_take;
  vec_t                        done_vec;
  vec_t                        new_vec;
  vec_t                        xrsp_vec;
  vec_t                        xins_vec;
  vec_t                        landed_vec;

  // The IDs are compared a cycle early, with each feed's ID register, and the
  // compare takes the result of its header's feed. An entry allocated in that
  // cycle is compared with the ID it is given, so a copy right behind its
  // first copy still meets it.
  always_ff @(posedge i_clk) begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        id_equal_r[feed][entry] <= alloc_vec[entry] ? feed_is_cmp[feed] :
            id_r[entry] == i_feed_id[feed];
      end
    end
  end

  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      feed_is_cmp[feed] = i_cmp_id == i_feed_id[feed];
    end
  end

  // compare against every live entry
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      idle[entry] = !status_r[entry].busy;
      match[entry] = status_r[entry].busy && !status_r[entry].dead && id_equal_r[i_cmp_feed][entry];
      feed_present[entry] = status_r[entry].copy[i_cmp_feed].present;
    end
  end

  assign hit = |match;
  assign hit_committed = |(match & (committed_r | i_commit_wait));
  assign hit_present = |(match & feed_present);
  assign free_onehot = lowest_one(idle);

  always_comb begin
    if (!i_cmp_valid) begin
      cmp_kind = CMP_NONE;
    end else if (hit) begin
      if (hit_committed) begin
        cmp_kind = CMP_DUP;
      end else if (hit_present) begin
        cmp_kind = CMP_SAME_FEED;
      end else begin
        cmp_kind = CMP_ATTACH;
      end
    end else if (|idle) begin
      cmp_kind = CMP_NEW;
    end else begin
      cmp_kind = CMP_OVERLOAD;
    end
  end

  assign target_onehot = hit ? match : free_onehot;
  assign target_entry = onehot_index(target_onehot);
  assign target_valid = cmp_kind == CMP_ATTACH || cmp_kind == CMP_NEW;
  assign alloc_vec = cmp_kind == CMP_NEW ? free_onehot : '0;
  assign attach_vec = cmp_kind == CMP_ATTACH ? match : '0;

  assign o_cmp_kind = cmp_kind;
  assign o_cmp_entry = target_entry;

  // A fields or verdict event in the same cycle as its own header's compare
  // takes the compare's target, because the frame's entry is not yet in the
  // per-feed register.
  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      forward[feed] = i_cmp_valid && i_cmp_feed == 1'(feed);
      event_valid[feed] = forward[feed] ? target_valid : cur_valid_r[feed];
      event_entry[feed] = forward[feed] ? target_entry : cur_entry_r[feed];
      event_onehot[feed] = forward[feed] ? target_onehot : decode(cur_entry_r[feed]);
      fld_vec[feed] = i_fld_valid[feed] && event_valid[feed] ? event_onehot[feed] : '0;
      vrd_vec[feed] = i_vrd_valid[feed] && event_valid[feed] ? event_onehot[feed] : '0;
      o_fld_wr_valid[feed] = i_fld_valid[feed] && event_valid[feed];
      o_fld_wr_entry[feed] = event_entry[feed];
    end
  end

  // takeover pick, one a cycle
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      tko_req[entry] = status_r[entry].busy && !status_r[entry].dead && !committed_r[entry] &&
          !tko_pend_r[entry] &&
          copy_bad(status_r[entry].copy[status_r[entry].active_copy]) &&
          copy_alive(status_r[entry].copy[!status_r[entry].active_copy]);
      tko_apply[entry] = tko_valid_r && tko_grant_r[entry] && tko_pend_r[entry] &&
          status_r[entry].busy && !status_r[entry].dead &&
          status_r[entry].active_copy != tko_copy_r &&
          copy_bad(status_r[entry].copy[status_r[entry].active_copy]);
    end
  end

  gsk_rr_arb #(
      .N(ENTRIES)
  ) u_tko_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (tko_req),
      .i_accept   (tko_any),
      .o_valid    (tko_any),
      .o_grant    (tko_grant),
      .o_grant_idx(tko_idx)
  );

  // The pick is registered before the header word is read, which keeps the
  // arbiter off the store's read port. The takeover lands a cycle later.
  assign o_tko_rd_valid = tko_rd_valid_r;
  assign o_tko_rd_entry = tko_rd_entry_r;
  assign o_tko_rd_copy  = tko_rd_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tko_rd_valid_r <= 1'b0;
      tko_valid_r <= 1'b0;
    end else begin
      tko_rd_valid_r <= tko_any;
      tko_valid_r <= tko_rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tko_rd_entry_r <= tko_idx;
    tko_rd_copy_r  <= !status_r[tko_idx].active_copy;
    tko_rd_grant_r <= tko_grant;
    tko_grant_r    <= tko_rd_grant_r;
    tko_copy_r     <= tko_rd_copy_r;
  end

  assign o_takeover = |tko_apply;

  // exact-table report once a copy is good
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      xrpt_req[entry] = status_r[entry].busy && !status_r[entry].dead &&
          xrpt_r[entry] != XRPT_NONE &&
          (copy_good(status_r[entry].copy[0]) || copy_good(status_r[entry].copy[1]));
    end
  end

  gsk_rr_arb #(
      .N(ENTRIES)
  ) u_xrpt_arb (
      .i_req      (xrpt_req),
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_accept   (i_xrpt_accept),
      .o_valid    (xrpt_any),
      .o_grant    (xrpt_grant),
      .o_grant_idx(xrpt_idx)
  );

  assign o_xrpt_valid = xrpt_any;

  // The same request vector from the next state, registered, so that the
  // action done ready leaves the unit from a register.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      xrpt_req_nxt[entry] = status_nxt[entry].busy && !status_nxt[entry].dead &&
          xrpt_nxt[entry] != XRPT_NONE &&
          (copy_good(status_nxt[entry].copy[0]) || copy_good(status_nxt[entry].copy[1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xrpt_pend_r <= 1'b0;
    end else begin
      xrpt_pend_r <= |xrpt_req_nxt;
    end
  end

  assign o_xrpt_pend = xrpt_pend_r;
  assign o_xrpt_entry = xrpt_idx;
  assign o_xrpt_copy = copy_good(
      status_r[xrpt_idx].copy[status_r[xrpt_idx].active_copy]
  ) ? status_r[xrpt_idx].active_copy : !status_r[xrpt_idx].active_copy;
  assign o_xrpt_outcome = xrpt_r[xrpt_idx] == XRPT_FULL ? OUT_EXACT_FULL : OUT_POSSIBLE_DUP;
  assign xrpt_take = i_xrpt_accept ? xrpt_grant : '0;

  // event decode
  assign done_vec = i_done_fire ? decode(i_done_entry) : '0;
  assign new_vec = i_new_valid ? decode(i_new_entry) : '0;
  assign xrsp_vec = i_xrsp_valid ? decode(i_xrsp.entry) : '0;
  assign xins_vec = i_xins_rsp_valid ? decode(i_xins_rsp_entry) : '0;
  assign landed_vec = i_bloom_landed ? decode(i_bloom_landed_entry) : '0;

  assign o_dup_exact = i_xrsp_valid && i_xrsp.result == EXACT_FOUND &&
      status_r[i_xrsp.entry].busy && !status_r[i_xrsp.entry].dead;

  // An entry killed by the exact table or by its own report has had its
  // outcome, so its unlink is not a drop.
  assign o_drop = i_done_fire && i_done_kind == DONE_UNLINK && !outcome_r[i_done_entry];

  // next state of every entry
  always_comb begin
    status_nxt = status_r;
    committed_nxt = committed_r;
    xrpt_nxt = xrpt_r;
    xlkp_out_nxt = xlkp_out_r;
    unlinked_nxt = unlinked_r;
    outcome_nxt = outcome_r;
    bloom_landed_nxt = bloom_landed_r;
    xins_landed_nxt = xins_landed_r;
    tko_pend_nxt = tko_pend_r;
    op_parity_nxt = op_parity_r;
    free_vec = '0;

    for (int entry = 0; entry < ENTRIES; entry++) begin
      // allocation
      if (alloc_vec[entry]) begin
        status_nxt[entry] = '0;
        status_nxt[entry].busy = 1'b1;
        status_nxt[entry].exact_pend = 1'b1;
        status_nxt[entry].active_copy = i_cmp_feed;
        status_nxt[entry].copy[i_cmp_feed].present = 1'b1;
        status_nxt[entry].malformed = i_cmp_copy.malformed;
        status_nxt[entry].session = i_cmp_copy.session;
        status_nxt[entry].tpl = i_cmp_copy.tpl;
        status_nxt[entry].patch_cnt = i_cmp_copy.patch_cnt;
        status_nxt[entry].verdict_cyc = i_cmp_copy.verdict_cyc;
        committed_nxt[entry] = 1'b0;
        xrpt_nxt[entry] = XRPT_NONE;
        xlkp_out_nxt[entry] = 1'b0;
        unlinked_nxt[entry] = 1'b0;
        outcome_nxt[entry] = 1'b0;
        bloom_landed_nxt[entry] = 1'b0;
        xins_landed_nxt[entry] = 1'b0;
        tko_pend_nxt[entry] = 1'b0;
        op_parity_nxt[entry] = i_cmp_parity;
      end

      if (attach_vec[entry]) begin
        status_nxt[entry].copy[i_cmp_feed].present = 1'b1;
      end

      // copy events
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (fld_vec[feed][entry]) begin
          status_nxt[entry].copy[feed].fields_in = 1'b1;
        end
        if (vrd_vec[feed][entry]) begin
          status_nxt[entry].copy[feed].vrd_known  = 1'b1;
          status_nxt[entry].copy[feed].vrd_good   = i_vrd[feed].good;
          status_nxt[entry].copy[feed].vrd_reason = i_vrd[feed].reason;
        end
      end

      // bloom result
      if (new_vec[entry]) begin
        if (i_new_hit) begin
          xlkp_out_nxt[entry] = 1'b1;
        end else begin
          status_nxt[entry].exact_pend = 1'b0;
        end
      end

      // exact lookup result
      if (xrsp_vec[entry]) begin
        xlkp_out_nxt[entry] = 1'b0;
        case (i_xrsp.result)
          EXACT_NEW: status_nxt[entry].exact_pend = 1'b0;
          EXACT_FOUND: begin
            outcome_nxt[entry] = !status_r[entry].dead;
            status_nxt[entry].dead = 1'b1;
          end
          EXACT_FULL: xrpt_nxt[entry] = XRPT_FULL;
          default: xrpt_nxt[entry] = XRPT_POSSIBLE_DUP;
        endcase
      end

      if (xrpt_take[entry]) begin
        outcome_nxt[entry] = 1'b1;
        status_nxt[entry].dead = 1'b1;
        xrpt_nxt[entry] = XRPT_NONE;
      end

      // takeover
      if (tko_any && tko_grant[entry]) begin
        tko_pend_nxt[entry] = 1'b1;
      end
      if (tko_valid_r && tko_grant_r[entry]) begin
        tko_pend_nxt[entry] = 1'b0;
      end
      if (tko_apply[entry]) begin
        status_nxt[entry].active_copy = tko_copy_r;
        status_nxt[entry].malformed = i_tko_rd_data.malformed;
        status_nxt[entry].session = i_tko_rd_data.session;
        status_nxt[entry].tpl = i_tko_rd_data.tpl;
        status_nxt[entry].patch_cnt = i_tko_rd_data.patch_cnt;
        status_nxt[entry].verdict_cyc = i_tko_rd_data.verdict_cyc;
      end

      // scheduler
      if (done_vec[entry]) begin
        case (i_done_kind)
          DONE_SENT, DONE_RETIRE: begin
            committed_nxt[entry] = 1'b1;
            op_parity_nxt[entry] = i_done_parity;
          end
          DONE_UNLINK: unlinked_nxt[entry] = 1'b1;
          default: ;
        endcase
      end

      // inserts landed
      if (landed_vec[entry]) begin
        bloom_landed_nxt[entry] = 1'b1;
      end
      if (xins_vec[entry]) begin
        xins_landed_nxt[entry] = 1'b1;
      end

      // no copy left with a chance
      if (status_nxt[entry].busy && !committed_nxt[entry] && !copy_alive(
              status_nxt[entry].copy[0]
          ) && !copy_alive(
              status_nxt[entry].copy[1]
          )) begin
        status_nxt[entry].dead = 1'b1;
      end

      // free
      if (status_nxt[entry].busy &&
          ((committed_nxt[entry] && bloom_landed_nxt[entry] && xins_landed_nxt[entry]) ||
           (unlinked_nxt[entry] && !xlkp_out_nxt[entry]))) begin
        free_vec[entry] = 1'b1;
        status_nxt[entry] = '0;
        committed_nxt[entry] = 1'b0;
        xrpt_nxt[entry] = XRPT_NONE;
        unlinked_nxt[entry] = 1'b0;
        outcome_nxt[entry] = 1'b0;
        bloom_landed_nxt[entry] = 1'b0;
        xins_landed_nxt[entry] = 1'b0;
        tko_pend_nxt[entry] = 1'b0;
      end
    end
  end

  // per-feed frame in progress, ended by its verdict
  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      cur_valid_nxt[feed] = cur_valid_r[feed];
      cur_entry_nxt[feed] = cur_entry_r[feed];
      if (i_vrd_valid[feed]) begin
        cur_valid_nxt[feed] = 1'b0;
      end else if (forward[feed]) begin
        cur_valid_nxt[feed] = target_valid;
        cur_entry_nxt[feed] = target_entry;
      end
      if (free_vec[cur_entry_nxt[feed]]) begin
        cur_valid_nxt[feed] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      committed_r <= '0;
      xrpt_r <= '{default: XRPT_NONE};
      xlkp_out_r <= '0;
      unlinked_r <= '0;
      outcome_r <= '0;
      bloom_landed_r <= '0;
      xins_landed_r <= '0;
      tko_pend_r <= '0;
      op_parity_r <= '0;
      cur_valid_r <= '0;
      cur_entry_r <= '0;
    end else begin
      status_r <= status_nxt;
      committed_r <= committed_nxt;
      xrpt_r <= xrpt_nxt;
      xlkp_out_r <= xlkp_out_nxt;
      unlinked_r <= unlinked_nxt;
      outcome_r <= outcome_nxt;
      bloom_landed_r <= bloom_landed_nxt;
      xins_landed_r <= xins_landed_nxt;
      tko_pend_r <= tko_pend_nxt;
      op_parity_r <= op_parity_nxt;
      cur_valid_r <= cur_valid_nxt;
      cur_entry_r <= cur_entry_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (alloc_vec[entry]) begin
        id_r[entry] <= i_cmp_id;
      end
    end
  end

  assign o_ids = id_r;
  assign o_op_parity = op_parity_r;
  assign o_status = status_r;

`ifndef SYNTHESIS
  vec_t dead_vec;
  vec_t busy_vec;
  vec_t id_equal_now;
  vec_t done_seen_r;
  vec_t landed_seen_r;
  vec_t xins_seen_r;
  vec_t alive_copy_vec;
  vec_t applied_r;
  vec_t live_vec;
  vec_t twin_vec;
  vec_t commit_seen_r;
  vec_t commit_vec;
  vec_t any_alive_vec;
  vec_t committed_twin_vec;
  localparam int RELEASE_SLOTS = 64;
  localparam int RELEASE_WINDOW = 256;
  longint sim_cycle_r;
  logic [RELEASE_SLOTS-1:0] rel_valid_r;
  trig_id_t [RELEASE_SLOTS-1:0] rel_id_r;
  longint rel_cycle_r[RELEASE_SLOTS];
  logic [$clog2(RELEASE_SLOTS)-1:0] rel_ptr_r;
  logic release_missed_r;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      dead_vec[entry] = status_r[entry].dead;
      busy_vec[entry] = status_r[entry].busy;
      alive_copy_vec[entry] = copy_alive(status_r[entry].copy[status_r[entry].active_copy]);
      live_vec[entry] = status_r[entry].busy && !status_r[entry].dead;
      id_equal_now[entry] = id_r[entry] == i_cmp_id;
      any_alive_vec[entry] = copy_alive(status_r[entry].copy[0]) ||
          copy_alive(status_r[entry].copy[1]);
      committed_twin_vec[entry] = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        if (other != entry && status_r[other].busy && committed_r[other] &&
            id_r[other] == id_r[entry]) begin
          committed_twin_vec[entry] = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      twin_vec[entry] = 1'b0;
      for (int other = entry + 1; other < ENTRIES; other++) begin
        if (live_vec[entry] && live_vec[other] && id_r[entry] == id_r[other]) begin
          twin_vec[entry] = 1'b1;
        end
      end
    end
  end

  assign commit_vec = i_done_fire && (i_done_kind == DONE_SENT || i_done_kind == DONE_RETIRE) ?
      done_vec : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_seen_r <= '0;
      applied_r <= '0;
      landed_seen_r <= '0;
      xins_seen_r <= '0;
    end else begin
      applied_r <= tko_apply;
      done_seen_r <= (done_seen_r | (i_done_kind != DONE_ABORT ? done_vec : '0)) & ~alloc_vec;
      landed_seen_r <= (landed_seen_r | landed_vec) & ~alloc_vec;
      xins_seen_r <= (xins_seen_r | xins_vec) & ~alloc_vec;
    end
  end

  // IDs that left the compare after a commit, by cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sim_cycle_r <= 0;
      rel_valid_r <= '0;
      rel_ptr_r <= '0;
      release_missed_r <= 1'b0;
      commit_seen_r <= '0;
    end else begin
      logic [$clog2(RELEASE_SLOTS)-1:0] slot;
      slot = rel_ptr_r;
      sim_cycle_r <= sim_cycle_r + 1;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (free_vec[entry] && committed_r[entry]) begin
          rel_valid_r[slot] <= 1'b1;
          rel_id_r[slot] <= id_r[entry];
          rel_cycle_r[slot] <= sim_cycle_r;
          slot = slot + 1'b1;
        end
      end
      rel_ptr_r <= slot;
      release_missed_r <= 1'b0;
      for (int index = 0; index < RELEASE_SLOTS; index++) begin
        if (i_new_valid && !i_new_hit && rel_valid_r[index] &&
            rel_id_r[index] == id_r[i_new_entry] &&
            sim_cycle_r - rel_cycle_r[index] <= longint'(RELEASE_WINDOW)) begin
          release_missed_r <= 1'b1;
        end
      end
      commit_seen_r <= (commit_seen_r | commit_vec) & ~alloc_vec;
    end
  end


  // an id is in at most one live entry
  no_live_twins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) twin_vec == '0);

  one_live_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmp_valid |-> $onehot0(match));

  dead_never_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (match & dead_vec) == '0);

  dead_never_attached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (attach_vec & dead_vec) == '0);

  // a commit held by the scheduler names a live entry, and no copy attaches
  // to it
  commit_wait_on_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_commit_wait & ~(busy_vec & ~dead_vec)) == '0);

  commit_wait_never_attached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (attach_vec & i_commit_wait) == '0);

  // every header event has exactly one outcome
  one_outcome_per_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_valid == (cmp_kind != CMP_NONE) && $onehot0(
      alloc_vec | attach_vec
  ));

  alloc_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_vec & busy_vec) == '0);

  // an entry is freed only after the scheduler is done with it and, for a
  // commit, after both inserts have landed
  free_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_vec & ~(done_seen_r | (i_done_kind != DONE_ABORT ? done_vec : '0))) == '0);

  free_after_inserts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_vec & committed_r & ~((landed_seen_r | landed_vec) & (xins_seen_r | xins_vec))) == '0);

  free_commit_or_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_vec & ~committed_r & ~dead_vec) == '0);

  done_commit_on_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_fire && (i_done_kind == DONE_SENT || i_done_kind == DONE_RETIRE) |->
        status_r[i_done_entry].busy && !status_r[i_done_entry].dead &&
        !status_r[i_done_entry].exact_pend && !committed_r[i_done_entry] &&
        copy_good(
      status_r[i_done_entry].copy[i_done_copy]
  ));

  one_commit_per_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_vec & commit_seen_r) == '0);

  // A committed ID that has left the compare must be found by the Bloom
  // lookup of a copy that allocates a new entry soon after. Two swaps are at
  // least 256 cycles apart, so the ID is still in a live set then.
  released_id_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_missed_r);

  done_unlink_on_dead_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_fire && i_done_kind == DONE_UNLINK |->
        status_r[i_done_entry].busy && status_r[i_done_entry].dead);

  done_abort_on_busy_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_fire && i_done_kind == DONE_ABORT |-> status_r[i_done_entry].busy &&
        status_r[i_done_entry].copy[i_done_copy].present);

  outcome_only_on_dead_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (outcome_r & ~dead_vec) == '0);

  exact_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xrsp_valid |-> xlkp_out_r[i_xrsp.entry]);

  inserts_land_on_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((landed_vec | xins_vec) & ~committed_r) == '0);

  new_result_on_fresh_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new_valid |-> status_r[i_new_entry].busy && status_r[i_new_entry].exact_pend &&
        !xlkp_out_r[i_new_entry]);

  // commit and abort, proved at small sizes by formal/dedup_commit
  commit_unique_in_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_vec & committed_twin_vec) == '0);

  dead_without_live_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_vec & ~committed_r & ~any_alive_vec & ~dead_vec) == '0);

  dead_never_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dead_vec & committed_r) == '0);

  unlinked_entry_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_vec & unlinked_r & ~xlkp_out_r) == '0);

  takeover_uncommitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tko_apply & committed_r) == '0);

  // takeover leaves a live entry on a copy that can still commit
  takeover_to_alive_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (applied_r & busy_vec & ~dead_vec & ~alive_copy_vec) == '0);

  xrpt_pend_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xrpt_pend_r == xrpt_any);

  frame_target_is_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!cur_valid_r[0] || status_r[cur_entry_r[0]].busy) &&
        (!cur_valid_r[1] || status_r[cur_entry_r[1]].busy));
  // the early compare agrees with a compare of the registers themselves
  compare_ahead_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_valid |-> (id_equal_r[i_cmp_feed] & busy_vec) == (id_equal_now & busy_vec));

`endif

endmodule
