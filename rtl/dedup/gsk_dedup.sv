module gsk_dedup
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // feed events, index 0 is feed A
    input trig_id_t  [NUM_FEEDS-1:0] i_hdr_id,
    input logic      [NUM_FEEDS-1:0] i_hdr_valid,
    input trig_hdr_t [NUM_FEEDS-1:0] i_hdr,
    input logic      [NUM_FEEDS-1:0] i_fld_valid,
    input patches_t  [NUM_FEEDS-1:0] i_fld,
    input logic      [NUM_FEEDS-1:0] i_vrd_valid,
    input verdict_t  [NUM_FEEDS-1:0] i_vrd,

    input logic [31:0] i_gen_period,
    input ts_t         i_ns_time,

    // scheduler
    output logic                          o_enq_valid,
    output enq_t                          o_enq,
    output ent_status_t [NUM_ENTRIES-1:0] o_ent_status,
    input  logic                          i_done_valid,
    output logic                          o_frame_done_ready,
    output logic                          o_action_done_ready,
    input  done_t                         i_done,
    input  logic        [NUM_ENTRIES-1:0] i_commit_wait,

    // field store read, data one cycle after the request
    input  logic     i_fld_rd_valid,
    input  entry_t   i_fld_rd_entry,
    input  logic     i_fld_rd_copy,
    output patches_t o_fld_rd_data,

    // field store reads of the risk check, one per order port, same timing
    input  logic     [NUM_PORTS-1:0] i_risk_fld_rd_valid,
    input  entry_t   [NUM_PORTS-1:0] i_risk_fld_rd_entry,
    input  logic     [NUM_PORTS-1:0] i_risk_fld_rd_copy,
    output patches_t [NUM_PORTS-1:0] o_risk_fld_rd_data,

    // arrival cycle of the active copy, one cycle after the entry is named
    input  entry_t i_arrival_entry,
    output cyc_t   o_arrival,

    // exact table
    output logic           o_xlkp_valid,
    input  logic           i_xlkp_ready,
    output exact_req_t     o_xlkp,
    input  logic           i_xlkp_rsp_valid,
    input  exact_rsp_t     i_xlkp_rsp,
    output logic           o_xins_valid,
    input  logic           i_xins_ready,
    output exact_req_t     o_xins,
    input  logic           i_xins_rsp_valid,
    input  exact_ins_rsp_t i_xins_rsp,
    output logic           o_xscrub_valid,
    input  logic           i_xscrub_ready,
    output gen_tag_t       o_xscrub_tag,
    input  logic           i_xscrub_busy,
    input  logic           i_xinit_done,

    // host records
    output logic       o_trig_rpt_valid,
    input  logic       i_trig_rpt_ready,
    output trig_rpt_t  o_trig_rpt,
    output logic       o_sent_rpt_valid,
    output trig_rpt_t  o_sent_rpt,
    output logic       o_abort_rpt_valid,
    output abort_rpt_t o_abort_rpt,

    output logic     o_init_done,
    output gen_tag_t o_gen_tag,

    output logic [DST_COUNT-1:0] o_stat
);

  import gsk_dedup_pkg::*;

  localparam int XLKP_DEPTH = NUM_ENTRIES;
  localparam int INS_DEPTH = 4;

  // input stage
  logic          [           NUM_FEEDS-1:0]      hdr_take;
  logic                                          cmp_valid_r;
  logic                                          cmp_feed_r;
  trig_hdr_t                                     cmp_hdr_r;
  bloom_hashes_t [           NUM_FEEDS-1:0]      hash_r;
  logic          [           NUM_FEEDS-1:0]      fld_hold;
  logic                                          fld_late_valid_r;
  patches_t                                      fld_late_r;
  logic          [           NUM_FEEDS-1:0]      fld_event;
  patches_t      [           NUM_FEEDS-1:0]      fld_data;
  logic          [           NUM_FEEDS-1:0]      vrd_in_valid_r;
  verdict_t      [           NUM_FEEDS-1:0]      vrd_in_r;
  logic                                          skid_valid_r;
  trig_hdr_t                                     skid_hdr_r;

  // compare stage
  logic                                          cmp_valid;
  logic                                          cmp_feed;
  trig_hdr_t                                     cmp_hdr;
  bloom_hashes_t                                 cmp_hash;
  cmp_kind_e                                     cmp_kind;
  entry_t                                        cmp_entry;
  logic                                          cmp_stored;
  trig_rpt_t                                     ovl_rpt;
  copy_hdr_t                                     copy_hdr;
  copy_rpt_t                                     copy_rpt;
  logic                                          copy_wr_valid_r;
  logic                                          copy_wr_feed_r;
  entry_t                                        copy_wr_entry_r;
  copy_hdr_t                                     copy_wr_hdr_r;
  copy_rpt_t                                     copy_wr_rpt_r;
  cyc_t                                          copy_wr_arrival_r;
  cyc_t          [           NUM_FEEDS-1:0]      arrival_rd_data;
  logic                                          arrival_copy_r;

  // bloom result stage
  logic                                          res_valid_r;
  logic                                          res_new_r;
  entry_t                                        res_entry_r;
  sess_t                                         res_session_r;
  gen_tag_t                                      res_tag_r;
  logic                                          bloom_hit;
  logic                                          res_exact;

  // generation
  set_t                                          cur_set;
  set_t                                          prev_set;
  set_t                                          stby_set;
  gen_tag_t                                      gen_tag;
  set_t                                          ins_set;
  gen_tag_t                                      ins_tag;
  logic                                          swap;
  logic                                          init_done;
  logic                                          sweep_done;
  logic                                          clear_start;
  set_t                                          clear_set;
  logic                                          clear_done;
  logic          [                     1:0][2:0] op_enter;
  logic          [                     1:0][2:0] op_finish;

  // table
  logic          [           NUM_FEEDS-1:0]      fld_wr_valid;
  entry_t        [           NUM_FEEDS-1:0]      fld_wr_entry;
  logic                                          xrpt_valid;
  logic                                          xrpt_pend;
  entry_t                                        xrpt_entry;
  logic                                          xrpt_copy;
  outcome_e                                      xrpt_outcome;
  logic                                          xrpt_accept;
  logic                                          tko_rd_valid;
  entry_t                                        tko_rd_entry;
  logic                                          tko_rd_copy;
  copy_hdr_t                                     tko_rd_data;
  logic                                          takeover;
  logic                                          dup_exact;
  logic                                          drop;
  trig_id_t      [         NUM_ENTRIES-1:0]      ids;
  logic          [         NUM_ENTRIES-1:0]      op_parity;
  ent_status_t   [         NUM_ENTRIES-1:0]      status;

  // inserts and exact lookups
  logic                                          done_fire;
  logic                                          commit_fire;
  logic          [         NUM_ENTRIES-1:0]      commit_wait_r;
  logic                                          bloom_ins_ready;
  logic                                          bloom_ins_valid;
  bloom_ins_t                                    bloom_ins_in;
  xlkp_slot_t                                    xins_in;
  xlkp_slot_t                                    xlkp_in;
  bloom_ins_t                                    bloom_ins_head;
  logic                                          bloom_take;
  logic                                          bloom_landed;
  entry_t                                        bloom_landed_entry;
  logic                                          xins_in_ready;
  logic                                          xlkp_head_valid;
  logic                                          xlkp_load;
  logic                                          xlkp_out_valid_r;
  exact_req_t                                    xlkp_out_r;
  logic                                          xins_head_valid;
  logic                                          xins_load;
  logic                                          xins_out_valid_r;
  exact_req_t                                    xins_out_r;
  xlkp_slot_t                                    xins_head;
  logic                                          xlkp_in_ready;
  xlkp_slot_t                                    xlkp_head;
  logic          [ $clog2(INS_DEPTH+1)-1:0]      bloom_ins_count;
  logic          [ $clog2(INS_DEPTH+1)-1:0]      xins_count;
  logic          [$clog2(XLKP_DEPTH+1)-1:0]      xlkp_count;

  // reports
  entry_t                                        rd_entry;
  logic                                          rd_copy;
  logic                                          rpt_rd_valid;
  copy_rpt_t                                     rpt_rd_data;

  logic                                          ovl_drop;
  logic          [           DST_COUNT-1:0]      stat_nxt;
  logic          [           DST_COUNT-1:0]      stat_r;
  logic                                          enq_valid_r;
  enq_t                                          enq_r;

  // Input stage. The header for the next compare is chosen here from the
  // inputs and the skid, so the compare starts from a register. Feed A goes
  // first and a B header of the same cycle waits one cycle in the skid.
  // Headers are refused until the arrays are swept.
  assign hdr_take = i_hdr_valid & {NUM_FEEDS{init_done}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r      <= 1'b0;
      cmp_feed_r       <= 1'b0;
      skid_valid_r     <= 1'b0;
      vrd_in_valid_r   <= '0;
      fld_late_valid_r <= 1'b0;
    end else begin
      cmp_valid_r      <= skid_valid_r || |hdr_take;
      cmp_feed_r       <= skid_valid_r || !hdr_take[0];
      skid_valid_r     <= !skid_valid_r && hdr_take[0] && hdr_take[1];
      vrd_in_valid_r   <= i_vrd_valid;
      fld_late_valid_r <= fld_hold[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      cmp_hdr_r <= skid_hdr_r;
    end else if (hdr_take[0]) begin
      cmp_hdr_r <= i_hdr[0];
    end else begin
      cmp_hdr_r <= i_hdr[1];
    end
    skid_hdr_r <= i_hdr[1];
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      vrd_in_r[feed] <= i_vrd[feed];
    end
    fld_late_r <= i_fld[1];
  end

  // The scheduler's held commits are registered on input to keep them off
  // the compare. The entry's committed bit is set by then, so nothing falls
  // between the two.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_wait_r <= '0;
    end else begin
      commit_wait_r <= i_commit_wait;
    end
  end

  // Each feed's ID is hashed from the feed's own ID register, with no feed
  // selection ahead of the hash. The ID is held until the next frame, so a
  // feed B header that waits in the skid still has its hash a cycle later.
  always_ff @(posedge i_clk) begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      hash_r[feed] <= bloom_hashes(i_hdr_id[feed]);
    end
  end

  assign cmp_valid = cmp_valid_r;
  assign cmp_feed  = cmp_feed_r;
  assign cmp_hdr   = cmp_hdr_r;
  assign cmp_hash  = hash_r[cmp_feed_r];

  // Fields events skip the input register so that fields_in shows one cycle
  // after the event. A feed B event whose header waits in the skid is held
  // one cycle and meets that header in the compare.
  assign fld_hold  = {i_fld_valid[1] && skid_valid_r, 1'b0};

  always_comb begin
    fld_event = i_fld_valid & ~fld_hold;
    fld_data  = i_fld;
    if (fld_late_valid_r) begin
      fld_event[1] = 1'b1;
      fld_data[1]  = fld_late_r;
    end
  end

  gsk_dedup_table u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cmp_valid         (cmp_valid),
      .i_cmp_feed          (cmp_feed),
      .i_cmp_id            (cmp_hdr.id),
      .i_feed_id           (i_hdr_id),
      .i_cmp_copy          (copy_hdr),
      .i_cmp_parity        (gen_tag[0]),
      .o_cmp_kind          (cmp_kind),
      .o_cmp_entry         (cmp_entry),
      .i_fld_valid         (fld_event),
      .i_vrd_valid         (vrd_in_valid_r),
      .i_vrd               (vrd_in_r),
      .o_fld_wr_valid      (fld_wr_valid),
      .o_fld_wr_entry      (fld_wr_entry),
      .i_new_valid         (res_new_r),
      .i_new_entry         (res_entry_r),
      .i_new_hit           (bloom_hit),
      .i_xrsp_valid        (i_xlkp_rsp_valid),
      .i_xrsp              (i_xlkp_rsp),
      .i_xins_rsp_valid    (i_xins_rsp_valid),
      .i_xins_rsp_entry    (i_xins_rsp.entry),
      .i_bloom_landed      (bloom_landed),
      .i_bloom_landed_entry(bloom_landed_entry),
      .i_done_fire         (done_fire),
      .i_done_kind         (i_done.kind),
      .i_done_entry        (i_done.entry),
      .i_done_copy         (i_done.copy),
      .i_done_parity       (ins_tag[0]),
      .i_commit_wait       (commit_wait_r),
      .o_xrpt_valid        (xrpt_valid),
      .o_xrpt_pend         (xrpt_pend),
      .o_xrpt_entry        (xrpt_entry),
      .o_xrpt_copy         (xrpt_copy),
      .o_xrpt_outcome      (xrpt_outcome),
      .i_xrpt_accept       (xrpt_accept),
      .o_tko_rd_valid      (tko_rd_valid),
      .o_tko_rd_entry      (tko_rd_entry),
      .o_tko_rd_copy       (tko_rd_copy),
      .i_tko_rd_data       (tko_rd_data),
      .o_takeover          (takeover),
      .o_dup_exact         (dup_exact),
      .o_drop              (drop),
      .o_ids               (ids),
      .o_op_parity         (op_parity),
      .o_status            (status)
  );

  // copy words and overload report
  assign cmp_stored = cmp_kind == CMP_ATTACH || cmp_kind == CMP_NEW;

  always_comb begin
    ovl_rpt = '0;
    ovl_rpt.id = cmp_hdr.id;
    ovl_rpt.session = cmp_hdr.session;
    ovl_rpt.outcome = OUT_OVERLOAD;
    ovl_rpt.feed = cmp_feed;
    ovl_rpt.ts_arrival = cmp_hdr.ts_arrival;
    ovl_rpt.ts_order = i_ns_time;
  end

  always_comb begin
    copy_hdr.session = cmp_hdr.session;
    copy_hdr.tpl = cmp_hdr.tpl;
    copy_hdr.patch_cnt = cmp_hdr.patch_cnt;
    copy_hdr.malformed = cmp_hdr.malformed;
    copy_hdr.verdict_cyc = cmp_hdr.verdict_cyc;
    copy_rpt.ts_arrival = cmp_hdr.ts_arrival;
    copy_rpt.session = cmp_hdr.session;
  end

  // Copy words are written a cycle after the compare to keep the compare off
  // the store's write ports. The store bypasses a read in the write cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wr_valid_r <= 1'b0;
    end else begin
      copy_wr_valid_r <= cmp_stored;
    end
  end

  always_ff @(posedge i_clk) begin
    copy_wr_feed_r    <= cmp_feed;
    copy_wr_entry_r   <= cmp_entry;
    copy_wr_hdr_r     <= copy_hdr;
    copy_wr_rpt_r     <= copy_rpt;
    copy_wr_arrival_r <= cmp_hdr.start_cyc;
  end

  gsk_dedup_store u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_copy_wr_valid    (copy_wr_valid_r),
      .i_copy_wr_feed     (copy_wr_feed_r),
      .i_copy_wr_entry    (copy_wr_entry_r),
      .i_copy_wr_hdr      (copy_wr_hdr_r),
      .i_copy_wr_rpt      (copy_wr_rpt_r),
      .i_copy_wr_arrival  (copy_wr_arrival_r),
      .i_fld_wr_valid     (fld_wr_valid),
      .i_fld_wr_entry     (fld_wr_entry),
      .i_fld_wr_data      (fld_data),
      .i_fld_rd_valid     (i_fld_rd_valid),
      .i_fld_rd_entry     (i_fld_rd_entry),
      .i_fld_rd_copy      (i_fld_rd_copy),
      .o_fld_rd_data      (o_fld_rd_data),
      .i_risk_fld_rd_valid(i_risk_fld_rd_valid),
      .i_risk_fld_rd_entry(i_risk_fld_rd_entry),
      .i_risk_fld_rd_copy (i_risk_fld_rd_copy),
      .o_risk_fld_rd_data (o_risk_fld_rd_data),
      .i_hdr_rd_valid     (tko_rd_valid),
      .i_hdr_rd_entry     (tko_rd_entry),
      .i_hdr_rd_copy      (tko_rd_copy),
      .o_hdr_rd_data      (tko_rd_data),
      .i_rpt_rd_valid     (rpt_rd_valid),
      .i_rpt_rd_entry     (rd_entry),
      .i_rpt_rd_copy      (rd_copy),
      .o_rpt_rd_data      (rpt_rd_data),
      .i_arrival_rd_entry (i_arrival_entry),
      .o_arrival_rd_data  (arrival_rd_data)
  );

  // The copy is chosen by the active copy of the read cycle, as if the
  // arrival were part of the status word of that cycle.
  always_ff @(posedge i_clk) begin
    arrival_copy_r <= status[i_arrival_entry].active_copy;
  end

  assign o_arrival = arrival_rd_data[arrival_copy_r];

  // bloom filter and generations
  gsk_dedup_bloom u_bloom (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lkp_valid   (cmp_valid),
      .i_lkp_hash    (cmp_hash),
      .i_lkp_id      (cmp_hdr.id),
      .i_cur_set     (cur_set),
      .i_prev_set    (prev_set),
      .o_lkp_hit     (bloom_hit),
      .i_ins_valid   (bloom_ins_valid),
      .o_ins_ready   (bloom_take),
      .i_ins         (bloom_ins_head),
      .o_landed      (bloom_landed),
      .o_landed_entry(bloom_landed_entry),
      .i_clear_start (clear_start),
      .i_clear_set   (clear_set),
      .o_clear_done  (clear_done),
      .o_sweep_done  (sweep_done)
  );

  gsk_dedup_gen u_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sweep_done  (sweep_done),
      .i_xinit_done  (i_xinit_done),
      .i_gen_period  (i_gen_period),
      .i_insert      (commit_fire),
      .i_op_enter    (op_enter),
      .i_op_finish   (op_finish),
      .o_clear_start (clear_start),
      .o_clear_set   (clear_set),
      .i_clear_done  (clear_done),
      .o_xscrub_valid(o_xscrub_valid),
      .i_xscrub_ready(i_xscrub_ready),
      .o_xscrub_tag  (o_xscrub_tag),
      .i_xscrub_busy (i_xscrub_busy),
      .o_cur_set     (cur_set),
      .o_prev_set    (prev_set),
      .o_stby_set    (stby_set),
      .o_tag         (gen_tag),
      .o_ins_set     (ins_set),
      .o_ins_tag     (ins_tag),
      .o_swap        (swap),
      .o_init_done   (init_done)
  );

  // bloom result, the cycle after the compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_new_r   <= 1'b0;
    end else begin
      res_valid_r <= cmp_valid;
      res_new_r   <= cmp_kind == CMP_NEW;
    end
  end

  always_ff @(posedge i_clk) begin
    res_entry_r <= cmp_entry;
    res_session_r <= cmp_hdr.session;
    res_tag_r <= gen_tag;
  end

  assign res_exact = res_new_r && bloom_hit;
  assign xlkp_in.entry = res_entry_r;
  assign xlkp_in.tag = res_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid_r <= 1'b0;
    end else begin
      enq_valid_r <= res_new_r;
    end
  end

  always_ff @(posedge i_clk) begin
    enq_r.entry   <= res_entry_r;
    enq_r.session <= res_session_r;
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq = enq_r;

  // exact lookups, at most one per entry
  gsk_fifo #(
      .WIDTH($bits(xlkp_slot_t)),
      .DEPTH(XLKP_DEPTH)
  ) u_xlkp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(res_exact),
      .o_ready(xlkp_in_ready),
      .i_data (xlkp_in),
      .o_valid(xlkp_head_valid),
      .i_ready(xlkp_load),
      .o_data (xlkp_head),
      .o_count(xlkp_count)
  );

  // Requests to the exact table leave from an output register, to keep the
  // queue's read mux and the ID table read off the port. The entry's ID
  // cannot change while its request is in flight.
  assign xlkp_load = xlkp_head_valid && (!xlkp_out_valid_r || i_xlkp_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xlkp_out_valid_r <= 1'b0;
    end else if (xlkp_load) begin
      xlkp_out_valid_r <= 1'b1;
    end else if (i_xlkp_ready) begin
      xlkp_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xlkp_load) begin
      xlkp_out_r.id      <= ids[xlkp_head.entry];
      xlkp_out_r.entry   <= xlkp_head.entry;
      xlkp_out_r.cur_tag <= xlkp_head.tag;
    end
  end

  assign o_xlkp_valid = xlkp_out_valid_r;
  assign o_xlkp = xlkp_out_r;

  // inserts, both sampled when the commit is accepted
  assign commit_fire = done_fire && (i_done.kind == DONE_SENT || i_done.kind == DONE_RETIRE);
  assign bloom_ins_in.id = ids[i_done.entry];
  assign bloom_ins_in.entry = i_done.entry;
  assign bloom_ins_in.set = ins_set;
  assign xins_in.entry = i_done.entry;
  assign xins_in.tag = ins_tag;

  gsk_fifo #(
      .WIDTH($bits(bloom_ins_t)),
      .DEPTH(INS_DEPTH),
      .READY_REG(1'b1)
  ) u_bloom_ins_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(commit_fire),
      .o_ready(bloom_ins_ready),
      .i_data (bloom_ins_in),
      .o_valid(bloom_ins_valid),
      .i_ready(bloom_take),
      .o_data (bloom_ins_head),
      .o_count(bloom_ins_count)
  );

  gsk_fifo #(
      .WIDTH($bits(xlkp_slot_t)),
      .DEPTH(INS_DEPTH),
      .READY_REG(1'b1)
  ) u_xins_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(commit_fire),
      .o_ready(xins_in_ready),
      .i_data (xins_in),
      .o_valid(xins_head_valid),
      .i_ready(xins_load),
      .o_data (xins_head),
      .o_count(xins_count)
  );

  assign xins_load = xins_head_valid && (!xins_out_valid_r || i_xins_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xins_out_valid_r <= 1'b0;
    end else if (xins_load) begin
      xins_out_valid_r <= 1'b1;
    end else if (i_xins_ready) begin
      xins_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (xins_load) begin
      xins_out_r.id      <= ids[xins_head.entry];
      xins_out_r.entry   <= xins_head.entry;
      xins_out_r.cur_tag <= xins_head.tag;
    end
  end

  assign o_xins_valid = xins_out_valid_r;
  assign o_xins = xins_out_r;

  // operations in flight, by the parity of the tag they sampled
  always_comb begin
    op_enter = '0;
    op_finish = '0;
    op_enter[gen_tag[0]] = 3'(cmp_valid);
    op_enter[ins_tag[0]] = op_enter[ins_tag[0]] + (commit_fire ? 3'd2 : 3'd0);
    if (res_valid_r && !res_exact) begin
      op_finish[res_tag_r[0]] = op_finish[res_tag_r[0]] + 1'b1;
    end
    if (i_xlkp_rsp_valid) begin
      op_finish[op_parity[i_xlkp_rsp.entry]] = op_finish[op_parity[i_xlkp_rsp.entry]] + 1'b1;
    end
    if (bloom_landed) begin
      op_finish[op_parity[bloom_landed_entry]] = op_finish[op_parity[bloom_landed_entry]] + 1'b1;
    end
    if (i_xins_rsp_valid) begin
      op_finish[op_parity[i_xins_rsp.entry]] = op_finish[op_parity[i_xins_rsp.entry]] + 1'b1;
    end
  end

  // reports
  gsk_dedup_report u_report (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ns_time          (i_ns_time),
      .i_ovl_valid        (cmp_kind == CMP_OVERLOAD),
      .i_ovl              (ovl_rpt),
      .o_ovl_drop         (ovl_drop),
      .i_xrpt_valid       (xrpt_valid),
      .i_xrpt_pend        (xrpt_pend),
      .i_xrpt_entry       (xrpt_entry),
      .i_xrpt_copy        (xrpt_copy),
      .i_xrpt_outcome     (xrpt_outcome),
      .o_xrpt_accept      (xrpt_accept),
      .i_done_valid       (i_done_valid),
      .o_frame_done_ready (o_frame_done_ready),
      .o_action_done_ready(o_action_done_ready),
      .i_done             (i_done),
      .o_done_fire        (done_fire),
      .i_ins_room         (bloom_ins_ready && xins_in_ready),
      .o_rd_entry         (rd_entry),
      .o_rd_copy          (rd_copy),
      .o_rpt_rd_valid     (rpt_rd_valid),
      .i_rd_id            (ids[rd_entry]),
      .i_rd_vrd_reason    (status[rd_entry].copy[rd_copy].vrd_reason),
      .i_rpt_rd_data      (rpt_rd_data),
      .o_trig_rpt_valid   (o_trig_rpt_valid),
      .i_trig_rpt_ready   (i_trig_rpt_ready),
      .o_trig_rpt         (o_trig_rpt),
      .o_sent_rpt_valid   (o_sent_rpt_valid),
      .o_sent_rpt         (o_sent_rpt),
      .o_abort_rpt_valid  (o_abort_rpt_valid),
      .o_abort_rpt        (o_abort_rpt)
  );

  // status and statistics
  assign o_ent_status = status;
  assign o_init_done = init_done;
  assign o_gen_tag = gen_tag;

  always_comb begin
    stat_nxt = '0;
    stat_nxt[DST_HEADERS] = cmp_valid;
    stat_nxt[DST_NEW] = cmp_kind == CMP_NEW;
    stat_nxt[DST_ATTACH] = cmp_kind == CMP_ATTACH;
    stat_nxt[DST_SAME_FEED] = cmp_kind == CMP_SAME_FEED;
    stat_nxt[DST_DUP_COMPARE] = cmp_kind == CMP_DUP;
    stat_nxt[DST_OVERLOAD] = cmp_kind == CMP_OVERLOAD;
    stat_nxt[DST_BLOOM_HIT] = res_exact;
    stat_nxt[DST_DUP_EXACT] = dup_exact;
    stat_nxt[DST_TAKEOVER] = takeover;
    stat_nxt[DST_COMMIT] = commit_fire;
    stat_nxt[DST_RETIRE] = done_fire && i_done.kind == DONE_RETIRE;
    stat_nxt[DST_DROP] = drop;
    stat_nxt[DST_SWAP] = swap;
    stat_nxt[DST_EXACT_FULL] = xrpt_accept && xrpt_outcome == OUT_EXACT_FULL;
    stat_nxt[DST_POSSIBLE_DUP] = xrpt_accept && xrpt_outcome == OUT_POSSIBLE_DUP;
    stat_nxt[DST_OVL_DROP] = ovl_drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= stat_nxt;
    end
  end

  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // one header per feed every 16 cycles, so the skid never holds two
  header_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_take[0] |=> !hdr_take[0] [* 15]);

  header_spacing_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_take[1] |=> !hdr_take[1] [* 15]);

  skid_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> hdr_take == '0);

  // a fields or verdict event never overtakes its own header
  event_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fld_event[1] || vrd_in_valid_r[1]) |-> !skid_valid_r);

  late_fields_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fld_late_valid_r |-> cmp_valid && cmp_feed && !i_fld_valid[1]);

  // the ID port carries the header's ID and holds it for the skid
  header_id_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr_valid[0] |-> i_hdr_id[0] == i_hdr[0].id);

  header_id_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr_valid[1] |-> i_hdr_id[1] == i_hdr[1].id);

  header_id_held_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_valid[1] |=> $stable(i_hdr_id[1]));

  event_not_with_header_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr_valid[0] |-> !i_fld_valid[0] && !i_vrd_valid[0]);

  event_not_with_header_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr_valid[1] |-> !i_fld_valid[1] && !i_vrd_valid[1]);

  no_header_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_hdr_valid |-> init_done);

  xlkp_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_exact |-> xlkp_in_ready);

  queue_counts_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(xlkp_count) <= XLKP_DEPTH && int'(xins_count) <= INS_DEPTH &&
        int'(bloom_ins_count) <= INS_DEPTH);

  inserts_pushed_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_fire |-> bloom_ins_ready && xins_in_ready);

  enq_once_per_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_new_r |=> o_enq_valid);

  xlkp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xlkp_valid && !i_xlkp_ready |=> o_xlkp_valid && $stable(
      o_xlkp
  ));

  xins_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xins_valid && !i_xins_ready |=> o_xins_valid && $stable(
      o_xins
  ));

  // the Bloom rows of a header are read in its compare cycle, never before
  bloom_read_with_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_valid |-> cmp_hash == bloom_hashes(
      cmp_hdr.id
  ));

  exact_read_after_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xlkp_valid |-> status[o_xlkp.entry].busy && status[o_xlkp.entry].exact_pend);

  xlkp_id_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xlkp_valid |-> o_xlkp.id == ids[o_xlkp.entry]);

  xins_id_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_xins_valid |-> o_xins.id == ids[o_xins.entry]);

  stby_not_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stby_set != cur_set && stby_set != prev_set);

  // entries of sent orders, and which of their inserts have landed
  logic [NUM_ENTRIES-1:0] sent_commit_r;
  logic [NUM_ENTRIES-1:0] sent_bloom_r;
  logic [NUM_ENTRIES-1:0] sent_xins_r;
  logic [NUM_ENTRIES-1:0] busy_vec;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      busy_vec[entry] = status[entry].busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_commit_r <= '0;
      sent_bloom_r  <= '0;
      sent_xins_r   <= '0;
    end else begin
      logic [NUM_ENTRIES-1:0] commit_now;
      logic [NUM_ENTRIES-1:0] bloom_now;
      logic [NUM_ENTRIES-1:0] xins_now;
      commit_now = '0;
      bloom_now  = '0;
      xins_now   = '0;
      if (done_fire && i_done.kind == DONE_SENT) commit_now[i_done.entry] = 1'b1;
      if (bloom_landed) bloom_now[bloom_landed_entry] = 1'b1;
      if (i_xins_rsp_valid) xins_now[i_xins_rsp.entry] = 1'b1;
      sent_commit_r <= (sent_commit_r | commit_now) & busy_vec;
      sent_bloom_r  <= (sent_bloom_r | (bloom_now & (sent_commit_r | commit_now))) & busy_vec;
      sent_xins_r   <= (sent_xins_r | (xins_now & (sent_commit_r | commit_now))) & busy_vec;
    end
  end

  // The entry of a sent order leaves in the cycle its last insert lands,
  // whatever the host stream does.
  sent_entry_released_when_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sent_commit_r & sent_bloom_r & sent_xins_r & busy_vec) == '0);
`endif

endmodule
