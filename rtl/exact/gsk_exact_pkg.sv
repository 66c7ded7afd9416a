package gsk_exact_pkg;
  import gsk_pkg::*;

  // one bank row: four ways, the bucket's overflow mark and two spare bits
  localparam int ROW_W = 273;
  localparam int INIT_ROWS = EXACT_BUCKETS;

  typedef logic [EXACT_BUCKET_W-1:0] bucket_t;

  typedef struct packed {
    logic     valid;
    gen_tag_t tag;
    trig_id_t id;
  } way_t;

  typedef struct packed {
    logic     valid;
    gen_tag_t tag;
  } mark_t;

  typedef struct packed {
    logic [1:0]            spare;
    mark_t                 mark;
    way_t [EXACT_WAYS-1:0] ways;
  } row_t;

  typedef enum logic [1:0] {
    OP_LOOKUP,
    OP_INSERT,
    OP_SCRUB
  } op_kind_e;

  typedef struct packed {
    op_kind_e                  kind;
    exact_req_t                req;
    bucket_t [EXACT_BANKS-1:0] bucket;
  } op_t;

  function automatic logic tag_live(input gen_tag_t tag, input gen_tag_t cur_tag);
    return tag == cur_tag || tag == cur_tag - 2'd1;
  endfunction

endpackage
