module gsk_risk
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // scheduler
    input  logic         [NUM_PORTS-1:0] i_chk_valid,
    input  risk_req_t    [NUM_PORTS-1:0] i_chk,
    output logic         [NUM_PORTS-1:0] o_vrd_valid,
    output risk_vrd_t    [NUM_PORTS-1:0] o_vrd,
    input  logic         [NUM_PORTS-1:0] i_shrink_valid,
    output logic         [NUM_PORTS-1:0] o_shrink_ready,
    input  risk_shrink_t [NUM_PORTS-1:0] i_shrink,

    // order builder
    input slot_widths_t [NUM_TEMPLATES-1:0] i_tpl_width,

    // dedup front field store
    output logic     [NUM_PORTS-1:0] o_fld_rd_valid,
    output entry_t   [NUM_PORTS-1:0] o_fld_rd_entry,
    output logic     [NUM_PORTS-1:0] o_fld_rd_copy,
    input  patches_t [NUM_PORTS-1:0] i_fld_rd_data,

    // host interface
    input  logic                                       i_cfg_valid,
    input  cfg_req_t                                   i_cfg_req,
    output logic                                       o_cfg_done,
    output cfg_rsp_t                                   o_cfg_rsp,
    input  logic                                       i_kill_all,
    output logic     [   NUM_PORTS-1:0][PST_COUNT-1:0] o_stat,
    output logic     [NUM_SESSIONS-1:0]                o_stat_reject
);

  logic           [ NUM_SESSIONS-1:0]                   kill;
  logic                                                 kill_all;
  logic           [ NUM_SESSIONS-1:0]                   committed;
  risk_sel_t      [NUM_TEMPLATES-1:0]                   sel;
  risk_exposure_t [ NUM_SESSIONS-1:0]                   exposure;

  logic                                                 limit_wr_en;
  sess_t                                                limit_wr_addr;
  risk_limits_t                                         limit_wr_data;
  logic                                                 band_wr_en;
  tpl_t                                                 band_wr_addr;
  risk_band_t                                           band_wr_data;

  logic                                                 host_valid;
  logic                                                 host_write;
  sess_t                                                host_session;
  logic           [ NUM_SESSIONS-1:0]                   host_select;
  risk_counter_e                                        host_counter;
  notional_t                                            host_amount;
  risk_exposure_t                                       host_exposure;
  sess_t                                                read_session;
  risk_exposure_t                                       read_exposure;

  logic           [    NUM_PORTS-1:0]                   grow_valid;
  logic           [    NUM_PORTS-1:0]                   shrink_take;
  logic           [    NUM_PORTS-1:0]                   shrink_apply_r;
  risk_shrink_t   [    NUM_PORTS-1:0]                   shrink_r;
  logic           [    NUM_PORTS-1:0][NUM_SESSIONS-1:0] shrink_select_r;
  logic           [    NUM_PORTS-1:0][NUM_SESSIONS-1:0] vrd_select;
  logic           [    NUM_PORTS-1:0]                   reject_nxt;
  sess_t          [    NUM_PORTS-1:0]                   reject_session;
  risk_limits_t   [    NUM_PORTS-1:0]                   vrd_limits;
  logic           [ NUM_SESSIONS-1:0]                   stat_reject_nxt;

  gsk_risk_cfg u_cfg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg_valid    (i_cfg_valid),
      .i_cfg_req      (i_cfg_req),
      .o_cfg_done     (o_cfg_done),
      .o_cfg_rsp      (o_cfg_rsp),
      .i_kill_all     (i_kill_all),
      .o_kill         (kill),
      .o_kill_all     (kill_all),
      .o_committed    (committed),
      .o_sel          (sel),
      .o_limit_wr_en  (limit_wr_en),
      .o_limit_wr_addr(limit_wr_addr),
      .o_limit_wr_data(limit_wr_data),
      .o_band_wr_en   (band_wr_en),
      .o_band_wr_addr (band_wr_addr),
      .o_band_wr_data (band_wr_data),
      .o_host_valid   (host_valid),
      .o_host_write   (host_write),
      .o_host_session (host_session),
      .o_host_select  (host_select),
      .o_host_counter (host_counter),
      .o_host_amount  (host_amount),
      .o_host_exposure(host_exposure),
      .o_read_session (read_session),
      .i_read_exposure(read_exposure)
  );

  // check pipelines, one per port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gsk_risk_check u_check (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_chk_valid     (i_chk_valid[p]),
        .i_chk           (i_chk[p]),
        .o_fld_rd_valid  (o_fld_rd_valid[p]),
        .o_fld_rd_entry  (o_fld_rd_entry[p]),
        .o_fld_rd_copy   (o_fld_rd_copy[p]),
        .i_fld_rd_data   (i_fld_rd_data[p]),
        .i_tpl_width     (i_tpl_width),
        .i_sel           (sel),
        .i_kill          (kill),
        .i_kill_all      (kill_all),
        .i_committed     (committed),
        .i_exposure      (exposure),
        .i_limit_wr_en   (limit_wr_en),
        .i_limit_wr_addr (limit_wr_addr),
        .i_limit_wr_data (limit_wr_data),
        .i_band_wr_en    (band_wr_en),
        .i_band_wr_addr  (band_wr_addr),
        .i_band_wr_data  (band_wr_data),
        .o_vrd_valid     (o_vrd_valid[p]),
        .o_vrd           (o_vrd[p]),
        .o_stat          (o_stat[p]),
        .o_shrink_ready  (o_shrink_ready[p]),
        .o_reject_nxt    (reject_nxt[p]),
        .o_reject_session(reject_session[p]),
        .o_vrd_select    (vrd_select[p]),
        .o_vrd_limits    (vrd_limits[p])
    );

    assign grow_valid[p]  = o_vrd_valid[p] && o_vrd[p].added;
    assign shrink_take[p] = i_shrink_valid[p] && o_shrink_ready[p];
  end

  // A shrink is registered on input and applied in the next cycle, because
  // the counter read, subtract and write back do not fit behind the input
  // delay. o_shrink_ready is also low before a verdict, so the applied
  // shrink never meets a grow of its port.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shrink_apply_r <= '0;
    end else begin
      shrink_apply_r <= shrink_take;
    end
    shrink_r <= i_shrink;
    for (int p = 0; p < NUM_PORTS; p++) begin
      shrink_select_r[p] <= NUM_SESSIONS'(1) << i_shrink[p].session;
    end
  end

  gsk_risk_exposure u_exposure (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_grow_valid   (grow_valid),
      .i_grow         (o_vrd),
      .i_grow_select  (vrd_select),
      .i_shrink_valid (shrink_apply_r),
      .i_shrink       (shrink_r),
      .i_shrink_select(shrink_select_r),
      .i_host_valid   (host_valid),
      .i_host_write   (host_write),
      .i_host_session (host_session),
      .i_host_select  (host_select),
      .i_host_counter (host_counter),
      .i_host_amount  (host_amount),
      .i_host_exposure(host_exposure),
      .o_exposure     (exposure),
      .i_read_session (read_session),
      .o_read_exposure(read_exposure)
  );

  // session reject pulses
  always_comb begin
    stat_reject_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (reject_nxt[p]) begin
        stat_reject_nxt[reject_session[p]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_reject <= '0;
    end else begin
      o_stat_reject <= stat_reject_nxt;
    end
  end

`ifndef SYNTHESIS
  localparam int IN_FLIGHT = RISK_VRD_CYCLES - 1;
  localparam int RECORDS = 4;

  typedef struct packed {
    logic  valid;
    sess_t session;
  } flight_t;

  flight_t      [   NUM_PORTS-1:0][IN_FLIGHT-1:0] flight_r;
  logic         [   NUM_PORTS-1:0]                in_flight_hit;
  logic                                           host_in_flight;
  logic         [   NUM_PORTS-1:0]                rejected;
  risk_limits_t [NUM_SESSIONS-1:0]                limits_r;
  risk_limits_t [NUM_SESSIONS-1:0]                limits;

  // sessions with a check in flight, from the pick to six cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        flight_r[p] <= {flight_r[p][IN_FLIGHT-2:0], {i_chk_valid[p], i_chk[p].session}};
      end
    end
  end

  always_comb begin
    host_in_flight = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      in_flight_hit[p] = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int c = 0; c < IN_FLIGHT; c++) begin
          in_flight_hit[p] = in_flight_hit[p]
              || (flight_r[q][c].valid && flight_r[q][c].session == i_chk[p].session);
        end
        if (q != p) begin
          in_flight_hit[p] = in_flight_hit[p] || (i_chk_valid[q] && i_chk[q].session == i_chk[p].session);
        end
      end
      for (int c = 0; c < IN_FLIGHT; c++) begin
        host_in_flight = host_in_flight
            || (flight_r[p][c].valid && flight_r[p][c].session == host_session);
      end
      host_in_flight = host_in_flight || (i_chk_valid[p] && i_chk[p].session == host_session);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    risk_shrink_t [RECORDS-1:0] record_r;
    logic         [RECORDS-1:0] record_valid_r;
    logic         [RECORDS-1:0] record_match;
    logic         [RECORDS-1:0] record_first;
    risk_shrink_t               added;

    one_check_a_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chk_valid[p] |-> !in_flight_hit[p]);

    no_shrink_with_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) shrink_take[p] |-> !o_vrd_valid[p]);

    shrink_held_until_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shrink_valid[p] && !o_shrink_ready[p] |=> i_shrink_valid[p] && $stable(
        i_shrink[p]
    ));

    // the last four verdicts with added, each shrunk at most once
    assign added = '{
            session: o_vrd[p].session,
            sell: o_vrd[p].sell,
            qty: o_vrd[p].qty,
            notional: o_vrd[p].notional
        };

    always_comb begin
      logic found;
      found = 1'b0;
      for (int r = 0; r < RECORDS; r++) begin
        record_match[r] = record_valid_r[r] && record_r[r] == i_shrink[p];
        record_first[r] = record_match[r] && !found;
        found = found || record_match[r];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        record_valid_r <= '0;
      end else if (grow_valid[p]) begin
        record_r       <= {record_r[RECORDS-2:0], added};
        record_valid_r <= {record_valid_r[RECORDS-2:0], 1'b1};
      end else if (shrink_take[p]) begin
        record_valid_r <= record_valid_r & ~record_first;
      end
    end

    shrink_matches_added_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) shrink_take[p] |-> |record_match);
  end

  host_write_no_check_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    host_valid && host_write |-> !host_in_flight);

  reject_pulse_for_each_reject :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_stat_reject
  ) == $countones(
      rejected
  ));

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      rejected[p] = o_vrd_valid[p] && !o_vrd[p].pass;
    end
  end

  // current limits, zero until committed
  always_ff @(posedge i_clk) begin
    if (limit_wr_en) begin
      limits_r[limit_wr_addr] <= limit_wr_data;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      limits[s] = committed[s] ? limits_r[s] : '0;
    end
  end

  // One flag per counter marks a limit cut: a commit or an exposure write
  // that leaves the counter above its limit, or a grow whose check read a
  // higher limit than the current one. A counter above its limit must have
  // its flag set, so adjusts, shrinks and grows within the limit never
  // take it there.
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_checks
    logic [RCNT_NOTIONAL:0] over;
    logic [RCNT_NOTIONAL:0] cut;
    logic [RCNT_NOTIONAL:0] cut_r;
    logic [RCNT_NOTIONAL:0] cut_event_r;

    assign over = {
      exposure[s].notional > limits[s].open_notional,
      exposure[s].sell > limits[s].open_sell,
      exposure[s].buy > limits[s].open_buy
    };

    always_comb begin
      cut = '0;
      if ((limit_wr_en && limit_wr_addr == sess_t'(s))
          || (host_valid && host_write && host_session == sess_t'(s))) begin
        cut = '1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (grow_valid[p] && o_vrd[p].session == sess_t'(s)) begin
          cut = cut | {
            vrd_limits[p].open_notional > limits[s].open_notional,
            vrd_limits[p].open_sell > limits[s].open_sell,
            vrd_limits[p].open_buy > limits[s].open_buy
          };
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cut_r       <= '0;
        cut_event_r <= '0;
      end else begin
        cut_r       <= over & (cut_r | cut_event_r);
        cut_event_r <= cut;
      end
    end

    above_limit_only_after_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (over & ~(cut_r | cut_event_r)) == '0);
  end
`endif

endmodule
