module gsk_risk_exposure_env
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,

    input logic         [    NUM_PORTS-1:0] i_chk_valid,
    input risk_req_t    [    NUM_PORTS-1:0] i_chk,
    input logic         [    NUM_PORTS-1:0] i_shrink_valid,
    input risk_shrink_t [    NUM_PORTS-1:0] i_shrink,
    input slot_widths_t [NUM_TEMPLATES-1:0] i_tpl_width,
    input patches_t     [    NUM_PORTS-1:0] i_fld_rd_data,
    input logic                             i_cfg_valid,
    input cfg_req_t                         i_cfg_req,
    input logic                             i_kill_all
);

  localparam int STAGES = RISK_VRD_CYCLES;

  typedef risk_exposure_t open_t;

  logic                                  rst_n;
  logic                                  started_r;
  logic      [NUM_PORTS-1:0]             vrd_valid;
  risk_vrd_t [NUM_PORTS-1:0]             vrd;
  logic      [NUM_PORTS-1:0]             shrink_ready;
  logic      [NUM_PORTS-1:0]             shrink_take;
  logic                                  cfg_done;
  cfg_rsp_t                              cfg_rsp;

  // pipeline state of each port, by stage from the read to the verdict
  logic      [NUM_PORTS-1:0][STAGES-1:0] stage_valid;
  sess_t     [NUM_PORTS-1:0][STAGES-1:0] stage_session;
  open_t     [NUM_PORTS-1:0][STAGES-1:1] stage_limit;

  // reset in the first cycle only
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  gsk_risk u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_chk_valid   (i_chk_valid),
      .i_chk         (i_chk),
      .o_vrd_valid   (vrd_valid),
      .o_vrd         (vrd),
      .i_shrink_valid(i_shrink_valid),
      .o_shrink_ready(shrink_ready),
      .i_shrink      (i_shrink),
      .i_tpl_width   (i_tpl_width),
      .o_fld_rd_valid(),
      .o_fld_rd_entry(),
      .o_fld_rd_copy (),
      .i_fld_rd_data (i_fld_rd_data),
      .i_cfg_valid   (i_cfg_valid),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_done    (cfg_done),
      .o_cfg_rsp     (cfg_rsp),
      .i_kill_all    (i_kill_all),
      .o_stat        (),
      .o_stat_reject ()
  );

  gsk_risk_exposure_ref u_ref (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_chk_valid   (i_chk_valid),
      .i_chk         (i_chk),
      .i_vrd_valid   (vrd_valid),
      .i_vrd         (vrd),
      .i_shrink_valid(i_shrink_valid),
      .i_shrink_ready(shrink_ready),
      .i_shrink      (i_shrink),
      .i_cfg_valid   (i_cfg_valid),
      .i_cfg_req     (i_cfg_req),
      .i_cfg_done    (cfg_done),
      .i_cfg_err     (cfg_rsp.err),
      .i_exposure    (u_dut.exposure)
  );

  assign shrink_take = i_shrink_valid & shrink_ready;

  // the rules the scheduler and the host interface keep
  always_comb begin
    if (started_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // one check per session from its request to the cycle before its verdict
        if (i_chk_valid[p]) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            for (int k = 0; k < STAGES - 1; k++) begin
              assume (!(u_ref.flight_r[q][k].valid && u_ref.flight_r[q][k].session == i_chk[p].session));
            end
            if (q != p) begin
              assume (!(i_chk_valid[q] && i_chk[q].session == i_chk[p].session));
            end
          end
        end

        // A session's frames leave on one port, so a shrink never meets a
        // shrink or a grow of the same session on the other port.
        if (shrink_take[p]) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (q != p) begin
              assume (!(shrink_take[q] && i_shrink[q].session == i_shrink[p].session));
              assume (!(u_ref.flight_r[q][STAGES-2].valid
                        && u_ref.flight_r[q][STAGES-2].session == i_shrink[p].session));
            end
          end
        end
      end

      // an exposure write names a session that is not installed, so none
      // of its checks is between the read and the verdict
      if (u_ref.host_write) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          for (int k = 0; k < STAGES; k++) begin
            assume (!(u_ref.flight_r[p][k].valid && u_ref.flight_r[p][k].session == u_ref.cmd_session));
          end
        end
      end

      // a request is held until done
      if (cfg_done) begin
        assume (i_cfg_valid && i_cfg_req == u_ref.request_r);
      end
    end
  end

  function automatic open_t open_of(input risk_limits_t limits);
    return '{buy: limits.open_buy, sell: limits.open_sell, notional: limits.open_notional};
  endfunction

  // a counter plus an amount within a limit, at full width
  function automatic logic fits(input notional_t counter, input notional_t amount,
                                input notional_t limit);
    return {1'b0, counter} + {1'b0, amount} <= {1'b0, limit};
  endfunction

  function automatic logic fits_side(input risk_exposure_t counter, input logic sell,
                                     input qty_t amount, input open_t limit);
    return sell ? fits(NOTIONAL_W'(counter.sell), NOTIONAL_W'(amount), NOTIONAL_W'(limit.sell)) :
        fits(NOTIONAL_W'(counter.buy), NOTIONAL_W'(amount), NOTIONAL_W'(limit.buy));
  endfunction

  function automatic logic at_most(input risk_exposure_t counter, input risk_exposure_t snapshot);
    return counter.buy <= snapshot.buy && counter.sell <= snapshot.sell
        && counter.notional <= snapshot.notional;
  endfunction

  // the cases the counters have to get right
  always_comb begin
    if (started_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        cover (u_ref.grow[p] && vrd[p].qty != '0);
        cover (u_ref.grown_r[p] && !u_ref.grown_sell_r[p] && u_ref.grown_limit_r[p].buy != '0
               && u_dut.exposure[u_ref.grown_session_r[p]].buy == u_ref.grown_limit_r[p].buy);
        cover (u_ref.shrink_valid_r[p] && u_ref.shrink_r[p].qty != '0
               && u_ref.expected_r[u_ref.shrink_r[p].session] != '0);
        cover (u_ref.host_adjust && u_ref.grow[p] && vrd[p].session == u_ref.cmd_session);
        cover (u_ref.host_write && u_ref.shrink_valid_r[p]
               && u_ref.shrink_r[p].session == u_ref.cmd_session);
        cover (u_ref.grow[p] && u_ref.cut[vrd[p].session] != '0 && !u_ref.limit_commit);
      end
      cover (u_ref.over != '0);
    end
  end

  // Invariants that make the properties inductive: the reference follows
  // the unit's own registers, every check in flight holds the limits in
  // force at its read and a session of its own, and the counters of a
  // session in flight only fall between the read and the verdict, so the
  // room each stage keeps is still there.
  always_comb begin
    if (started_r) begin
      assert (open_of(u_dut.u_cfg.stage_r.limits) == u_ref.stage_limit_r);
      assert (u_dut.u_cfg.stage_r.exposure == u_ref.stage_exposure_r);
      assert (u_dut.u_cfg.stage_r.adjust_amount == u_ref.stage_adjust_r);
      if (cfg_done) begin
        assert (u_dut.u_cfg.req_r == u_ref.request_r);
        assert (u_dut.u_cfg.host_select_r == NUM_SESSIONS'(1) << u_ref.cmd_session);
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < STAGES; k++) begin
          for (int q = 0; q < NUM_PORTS; q++) begin
            for (int j = 0; j < STAGES; j++) begin
              if ((q > p || (q == p && j > k)) && stage_valid[p][k] && stage_valid[q][j]) begin
                assert (stage_session[p][k] != stage_session[q][j]);
              end
            end
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      stage_valid[p] = {
        vrd_valid[p],
        u_dut.g_port[p].u_check.compare_valid_r,
        u_dut.g_port[p].u_check.mul3_valid_r,
        u_dut.g_port[p].u_check.mul2_valid_r,
        u_dut.g_port[p].u_check.mul1_valid_r,
        u_dut.g_port[p].u_check.extract_valid_r,
        u_dut.g_port[p].u_check.read_valid_r
      };
      stage_session[p] = {
        vrd[p].session,
        u_dut.g_port[p].u_check.compare_session_r,
        u_dut.g_port[p].u_check.mul3_session_r,
        u_dut.g_port[p].u_check.mul2_session_r,
        u_dut.g_port[p].u_check.mul1_session_r,
        u_dut.g_port[p].u_check.extract_session_r,
        u_dut.g_port[p].u_check.read_r.session
      };
      stage_limit[p] = {
        open_of(u_dut.g_port[p].u_check.o_vrd_limits),
        open_of(u_dut.g_port[p].u_check.compare_limits_r),
        open_of(u_dut.g_port[p].u_check.mul3_limits_r),
        open_of(u_dut.g_port[p].u_check.mul2_limits_r),
        open_of(u_dut.g_port[p].u_check.mul1_limits_r),
        u_dut.g_port[p].u_check.extract_committed_r ? open_of(
          u_dut.g_port[p].u_check.limit_rdata
        ) : open_t'('0)
      };
    end

    always_comb begin
      if (started_r) begin
        // the port's limit copy
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          assert ((u_dut.u_cfg.committed_r[s] ? open_of(u_dut.g_port[p].u_check.u_limits.g_flops.mem
                                                        [s]) : open_t'('0)) == u_ref.limit_r[s]);
        end

        // registered shrink, verdict select and ready
        assert (u_dut.shrink_apply_r[p] == u_ref.shrink_valid_r[p]);
        assert (u_dut.shrink_r[p] == u_ref.shrink_r[p]);
        assert (u_dut.shrink_select_r[p] == NUM_SESSIONS'(1) << u_ref.shrink_r[p].session);
        assert (!vrd_valid[p] || u_dut.vrd_select[p] == NUM_SESSIONS'(1) << vrd[p].session);
        assert (!shrink_ready[p] || !(vrd_valid[p] || u_dut.g_port[p].u_check.compare_valid_r));

        // checks in flight
        for (int k = 0; k < STAGES; k++) begin
          assert (stage_valid[p][k] == u_ref.flight_r[p][k].valid);
          if (stage_valid[p][k]) begin
            assert (stage_session[p][k] == u_ref.flight_r[p][k].session);
            if (k == 0) begin
              assert (u_ref.flight_r[p][k].limit == u_ref.limit_r[stage_session[p][k]]);
            end else begin
              assert (stage_limit[p][k] == u_ref.flight_r[p][k].limit);
            end
          end
        end

        // room kept by each stage
        if (u_dut.g_port[p].u_check.extract_valid_r) begin
          assert (at_most(
              u_dut.exposure[u_dut.g_port[p].u_check.extract_session_r],
              u_dut.g_port[p].u_check.extract_exposure_r
          ));
        end
        if (u_dut.g_port[p].u_check.mul1_valid_r) begin
          assert (at_most(
              u_dut.exposure[u_dut.g_port[p].u_check.mul1_session_r],
              u_dut.g_port[p].u_check.mul1_exposure_r
          ));
        end
        if (u_dut.g_port[p].u_check.mul2_valid_r) begin
          assert (u_dut.g_port[p].u_check.mul2_room_qty_r[QTY_W] || fits_side(
              u_dut.exposure[u_dut.g_port[p].u_check.mul2_session_r],
              u_dut.g_port[p].u_check.mul2_class_r == RCLASS_SELL,
              u_dut.g_port[p].u_check.mul2_room_qty_r[QTY_W-1:0],
              open_of(
                  u_dut.g_port[p].u_check.mul2_limits_r)
          ));
          assert (u_dut.g_port[p].u_check.mul2_room_notional_r[NOTIONAL_W] || fits(
              u_dut.exposure[u_dut.g_port[p].u_check.mul2_session_r].notional,
              u_dut.g_port[p].u_check.mul2_room_notional_r[NOTIONAL_W-1:0],
              u_dut.g_port[p].u_check.mul2_limits_r.open_notional
          ));
        end
        if (u_dut.g_port[p].u_check.mul3_valid_r) begin
          assert (u_dut.g_port[p].u_check.mul3_open_qty_r || fits_side(
              u_dut.exposure[u_dut.g_port[p].u_check.mul3_session_r],
              u_dut.g_port[p].u_check.mul3_class_r == RCLASS_SELL,
              u_dut.g_port[p].u_check.mul3_qty_r,
              open_of(
                  u_dut.g_port[p].u_check.mul3_limits_r)
          ));
          assert (u_dut.g_port[p].u_check.mul3_room_notional_r[NOTIONAL_W] || fits(
              u_dut.exposure[u_dut.g_port[p].u_check.mul3_session_r].notional,
              u_dut.g_port[p].u_check.mul3_room_notional_r[NOTIONAL_W-1:0],
              u_dut.g_port[p].u_check.mul3_limits_r.open_notional
          ));
        end
        if (u_dut.g_port[p].u_check.compare_valid_r) begin
          assert (u_dut.g_port[p].u_check.compare_open_qty_r || fits_side(
              u_dut.exposure[u_dut.g_port[p].u_check.compare_session_r],
              u_dut.g_port[p].u_check.compare_class_r == RCLASS_SELL,
              u_dut.g_port[p].u_check.compare_qty_r,
              open_of(
                  u_dut.g_port[p].u_check.compare_limits_r)
          ));
          assert (u_dut.g_port[p].u_check.compare_room_notional_r[NOTIONAL_W] || fits(
              u_dut.exposure[u_dut.g_port[p].u_check.compare_session_r].notional,
              u_dut.g_port[p].u_check.compare_room_notional_r[NOTIONAL_W-1:0],
              u_dut.g_port[p].u_check.compare_limits_r.open_notional
          ));
        end
        if (vrd_valid[p] && vrd[p].added) begin
          assert (fits_side(
              u_dut.exposure[vrd[p].session],
              vrd[p].sell,
              vrd[p].qty,
              open_of(
                  u_dut.g_port[p].u_check.o_vrd_limits)
          ));
          assert (fits(
              u_dut.exposure[vrd[p].session].notional,
              vrd[p].notional,
              u_dut.g_port[p].u_check.o_vrd_limits.open_notional
          ));
        end
      end
    end
  end

endmodule
