module gsk_retx_wr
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

    // free ring head
    input  logic   i_ring_valid,
    input  block_t i_ring_block,
    output logic   o_ring_pop,

    // segment rows
    output logic                  o_row_we,
    output logic [ROW_ADDR_W-1:0] o_row_addr,
    output logic [  ROW_BITS-1:0] o_row_data,

    // block chain inside a segment
    output logic   o_link_valid,
    output block_t o_link_addr,
    output block_t o_link_data,

    output logic        o_reserve_valid,
    output sess_t       o_reserve_session,
    output seg_blocks_t o_reserve_blocks,

    output logic        o_retire_valid,
    output logic        o_retire_aborted,
    output seg_retire_t o_retire,

    // sessions with a granted segment not yet retired
    output logic [NUM_SESSIONS-1:0] o_pending
);

  // record fields
  sess_t       [NUM_RECORDS-1:0]                rec_session_r;
  seq_t        [NUM_RECORDS-1:0]                rec_seq_r;
  seg_len_t    [NUM_RECORDS-1:0]                rec_len_r;
  seg_blocks_t [NUM_RECORDS-1:0]                rec_blocks_r;
  csum_t       [NUM_RECORDS-1:0]                rec_psum_r;
  seq_t        [NUM_RECORDS-1:0]                rec_end_r;
  block_t      [NUM_RECORDS-1:0]                rec_first_r;
  block_t      [NUM_RECORDS-1:0]                rec_last_r;
  seg_blocks_t [NUM_RECORDS-1:0]                rec_taken_r;
  logic        [NUM_RECORDS-1:0][DESC_BITS-1:0] rec_desc_pay_r;
  logic        [NUM_RECORDS-1:0]                rec_psum_ok_r;
  logic        [NUM_RECORDS-1:0]                rec_pay_done_r;
  logic        [NUM_RECORDS-1:0]                rec_desc_ready_r;
  logic        [NUM_RECORDS-1:0]                rec_desc_done_r;
  logic        [NUM_RECORDS-1:0]                rec_done_r;
  logic        [NUM_RECORDS-1:0]                rec_aborted_r;
  logic        [NUM_RECORDS-1:0]                rec_live_r;

  record_t                                      grant_ptr_r;
  record_t                                      psum_ptr_r;
  record_t                                      pay_ptr_r;
  record_t                                      done_ptr_r;
  record_t                                      retire_ptr_r;
  logic        [     RECORD_W:0]                rec_count_r;
  logic                                         end_fill_r;
  record_t                                      end_ptr_r;

  // payload position of the current record
  logic                                         fresh_r;
  logic                                         desc_row_r;
  logic                                         need_block_r;
  logic                                         row_r;
  logic        [ WORD_IDX_W-1:0]                word_r;
  block_t                                       block_r;
  logic        [   ROW_BITS-1:0]                row_buf_r;

  logic                                         alloc;
  block_t                                       beat_block;
  logic                                         first_row;
  logic                                         row_end;
  logic        [   ROW_BITS-1:0]                row_merged;
  logic                                         row_write;

  logic                                         desc_write;
  record_t                                      desc_rec;
  seg_desc_t                                    desc;

  logic                                         retire;

  // grant and retire
  assign o_reserve_valid = i_grant_valid;
  assign o_reserve_session = i_grant_session;
  assign o_reserve_blocks = blocks_for_len(i_grant_len);

  assign retire = rec_count_r != '0 && rec_done_r[retire_ptr_r] && rec_pay_done_r[retire_ptr_r]
      && rec_desc_done_r[retire_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_ptr_r  <= '0;
      psum_ptr_r   <= '0;
      done_ptr_r   <= '0;
      retire_ptr_r <= '0;
      rec_count_r  <= '0;
    end else begin
      if (i_grant_valid) begin
        grant_ptr_r <= grant_ptr_r + 1'b1;
      end
      if (i_psum_valid) begin
        psum_ptr_r <= psum_ptr_r + 1'b1;
      end
      if (i_done_valid) begin
        done_ptr_r <= done_ptr_r + 1'b1;
      end
      if (retire) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
      rec_count_r <= rec_count_r + (RECORD_W + 1)'(i_grant_valid) - (RECORD_W + 1)'(retire);
    end
  end

  // beat placement
  assign alloc = i_beat_valid && (fresh_r || need_block_r);
  assign o_ring_pop = alloc;
  assign beat_block = alloc ? i_ring_block : block_r;
  assign first_row = fresh_r || desc_row_r;
  assign row_end = i_beat_valid && (word_r == WORD_IDX_W'(WORDS_PER_ROW - 1) || i_beat_last);

  always_comb begin
    row_merged = row_buf_r;
    row_merged[word_r*32+:32] = i_beat_data;
  end

  assign row_write = row_end && !first_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_ptr_r    <= '0;
      fresh_r      <= 1'b1;
      desc_row_r   <= 1'b0;
      need_block_r <= 1'b0;
      row_r        <= 1'b0;
      word_r       <= WORD_IDX_W'(DESC_WORDS);
    end else if (i_beat_valid) begin
      fresh_r      <= i_beat_last;
      desc_row_r   <= first_row && !row_end;
      need_block_r <= !i_beat_last && row_end && row_r;
      if (i_beat_last) begin
        pay_ptr_r <= pay_ptr_r + 1'b1;
        row_r     <= 1'b0;
        word_r    <= WORD_IDX_W'(DESC_WORDS);
      end else begin
        word_r <= word_r + 1'b1;
        if (row_end) begin
          row_r <= !row_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      block_r   <= beat_block;
      row_buf_r <= row_merged;
    end
  end

  // block chain, the first block has no predecessor
  assign o_link_valid = alloc && !fresh_r;
  assign o_link_addr  = block_r;
  assign o_link_data  = i_ring_block;

  // descriptor rows wait for the payload sum
  always_comb begin
    desc_write = 1'b0;
    desc_rec   = '0;
    for (int rec = NUM_RECORDS - 1; rec >= 0; rec--) begin
      if (rec_desc_ready_r[rec] && rec_psum_ok_r[rec]) begin
        desc_write = !row_write;
        desc_rec   = record_t'(rec);
      end
    end
  end

  always_comb begin
    desc             = '0;
    desc.seq         = rec_seq_r[desc_rec];
    desc.len         = rec_len_r[desc_rec];
    desc.session     = rec_session_r[desc_rec];
    desc.psum        = rec_psum_r[desc_rec];
    desc.first_block = rec_first_r[desc_rec];
    desc.blocks      = rec_blocks_r[desc_rec];
  end

  assign o_row_we   = row_write || desc_write;
  assign o_row_addr = row_write ? {beat_block, row_r} : {rec_first_r[desc_rec], 1'b0};
  assign o_row_data = row_write ? row_merged : {rec_desc_pay_r[desc_rec], desc};

  // record state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_psum_ok_r    <= '0;
      rec_pay_done_r   <= '0;
      rec_desc_ready_r <= '0;
      rec_desc_done_r  <= '0;
      rec_done_r       <= '0;
      rec_aborted_r    <= '0;
      rec_live_r       <= '0;
    end else begin
      if (retire) begin
        rec_live_r[retire_ptr_r] <= 1'b0;
      end
      if (i_grant_valid) begin
        rec_live_r[grant_ptr_r]       <= 1'b1;
        rec_psum_ok_r[grant_ptr_r]    <= 1'b0;
        rec_pay_done_r[grant_ptr_r]   <= 1'b0;
        rec_desc_ready_r[grant_ptr_r] <= 1'b0;
        rec_desc_done_r[grant_ptr_r]  <= 1'b0;
        rec_done_r[grant_ptr_r]       <= 1'b0;
        rec_aborted_r[grant_ptr_r]    <= 1'b0;
      end
      if (i_psum_valid) begin
        rec_psum_ok_r[psum_ptr_r] <= 1'b1;
      end
      if (i_beat_valid && i_beat_last) begin
        rec_pay_done_r[pay_ptr_r] <= 1'b1;
      end
      if (row_end && first_row) begin
        rec_desc_ready_r[pay_ptr_r] <= 1'b1;
      end
      if (desc_write) begin
        rec_desc_ready_r[desc_rec] <= 1'b0;
        rec_desc_done_r[desc_rec]  <= 1'b1;
      end
      if (i_done_valid) begin
        rec_done_r[done_ptr_r]    <= 1'b1;
        rec_aborted_r[done_ptr_r] <= i_done_aborted;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      rec_session_r[grant_ptr_r] <= i_grant_session;
      rec_seq_r[grant_ptr_r]     <= i_grant_seq;
      rec_len_r[grant_ptr_r]     <= i_grant_len;
      rec_blocks_r[grant_ptr_r]  <= blocks_for_len(i_grant_len);
    end
    if (i_psum_valid) begin
      rec_psum_r[psum_ptr_r] <= i_psum;
    end
    if (alloc) begin
      rec_last_r[pay_ptr_r] <= i_ring_block;
      if (fresh_r) begin
        rec_first_r[pay_ptr_r] <= i_ring_block;
        rec_taken_r[pay_ptr_r] <= SEG_BLOCKS_W'(1);
      end else begin
        rec_taken_r[pay_ptr_r] <= rec_taken_r[pay_ptr_r] + 1'b1;
      end
    end
    if (row_end && first_row) begin
      rec_desc_pay_r[pay_ptr_r] <= row_merged[ROW_BITS-1:DESC_BITS];
    end
  end

  // The segment end is added up in the cycle after the grant, to keep the
  // adder off the retire path into the session tails. A record cannot
  // retire that early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_fill_r <= 1'b0;
    end else begin
      end_fill_r <= i_grant_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_grant_valid) begin
      end_ptr_r <= grant_ptr_r;
    end
    if (end_fill_r) begin
      rec_end_r[end_ptr_r] <= rec_seq_r[end_ptr_r] + seq_t'(rec_len_r[end_ptr_r]);
    end
  end

  always_comb begin
    o_pending = '0;
    for (int rec = 0; rec < NUM_RECORDS; rec++) begin
      if (rec_live_r[rec]) begin
        o_pending[rec_session_r[rec]] = 1'b1;
      end
    end
  end

  // retire
  assign o_retire_valid = retire;
  assign o_retire_aborted = rec_aborted_r[retire_ptr_r];
  assign o_retire.session = rec_session_r[retire_ptr_r];
  assign o_retire.seq_end = rec_end_r[retire_ptr_r];
  assign o_retire.blocks = rec_blocks_r[retire_ptr_r];
  assign o_retire.taken = rec_taken_r[retire_ptr_r];
  assign o_retire.first_block = rec_first_r[retire_ptr_r];
  assign o_retire.last_block = rec_last_r[retire_ptr_r];

`ifndef SYNTHESIS
  record_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid |-> int'(rec_count_r) < NUM_RECORDS || retire);

  int psum_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psum_owed <= 0;
    end else begin
      psum_owed <= psum_owed + int'(i_grant_valid) - int'(i_psum_valid);
    end
  end

  psum_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psum_valid |-> psum_owed > 0);

  beat_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> rec_count_r != '0 && !rec_pay_done_r[pay_ptr_r]);

  done_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> rec_count_r != '0 && !rec_done_r[done_ptr_r]);

  ring_has_reserved_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> i_ring_valid);

  alloc_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc && !fresh_r |-> rec_taken_r[pay_ptr_r] < rec_blocks_r[pay_ptr_r]);

  committed_segment_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire && !o_retire_aborted |-> o_retire.taken == o_retire.blocks);

  live_records_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      rec_live_r
  ) == int'(rec_count_r));

  end_before_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> !(end_fill_r && end_ptr_r == retire_ptr_r));

  cp_aborted_before_last_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    retire && o_retire_aborted && o_retire.taken < o_retire.blocks);

  cp_records_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(rec_count_r) == NUM_RECORDS);

  descriptor_row_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_end && first_row |-> !rec_desc_ready_r[pay_ptr_r] && !rec_desc_done_r[pay_ptr_r]);
`endif

endmodule
