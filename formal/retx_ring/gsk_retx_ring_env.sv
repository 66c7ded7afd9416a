module gsk_retx_ring_env
  import gsk_pkg::*;
  import gsk_retx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic            i_grant_valid,
    input sess_t           i_grant_session,
    input seq_t            i_grant_seq,
    input seg_len_t        i_grant_len,
    input logic            i_psum_valid,
    input csum_t           i_psum,
    input logic            i_beat_valid,
    input logic     [31:0] i_beat_data,
    input logic            i_beat_last,
    input logic            i_done_valid,
    input logic            i_done_aborted,

    input logic [NUM_SESSIONS-1:0] i_walk_set,
    input seq_t [NUM_SESSIONS-1:0] i_snd_una,
    input seq_t [NUM_SESSIONS-1:0] i_tail_end,
    input logic [NUM_SESSIONS-1:0] i_flush,

    input logic  [NUM_SESSIONS-1:0] i_rto_req,
    input logic  [NUM_SESSIONS-1:0] i_fast_req,
    input logic  [NUM_SESSIONS-1:0] i_hoff_req,
    input logic  [NUM_SESSIONS-1:0] i_sendable,
    input logic                     i_rx_halt_valid,
    input sess_t                    i_rx_halt,
    input logic                     i_rtx_grant,
    input logic                     i_rtx_done,
    input logic                     i_rtx_pay_ready,
    input logic                     i_hoff_ready
);

  // segments up to two blocks keep the ring busy within a short trace
  localparam int MAX_LEN = 2 * BLOCK_BYTES - SEG_DESC_BYTES;
  localparam int MAX_BLOCKS = 2;

  logic job_take;
  sess_t job_session;
  rd_kind_e job_kind;
  logic hoff_done;
  sess_t hoff_done_session;
  logic [NUM_SESSIONS-1:0] busy;
  logic rtx_req_valid;
  rtx_req_t rtx_req;
  logic rtx_pay_valid;
  beat_t rtx_pay;
  logic hoff_valid;
  hoff_beat_t hoff;
  logic reserve_valid;
  sess_t reserve_session;
  seg_blocks_t reserve_blocks;
  logic unused_valid;
  sess_t unused_session;
  seg_blocks_t unused_blocks;
  logic free_valid;
  sess_t free_session;
  block_cnt_t free_blocks;
  logic init_done;
  logic seg_committed;
  sess_t commit_session;
  seq_t commit_seq_end;
  logic seg_freed;
  logic seg_rolled_back;

  gsk_retx_port u_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_grant_valid      (i_grant_valid),
      .i_grant_session    (i_grant_session),
      .i_grant_seq        (i_grant_seq),
      .i_grant_len        (i_grant_len),
      .i_psum_valid       (i_psum_valid),
      .i_psum             (i_psum),
      .i_beat_valid       (i_beat_valid),
      .i_beat_data        (i_beat_data),
      .i_beat_last        (i_beat_last),
      .i_done_valid       (i_done_valid),
      .i_done_aborted     (i_done_aborted),
      .i_walk_set         (i_walk_set),
      .i_snd_una          (i_snd_una),
      .i_tail_end         (i_tail_end),
      .i_flush            (i_flush),
      .i_rto_req          (i_rto_req),
      .i_fast_req         (i_fast_req),
      .i_hoff_req         (i_hoff_req),
      .i_sendable         (i_sendable),
      .i_rx_halt_valid    (i_rx_halt_valid),
      .i_rx_halt          (i_rx_halt),
      .o_job_take         (job_take),
      .o_job_session      (job_session),
      .o_job_kind         (job_kind),
      .o_hoff_done        (hoff_done),
      .o_hoff_done_session(hoff_done_session),
      .o_busy             (busy),
      .o_rtx_req_valid    (rtx_req_valid),
      .o_rtx_req          (rtx_req),
      .i_rtx_grant        (i_rtx_grant),
      .i_rtx_done         (i_rtx_done),
      .o_rtx_pay_valid    (rtx_pay_valid),
      .i_rtx_pay_ready    (i_rtx_pay_ready),
      .o_rtx_pay          (rtx_pay),
      .o_hoff_valid       (hoff_valid),
      .i_hoff_ready       (i_hoff_ready),
      .o_hoff             (hoff),
      .o_reserve_valid    (reserve_valid),
      .o_reserve_session  (reserve_session),
      .o_reserve_blocks   (reserve_blocks),
      .o_unused_valid     (unused_valid),
      .o_unused_session   (unused_session),
      .o_unused_blocks    (unused_blocks),
      .o_free_valid       (free_valid),
      .o_free_session     (free_session),
      .o_free_blocks      (free_blocks),
      .o_init_done        (init_done),
      .o_seg_committed    (seg_committed),
      .o_commit_session   (commit_session),
      .o_commit_seq_end   (commit_seq_end),
      .o_seg_freed        (seg_freed),
      .o_seg_rolled_back  (seg_rolled_back)
  );

  // transmit side as the scheduler and the MAC drive it
  logic started_r = 1'b0;
  record_t grant_ptr_r;
  record_t pay_ptr_r;
  record_t done_ptr_r;
  logic [RECORD_W:0] granted_r;
  logic [RECORD_W:0] paid_r;
  logic [RECORD_W:0] done_r;
  logic [RECORD_W:0] psum_r;
  seg_len_t [NUM_RECORDS-1:0] len_r;
  logic [NUM_RECORDS-1:0] cut_r;
  logic [NUM_RECORDS-1:0] sent_whole_r;
  logic [SEG_LEN_W-1:0] beat_r;
  logic [SEG_LEN_W-1:0] beats;
  logic retire;
  logic cut_now;

  assign retire  = seg_committed || seg_rolled_back;
  assign beats   = (len_r[pay_ptr_r] + 2'd3) >> 2;
  assign cut_now = i_beat_valid && i_beat_last && beat_r != beats - 1'b1;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      grant_ptr_r <= '0;
      pay_ptr_r <= '0;
      done_ptr_r <= '0;
      granted_r <= '0;
      paid_r <= '0;
      done_r <= '0;
      psum_r <= '0;
      beat_r <= '0;
      cut_r <= '0;
      sent_whole_r <= '0;
    end else begin
      if (i_grant_valid) begin
        grant_ptr_r <= grant_ptr_r + 1'b1;
        len_r[grant_ptr_r] <= i_grant_len;
        cut_r[grant_ptr_r] <= 1'b0;
        sent_whole_r[grant_ptr_r] <= 1'b0;
      end
      if (i_beat_valid) begin
        beat_r <= i_beat_last ? '0 : beat_r + 1'b1;
        if (i_beat_last) begin
          pay_ptr_r <= pay_ptr_r + 1'b1;
          cut_r[pay_ptr_r] <= beat_r != beats - 1'b1;
        end
      end
      if (i_done_valid) begin
        done_ptr_r <= done_ptr_r + 1'b1;
        sent_whole_r[done_ptr_r] <= !i_done_aborted;
      end
      granted_r <= granted_r + (RECORD_W + 1)'(i_grant_valid) - (RECORD_W + 1)'(retire);
      paid_r <= paid_r + (RECORD_W + 1)'(i_beat_valid && i_beat_last) - (RECORD_W + 1)'(retire);
      done_r <= done_r + (RECORD_W + 1)'(i_done_valid) - (RECORD_W + 1)'(retire);
      psum_r <= psum_r + (RECORD_W + 1)'(i_grant_valid) - (RECORD_W + 1)'(i_psum_valid);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end

    // a grant reserves its blocks and a record, and comes after the fill
    if (i_grant_valid) begin
      assume (init_done);
      assume (int'(granted_r) < NUM_RECORDS);
      assume (i_grant_len != '0 && int'(i_grant_len) <= MAX_LEN);
      assume (free_blocks >= block_cnt_t'(blocks_for_len(i_grant_len)));
    end
    if (i_psum_valid) begin
      assume (psum_r != '0);
    end

    // payload in grant order, whole unless the frame is aborted
    if (i_beat_valid) begin
      assume (paid_r < granted_r);
      assume (beat_r < beats);
      if (beat_r == beats - 1'b1) begin
        assume (i_beat_last);
      end
    end
    if (cut_now && done_r > paid_r) begin
      assume (!sent_whole_r[pay_ptr_r]);
    end

    // one end of frame per record, an aborted one for a cut payload
    if (i_done_valid) begin
      assume (done_r < granted_r);
      if ((done_r < paid_r && cut_r[done_ptr_r]) || (done_r == paid_r && cut_now)) begin
        assume (i_done_aborted);
      end
    end
  end

  // block ownership, kept apart from the ring and the session lists
  logic ring_pop;
  block_t ring_head;
  logic ring_free;
  block_t ring_free_block;
  sess_t ring_free_session;
  logic [BLOCK_CNT_W-1:0] ring_count;
  logic port_quiet;
  logic [NUM_BLOCKS-1:0] owned_r;
  sess_t [NUM_BLOCKS-1:0] owner_r;
  sess_t [NUM_RECORDS-1:0] record_session_r;
  record_t shadow_grant_r;
  record_t shadow_pay_r;
  logic [BLOCK_CNT_W:0] owned_count_r;

  assign ring_pop = u_port.ring_pop;
  assign ring_head = u_port.ring_head;
  assign ring_free = u_port.free_valid;
  assign ring_free_block = u_port.free_block;
  assign ring_free_session = u_port.list_free_session;
  assign ring_count = u_port.ring_count;
  // the walker's state type cannot be named across the hierarchy, and WALK_IDLE is 0
  assign port_quiet = u_port.init_done_r && u_port.u_wr.rec_count_r == '0
      && u_port.u_list.live_r == '0 && u_port.u_list.state_r == 2'd0
      && !u_port.u_list.job_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      owned_count_r <= '0;
      shadow_grant_r <= '0;
      shadow_pay_r <= '0;
    end else begin
      if (i_grant_valid) begin
        shadow_grant_r <= shadow_grant_r + 1'b1;
        record_session_r[shadow_grant_r] <= i_grant_session;
      end
      if (i_beat_valid && i_beat_last) begin
        shadow_pay_r <= shadow_pay_r + 1'b1;
      end
      if (ring_pop) begin
        owned_r[ring_head] <= 1'b1;
        owner_r[ring_head] <= record_session_r[shadow_pay_r];
      end
      if (ring_free) begin
        owned_r[ring_free_block] <= 1'b0;
      end
      owned_count_r <= owned_count_r + (BLOCK_CNT_W + 1)'(ring_pop) - (BLOCK_CNT_W + 1)'(ring_free);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assert (!u_port.ring_push || u_port.ring_ready);
      assert (!ring_pop || !owned_r[ring_head]);
      assert (!ring_free || owned_r[ring_free_block]);
      assert (!ring_free || owner_r[ring_free_block] == ring_free_session);
      assert (!u_port.init_done_r || (BLOCK_CNT_W + 1)'(ring_count) + owned_count_r == NUM_BLOCKS);
      assert (owned_count_r == (BLOCK_CNT_W + 1)'($countones(owned_r)));
      assert (!port_quiet || owned_r == '0);
    end
  end

  // state that makes the properties inductive
  block_t      [NUM_BLOCKS-1:0] ring_mem;
  block_t      [NUM_BLOCKS-1:0] link_mem;
  seg_blocks_t [NUM_BLOCKS-1:0] seg_mem;
  free_job_t   [           3:0] job_mem;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_mem
    assign ring_mem[b] = u_port.u_ring.u_ram.g_flops.mem[b];
    assign link_mem[b] = u_port.u_list.u_link_ram.g_flops.mem[b];
    assign seg_mem[b]  = seg_blocks_t'(u_port.u_list.u_seg_ram.g_flops.mem[b]);
  end

  for (genvar j = 0; j < 4; j++) begin : g_job
    assign job_mem[j] = u_port.u_list.u_jobs.mem[j];
  end

  gsk_retx_ring_inv #(
      .SHADOW        (1'b0),
      .SEG_BLOCKS_MAX(MAX_BLOCKS)
  ) u_inv (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_owned            (owned_r),
      .i_owner            (owner_r),
      .i_record_session   (record_session_r),
      .i_shadow_grant     (shadow_grant_r),
      .i_shadow_pay       (shadow_pay_r),
      .i_init_done        (u_port.init_done_r),
      .i_init_done_d      (u_port.init_done_d_r),
      .i_init_block       (u_port.init_block_r),
      .i_ring_push_d      (u_port.ring_push_r),
      .i_avail            (u_port.avail_r),
      .i_unused_valid     (unused_valid),
      .i_unused_blocks    (unused_blocks),
      .i_ring_count       (u_port.u_ring.count_r),
      .i_ring_full        (u_port.u_ring.full_r),
      .i_ring_ram_count   (u_port.u_ring.ram_count_r),
      .i_ring_wr_ptr      (u_port.u_ring.wr_ptr_r),
      .i_ring_rd_ptr      (u_port.u_ring.rd_ptr_r),
      .i_ring_read_pending(u_port.u_ring.read_pending_r),
      .i_ring_slot_count  (u_port.u_ring.slot_count_r),
      .i_ring_slots       (u_port.u_ring.slot_data_r),
      .i_ring_rdata       (u_port.u_ring.ram_rdata),
      .i_ring_ram_write   (u_port.u_ring.ram_write),
      .i_ring_ram_data    (u_port.ring_push_block),
      .i_ring_mem         (ring_mem),
      .i_rec_count        (u_port.u_wr.rec_count_r),
      .i_grant_ptr        (u_port.u_wr.grant_ptr_r),
      .i_pay_ptr          (u_port.u_wr.pay_ptr_r),
      .i_done_ptr         (u_port.u_wr.done_ptr_r),
      .i_retire_ptr       (u_port.u_wr.retire_ptr_r),
      .i_rec_session      (u_port.u_wr.rec_session_r),
      .i_rec_blocks       (u_port.u_wr.rec_blocks_r),
      .i_rec_first        (u_port.u_wr.rec_first_r),
      .i_rec_last         (u_port.u_wr.rec_last_r),
      .i_rec_taken        (u_port.u_wr.rec_taken_r),
      .i_rec_pay_done     (u_port.u_wr.rec_pay_done_r),
      .i_rec_done         (u_port.u_wr.rec_done_r),
      .i_rec_aborted      (u_port.u_wr.rec_aborted_r),
      .i_rec_desc_ready   (u_port.u_wr.rec_desc_ready_r),
      .i_rec_desc_done    (u_port.u_wr.rec_desc_done_r),
      .i_fresh            (u_port.u_wr.fresh_r),
      .i_desc_row         (u_port.u_wr.desc_row_r),
      .i_need_block       (u_port.u_wr.need_block_r),
      .i_row              (u_port.u_wr.row_r),
      .i_word             (u_port.u_wr.word_r),
      .i_wr_block         (u_port.u_wr.block_r),
      .i_live             (u_port.u_list.live_r),
      .i_head             (u_port.u_list.head_r),
      .i_tail_first       (u_port.u_list.tail_first_r),
      .i_tail_last        (u_port.u_list.tail_last_r),
      .i_walk_state       (u_port.u_list.state_r),
      .i_abort_job        (u_port.u_list.abort_job_r),
      .i_walk_session     (u_port.u_list.session_r),
      .i_seg_first        (u_port.u_list.seg_first_r),
      .i_walk_tail        (u_port.u_list.seg_tail_r),
      .i_walk_block       (u_port.u_list.block_r),
      .i_block_from_ram   (u_port.u_list.block_from_ram_r),
      .i_left             (u_port.u_list.left_r),
      .i_alloc_pend       (u_port.u_list.alloc_pend_r),
      .i_alloc_addr       (u_port.u_list.alloc_addr_r),
      .i_alloc_data       (u_port.u_list.alloc_data_r),
      .i_link_rd_data     (u_port.u_list.link_rd_data),
      .i_seg_rd_blocks    (u_port.u_list.seg_rd_data.blocks),
      .i_commit           (u_port.u_list.commit),
      .i_list_kept        (u_port.u_list.list_kept),
      .i_link_wr          (u_port.u_list.link_wr),
      .i_link_wr_addr     (u_port.u_list.link_wr_addr),
      .i_link_wr_data     (u_port.u_list.link_wr_data),
      .i_link_mem         (link_mem),
      .i_seg_wr           (u_port.u_list.seg_wr),
      .i_seg_wr_addr      (u_port.u_list.i_retire.first_block),
      .i_seg_wr_blocks    (u_port.u_list.seg_wr_data.blocks),
      .i_seg_mem          (seg_mem),
      .i_job_count        (u_port.u_list.u_jobs.count_r),
      .i_job_full         (u_port.u_list.u_jobs.full_r),
      .i_job_nonempty     (u_port.u_list.u_jobs.nonempty_r),
      .i_job_wr_ptr       (u_port.u_list.u_jobs.wr_ptr_r),
      .i_job_rd_ptr       (u_port.u_list.u_jobs.rd_ptr_r),
      .i_job_push         (u_port.u_list.u_jobs.push),
      .i_job_data         (u_port.u_list.u_jobs.i_data),
      .i_job_mem          (job_mem)
  );

  // the environment's own counts follow the write side
  always_comb begin
    record_t rec;
    if (i_rst_n) begin
      assert (granted_r == u_port.u_wr.rec_count_r && grant_ptr_r == u_port.u_wr.grant_ptr_r
              && pay_ptr_r == u_port.u_wr.pay_ptr_r && done_ptr_r == u_port.u_wr.done_ptr_r
              && int'(paid_r) == u_inv.paid_count && int'(done_r) == u_inv.done_count);
      for (int i = 0; i < NUM_RECORDS; i++) begin
        rec = u_port.u_wr.retire_ptr_r + record_t'(i);
        if (i < int'(granted_r)) begin
          assert (len_r[rec] == u_port.u_wr.rec_len_r[rec] && len_r[rec] != '0
                  && int'(len_r[rec]) <= MAX_LEN
                  && u_port.u_wr.rec_blocks_r[rec] == blocks_for_len(
              len_r[rec]
          ));
          assert (!u_port.u_wr.rec_pay_done_r[rec] || cut_r[rec]
                  || u_port.u_wr.rec_taken_r[rec] == u_port.u_wr.rec_blocks_r[rec]);
          assert (!u_port.u_wr.rec_done_r[rec]
                  || sent_whole_r[rec] == !u_port.u_wr.rec_aborted_r[rec]);
        end
      end
      // with segments of two blocks at most, the first block of a segment
      // being freed is still in the ring when the walker frees the second
      if (u_port.u_list.state_r == 2'd2) begin
        assert (!u_port.u_list.block_from_ram_r || u_port.u_list.left_r == 6'd1);
        if (!u_port.u_list.abort_job_r && u_port.u_list.block_from_ram_r) begin
          assert (!u_inv.held[u_port.u_list.seg_first_r]);
        end
      end
      if (u_inv.current) begin
        assert (beat_r < beats);
        assert (u_port.u_wr.fresh_r ? beat_r == '0 : int'(beat_r) == u_inv.position - DESC_WORDS);
      end else begin
        assert (beat_r == '0);
      end
    end
  end

  // reachability of the states the proof is about
  logic freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= 1'b0;
    end else if (seg_freed) begin
      freed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (seg_freed);
      cover (seg_rolled_back);
      cover (ring_pop && ring_free);
      cover (u_port.init_done_r && ring_count == '0);
      cover (owned_r[0] && owned_r[NUM_BLOCKS-1] && owner_r[0] != owner_r[NUM_BLOCKS-1]);
      cover (port_quiet && freed_r);
    end
  end

endmodule
