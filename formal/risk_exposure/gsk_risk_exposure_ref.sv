module gsk_risk_exposure_ref
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         [NUM_PORTS-1:0] i_chk_valid,
    input risk_req_t    [NUM_PORTS-1:0] i_chk,
    input logic         [NUM_PORTS-1:0] i_vrd_valid,
    input risk_vrd_t    [NUM_PORTS-1:0] i_vrd,
    input logic         [NUM_PORTS-1:0] i_shrink_valid,
    input logic         [NUM_PORTS-1:0] i_shrink_ready,
    input risk_shrink_t [NUM_PORTS-1:0] i_shrink,

    input logic     i_cfg_valid,
    input cfg_req_t i_cfg_req,
    input logic     i_cfg_done,
    input logic     i_cfg_err,

    // the unit's counters, checked against the reference
    input risk_exposure_t [NUM_SESSIONS-1:0] i_exposure
);

  localparam int WIDE_W = NOTIONAL_W + 3;
  localparam int WORD_W = 32;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [WORD_W-1:0] word_t;

  // the open limits have the shape of the counters
  typedef risk_exposure_t open_t;

  typedef struct packed {
    logic  valid;
    sess_t session;
    open_t limit;
  } flight_t;

  cfg_req_t                                               request_r;
  logic                                                   apply;
  logic                                                   apply_cmd;
  risk_cmd_t                                              cmd;
  logic                                                   limit_commit;
  logic                                                   host_write;
  logic                                                   host_adjust;
  sess_t                                                  cmd_session;
  open_t                                                  stage_limit_r;
  risk_exposure_t                                         stage_exposure_r;
  notional_t                                              stage_adjust_r;
  open_t          [NUM_SESSIONS-1:0]                      limit_r;
  open_t          [NUM_SESSIONS-1:0]                      limit_nxt;
  flight_t        [   NUM_PORTS-1:0][RISK_VRD_CYCLES-1:0] flight_r;
  logic           [   NUM_PORTS-1:0]                      shrink_take;
  logic           [   NUM_PORTS-1:0]                      shrink_valid_r;
  risk_shrink_t   [   NUM_PORTS-1:0]                      shrink_r;
  logic           [   NUM_PORTS-1:0]                      grow;
  risk_exposure_t [NUM_SESSIONS-1:0]                      expected_r;
  risk_exposure_t [NUM_SESSIONS-1:0]                      expected_nxt;
  logic           [   NUM_PORTS-1:0]                      grown_r;
  sess_t          [   NUM_PORTS-1:0]                      grown_session_r;
  logic           [   NUM_PORTS-1:0]                      grown_sell_r;
  open_t          [   NUM_PORTS-1:0]                      grown_limit_r;
  logic           [NUM_SESSIONS-1:0][    RCNT_NOTIONAL:0] over;
  logic           [NUM_SESSIONS-1:0][    RCNT_NOTIONAL:0] cut;
  logic           [NUM_SESSIONS-1:0][    RCNT_NOTIONAL:0] cut_r;
  logic           [   NUM_PORTS-1:0]                      grow_within;
  logic           [NUM_SESSIONS-1:0]                      expected_match;
  logic           [NUM_SESSIONS-1:0]                      above_after_cut;

  // config requests and their effect in the done cycle
  always_ff @(posedge i_clk) begin
    if (i_cfg_valid && !i_cfg_done) begin
      request_r <= i_cfg_req;
    end
  end

  assign apply = i_cfg_done && request_r.write && !i_cfg_err;
  assign apply_cmd = apply && request_r.addr == RREG_CMD;
  assign cmd = risk_cmd_t'(request_r.wdata);
  assign cmd_session = sess_t'(cmd.index);
  assign limit_commit = apply_cmd && cmd.op == RCMD_COMMIT_LIMITS;
  assign host_write = apply_cmd && cmd.op == RCMD_WRITE_EXP;
  assign host_adjust = apply_cmd && cmd.op == RCMD_ADJUST;

  // the high word of a value is empty below one word
  function automatic notional_t with_low(input notional_t value, input word_t word);
    return notional_t'({value >> WORD_W, word});
  endfunction

  function automatic notional_t with_high(input notional_t value, input word_t word);
    return notional_t'({word, word_t'(value)});
  endfunction

  // staging words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_limit_r    <= '0;
      stage_exposure_r <= '0;
      stage_adjust_r   <= '0;
    end else if (apply) begin
      case (request_r.addr)
        RREG_OPEN_BUY: stage_limit_r.buy <= qty_t'(request_r.wdata);
        RREG_OPEN_SELL: stage_limit_r.sell <= qty_t'(request_r.wdata);
        RREG_OPEN_NOTIONAL_LO:
        stage_limit_r.notional <= with_low(stage_limit_r.notional, request_r.wdata);
        RREG_OPEN_NOTIONAL_HI:
        stage_limit_r.notional <= with_high(stage_limit_r.notional, request_r.wdata);
        RREG_EXP_BUY: stage_exposure_r.buy <= qty_t'(request_r.wdata);
        RREG_EXP_SELL: stage_exposure_r.sell <= qty_t'(request_r.wdata);
        RREG_EXP_NOTIONAL_LO:
        stage_exposure_r.notional <= with_low(stage_exposure_r.notional, request_r.wdata);
        RREG_EXP_NOTIONAL_HI:
        stage_exposure_r.notional <= with_high(stage_exposure_r.notional, request_r.wdata);
        RREG_ADJ_AMOUNT_LO: stage_adjust_r <= with_low(stage_adjust_r, request_r.wdata);
        RREG_ADJ_AMOUNT_HI: stage_adjust_r <= with_high(stage_adjust_r, request_r.wdata);
        default: ;
      endcase
    end
  end

  // open limits in force, zero until committed
  always_comb begin
    limit_nxt = limit_r;
    if (limit_commit) begin
      limit_nxt[cmd_session] = stage_limit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else begin
      limit_r <= limit_nxt;
    end
  end

  // Checks in flight, one stage per cycle from the read to the verdict. The
  // read in the cycle after the request sees the limits as they stand after
  // the request cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        flight_r[p] <= {
          flight_r[p][RISK_VRD_CYCLES-2:0],
          flight_t
