module gsk_retx_port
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

    input  logic     [NUM_SESSIONS-1:0] i_rto_req,
    input  logic     [NUM_SESSIONS-1:0] i_fast_req,
    input  logic     [NUM_SESSIONS-1:0] i_hoff_req,
    input  logic     [NUM_SESSIONS-1:0] i_sendable,
    input  logic                        i_rx_halt_valid,
    input  sess_t                       i_rx_halt,
    output logic                        o_job_take,
    output sess_t                       o_job_session,
    output rd_kind_e                    o_job_kind,
    output logic                        o_hoff_done,
    output sess_t                       o_hoff_done_session,
    output logic     [NUM_SESSIONS-1:0] o_busy,

    output logic     o_rtx_req_valid,
    output rtx_req_t o_rtx_req,
    input  logic     i_rtx_grant,
    input  logic     i_rtx_done,
    output logic     o_rtx_pay_valid,
    input  logic     i_rtx_pay_ready,
    output beat_t    o_rtx_pay,

    output logic       o_hoff_valid,
    input  logic       i_hoff_ready,
    output hoff_beat_t o_hoff,

    output logic        o_reserve_valid,
    output sess_t       o_reserve_session,
    output seg_blocks_t o_reserve_blocks,
    output logic        o_unused_valid,
    output sess_t       o_unused_session,
    output seg_blocks_t o_unused_blocks,
    output logic        o_free_valid,
    output sess_t       o_free_session,

    output block_cnt_t o_free_blocks,
    output logic       o_init_done,

    output logic  o_seg_committed,
    output sess_t o_commit_session,
    output seq_t  o_commit_seq_end,
    output logic  o_seg_freed,
    output logic  o_seg_rolled_back,

    output logic [NUM_SESSIONS-1:0] o_pending
);

  localparam block_cnt_t ALL_BLOCKS = block_cnt_t'(NUM_BLOCKS);

  logic init_done_r;
  block_t init_block_r;

  logic ring_push;
  block_t ring_push_block;
  logic ring_ready;
  logic ring_valid;
  block_t ring_head;
  logic ring_pop;
  logic [$clog2(NUM_BLOCKS+1)-1:0] ring_count;

  logic row_we;
  logic [ROW_ADDR_W-1:0] row_addr;
  logic [ROW_BITS-1:0] row_data;
  logic [ROW_BITS-1:0] row_rdata;
  logic row_rd;
  logic [ROW_ADDR_W-1:0] row_rd_addr;
  logic row_rd_grant;

  sess_t query_session;
  logic query_live;
  block_t query_head;
  logic query_settled;
  logic chain_rd;
  block_t chain_rd_addr;
  block_t chain_rd_data;
  logic [NUM_PINS-1:0] pin_valid;
  block_t [NUM_PINS-1:0] pin_block;

  logic link_valid;
  block_t link_addr;
  block_t link_data;

  logic retire_valid;
  logic retire_aborted;
  seg_retire_t retire;

  logic free_valid;
  block_t free_block;

  block_cnt_t avail_r;
  logic ring_push_r;
  logic init_done_d_r;
  sess_t list_free_session;

  // ring fill after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_block_r <= '0;
    end else if (!init_done_r) begin
      init_block_r <= init_block_r + 1'b1;
      if (init_block_r == block_t'(NUM_BLOCKS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign ring_push = !init_done_r || free_valid;
  assign ring_push_block = init_done_r ? free_block : init_block_r;

  gsk_fifo_ram #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_BLOCKS)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ring_push),
      .o_ready(ring_ready),
      .i_data (ring_push_block),
      .o_valid(ring_valid),
      .i_ready(ring_pop),
      .o_data (ring_head),
      .o_count(ring_count)
  );

  gsk_retx_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant_valid    (i_grant_valid),
      .i_grant_session  (i_grant_session),
      .i_grant_seq      (i_grant_seq),
      .i_grant_len      (i_grant_len),
      .i_psum_valid     (i_psum_valid),
      .i_psum           (i_psum),
      .i_beat_valid     (i_beat_valid),
      .i_beat_data      (i_beat_data),
      .i_beat_last      (i_beat_last),
      .i_done_valid     (i_done_valid),
      .i_done_aborted   (i_done_aborted),
      .i_ring_valid     (ring_valid),
      .i_ring_block     (ring_head),
      .o_ring_pop       (ring_pop),
      .o_row_we         (row_we),
      .o_row_addr       (row_addr),
      .o_row_data       (row_data),
      .o_link_valid     (link_valid),
      .o_link_addr      (link_addr),
      .o_link_data      (link_data),
      .o_reserve_valid  (o_reserve_valid),
      .o_reserve_session(o_reserve_session),
      .o_reserve_blocks (o_reserve_blocks),
      .o_retire_valid   (retire_valid),
      .o_retire_aborted (retire_aborted),
      .o_retire         (retire),
      .o_pending        (o_pending)
  );

  // payload writes cannot wait, so reads take the cycles without one
  assign row_rd_grant = row_rd && !row_we;

  gsk_ram_sp #(
      .DEPTH(NUM_ROWS),
      .WIDTH(ROW_BITS)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (row_we || row_rd),
      .i_we   (row_we),
      .i_addr (row_we ? row_addr : row_rd_addr),
      .i_wdata(row_data),
      .o_rdata(row_rdata)
  );

  gsk_retx_rd u_rd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rto_req          (i_rto_req),
      .i_fast_req         (i_fast_req),
      .i_hoff_req         (i_hoff_req),
      .i_sendable         (i_sendable),
      .i_rx_halt_valid    (i_rx_halt_valid),
      .i_rx_halt          (i_rx_halt),
      .o_job_take         (o_job_take),
      .o_job_session      (o_job_session),
      .o_job_kind         (o_job_kind),
      .o_hoff_done        (o_hoff_done),
      .o_hoff_done_session(o_hoff_done_session),
      .i_snd_una          (i_snd_una),
      .i_tail_end         (i_tail_end),
      .o_query_session    (query_session),
      .i_query_live       (query_live),
      .i_query_head       (query_head),
      .i_query_settled    (query_settled),
      .o_chain_rd         (chain_rd),
      .o_chain_rd_addr    (chain_rd_addr),
      .i_chain_rd_data    (chain_rd_data),
      .o_pin_valid        (pin_valid),
      .o_pin_block        (pin_block),
      .o_row_rd           (row_rd),
      .o_row_rd_addr      (row_rd_addr),
      .i_row_rd_grant     (row_rd_grant),
      .i_row_rdata        (row_rdata),
      .o_rtx_req_valid    (o_rtx_req_valid),
      .o_rtx_req          (o_rtx_req),
      .i_rtx_grant        (i_rtx_grant),
      .i_rtx_done         (i_rtx_done),
      .o_rtx_pay_valid    (o_rtx_pay_valid),
      .i_rtx_pay_ready    (i_rtx_pay_ready),
      .o_rtx_pay          (o_rtx_pay),
      .o_hoff_valid       (o_hoff_valid),
      .i_hoff_ready       (i_hoff_ready),
      .o_hoff             (o_hoff),
      .o_busy             (o_busy)
  );

  gsk_retx_list u_list (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_retire_valid  (retire_valid),
      .i_retire_aborted(retire_aborted),
      .i_retire        (retire),
      .i_link_valid    (link_valid),
      .i_link_addr     (link_addr),
      .i_link_data     (link_data),
      .i_walk_set      (i_walk_set),
      .i_snd_una       (i_snd_una),
      .i_flush         (i_flush),
      .i_pin_valid     (pin_valid),
      .i_pin_block     (pin_block),
      .i_query_session (query_session),
      .o_query_live    (query_live),
      .o_query_head    (query_head),
      .o_query_settled (query_settled),
      .i_chain_rd      (chain_rd),
      .i_chain_rd_addr (chain_rd_addr),
      .o_chain_rd_data (chain_rd_data),
      .o_free_valid    (free_valid),
      .o_free_session  (list_free_session),
      .o_free_block    (free_block),
      .o_seg_freed     (o_seg_freed)
  );

  // Returned blocks are counted a cycle after they reach the ring, so the
  // counts take registered events only. Grants still count at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_push_r    <= 1'b0;
      o_unused_valid <= 1'b0;
      o_free_valid   <= 1'b0;
      init_done_d_r  <= 1'b0;
    end else begin
      ring_push_r    <= ring_push;
      o_unused_valid <= retire_valid && retire_aborted;
      o_free_valid   <= free_valid;
      init_done_d_r  <= init_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_unused_session <= retire.session;
    o_unused_blocks  <= retire.blocks - retire.taken;
    o_free_session   <= list_free_session;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + block_cnt_t'(ring_push_r)
          - (o_reserve_valid ? block_cnt_t'(o_reserve_blocks) : '0)
          + (o_unused_valid ? block_cnt_t'(o_unused_blocks) : '0);
    end
  end

  assign o_free_blocks = avail_r;
  assign o_init_done = init_done_d_r;
  assign o_seg_committed = retire_valid && !retire_aborted;
  assign o_commit_session = retire.session;
  assign o_commit_seq_end = retire.seq_end;
  assign o_seg_rolled_back = retire_valid && retire_aborted;

