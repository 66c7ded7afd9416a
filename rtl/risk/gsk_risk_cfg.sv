module gsk_risk_cfg
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_cfg_valid,
    input  cfg_req_t i_cfg_req,
    output logic     o_cfg_done,
    output cfg_rsp_t o_cfg_rsp,
    input  logic     i_kill_all,

    output logic      [ NUM_SESSIONS-1:0] o_kill,
    output logic                          o_kill_all,
    output logic      [ NUM_SESSIONS-1:0] o_committed,
    output risk_sel_t [NUM_TEMPLATES-1:0] o_sel,

    output logic         o_limit_wr_en,
    output sess_t        o_limit_wr_addr,
    output risk_limits_t o_limit_wr_data,
    output logic         o_band_wr_en,
    output tpl_t         o_band_wr_addr,
    output risk_band_t   o_band_wr_data,

    output logic                              o_host_valid,
    output logic                              o_host_write,
    output sess_t                             o_host_session,
    output logic           [NUM_SESSIONS-1:0] o_host_select,
    output risk_counter_e                     o_host_counter,
    output notional_t                         o_host_amount,
    output risk_exposure_t                    o_host_exposure,

    output sess_t          o_read_session,
    input  risk_exposure_t i_read_exposure
);

  localparam int WORD_W = 32;
  localparam int KILL_WORD_SESSIONS = 32;
  localparam int WINDOW_W = $clog2(RISK_CFG_BYTES);

  typedef logic [WORD_W-1:0] word_t;

  // words of the exposure readback
  typedef enum logic [1:0] {
    EXP_WORD_BUY,
    EXP_WORD_SELL,
    EXP_WORD_NOTIONAL_LO,
    EXP_WORD_NOTIONAL_HI
  } exp_word_e;

  logic                            accept;
  logic                            in_window;
  logic                            exposure_area;
  logic                            session_in_range;
  exp_word_e                       exp_word;
  // the reserved bits of a command are ignored
  // verilator lint_off UNUSEDSIGNAL
  risk_cmd_t                       cmd_in;
  risk_cmd_t                       req_cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic                            bad_op;
  logic                            bad_session;
  logic                            bad_counter;
  logic                            bad_class;
  logic                            cmd_refused;
  logic                            error;
  word_t                           rdata;
  word_t                           kill_lo;
  word_t                           kill_hi;

  cfg_req_t                        req_r;
  logic        [ NUM_SESSIONS-1:0] host_select_r;
  logic                            apply;
  logic                            apply_cmd;
  risk_stage_t                     stage_r;
  word_t                           last_cmd_r;
  word_t                           notional_hi_r;
  logic        [ NUM_SESSIONS-1:0] kill_r;
  logic        [ NUM_SESSIONS-1:0] committed_r;
  risk_sel_t   [NUM_TEMPLATES-1:0] sel_r;
  logic                            kill_all_r;

  // A 64-bit value is two words. The formal proofs cut the values below one
  // word, and then the high word is empty.
  function automatic notional_t join_words(input word_t high, input word_t low);
    return notional_t'({high, low});
  endfunction

  // request decode
  assign accept = i_cfg_valid && !o_cfg_done;
  assign in_window = i_cfg_req.addr[15:WINDOW_W] == '0;
  assign exposure_area = in_window && i_cfg_req.addr[WINDOW_W-1];
  assign o_read_session = sess_t'(i_cfg_req.addr[4+:SESS_W]);
  assign session_in_range = int'(i_cfg_req.addr[WINDOW_W-2:4]) < NUM_SESSIONS;
  assign exp_word = exp_word_e'(i_cfg_req.addr[3:2]);
  assign cmd_in = risk_cmd_t'(i_cfg_req.wdata);

  function automatic logic session_op(input risk_op_e op);
    return op == RCMD_COMMIT_LIMITS || op == RCMD_WRITE_EXP || op == RCMD_ADJUST;
  endfunction

  // The exposure write of an installed session is refused by the host
  // interface, which knows the session state.
  assign bad_op = cmd_in.op > RCMD_ADJUST;
  assign bad_session = session_op(cmd_in.op) && int'(cmd_in.index) >= NUM_SESSIONS;
  assign bad_counter = cmd_in.op == RCMD_ADJUST && cmd_in.counter > RCNT_NOTIONAL;
  assign bad_class = cmd_in.op == RCMD_COMMIT_DESC && stage_r.desc.sel.risk_class > RCLASS_SELL;
  assign cmd_refused = bad_op || bad_session || bad_counter || bad_class;

  assign error = i_cfg_req.write && (exposure_area || (i_cfg_req.addr == RREG_CMD && cmd_refused));

  // kill words, sessions 0 to 31 and 32 to 63
  always_comb begin
    kill_lo = '0;
    kill_hi = '0;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (s < KILL_WORD_SESSIONS) begin
        kill_lo[s] = kill_r[s];
      end else begin
        kill_hi[s-KILL_WORD_SESSIONS] = kill_r[s];
      end
    end
  end

  // read data
  always_comb begin
    rdata = '0;
    if (exposure_area) begin
      if (session_in_range) begin
        case (exp_word)
          EXP_WORD_BUY: rdata = i_read_exposure.buy;
          EXP_WORD_SELL: rdata = i_read_exposure.sell;
          EXP_WORD_NOTIONAL_LO: rdata = word_t'(i_read_exposure.notional);
          default: rdata = notional_hi_r;
        endcase
      end else if (exp_word == EXP_WORD_NOTIONAL_HI) begin
        rdata = notional_hi_r;
      end
    end else begin
      case (i_cfg_req.addr)
        RREG_CMD: rdata = last_cmd_r;
        RREG_KILL_LO: rdata = kill_lo;
        RREG_KILL_HI: rdata = kill_hi;
        RREG_ORDER_QTY: rdata = stage_r.limits.order_qty;
        RREG_ORDER_NOTIONAL_LO: rdata = word_t'(stage_r.limits.order_notional);
        RREG_ORDER_NOTIONAL_HI: rdata = word_t'(stage_r.limits.order_notional >> WORD_W);
        RREG_OPEN_BUY: rdata = stage_r.limits.open_buy;
        RREG_OPEN_SELL: rdata = stage_r.limits.open_sell;
        RREG_OPEN_NOTIONAL_LO: rdata = word_t'(stage_r.limits.open_notional);
        RREG_OPEN_NOTIONAL_HI: rdata = word_t'(stage_r.limits.open_notional >> WORD_W);
        RREG_DESC: begin
          rdata[1:0] = stage_r.desc.sel.risk_class;
          rdata[5:4] = stage_r.desc.sel.qty_slot;
          rdata[9:8] = stage_r.desc.sel.price_slot;
        end
        RREG_PRICE_MIN: rdata = stage_r.desc.band.price_min;
        RREG_PRICE_MAX: rdata = stage_r.desc.band.price_max;
        RREG_EXP_BUY: rdata = stage_r.exposure.buy;
        RREG_EXP_SELL: rdata = stage_r.exposure.sell;
        RREG_EXP_NOTIONAL_LO: rdata = word_t'(stage_r.exposure.notional);
        RREG_EXP_NOTIONAL_HI: rdata = word_t'(stage_r.exposure.notional >> WORD_W);
        RREG_ADJ_AMOUNT_LO: rdata = word_t'(stage_r.adjust_amount);
        RREG_ADJ_AMOUNT_HI: rdata = word_t'(stage_r.adjust_amount >> WORD_W);
        default: ;
      endcase
    end
  end

  // response, one cycle after the first cycle of the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfg_done    <= 1'b0;
      o_cfg_rsp     <= '0;
      notional_hi_r <= '0;
    end else begin
      o_cfg_done <= accept;
      if (accept) begin
        o_cfg_rsp.err   <= error;
        o_cfg_rsp.rdata <= i_cfg_req.write ? '0 : rdata;
      end
      if (accept && !i_cfg_req.write && exposure_area && session_in_range
          && exp_word == EXP_WORD_NOTIONAL_LO) begin
        notional_hi_r <= word_t'(i_read_exposure.notional >> WORD_W);
      end
    end
    if (accept) begin
      req_r <= i_cfg_req;
      host_select_r <= NUM_SESSIONS'(1) << sess_t'(cmd_in.index);
    end
  end

  // writes and commands take effect in the done cycle
  assign apply = o_cfg_done && req_r.write && !o_cfg_rsp.err;
  assign apply_cmd = apply && req_r.addr == RREG_CMD;
  assign req_cmd = risk_cmd_t'(req_r.wdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r    <= '0;
      last_cmd_r <= '0;
      kill_r     <= '0;
    end else if (apply) begin
      case (req_r.addr)
        RREG_CMD: last_cmd_r <= req_r.wdata;
        RREG_KILL_LO, RREG_KILL_HI: begin
          for (int s = 0; s < NUM_SESSIONS; s++) begin
            if (s < KILL_WORD_SESSIONS && req_r.addr == RREG_KILL_LO) begin
              kill_r[s] <= req_r.wdata[s];
            end
            if (s >= KILL_WORD_SESSIONS && req_r.addr == RREG_KILL_HI) begin
              kill_r[s] <= req_r.wdata[s-KILL_WORD_SESSIONS];
            end
          end
        end
        RREG_ORDER_QTY: stage_r.limits.order_qty <= qty_t'(req_r.wdata);
        RREG_ORDER_NOTIONAL_LO:
        stage_r.limits.order_notional <= join_words(
            word_t'(stage_r.limits.order_notional >> WORD_W), req_r.wdata
        );
        RREG_ORDER_NOTIONAL_HI:
        stage_r.limits.order_notional <= join_words(
            req_r.wdata, word_t'(stage_r.limits.order_notional)
        );
        RREG_OPEN_BUY: stage_r.limits.open_buy <= qty_t'(req_r.wdata);
        RREG_OPEN_SELL: stage_r.limits.open_sell <= qty_t'(req_r.wdata);
        RREG_OPEN_NOTIONAL_LO:
        stage_r.limits.open_notional <= join_words(
            word_t'(stage_r.limits.open_notional >> WORD_W), req_r.wdata
        );
        RREG_OPEN_NOTIONAL_HI:
        stage_r.limits.open_notional <= join_words(
            req_r.wdata, word_t'(stage_r.limits.open_notional)
        );
        RREG_DESC: begin
          stage_r.desc.sel.risk_class <= risk_class_e'(req_r.wdata[1:0]);
          stage_r.desc.sel.qty_slot   <= req_r.wdata[4+:SLOT_W];
          stage_r.desc.sel.price_slot <= req_r.wdata[8+:SLOT_W];
        end
        RREG_PRICE_MIN: stage_r.desc.band.price_min <= price_t'(req_r.wdata);
        RREG_PRICE_MAX: stage_r.desc.band.price_max <= price_t'(req_r.wdata);
        RREG_EXP_BUY: stage_r.exposure.buy <= qty_t'(req_r.wdata);
        RREG_EXP_SELL: stage_r.exposure.sell <= qty_t'(req_r.wdata);
        RREG_EXP_NOTIONAL_LO:
        stage_r.exposure.notional <= join_words(
            word_t'(stage_r.exposure.notional >> WORD_W), req_r.wdata
        );
        RREG_EXP_NOTIONAL_HI:
        stage_r.exposure.notional <= join_words(req_r.wdata, word_t'(stage_r.exposure.notional));
        RREG_ADJ_AMOUNT_LO:
        stage_r.adjust_amount <= join_words(word_t'(stage_r.adjust_amount >> WORD_W), req_r.wdata);
        RREG_ADJ_AMOUNT_HI:
        stage_r.adjust_amount <= join_words(req_r.wdata, word_t'(stage_r.adjust_amount));
        default: ;
      endcase
    end
  end

  // commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
      sel_r       <= '0;
    end else if (apply_cmd) begin
      if (req_cmd.op == RCMD_COMMIT_LIMITS) begin
        committed_r[sess_t'(req_cmd.index)] <= 1'b1;
      end
      if (req_cmd.op == RCMD_COMMIT_DESC) begin
        sel_r[tpl_t'(req_cmd.index)] <= stage_r.desc.sel;
      end
    end
  end

  assign o_limit_wr_en = apply_cmd && req_cmd.op == RCMD_COMMIT_LIMITS;
  assign o_limit_wr_addr = sess_t'(req_cmd.index);
  assign o_limit_wr_data = stage_r.limits;
  assign o_band_wr_en = apply_cmd && req_cmd.op == RCMD_COMMIT_DESC;
  assign o_band_wr_addr = tpl_t'(req_cmd.index);
  assign o_band_wr_data = stage_r.desc.band;

  assign o_host_valid = apply_cmd && (req_cmd.op == RCMD_WRITE_EXP || req_cmd.op == RCMD_ADJUST);
  assign o_host_write = req_cmd.op == RCMD_WRITE_EXP;
  assign o_host_session = sess_t'(req_cmd.index);
  assign o_host_select = host_select_r;
  assign o_host_counter = req_cmd.counter;
  assign o_host_amount = stage_r.adjust_amount;
  assign o_host_exposure = stage_r.exposure;

  // kill all, registered on input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_all_r <= 1'b0;
    end else begin
      kill_all_r <= i_kill_all;
    end
  end

  assign o_kill = kill_r;
  assign o_kill_all = kill_all_r;
  assign o_committed = committed_r;
  assign o_sel = sel_r;

`ifndef SYNTHESIS
  done_once_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> o_cfg_done ##1 !o_cfg_done);

  done_only_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_done |-> $past(accept));

  no_request_while_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg_valid && o_cfg_done |-> i_cfg_req == req_r);

  refused_command_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_done && o_cfg_rsp.err |-> !o_limit_wr_en && !o_band_wr_en && !o_host_valid);

  no_class_three_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_band_wr_en |-> stage_r.desc.sel.risk_class <= RCLASS_SELL);

  one_write_per_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_limit_wr_en, o_band_wr_en, o_host_valid}
  ));

  host_select_is_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_valid |-> o_host_select == NUM_SESSIONS'(1) << o_host_session);

  session_commands_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_limit_wr_en || o_host_valid |-> int'(req_cmd.index) < NUM_SESSIONS);
`endif

endmodule
