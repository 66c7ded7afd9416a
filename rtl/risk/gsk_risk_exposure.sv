module gsk_risk_exposure
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // port paths, a grow from the verdict or a shrink taken from the scheduler
    input logic         [NUM_PORTS-1:0]                   i_grow_valid,
    input risk_vrd_t    [NUM_PORTS-1:0]                   i_grow,
    input logic         [NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_grow_select,
    input logic         [NUM_PORTS-1:0]                   i_shrink_valid,
    input risk_shrink_t [NUM_PORTS-1:0]                   i_shrink,
    input logic         [NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_shrink_select,

    // host path, in the done cycle of an adjust or an exposure write
    input logic                              i_host_valid,
    input logic                              i_host_write,
    input sess_t                             i_host_session,
    input logic           [NUM_SESSIONS-1:0] i_host_select,
    input risk_counter_e                     i_host_counter,
    input notional_t                         i_host_amount,
    input risk_exposure_t                    i_host_exposure,

    output risk_exposure_t [NUM_SESSIONS-1:0] o_exposure,

    // the counters of one session as they stand after this cycle
    input  sess_t          i_read_session,
    output risk_exposure_t o_read_exposure
);

  typedef logic [QTY_W:0] qty_adjust_t;

  risk_exposure_t [NUM_SESSIONS-1:0]                   exposure_r;
  risk_exposure_t [NUM_SESSIONS-1:0]                   exposure_nxt;
  logic           [   NUM_PORTS-1:0]                   port_valid;
  sess_t          [   NUM_PORTS-1:0]                   port_session;
  logic           [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_select;
  risk_exposure_t [   NUM_PORTS-1:0]                   port_result;
  risk_exposure_t                                      host_result;
  qty_adjust_t                                         host_qty_amount;

  // An amount above 32 bits clears a quantity counter, so it is cut to one
  // above the counter's largest value.
  assign host_qty_amount = i_host_amount[NOTIONAL_W-1:QTY_W] != '0 ?
      qty_adjust_t'(1) << QTY_W : qty_adjust_t'(i_host_amount[QTY_W-1:0]);

  // A grow and a shrink never meet on one port, because o_shrink_ready is
  // low around the verdict. Either of them is folded with the adjust by a
  // carry-save stage, so the update takes one add.
  function automatic sum_t fold(input notional_t counter, input logic grow, input notional_t amount,
                                input sum_t adjust);
    sum_t other;
    sum_t sum;
    sum_t carry;
    other = grow ? sum_t'(amount) : ~sum_t'(amount);
    sum   = sum_t'(counter) ^ ~adjust ^ other;
    carry = (sum_t'(counter) & ~adjust) | (sum_t'(counter) & other) | (~adjust & other);
    // the inverted adjust and shrink each need a one, the second goes in bit 0
    return prefix_add(sum, (carry << 1) | sum_t'(!grow), 1'b1);
  endfunction

  function automatic logic [QTY_W-1:0] update_qty(input logic [QTY_W-1:0] counter, input logic grow,
                                                  input logic [QTY_W-1:0] amount,
                                                  input qty_adjust_t adjust);
    sum_t result;
    result = fold(NOTIONAL_W'(counter), grow, NOTIONAL_W'(amount), sum_t'(adjust));
    if (!grow) begin
      return result[SUM_W-1] ? '0 : result[QTY_W-1:0];
    end else if (above(NOTIONAL_W'(adjust), NOTIONAL_W'(counter))) begin
      return amount;
    end else begin
      return result[QTY_W] ? '1 : result[QTY_W-1:0];
    end
  endfunction

  function automatic notional_t update_notional(input notional_t counter, input logic grow,
                                                input notional_t amount, input notional_t adjust);
    sum_t result;
    result = fold(counter, grow, amount, sum_t'(adjust));
    if (!grow) begin
      return result[SUM_W-1] ? '0 : result[NOTIONAL_W-1:0];
    end else if (above(adjust, counter)) begin
      return amount;
    end else begin
      return result[NOTIONAL_W] ? '1 : result[NOTIONAL_W-1:0];
    end
  endfunction

  // port paths
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic           grow;
    logic           sell;
    qty_t           qty;
    notional_t      notional;
    logic           host_hit;
    risk_exposure_t counter;
    risk_exposure_t base;

    assign grow = i_grow_valid[p];
    assign port_valid[p] = i_grow_valid[p] || i_shrink_valid[p];
    assign port_session[p] = grow ? i_grow[p].session : i_shrink[p].session;
    assign port_select[p] = grow ? i_grow_select[p] : i_shrink_select[p];
    assign sell = grow ? i_grow[p].sell : i_shrink[p].sell;
    assign qty = grow ? i_grow[p].qty : i_shrink[p].qty;
    assign notional = grow ? i_grow[p].notional : i_shrink[p].notional;
    assign host_hit = i_host_valid && i_host_session == port_session[p];

    // The counters are selected by the registered one-hot session, which
    // spares the decode on the update path.
    always_comb begin
      counter = '0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        counter = counter | (port_select[p][s] ? exposure_r[s] : '0);
      end
    end

    // an exposure write of the same session is taken as the counter value
    assign base = host_hit && i_host_write ? i_host_exposure : counter;

    always_comb begin
      logic adjust;
      adjust = host_hit && !i_host_write;
      port_result[p].buy = update_qty(base.buy, grow, sell ? '0 : qty,
                                      adjust && i_host_counter == RCNT_BUY ? host_qty_amount : '0);
      port_result[p].sell = update_qty(
        base.sell,
        grow,
        sell ? qty : '0,
        adjust && i_host_counter == RCNT_SELL ? host_qty_amount : '0
      );
      port_result[p].notional = update_notional(
        base.notional,
        grow,
        notional,
        adjust && i_host_counter == RCNT_NOTIONAL ? i_host_amount : '0
      );
    end
  end

  // host path alone
  always_comb begin
    risk_exposure_t counter;
    counter = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      counter = counter | (i_host_select[s] ? exposure_r[s] : '0);
    end
    host_result = counter;
    if (i_host_write) begin
      host_result = i_host_exposure;
    end else begin
      case (i_host_counter)
        RCNT_BUY: host_result.buy = update_qty(counter.buy, 1'b0, '0, host_qty_amount);
        RCNT_SELL: host_result.sell = update_qty(counter.sell, 1'b0, '0, host_qty_amount);
        RCNT_NOTIONAL:
        host_result.notional = update_notional(counter.notional, 1'b0, '0, i_host_amount);
        default: ;
      endcase
    end
  end

  function automatic risk_exposure_t next_of(input sess_t session);
    risk_exposure_t value;
    value = exposure_r[session];
    if (i_host_valid && i_host_session == session) begin
      value = host_result;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_valid[p] && port_session[p] == session) begin
        value = port_result[p];
      end
    end
    return value;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      exposure_nxt[s] = exposure_r[s];
      if (i_host_valid && i_host_select[s]) begin
        exposure_nxt[s] = host_result;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_valid[p] && port_select[p][s]) begin
          exposure_nxt[s] = port_result[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exposure_r <= '0;
    end else begin
      exposure_r <= exposure_nxt;
    end
  end

  assign o_exposure = exposure_r;
  assign o_read_exposure = next_of(i_read_session);

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    no_grow_and_shrink_on_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_grow_valid[p] && i_shrink_valid[p]));

    select_is_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_valid[p] |-> port_select[p] == NUM_SESSIONS'(1) << port_session[p]);

    grow_only_when_added :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grow_valid[p] |-> i_grow[p].added);

    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_other
      port_paths_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_valid[p] && port_valid[q] |-> port_session[p] != port_session[q]);
    end
  end

  host_counter_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_host_valid && !i_host_write |-> i_host_counter != 2'd3);

  // the read session is only driven while a config request is held
  read_matches_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_read_session
  ) |=> o_exposure[$past(
      i_read_session
  )] == $past(
      o_read_exposure
  ));
`endif

endmodule
