package gsk_retx_pkg;
  import gsk_pkg::*;

  localparam int ROW_BYTES = 32;
  localparam int ROW_BITS = ROW_BYTES * 8;
  localparam int ROWS_PER_BLOCK = BLOCK_BYTES / ROW_BYTES;
  localparam int ROW_ADDR_W = BLOCK_W + $clog2(ROWS_PER_BLOCK);
  localparam int NUM_ROWS = NUM_BLOCKS * ROWS_PER_BLOCK;
  localparam int WORDS_PER_ROW = ROW_BYTES / 4;
  localparam int WORD_IDX_W = $clog2(WORDS_PER_ROW);
  localparam int DESC_WORDS = SEG_DESC_BYTES / 4;
  localparam int DESC_BITS = SEG_DESC_BYTES * 8;

  // largest segment is (2^SEG_LEN_W - 1 + SEG_DESC_BYTES) bytes, 33 blocks
  localparam int SEG_BLOCKS_W = 6;
  typedef logic [SEG_BLOCKS_W-1:0] seg_blocks_t;

  // granted new segments held per port until retired
  localparam int NUM_RECORDS = 4;
  localparam int RECORD_W = $clog2(NUM_RECORDS);
  typedef logic [RECORD_W-1:0] record_t;

  // descriptor at the start of the first block of a segment
  typedef struct packed {
    logic [DESC_BITS-SEQ_W-SEG_LEN_W-SESS_W-16-BLOCK_W-SEG_BLOCKS_W-1:0] reserved;
    seg_blocks_t                                                         blocks;
    block_t                                                              first_block;
    csum_t                                                               psum;
    sess_t                                                               session;
    seg_len_t                                                            len;
    seq_t                                                                seq;
  } seg_desc_t;

  // what the list walker keeps per committed segment, indexed by first block
  typedef struct packed {
    seq_t        seq_end;
    seg_blocks_t blocks;
  } seg_entry_t;

  // segment leaving the write side
  typedef struct packed {
    sess_t       session;
    seq_t        seq_end;
    seg_blocks_t blocks;
    seg_blocks_t taken;
    block_t      first_block;
    block_t      last_block;
  } seg_retire_t;

  // blocks of an aborted segment to return to the ring
  typedef struct packed {
    sess_t       session;
    block_t      first_block;
    seg_blocks_t count;
  } free_job_t;

  // segments a port reader may hold pinned, one selected and four queued
  localparam int NUM_PINS = 5;

  typedef enum logic [1:0] {
    RD_RTO,
    RD_FAST,
    RD_HOFF
  } rd_kind_e;

  function automatic seg_blocks_t blocks_for_len(input seg_len_t len);
    logic [SEG_LEN_W:0] bytes;
    bytes = {1'b0, len} + (SEG_LEN_W + 1)'(SEG_DESC_BYTES + BLOCK_BYTES - 1);
    return SEG_BLOCKS_W'(bytes >> $clog2(BLOCK_BYTES));
  endfunction

endpackage
