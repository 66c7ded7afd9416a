package gsk_build_pkg;
  import gsk_pkg::*;

  localparam int TPL_ROWS = 16;
  localparam int ROW_W = 4;
  localparam int ROW_BYTES = 16;
  localparam int ROW_BITS = 8 * ROW_BYTES;
  localparam int TPL_RAM_DEPTH = NUM_TEMPLATES * TPL_ROWS;
  localparam int TPL_ADDR_W = TPL_W + ROW_W;
  localparam int OFFSET_W = 8;
  localparam int WIDTH_W = 4;
  localparam int MAX_SLOT_BYTES = 8;
  localparam int BEAT_BYTES = 4;
  localparam int JOBS = 4;
  localparam int JOB_W = $clog2(JOBS);

  // register map of the configuration window
  localparam logic [1:0] DESC_LEN = 2'd0;
  localparam logic [1:0] DESC_SLOTS_HI = 2'd2;
  localparam logic [1:0] DESC_CTRL = 2'd3;

  typedef logic [TPL_ADDR_W-1:0] tpl_addr_t;
  typedef logic [ROW_BITS-1:0] row_t;

  typedef struct packed {
    logic                enable;
    logic [WIDTH_W-1:0]  width;
    logic [OFFSET_W-1:0] offset;
  } slot_t;

  // descriptor row kept in RAM, the enable lives in a flop
  typedef struct packed {
    logic [TPL_LEN_W-1:0]  len;
    slot_t [NUM_SLOTS-1:0] slot;
    csum_t                 base_sum;
    csum_t [NUM_SLOTS-1:0] default_sum;
  } desc_t;

  localparam int DESC_BITS = $bits(desc_t);

  // one granted frame as the payload stream sees it
  typedef struct packed {
    logic                   is_hseg;
    tpl_t                   tpl;
    seg_len_t               len;
    logic [HSEG_SLOT_W-1:0] hslot;
  } fetch_job_t;

  // patches left-aligned, byte d of a slot in bits 63-8d -: 8
  typedef struct packed {
    logic                               is_hseg;
    seg_len_t                           len;
    logic [NUM_SLOTS-1:0]               active;
    logic [NUM_SLOTS-1:0][OFFSET_W-1:0] offset;
    logic [NUM_SLOTS-1:0][WIDTH_W-1:0]  width;
    patches_t                           aligned;
  } patch_job_t;

  function automatic csum_t swap_bytes(input csum_t value);
    return {value[7:0], value[15:8]};
  endfunction

  // low width bytes moved to the top, byte 0 of the slot first
  function automatic logic [63:0] align_patch(input logic [63:0] value,
                                              input logic [WIDTH_W-1:0] width);
    logic [63:0] aligned;
    aligned = '0;
    for (int w = 1; w <= MAX_SLOT_BYTES; w++) begin
      if (width == WIDTH_W'(w)) begin
        aligned = value << (8 * (MAX_SLOT_BYTES - w));
      end
    end
    return aligned;
  endfunction

endpackage