`ifndef SYNTHESIS
  // block ownership
  logic [NUM_BLOCKS-1:0] owned_r;
  sess_t [NUM_BLOCKS-1:0] owner_r;
  sess_t [NUM_RECORDS-1:0] record_session_r;
  record_t shadow_grant_r;
  record_t shadow_pay_r;
  int owned_count;
  int reserved_count;
  logic port_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      owned_count <= 0;
      reserved_count <= 0;
      shadow_grant_r <= '0;
      shadow_pay_r <= '0;
    end else begin
      if (i_grant_valid) begin
        shadow_grant_r <= shadow_grant_r + 1'b1;
      end
      if (i_beat_valid && i_beat_last) begin
        shadow_pay_r <= shadow_pay_r + 1'b1;
      end
      if (ring_pop) begin
        owned_r[ring_head] <= 1'b1;
      end
      if (free_valid) begin
        owned_r[free_block] <= 1'b0;
      end
      owned_count <= owned_count + int'(ring_pop) - int'(free_valid);
      reserved_count <= reserved_count
          + (o_reserve_valid ? int'(o_reserve_blocks) : 0)
          - int'(ring_pop)
          - (o_unused_valid ? int'(o_unused_blocks) : 0);
    end
  end

  // payload arrives in grant order, so a popped block belongs to the oldest unpaid record
  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      record_session_r[shadow_grant_r] <= i_grant_session;
    end
    if (ring_pop) begin
      owner_r[ring_head] <= record_session_r[shadow_pay_r];
    end
  end

  assign port_quiet = init_done_r && u_wr.rec_count_r == '0 && u_list.live_r == '0
      && u_list.state_r == u_list.WALK_IDLE && !u_list.job_valid;

  ring_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_push |-> ring_ready);

  allocated_block_was_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pop |-> !owned_r[ring_head]);

  freed_block_was_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> owned_r[free_block]);

  freed_by_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_valid |-> owner_r[free_block] == list_free_session);

  free_and_owned_are_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> int'(ring_count) + owned_count == NUM_BLOCKS);

  owned_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_count == $countones(owned_r));

  nothing_owned_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_quiet |-> owned_r == '0);

  free_count_matches_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(avail_r) + int'(ring_push_r) + reserved_count == int'(ring_count));

  no_grant_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> init_done_r);

  no_walk_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !free_valid);

  reservation_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reserve_valid |-> avail_r >= block_cnt_t'(o_reserve_blocks));

  free_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= ALL_BLOCKS);

  cp_ring_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r && ring_count == '0);

  cp_free_and_alloc_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ring_pop && free_valid);

`endif

endmodule
