package gsk_dedup_pkg;
  import gsk_pkg::*;

  localparam int SET_W = 2;
  localparam int ROW_W = $clog2(BLOOM_ROWS);
  localparam int BIT_W = $clog2(BLOOM_ROW_BITS);
  localparam int OP_CNT_W = 8;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [BLOOM_PARTS-1:0][BLOOM_IDX_W-1:0] bloom_hashes_t;

  // what a header event did in the compare stage
  typedef enum logic [2:0] {
    CMP_NONE      = 3'd0,
    CMP_ATTACH    = 3'd1,
    CMP_SAME_FEED = 3'd2,
    CMP_DUP       = 3'd3,
    CMP_NEW       = 3'd4,
    CMP_OVERLOAD  = 3'd5
  } cmp_kind_e;

  // report owed to the host once a copy is good
  typedef enum logic [1:0] {
    XRPT_NONE         = 2'd0,
    XRPT_FULL         = 2'd1,
    XRPT_POSSIBLE_DUP = 2'd2
  } xrpt_e;

  // header fields of one copy, read back on takeover
  typedef struct packed {
    sess_t                  session;
    tpl_t                   tpl;
    logic [PATCH_CNT_W-1:0] patch_cnt;
    logic                   malformed;
    cyc_t                   verdict_cyc;
  } copy_hdr_t;

  // what a report needs of one copy
  typedef struct packed {
    ts_t   ts_arrival;
    sess_t session;
  } copy_rpt_t;

  typedef struct packed {
    trig_id_t id;
    entry_t   entry;
    set_t     set;
  } bloom_ins_t;

  typedef struct packed {
    entry_t   entry;
    gen_tag_t tag;
  } xlkp_slot_t;

  function automatic bloom_hashes_t bloom_hashes(input trig_id_t id);
    bloom_hashes_t hashes;
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      hashes[part] = gsk_hash_pkg::bloom_hash(id, part);
    end
    return hashes;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // each helper reads its own field of the index
  function automatic logic [ROW_W-1:0] hash_row(input logic [BLOOM_IDX_W-1:0] hash);
    return hash[BLOOM_IDX_W-1-:ROW_W];
  endfunction

  function automatic logic [BIT_W-1:0] hash_bit(input logic [BLOOM_IDX_W-1:0] hash);
    return hash[BIT_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
