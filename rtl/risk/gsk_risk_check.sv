module gsk_risk_check
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_chk_valid,
    input risk_req_t i_chk,

    output logic o_fld_rd_valid,
    output entry_t o_fld_rd_entry,
    output logic o_fld_rd_copy,
    input patches_t i_fld_rd_data,

    input slot_widths_t   [NUM_TEMPLATES-1:0] i_tpl_width,
    input risk_sel_t      [NUM_TEMPLATES-1:0] i_sel,
    input logic           [ NUM_SESSIONS-1:0] i_kill,
    input logic                               i_kill_all,
    input logic           [ NUM_SESSIONS-1:0] i_committed,
    input risk_exposure_t [ NUM_SESSIONS-1:0] i_exposure,

    // commits write every port's copy in the same cycle
    input logic         i_limit_wr_en,
    input sess_t        i_limit_wr_addr,
    input risk_limits_t i_limit_wr_data,
    input logic         i_band_wr_en,
    input tpl_t         i_band_wr_addr,
    input risk_band_t   i_band_wr_data,

    output logic                      o_vrd_valid,
    output risk_vrd_t                 o_vrd,
    output logic      [PST_COUNT-1:0] o_stat,
    output logic                      o_shrink_ready,

    // reject of the verdict loaded in this cycle, for the session pulses
    output logic  o_reject_nxt,
    output sess_t o_reject_session,

    // the verdict's session one-hot, for the exposure update
    output logic [NUM_SESSIONS-1:0] o_vrd_select,

    // limits that the check of the current verdict read
    output risk_limits_t o_vrd_limits
);

  localparam int BYTE_W = 8;
  localparam int PATCH_BYTES = PATCH_W / BYTE_W;
  localparam int HALF_W = QTY_W / 2;
  localparam int PRODUCT_W = 2 * HALF_W;
  localparam int ROOM_QTY_W = QTY_W + 1;
  localparam int ROOM_NOTIONAL_W = NOTIONAL_W + 1;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // request, P + 1
  logic                                 read_valid_r;
  risk_req_t                            read_r;

  // read, P + 2
  logic                                 extract_valid_r;
  sess_t                                extract_session_r;
  entry_t                               extract_entry_r;
  logic           [    PATCH_CNT_W-1:0] extract_patch_cnt_r;
  risk_sel_t                            extract_sel_r;
  logic           [   SLOT_WIDTH_W-1:0] extract_qty_width_r;
  logic           [   SLOT_WIDTH_W-1:0] extract_price_width_r;
  logic                                 extract_kill_r;
  logic                                 extract_committed_r;
  risk_exposure_t                       extract_exposure_r;
  risk_limits_t                         limit_rdata;
  risk_band_t                           band_rdata;
  logic                                 band_read;

  // values, P + 3
  logic                                 mul1_valid_r;
  sess_t                                mul1_session_r;
  entry_t                               mul1_entry_r;
  risk_class_e                          mul1_class_r;
  logic                                 mul1_kill_r;
  logic                                 mul1_fields_r;
  qty_t                                 mul1_qty_r;
  price_t                               mul1_price_r;
  risk_limits_t                         mul1_limits_r;
  risk_band_t                           mul1_band_r;
  risk_exposure_t                       mul1_exposure_r;
  logic           [        PATCH_W-1:0] qty_value;
  logic           [        PATCH_W-1:0] price_value;
  logic                                 fields_bad;

  // partial products, P + 4
  logic                                 mul2_valid_r;
  sess_t                                mul2_session_r;
  entry_t                               mul2_entry_r;
  risk_class_e                          mul2_class_r;
  logic                                 mul2_kill_r;
  logic                                 mul2_fields_r;
  logic                                 mul2_band_r;
  logic                                 mul2_order_qty_r;
  qty_t                                 mul2_qty_r;
  risk_limits_t                         mul2_limits_r;
  product_t                             mul2_low_r;
  product_t                             mul2_high_r;
  product_t                             mul2_cross_a_r;
  product_t                             mul2_cross_b_r;
  logic           [     ROOM_QTY_W-1:0] mul2_room_qty_r;
  logic           [ROOM_NOTIONAL_W-1:0] mul2_room_notional_r;
  logic                                 side_sell;
  qty_t                                 side_limit;
  qty_t                                 side_counter;
  sum_t                                 room_qty;
  half_t                                qty_low;
  half_t                                qty_high;
  half_t                                price_low;
  half_t                                price_high;
  logic                                 price_below;
  logic                                 price_above;
  logic                                 qty_over;
  sum_t                                 room_notional;

  // middle sum, P + 5
  logic                                 mul3_valid_r;
  sess_t                                mul3_session_r;
  entry_t                               mul3_entry_r;
  risk_class_e                          mul3_class_r;
  logic                                 mul3_kill_r;
  logic                                 mul3_fields_r;
  logic                                 mul3_band_r;
  logic                                 mul3_order_qty_r;
  logic                                 mul3_open_qty_r;
  qty_t                                 mul3_qty_r;
  risk_limits_t                         mul3_limits_r;
  product_t                             mul3_low_r;
  product_t                             mul3_high_r;
  logic           [        PRODUCT_W:0] mul3_middle_r;
  logic           [        PRODUCT_W:0] middle;
  logic                                 qty_short;
  logic           [ROOM_NOTIONAL_W-1:0] mul3_room_notional_r;

  // notional, P + 6
  logic                                 compare_valid_r;
  sess_t                                compare_session_r;
  entry_t                               compare_entry_r;
  risk_class_e                          compare_class_r;
  logic                                 compare_kill_r;
  logic                                 compare_fields_r;
  logic                                 compare_band_r;
  logic                                 compare_order_qty_r;
  logic                                 compare_open_qty_r;
  qty_t                                 compare_qty_r;
  risk_limits_t                         compare_limits_r;
  notional_t                            compare_notional_r;
  notional_t                            notional;
  logic                                 order_notional_over;
  logic                                 open_notional_over;
  logic           [ROOM_NOTIONAL_W-1:0] compare_room_notional_r;
  logic                                 compare_checked;
  risk_reason_e                         reason;
  risk_vrd_t                            vrd_nxt;
  logic           [      PST_COUNT-1:0] stat_nxt;

  // request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_chk_valid;
    end
    if (i_chk_valid) begin
      read_r <= i_chk;
    end
  end

  assign o_fld_rd_valid = read_valid_r;
  assign o_fld_rd_entry = read_r.entry;
  assign o_fld_rd_copy = read_r.copy;

  // read
  assign band_read = read_valid_r && (i_sel[read_r.tpl].risk_class == RCLASS_BUY
      || i_sel[read_r.tpl].risk_class == RCLASS_SELL);

  gsk_ram_1r1w #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH($bits(risk_limits_t))
  ) u_limits (
      .i_clk    (i_clk),
      .i_wr_en  (i_limit_wr_en),
      .i_wr_addr(i_limit_wr_addr),
      .i_wr_data(i_limit_wr_data),
      .i_rd_en  (read_valid_r),
      .i_rd_addr(read_r.session),
      .o_rd_data(limit_rdata)
  );

  gsk_ram_1r1w #(
      .DEPTH(NUM_TEMPLATES),
      .WIDTH($bits(risk_band_t))
  ) u_band (
      .i_clk    (i_clk),
      .i_wr_en  (i_band_wr_en),
      .i_wr_addr(i_band_wr_addr),
      .i_wr_data(i_band_wr_data),
      .i_rd_en  (band_read),
      .i_rd_addr(read_r.tpl),
      .o_rd_data(band_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extract_valid_r <= 1'b0;
    end else begin
      extract_valid_r <= read_valid_r;
    end
    if (read_valid_r) begin
      extract_session_r     <= read_r.session;
      extract_entry_r       <= read_r.entry;
      extract_patch_cnt_r   <= read_r.patch_cnt;
      extract_sel_r         <= i_sel[read_r.tpl];
      extract_qty_width_r   <= i_tpl_width[read_r.tpl][i_sel[read_r.tpl].qty_slot];
      extract_price_width_r <= i_tpl_width[read_r.tpl][i_sel[read_r.tpl].price_slot];
      extract_kill_r        <= i_kill[read_r.session] || i_kill_all;
      extract_committed_r   <= i_committed[read_r.session];
      extract_exposure_r    <= i_exposure[read_r.session];
    end
  end

  // extract
  function automatic logic [PATCH_W-1:0] low_bytes(input logic [PATCH_W-1:0] value,
                                                   input logic [SLOT_WIDTH_W-1:0] width);
    logic [PATCH_W-1:0] kept;
    for (int b = 0; b < PATCH_BYTES; b++) begin
      kept[BYTE_W*b+:BYTE_W] = b < int'(width) ? value[BYTE_W*b+:BYTE_W] : '0;
    end
    return kept;
  endfunction

  assign qty_value = low_bytes(i_fld_rd_data[extract_sel_r.qty_slot], extract_qty_width_r);
  assign price_value = low_bytes(i_fld_rd_data[extract_sel_r.price_slot], extract_price_width_r);

  assign fields_bad = PATCH_CNT_W'(extract_sel_r.qty_slot) >= extract_patch_cnt_r
      || PATCH_CNT_W'(extract_sel_r.price_slot) >= extract_patch_cnt_r
      || qty_value[PATCH_W-1:QTY_W] != '0 || price_value[PATCH_W-1:PRICE_W] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul1_valid_r <= 1'b0;
    end else begin
      mul1_valid_r <= extract_valid_r;
    end
    if (extract_valid_r) begin
      mul1_session_r <= extract_session_r;
      mul1_entry_r <= extract_entry_r;
      mul1_class_r <= extract_sel_r.risk_class;
      mul1_kill_r <= extract_kill_r;
      mul1_fields_r <= fields_bad;
      mul1_qty_r <= qty_value[QTY_W-1:0];
      mul1_price_r <= price_value[PRICE_W-1:0];
      mul1_exposure_r <= extract_exposure_r;
      // a row never committed since reset holds no value and reads as zero
      mul1_limits_r <= extract_committed_r ? limit_rdata : '0;
      // the band is read only for a buy or sell template
      mul1_band_r     <= extract_sel_r.risk_class == RCLASS_BUY
          || extract_sel_r.risk_class == RCLASS_SELL ? band_rdata : '0;
    end
  end

  // multiply 1
  assign side_sell = mul1_class_r == RCLASS_SELL;
  assign side_limit = side_sell ? mul1_limits_r.open_sell : mul1_limits_r.open_buy;
  assign side_counter = side_sell ? mul1_exposure_r.sell : mul1_exposure_r.buy;

  assign qty_low = mul1_qty_r[HALF_W-1:0];
  assign qty_high = mul1_qty_r[QTY_W-1:HALF_W];
  assign price_low = mul1_price_r[HALF_W-1:0];
  assign price_high = mul1_price_r[PRICE_W-1:HALF_W];

  // Each product sums its partial products in a carry-save chain and one
  // prefix add, because synthesis builds * as a slower array.
  function automatic product_t multiply(input half_t a, input half_t b);
    product_t sum;
    product_t carry;
    product_t row;
    sum   = b[0] ? product_t'(a) : '0;
    carry = b[1] ? product_t'(a) << 1 : '0;
    for (int i = 2; i < HALF_W; i++) begin
      row = b[i] ? product_t'(a) << i : '0;
      {sum, carry} = {sum ^ carry ^ row, ((sum & carry) | (sum & row) | (carry & row)) << 1};
    end
    return product_t'(prefix_add(sum_t'(sum), sum_t'(carry), 1'b0));
  endfunction

  assign price_below = above(NOTIONAL_W'(mul1_band_r.price_min), NOTIONAL_W'(mul1_price_r));
  assign price_above = above(NOTIONAL_W'(mul1_price_r), NOTIONAL_W'(mul1_band_r.price_max));
  assign qty_over = above(NOTIONAL_W'(mul1_qty_r), NOTIONAL_W'(mul1_limits_r.order_qty));

  // the sign is the borrow, set while the counter is above its limit
  assign room_qty = prefix_sub(NOTIONAL_W'(side_limit), NOTIONAL_W'(side_counter));
  assign room_notional = prefix_sub(mul1_limits_r.open_notional, mul1_exposure_r.notional);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul2_valid_r <= 1'b0;
    end else begin
      mul2_valid_r <= mul1_valid_r;
    end
    if (mul1_valid_r) begin
      mul2_session_r <= mul1_session_r;
      mul2_entry_r <= mul1_entry_r;
      mul2_class_r <= mul1_class_r;
      mul2_kill_r <= mul1_kill_r;
      mul2_fields_r <= mul1_fields_r;
      mul2_qty_r <= mul1_qty_r;
      mul2_limits_r <= mul1_limits_r;
      mul2_low_r <= multiply(qty_low, price_low);
      mul2_high_r <= multiply(qty_high, price_high);
      mul2_cross_a_r <= multiply(qty_low, price_high);
      mul2_cross_b_r <= multiply(qty_high, price_low);
      mul2_band_r <= price_below || price_above;
      mul2_order_qty_r <= qty_over;
      mul2_room_qty_r <= {room_qty[SUM_W-1], room_qty[QTY_W-1:0]};
      mul2_room_notional_r <= {room_notional[SUM_W-1], room_notional[NOTIONAL_W-1:0]};
    end
  end

  // multiply 2
  function automatic logic [PRODUCT_W:0] add_products(input product_t a, input product_t b);
    return (PRODUCT_W + 1)'(prefix_add(sum_t'(a), sum_t'(b), 1'b0));
  endfunction

  assign middle = add_products(mul2_cross_a_r, mul2_cross_b_r);
  assign qty_short = above(NOTIONAL_W'(mul2_qty_r), NOTIONAL_W'(mul2_room_qty_r[QTY_W-1:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul3_valid_r <= 1'b0;
    end else begin
      mul3_valid_r <= mul2_valid_r;
    end
    if (mul2_valid_r) begin
      mul3_session_r <= mul2_session_r;
      mul3_entry_r <= mul2_entry_r;
      mul3_class_r <= mul2_class_r;
      mul3_kill_r <= mul2_kill_r;
      mul3_fields_r <= mul2_fields_r;
      mul3_band_r <= mul2_band_r;
      mul3_order_qty_r <= mul2_order_qty_r;
      mul3_open_qty_r <= mul2_room_qty_r[QTY_W] || qty_short;
      mul3_qty_r <= mul2_qty_r;
      mul3_limits_r <= mul2_limits_r;
      mul3_low_r <= mul2_low_r;
      mul3_high_r <= mul2_high_r;
      mul3_middle_r <= middle;
      mul3_room_notional_r <= mul2_room_notional_r;
    end
  end

  // multiply 3
  function automatic notional_t add_notional(input notional_t a, input notional_t b);
    return NOTIONAL_W'(prefix_add(sum_t'(a), sum_t'(b), 1'b0));
  endfunction

  assign notional = add_notional({mul3_high_r, mul3_low_r}, NOTIONAL_W'(mul3_middle_r) << HALF_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
    end else begin
      compare_valid_r <= mul3_valid_r;
    end
    if (mul3_valid_r) begin
      compare_session_r       <= mul3_session_r;
      compare_entry_r         <= mul3_entry_r;
      compare_class_r         <= mul3_class_r;
      compare_kill_r          <= mul3_kill_r;
      compare_fields_r        <= mul3_fields_r;
      compare_band_r          <= mul3_band_r;
      compare_order_qty_r     <= mul3_order_qty_r;
      compare_open_qty_r      <= mul3_open_qty_r;
      compare_qty_r           <= mul3_qty_r;
      compare_limits_r        <= mul3_limits_r;
      compare_notional_r      <= notional;
      compare_room_notional_r <= mul3_room_notional_r;
    end
  end

  // compare
  assign compare_checked = compare_class_r == RCLASS_BUY || compare_class_r == RCLASS_SELL;
  assign order_notional_over = above(compare_notional_r, compare_limits_r.order_notional);
  assign open_notional_over = compare_room_notional_r[NOTIONAL_W] || above(
      compare_notional_r, compare_room_notional_r[NOTIONAL_W-1:0]
  );

  always_comb begin
    if (!compare_checked) begin
      reason = RISK_NONE;
    end else if (compare_kill_r) begin
      reason = RISK_KILL;
    end else if (compare_fields_r) begin
      reason = RISK_FIELDS;
    end else if (compare_band_r) begin
      reason = RISK_BAND;
    end else if (compare_order_qty_r) begin
      reason = RISK_ORDER_QTY;
    end else if (order_notional_over) begin
      reason = RISK_ORDER_NOTIONAL;
    end else if (compare_open_qty_r) begin
      reason = RISK_OPEN_QTY;
    end else if (open_notional_over) begin
      reason = RISK_OPEN_NOTIONAL;
    end else begin
      reason = RISK_NONE;
    end
  end

  always_comb begin
    vrd_nxt          = '0;
    vrd_nxt.session  = compare_session_r;
    vrd_nxt.entry    = compare_entry_r;
    vrd_nxt.pass     = reason == RISK_NONE;
    vrd_nxt.reason   = reason;
    vrd_nxt.added    = compare_checked && reason == RISK_NONE;
    vrd_nxt.sell     = compare_class_r == RCLASS_SELL;
    vrd_nxt.qty      = vrd_nxt.added ? compare_qty_r : '0;
    vrd_nxt.notional = vrd_nxt.added ? compare_notional_r : '0;
  end

  always_comb begin
    stat_nxt = '0;
    stat_nxt[PST_CHECKS] = compare_valid_r && compare_checked;
    if (compare_valid_r && reason != RISK_NONE) begin
      stat_nxt[int'(reason)] = 1'b1;
    end
  end

  assign o_reject_nxt = compare_valid_r && reason != RISK_NONE;
  assign o_reject_session = compare_session_r;

  // verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vrd_valid    <= 1'b0;
      o_stat         <= '0;
      o_shrink_ready <= 1'b0;
    end else begin
      o_vrd_valid    <= compare_valid_r;
      o_stat         <= stat_nxt;
      o_shrink_ready <= !compare_valid_r && !mul3_valid_r;
    end
    if (compare_valid_r) begin
      o_vrd        <= vrd_nxt;
      o_vrd_select <= NUM_SESSIONS'(1) << compare_session_r;
      o_vrd_limits <= compare_limits_r;
    end
  end

`ifndef SYNTHESIS
  logic vrd_checked_r;

  always_ff @(posedge i_clk) begin
    if (compare_valid_r) begin
      vrd_checked_r <= compare_checked;
    end
  end

  verdict_seven_cycles_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chk_valid |-> ##RISK_VRD_CYCLES o_vrd_valid && o_vrd.session == $past(
      i_chk.session, RISK_VRD_CYCLES
  ) && o_vrd.entry == $past(
      i_chk.entry, RISK_VRD_CYCLES
  ));

  verdict_only_for_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vrd_valid |-> $past(
      i_chk_valid, RISK_VRD_CYCLES
  ));

  pass_exactly_without_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid |-> o_vrd.pass == (o_vrd.reason == RISK_NONE));

  added_only_for_checked_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid && o_vrd.added |-> o_vrd.pass && vrd_checked_r);

  no_amounts_without_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid && !o_vrd.added |-> o_vrd.qty == '0 && o_vrd.notional == '0);

  exempt_never_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid && !vrd_checked_r |-> o_vrd.pass && !o_vrd.added);

  stat_pulses_with_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat != '0 |-> o_vrd_valid && o_stat[PST_CHECKS] == vrd_checked_r
                     && $countones(
      o_stat[PST_COUNT-1:PST_KILL]
  ) == int'(!o_vrd.pass) && (o_vrd.pass || o_stat[int'(o_vrd.reason)]));

  checked_verdict_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid && vrd_checked_r |-> o_stat[PST_CHECKS]);

  no_shrink_ready_with_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vrd_valid |-> !o_shrink_ready);

  no_shrink_ready_before_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compare_valid_r |-> !o_shrink_ready);

  field_read_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fld_rd_valid |-> $past(
      i_chk_valid
  ) && o_fld_rd_entry == $past(
      i_chk.entry
  ) && o_fld_rd_copy == $past(
      i_chk.copy
  ));

  // the other port path never touches the session of a grow
  grow_within_limit_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vrd_valid && o_vrd.added |=> (($past(
      o_vrd.sell
  ) ? i_exposure[$past(
      o_vrd.session
  )].sell : i_exposure[$past(
      o_vrd.session
  )].buy) <= ($past(
      o_vrd.sell
  ) ? $past(
      o_vrd_limits.open_sell
  ) : $past(
      o_vrd_limits.open_buy
  ))) && i_exposure[$past(
      o_vrd.session
  )].notional <= $past(
      o_vrd_limits.open_notional
  ));
`endif

endmodule
