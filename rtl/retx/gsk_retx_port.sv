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
    input logic [NUM_SESSIONS-1:0] i_flush,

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

    output logic o_seg_committed,
    output logic o_seg_freed,
    output logic o_seg_rolled_back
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
  logic [BLOCK_CNT_W-1:0] ring_count;

  logic row_we;
  logic [ROW_ADDR_W-1:0] row_addr;
  logic [ROW_BITS-1:0] row_data;
  // verilator lint_off UNUSEDSIGNAL
  // rows are only read back by the retransmit path, which is not built yet
  logic [ROW_BITS-1:0] row_rdata;
  // verilator lint_on UNUSEDSIGNAL

  logic link_valid;
  block_t link_addr;
  block_t link_data;

  logic retire_valid;
  logic retire_aborted;
  seg_retire_t retire;

  logic free_valid;
  block_t free_block;

  block_cnt_t avail_r;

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
      .o_retire         (retire)
  );

  gsk_ram_sp #(
      .DEPTH(NUM_ROWS),
      .WIDTH(ROW_BITS)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_en   (row_we),
      .i_we   (row_we),
      .i_addr (row_addr),
      .i_wdata(row_data),
      .o_rdata(row_rdata)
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
      .i_pin_valid     (1'b0),
      .i_pin_block     ('0),
      .o_free_valid    (free_valid),
      .o_free_session  (o_free_session),
      .o_free_block    (free_block),
      .o_seg_freed     (o_seg_freed)
  );

  // blocks neither owned nor reserved
  assign o_unused_valid = retire_valid && retire_aborted;
  assign o_unused_session = retire.session;
  assign o_unused_blocks = retire.blocks - retire.taken;
  assign o_free_valid = free_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + block_cnt_t'(ring_push)
          - (o_reserve_valid ? block_cnt_t'(o_reserve_blocks) : '0)
          + (o_unused_valid ? block_cnt_t'(o_unused_blocks) : '0);
    end
  end

  assign o_free_blocks = avail_r;
  assign o_init_done = init_done_r;
  assign o_seg_committed = retire_valid && !retire_aborted;
  assign o_seg_rolled_back = retire_valid && retire_aborted;

`ifndef SYNTHESIS
  // block ownership, simulation only
  logic [NUM_BLOCKS-1:0] owned_r;
  int owned_count;
  int reserved_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      owned_count <= 0;
      reserved_count <= 0;
    end else begin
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

  ring_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_push |-> ring_ready);

  allocated_block_was_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_pop |-> !owned_r[ring_head]);

  freed_block_was_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> owned_r[free_block]);

  free_and_owned_are_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> int'(ring_count) + owned_count == NUM_BLOCKS);

  free_count_matches_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(avail_r) + reserved_count == int'(ring_count));

  no_grant_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> init_done_r);

  no_walk_during_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !free_valid);

  reservation_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reserve_valid |-> avail_r >= block_cnt_t'(o_reserve_blocks));

  free_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= ALL_BLOCKS);
`endif

endmodule