'{valid: i_chk_valid[p], session: i_chk[p].session, limit: limit_nxt[i_chk[p].session]}
        };
      end
    end
  end

  // shrinks are applied in the cycle after the transfer
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      shrink_take[p] = i_shrink_valid[p] && i_shrink_ready[p];
      grow[p] = i_vrd_valid[p] && i_vrd[p].added;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shrink_valid_r <= '0;
    end else begin
      shrink_valid_r <= shrink_take;
    end
    shrink_r <= i_shrink;
  end

  // next = min(max, max(0, counter - shrink - adjust) + grow), where an
  // exposure write takes the place of the counter
  function automatic wide_t settle(input wide_t counter, input wide_t shrink, input wide_t adjust,
                                   input wide_t add, input wide_t largest);
    wide_t value;
    value = counter - shrink - adjust;
    if (value < 0) begin
      value = '0;
    end
    value = value + add;
    return value > largest ? largest : value;
  endfunction

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      risk_exposure_t base;
      wide_t shrink[RCNT_NOTIONAL+1];
      wide_t adjust[RCNT_NOTIONAL+1];
      wide_t add[RCNT_NOTIONAL+1];

      base = expected_r[s];
      shrink = '{default: '0};
      adjust = '{default: '0};
      add = '{default: '0};
      if (host_write && cmd_session == sess_t'(s)) begin
        base = stage_exposure_r;
      end
      if (host_adjust && cmd_session == sess_t'(s) && cmd.counter <= RCNT_NOTIONAL) begin
        adjust[cmd.counter] = wide_t'(stage_adjust_r);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (shrink_valid_r[p] && shrink_r[p].session == sess_t'(s)) begin
          shrink[shrink_r[p].sell?RCNT_SELL : RCNT_BUY] += wide_t'(shrink_r[p].qty);
          shrink[RCNT_NOTIONAL] += wide_t'(shrink_r[p].notional);
        end
        if (grow[p] && i_vrd[p].session == sess_t'(s)) begin
          add[i_vrd[p].sell?RCNT_SELL : RCNT_BUY] += wide_t'(i_vrd[p].qty);
          add[RCNT_NOTIONAL] += wide_t'(i_vrd[p].notional);
        end
      end

      expected_nxt[s].buy = qty_t'(settle(wide_t'(base.buy), shrink[RCNT_BUY], adjust[RCNT_BUY],
                                          add[RCNT_BUY], wide_t'({QTY_W{1'b1}})));
      expected_nxt[s].sell = qty_t'(settle(
        wide_t'(base.sell),
        shrink[RCNT_SELL],
        adjust[RCNT_SELL],
        add[RCNT_SELL],
        wide_t'({QTY_W{1'b1}})
      ));
      expected_nxt[s].notional = notional_t'(settle(
        wide_t'(base.notional),
        shrink[RCNT_NOTIONAL],
        adjust[RCNT_NOTIONAL],
        add[RCNT_NOTIONAL],
        wide_t'({NOTIONAL_W{1'b1}})
      ));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
    end else begin
      expected_r <= expected_nxt;
    end
  end

  // grows, checked in the next cycle against the limits their check read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grown_r <= '0;
    end else begin
      grown_r <= grow;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      grown_session_r[p] <= i_vrd[p].session;
      grown_sell_r[p]    <= i_vrd[p].sell;
      grown_limit_r[p]   <= flight_r[p][RISK_VRD_CYCLES-1].limit;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      risk_exposure_t counter;
      open_t limit;
      counter = i_exposure[grown_session_r[p]];
      limit = grown_limit_r[p];
      grow_within[p] = (grown_sell_r[p] ? counter.sell <= limit.sell : counter.buy <= limit.buy)
          && counter.notional <= limit.notional;
    end
  end

  // A limit cut is a limit commit or an exposure write of the session, or a
  // grow whose check read a higher limit than the one now in force. A
  // counter above its limit must have had a cut since it was last within.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      over[s] = {
        i_exposure[s].notional > limit_r[s].notional,
        i_exposure[s].sell > limit_r[s].sell,
        i_exposure[s].buy > limit_r[s].buy
      };
      cut[s] = '0;
      if ((limit_commit || host_write) && cmd_session == sess_t'(s)) begin
        cut[s] = '1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grow[p] && i_vrd[p].session == sess_t'(s)) begin
          cut[s] = cut[s] | {
            flight_r[p][RISK_VRD_CYCLES-1].limit.notional > limit_r[s].notional,
            flight_r[p][RISK_VRD_CYCLES-1].limit.sell > limit_r[s].sell,
            flight_r[p][RISK_VRD_CYCLES-1].limit.buy > limit_r[s].buy
          };
        end
      end
      expected_match[s]  = i_exposure[s] == expected_r[s];
      above_after_cut[s] = (over[s] & ~cut_r[s]) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= '0;
    end else begin
      cut_r <= (cut_r & over) | cut;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        assert (expected_match[s]);
        assert (above_after_cut[s]);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (!grown_r[p] || grow_within[p]);
      end
    end
  end
`else
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    exposure_is_reference :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) expected_match[s]);

    above_limit_only_after_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) above_after_cut[s]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    grow_within_limit_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grown_r[p] |-> grow_within[p]);
  end
`endif

endmodule
