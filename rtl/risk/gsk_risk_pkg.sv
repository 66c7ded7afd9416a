package gsk_risk_pkg;
  import gsk_pkg::*;

  // cycles from the pick to the verdict on o_vrd_valid
  localparam int RISK_VRD_CYCLES = 7;

  // Checked values and limits. The formal sizes cut quantity and price to 4
  // bits, because the solvers do not finish the multiply and the counter
  // updates at full width.
`ifdef GSK_FORMAL_SIZES
  localparam int QTY_W = 4;
  localparam int PRICE_W = 4;
`else
  localparam int QTY_W = 32;
  localparam int PRICE_W = 32;
`endif
  localparam int NOTIONAL_W = QTY_W + PRICE_W;
  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int SLOT_WIDTH_W = 4;

  // register window of the unit, byte offsets on the config bus
  localparam int RISK_CFG_BYTES = 'h800;
  localparam logic [15:0] RREG_CMD = 16'h000;
  localparam logic [15:0] RREG_KILL_LO = 16'h004;
  localparam logic [15:0] RREG_KILL_HI = 16'h008;
  localparam logic [15:0] RREG_ORDER_QTY = 16'h010;
  localparam logic [15:0] RREG_ORDER_NOTIONAL_LO = 16'h014;
  localparam logic [15:0] RREG_ORDER_NOTIONAL_HI = 16'h018;
  localparam logic [15:0] RREG_OPEN_BUY = 16'h01C;
  localparam logic [15:0] RREG_OPEN_SELL = 16'h020;
  localparam logic [15:0] RREG_OPEN_NOTIONAL_LO = 16'h024;
  localparam logic [15:0] RREG_OPEN_NOTIONAL_HI = 16'h028;
  localparam logic [15:0] RREG_DESC = 16'h030;
  localparam logic [15:0] RREG_PRICE_MIN = 16'h034;
  localparam logic [15:0] RREG_PRICE_MAX = 16'h038;
  localparam logic [15:0] RREG_EXP_BUY = 16'h040;
  localparam logic [15:0] RREG_EXP_SELL = 16'h044;
  localparam logic [15:0] RREG_EXP_NOTIONAL_LO = 16'h048;
  localparam logic [15:0] RREG_EXP_NOTIONAL_HI = 16'h04C;
  localparam logic [15:0] RREG_ADJ_AMOUNT_LO = 16'h050;
  localparam logic [15:0] RREG_ADJ_AMOUNT_HI = 16'h054;

  // exposure readback, four words per session
  localparam logic [15:0] RREG_EXPOSURE_BASE = 16'h400;
  localparam int RREG_EXPOSURE_STRIDE = 16;

  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [NOTIONAL_W-1:0] notional_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [NUM_SLOTS-1:0][SLOT_WIDTH_W-1:0] slot_widths_t;

  typedef enum logic [1:0] {
    RCLASS_EXEMPT = 2'd0,
    RCLASS_BUY    = 2'd1,
    RCLASS_SELL   = 2'd2
  } risk_class_e;


  typedef enum logic [2:0] {
    RCMD_COMMIT_LIMITS = 3'd0,
    RCMD_COMMIT_DESC   = 3'd1,
    RCMD_WRITE_EXP     = 3'd2,
    RCMD_ADJUST        = 3'd3
  } risk_op_e;

  typedef enum logic [1:0] {
    RCNT_BUY      = 2'd0,
    RCNT_SELL     = 2'd1,
    RCNT_NOTIONAL = 2'd2
  } risk_counter_e;

  // per template, class and slots in flops, the band in RAM
  typedef struct packed {
    risk_class_e risk_class;
    slot_t       qty_slot;
    slot_t       price_slot;
  } risk_sel_t;

  typedef struct packed {
    price_t price_min;
    price_t price_max;
  } risk_band_t;

  typedef struct packed {
    risk_sel_t  sel;
    risk_band_t band;
  } risk_desc_t;

  // per session, one RAM row
  typedef struct packed {
    qty_t      order_qty;
    notional_t order_notional;
    qty_t      open_buy;
    qty_t      open_sell;
    notional_t open_notional;
  } risk_limits_t;

  typedef struct packed {
    qty_t      buy;
    qty_t      sell;
    notional_t notional;
  } risk_exposure_t;

  // scheduler to unit, per port
  typedef struct packed {
    sess_t                  session;
    entry_t                 entry;
    logic                   copy;
    tpl_t                   tpl;
    logic [PATCH_CNT_W-1:0] patch_cnt;
  } risk_req_t;

  // qty and notional are zero unless added is set
  typedef struct packed {
    sess_t        session;
    entry_t       entry;
    logic         pass;
    risk_reason_e reason;
    logic         added;
    logic         sell;
    qty_t         qty;
    notional_t    notional;
  } risk_vrd_t;

  // amounts of a rolled-back frame, from its issue slot record
  typedef struct packed {
    sess_t     session;
    logic      sell;
    qty_t      qty;
    notional_t notional;
  } risk_shrink_t;

  // RISK_CMD as written
  typedef struct packed {
    logic [17:0]   reserved_high;
    risk_counter_e counter;
    logic          reserved_op;
    risk_op_e      op;
    logic          reserved_index;
    logic [6:0]    index;
  } risk_cmd_t;

  typedef struct packed {
    sess_t         session;
    risk_counter_e counter;
    notional_t     amount;
  } risk_adjust_t;

  // staging registers, copied by the commit and write commands
  typedef struct packed {
    risk_limits_t   limits;
    risk_desc_t     desc;
    risk_exposure_t exposure;
    notional_t      adjust_amount;
  } risk_stage_t;

  // statistics pulses, a reason's counter has the reason's code
  typedef enum int {
    PST_CHECKS,
    PST_KILL,
    PST_FIELDS,
    PST_BAND,
    PST_ORDER_QTY,
    PST_ORDER_NOTIONAL,
    PST_OPEN_QTY,
    PST_OPEN_NOTIONAL,
    PST_COUNT
  } risk_stat_e;

  // wide arithmetic, two bits above the notional for the sign and the carry
  localparam int SUM_W = NOTIONAL_W + 2;

  typedef logic [SUM_W-1:0] sum_t;

  // Adds and compares wider than a few bits are built as prefix trees,
  // because synthesis turns + and > into ripple chains.
  function automatic sum_t prefix_add(input sum_t a, input sum_t b, input logic carry);
    sum_t generate_bits;
    sum_t propagate;
    sum_t carries;
    generate_bits = a & b;
    propagate = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate[0] & carry);
    for (int width = 1; width < SUM_W; width = width * 2) begin
      for (int i = SUM_W - 1; i >= width; i--) begin
        generate_bits[i] = generate_bits[i] | (propagate[i] & generate_bits[i-width]);
        propagate[i] = propagate[i] & propagate[i-width];
      end
    end
    carries = {generate_bits[SUM_W-2:0], carry};
    return a ^ b ^ carries;
  endfunction

  // a - b, negative when bit SUM_W - 1 is set
  function automatic sum_t prefix_sub(input notional_t a, input notional_t b);
    return prefix_add(sum_t'(a), ~sum_t'(b), 1'b1);
  endfunction

  // a > b
  function automatic logic above(input notional_t a, input notional_t b);
    notional_t higher;
    notional_t equal;
    higher = a & ~b;
    equal  = ~(a ^ b);
    for (int width = 1; width < NOTIONAL_W; width = width * 2) begin
      for (int i = 0; i + width < NOTIONAL_W; i = i + 2 * width) begin
        higher[i] = higher[i+width] | (equal[i+width] & higher[i]);
        equal[i]  = equal[i+width] & equal[i];
      end
    end
    return higher[0];
  endfunction

endpackage
