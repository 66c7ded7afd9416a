module gsk_dedup_commit_check
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
#(
    parameter int ENTRIES = 3,
    parameter int ID_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // feed events
    input logic                                i_cmp_valid,
    input logic                                i_cmp_feed,
    input logic      [NUM_FEEDS-1:0][ID_W-1:0] i_feed_id,
    input copy_hdr_t                           i_cmp_copy,
    input logic                                i_cmp_parity,
    input logic      [NUM_FEEDS-1:0]           i_fld_valid,
    input logic      [NUM_FEEDS-1:0]           i_vrd_valid,
    input verdict_t  [NUM_FEEDS-1:0]           i_vrd,

    // bloom and exact answers
    input logic          i_new_hit,
    input logic          i_xrsp_valid,
    input entry_t        i_xrsp_entry,
    input exact_result_e i_xrsp_result,
    input logic          i_bloom_landed,
    input entry_t        i_bloom_landed_entry,
    input logic          i_xins_landed,
    input entry_t        i_xins_landed_entry,

    // scheduler
    input logic       i_done_fire,
    input done_kind_e i_done_kind,
    input entry_t     i_done_entry,
    input logic       i_done_copy,
    input logic       i_done_parity,

    input logic      i_xrpt_accept,
    input copy_hdr_t i_tko_rd_data
);

  typedef logic [ID_W-1:0] small_id_t;
  localparam int IDS = 2 ** ID_W;

  // table outputs
  cmp_kind_e                   cmp_kind;
  entry_t                      cmp_entry;
  logic        [NUM_FEEDS-1:0] fld_wr_valid;
  entry_t      [NUM_FEEDS-1:0] fld_wr_entry;
  logic                        xrpt_valid;
  entry_t                      xrpt_entry;
  logic                        xrpt_copy;
  outcome_e                    xrpt_outcome;
  logic                        tko_rd_valid;
  entry_t                      tko_rd_entry;
  logic                        tko_rd_copy;
  logic                        takeover;
  logic                        dup_exact;
  logic                        drop;
  trig_id_t    [  ENTRIES-1:0] ids;
  logic        [  ENTRIES-1:0] op_parity;
  ent_status_t [  ENTRIES-1:0] status;

  trig_id_t    [NUM_FEEDS-1:0] feed_id;
  trig_id_t                    cmp_id;
  exact_rsp_t                  xrsp;

  // harness state
  logic                        started_r = 1'b0;
  small_id_t   [NUM_FEEDS-1:0] feed_id_r;
  logic        [NUM_FEEDS-1:0] open_r;
  logic        [NUM_FEEDS-1:0] fields_r;
  logic        [NUM_FEEDS-1:0] cmp_now;
  logic                        new_valid_r;
  entry_t                      new_entry_r;
  logic                        new_must_hit_r;
  logic        [  ENTRIES-1:0] xlkp_pend_r;
  logic        [  ENTRIES-1:0] xlkp_must_find_r;
  logic        [  ENTRIES-1:0] committed_r;
  logic        [  ENTRIES-1:0] unlinked_r;
  logic        [  ENTRIES-1:0] bloom_pend_r;
  logic        [  ENTRIES-1:0] xins_pend_r;
  small_id_t   [  ENTRIES-1:0] ins_id_r;
  logic        [      IDS-1:0] bloom_set_r;
  logic        [      IDS-1:0] exact_set_r;
  logic        [      IDS-1:0] recorded_r;
  logic        [  ENTRIES-1:0] busy_r;
  logic        [  ENTRIES-1:0] active_r;
  logic                        commit;

  function automatic logic alive(input copy_status_t copy);
    return copy.present && !(copy.vrd_known && !copy.vrd_good);
  endfunction

  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      feed_id[feed] = trig_id_t'(i_feed_id[feed]);
      cmp_now[feed] = i_cmp_valid && i_cmp_feed == 1'(feed);
    end
    cmp_id = trig_id_t'(feed_id_r[i_cmp_feed]);
    xrsp.entry = i_xrsp_entry;
    xrsp.result = i_xrsp_result;
  end

  gsk_dedup_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmp_valid         (i_cmp_valid),
      .i_cmp_feed          (i_cmp_feed),
      .i_cmp_id            (cmp_id),
      .i_feed_id           (feed_id),
      .i_cmp_copy          (i_cmp_copy),
      .i_cmp_parity        (i_cmp_parity),
      .o_cmp_kind          (cmp_kind),
      .o_cmp_entry         (cmp_entry),
      .i_fld_valid         (i_fld_valid),
      .i_vrd_valid         (i_vrd_valid),
      .i_vrd               (i_vrd),
      .o_fld_wr_valid      (fld_wr_valid),
      .o_fld_wr_entry      (fld_wr_entry),
      .i_new_valid         (new_valid_r),
      .i_new_entry         (new_entry_r),
      .i_new_hit           (i_new_hit),
      .i_xrsp_valid        (i_xrsp_valid),
      .i_xrsp              (xrsp),
      .i_xins_rsp_valid    (i_xins_landed),
      .i_xins_rsp_entry    (i_xins_landed_entry),
      .i_bloom_landed      (i_bloom_landed),
      .i_bloom_landed_entry(i_bloom_landed_entry),
      .i_done_fire         (i_done_fire),
      .i_done_kind         (i_done_kind),
      .i_done_entry        (i_done_entry),
      .i_done_copy         (i_done_copy),
      .i_done_parity       (i_done_parity),
      .i_commit_wait       ('0),
      .o_xrpt_valid        (xrpt_valid),
      .o_xrpt_pend         (),
      .o_xrpt_entry        (xrpt_entry),
      .o_xrpt_copy         (xrpt_copy),
      .o_xrpt_outcome      (xrpt_outcome),
      .i_xrpt_accept       (i_xrpt_accept),
      .o_tko_rd_valid      (tko_rd_valid),
      .o_tko_rd_entry      (tko_rd_entry),
      .o_tko_rd_copy       (tko_rd_copy),
      .i_tko_rd_data       (i_tko_rd_data),
      .o_takeover          (takeover),
      .o_dup_exact         (dup_exact),
      .o_drop              (drop),
      .o_ids               (ids),
      .o_op_parity         (op_parity),
      .o_status            (status)
  );

  assign commit = i_done_fire && (i_done_kind == DONE_SENT || i_done_kind == DONE_RETIRE);

  // reset in the first cycle only
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

  // Environment of the dedup front. Each feed's ID is at the table a cycle
  // before its compare, a feed's frame runs header, fields, verdict, and the
  // scheduler, the Bloom filter and the exact table answer as in the unit.
  always_comb begin
    if (started_r && i_rst_n) begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (cmp_now[feed]) begin
          assume (!open_r[feed]);
        end
        if (i_fld_valid[feed]) begin
          assume ((open_r[feed] && !fields_r[feed]) || cmp_now[feed]);
        end
        if (i_vrd_valid[feed]) begin
          assume (open_r[feed] && !cmp_now[feed] && !i_fld_valid[feed]);
        end
      end

      if (new_valid_r && new_must_hit_r) begin
        assume (i_new_hit);
      end

      if (i_xrsp_valid) begin
        assume (int'(i_xrsp_entry) < ENTRIES && xlkp_pend_r[i_xrsp_entry]);
        if (xlkp_must_find_r[i_xrsp_entry] || exact_set_r[small_id_t'(ids[i_xrsp_entry])]) begin
          assume (i_xrsp_result == EXACT_FOUND || i_xrsp_result == EXACT_OVERFLOW);
        end else begin
          assume (i_xrsp_result != EXACT_FOUND);
        end
      end

      if (i_bloom_landed) begin
        assume (int'(i_bloom_landed_entry) < ENTRIES && bloom_pend_r[i_bloom_landed_entry]);
      end
      if (i_xins_landed) begin
        assume (int'(i_xins_landed_entry) < ENTRIES && xins_pend_r[i_xins_landed_entry]);
      end

      if (i_xrpt_accept) begin
        assume (xrpt_valid);
      end

      if (i_done_fire) begin
        assume (int'(i_done_entry) < ENTRIES);
        case (i_done_kind)
          DONE_SENT, DONE_RETIRE: begin
            assume (status[i_done_entry].busy && !status[i_done_entry].dead &&
                    !status[i_done_entry].exact_pend && !committed_r[i_done_entry] &&
                    status[i_done_entry].active_copy == i_done_copy &&
                    status[i_done_entry].copy[i_done_copy].vrd_known &&
                    status[i_done_entry].copy[i_done_copy].vrd_good);
          end
          DONE_UNLINK: begin
            assume (status[i_done_entry].busy && status[i_done_entry].dead &&
                    !unlinked_r[i_done_entry]);
          end
          DONE_ABORT: begin
            assume (status[i_done_entry].busy && status[i_done_entry].copy[i_done_copy].present);
          end
          default: assume (1'b0);
        endcase
      end
    end
  end

  // harness state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      fields_r <= '0;
      new_valid_r <= 1'b0;
      xlkp_pend_r <= '0;
      xlkp_must_find_r <= '0;
      committed_r <= '0;
      unlinked_r <= '0;
      bloom_pend_r <= '0;
      xins_pend_r <= '0;
      bloom_set_r <= '0;
      exact_set_r <= '0;
      recorded_r <= '0;
      busy_r <= '0;
    end else begin
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        if (cmp_now[feed]) begin
          open_r[feed]   <= 1'b1;
          fields_r[feed] <= i_fld_valid[feed];
        end else if (i_vrd_valid[feed]) begin
          open_r[feed] <= 1'b0;
        end else if (i_fld_valid[feed]) begin
          fields_r[feed] <= 1'b1;
        end
      end

      new_valid_r <= cmp_kind == CMP_NEW;
      new_must_hit_r <= bloom_set_r[small_id_t'(cmp_id)];

      if (new_valid_r && i_new_hit) begin
        xlkp_pend_r[new_entry_r] <= 1'b1;
        xlkp_must_find_r[new_entry_r] <= exact_set_r[small_id_t'(ids[new_entry_r])];
      end
      if (i_xrsp_valid) begin
        xlkp_pend_r[i_xrsp_entry] <= 1'b0;
      end

      if (commit) begin
        committed_r[i_done_entry] <= 1'b1;
        bloom_pend_r[i_done_entry] <= 1'b1;
        xins_pend_r[i_done_entry] <= 1'b1;
        ins_id_r[i_done_entry] <= small_id_t'(ids[i_done_entry]);
        recorded_r[small_id_t'(ids[i_done_entry])] <= 1'b1;
      end
      if (i_done_fire && i_done_kind == DONE_UNLINK) begin
        unlinked_r[i_done_entry] <= 1'b1;
      end
      if (i_bloom_landed) begin
        bloom_pend_r[i_bloom_landed_entry] <= 1'b0;
        bloom_set_r[ins_id_r[i_bloom_landed_entry]] <= 1'b1;
      end
      if (i_xins_landed) begin
        xins_pend_r[i_xins_landed_entry] <= 1'b0;
        exact_set_r[ins_id_r[i_xins_landed_entry]] <= 1'b1;
      end

      for (int entry = 0; entry < ENTRIES; entry++) begin
        busy_r[entry]   <= status[entry].busy;
        active_r[entry] <= status[entry].active_copy;
        if (!status[entry].busy) begin
          committed_r[entry] <= 1'b0;
          unlinked_r[entry]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    new_entry_r <= cmp_entry;
    feed_id_r   <= i_feed_id;
  end

  // takeovers seen per entry, for the covers
  logic [ENTRIES-1:0] took_over_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_over_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!status[entry].busy) begin
          took_over_r[entry] <= 1'b0;
        end else if (busy_r[entry] && active_r[entry] != status[entry].active_copy) begin
          took_over_r[entry] <= 1'b1;
        end
      end
    end
  end

  // the environment reaches the cases the properties are about
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (commit && took_over_r[i_done_entry]);
      cover (cmp_kind == CMP_ATTACH);
      cover (cmp_kind == CMP_DUP);
      cover (i_xrsp_valid && i_xrsp_result == EXACT_FOUND && recorded_r[small_id_t'(ids[i_xrsp_entry])]);
      cover (i_done_fire && i_done_kind == DONE_UNLINK);
      cover (i_bloom_landed && i_xins_landed);
    end
  end

  // properties
  always_comb begin
    if (started_r && i_rst_n) begin
      // an ID commits at most once, the window taken as longer than any trace
      if (commit) begin
        assert (!recorded_r[small_id_t'(ids[i_done_entry])]);
      end

      // an ID enters the Bloom sets and the exact table only from the
      // committed entry that still holds it
      if (i_bloom_landed) begin
        assert (status[i_bloom_landed_entry].busy && committed_r[i_bloom_landed_entry] &&
                small_id_t'(ids[i_bloom_landed_entry]) == ins_id_r[i_bloom_landed_entry] &&
                ids[i_bloom_landed_entry][63:ID_W] == '0);
      end
      if (i_xins_landed) begin
        assert (status[i_xins_landed_entry].busy && committed_r[i_xins_landed_entry] &&
                small_id_t'(ids[i_xins_landed_entry]) == ins_id_r[i_xins_landed_entry] &&
                ids[i_xins_landed_entry][63:ID_W] == '0);
      end

      for (int entry = 0; entry < ENTRIES; entry++) begin
        // an aborted or bad copy leaves no entry behind: with no live copy
        // the entry is dead, and once unlinked it is free as soon as no
        // exact lookup is out
        if (status[entry].busy && !committed_r[entry] && !alive(
                status[entry].copy[0]
            ) && !alive(
                status[entry].copy[1]
            )) begin
          assert (status[entry].dead);
        end
        if (unlinked_r[entry] && !xlkp_pend_r[entry]) begin
          assert (!status[entry].busy);
        end
        if (status[entry].dead) begin
          assert (!committed_r[entry] && status[entry].busy);
        end

        // a takeover moves an uncommitted entry to a copy that can commit
        if (busy_r[entry] && status[entry].busy && active_r[entry] != status[entry].active_copy) begin
          assert (!committed_r[entry]);
          assert (status[entry].dead || alive(status[entry].copy[status[entry].active_copy]));
        end

        // no two live entries hold one ID
        for (int other = entry + 1; other < ENTRIES; other++) begin
          if (status[entry].busy && !status[entry].dead && status[other].busy &&
              !status[other].dead) begin
            assert (ids[entry] != ids[other]);
          end
        end
      end
    end
  end

endmodule
