module gsk_toe_cover
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_FEEDS-1:0][XGMII_DW-1:0] i_feed_rxd,
    input logic [NUM_FEEDS-1:0][XGMII_CW-1:0] i_feed_rxc,
    input logic [NUM_PORTS-1:0][XGMII_DW-1:0] i_port_rxd,
    input logic [NUM_PORTS-1:0][XGMII_CW-1:0] i_port_rxc,
    input logic [NUM_PORTS-1:0][XGMII_CW-1:0] o_port_txc,
    input logic                               i_axil_awvalid,
    input logic                               i_axil_arvalid,
    input logic                               i_htx_tvalid,
    input logic                               o_hrx_tvalid,

    input logic      [NUM_FEEDS-1:0] hdr_valid,
    input trig_hdr_t [NUM_FEEDS-1:0] hdr,
    input logic      [NUM_FEEDS-1:0] vrd_valid,
    input verdict_t  [NUM_FEEDS-1:0] vrd,

    input ent_status_t [NUM_ENTRIES-1:0] ent_status,
    input logic                          done_valid,
    input logic                          frame_done_ready,
    input done_t                         done,
    input logic                          xlkp_valid,
    input logic                          xlkp_ready,
    input logic                          xlkp_rsp_valid,
    input logic                          trig_rpt_valid,
    input logic                          trig_rpt_ready,
    input trig_rpt_t                     trig_rpt,
    input logic                          abort_rpt_valid,
    input abort_rpt_t                    abort_rpt,

    input logic      [NUM_PORTS-1:0] risk_chk_valid,
    input risk_req_t [NUM_PORTS-1:0] risk_chk,
    input logic      [NUM_PORTS-1:0] risk_vrd_valid,
    input risk_vrd_t [NUM_PORTS-1:0] risk_vrd,
    input logic      [NUM_PORTS-1:0] risk_shrink_valid,
    input logic      [NUM_PORTS-1:0] risk_shrink_ready,
    input logic      [NUM_PORTS-1:0] tx_done_valid,
    input tx_done_t  [NUM_PORTS-1:0] tx_done,

    input logic                             sess_cmd_valid,
    input sess_cmd_t                        sess_cmd,
    input logic       [      NUM_PORTS-1:0] tx_req_valid,
    input tx_req_t    [      NUM_PORTS-1:0] tx_req,
    input logic       [      NUM_PORTS-1:0] rtx_req_valid,
    input rtx_req_t   [      NUM_PORTS-1:0] rtx_req,
    input logic                             wnd_upd_valid,
    input wnd_upd_t                         wnd_upd,
    input logic                             probe_valid,
    input sess_t                            probe,
    input logic                             release_valid,
    input sess_t                            release_session,
    input logic                             hoff_valid,
    input logic                             hoff_ready,
    input hoff_beat_t                       hoff,
    input logic       [NUM_SEV_SOURCES-1:0] sess_evt_valid,
    input logic       [NUM_SEV_SOURCES-1:0] sess_evt_ready,
    input sess_evt_t  [NUM_SEV_SOURCES-1:0] sess_evt,

    input logic [NUM_FEEDS-1:0][FST_COUNT-1:0] feed_stat,
    input logic [DST_COUNT-1:0]                dedup_stat,
    input logic [XST_COUNT-1:0]                exact_stat,
    input logic [SST_COUNT-1:0]                sched_stat,
    input logic [OST_COUNT-1:0]                build_stat,
    input logic [CST_COUNT-1:0]                tcp_tx_stat,
    input logic [BST_COUNT-1:0]                retx_stat,
    input logic [NUM_PORTS-1:0][RST_COUNT-1:0] tcp_rx_stat,
    input logic [NUM_PORTS-1:0][TST_COUNT-1:0] mac_stat
);

  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERM = 8'hFD;

  typedef enum logic [1:0] {
    CLOSE_NONE,
    CLOSE_REMOVE,
    CLOSE_FIN
  } close_e;

  // frames on the pins
  logic [NUM_FEEDS-1:0] feed_in_frame_r;
  logic [NUM_PORTS-1:0] port_rx_in_frame_r;
  logic [NUM_FEEDS-1:0] feed_start;
  logic [NUM_PORTS-1:0] port_rx_start;
  logic in_reset_r;
  logic first_cycle;

  function automatic logic has_term(input logic [XGMII_DW-1:0] data,
                                    input logic [XGMII_CW-1:0] ctrl);
    has_term = 1'b0;
    for (int lane = 0; lane < XGMII_CW; lane++) begin
      if (ctrl[lane] && data[lane*8+:8] == CHAR_TERM) begin
        has_term = 1'b1;
      end
    end
  endfunction

  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      feed_start[feed] = i_feed_rxc[feed][0] && i_feed_rxd[feed][7:0] == CHAR_START;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_rx_start[port] = i_port_rxc[port][0] && i_port_rxd[port][7:0] == CHAR_START;
    end
  end

  // the pins are watched through reset, so a frame cut by it still counts as traffic
  always_ff @(posedge i_clk) begin
    in_reset_r <= !i_rst_n;
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      if (feed_start[feed]) begin
        feed_in_frame_r[feed] <= 1'b1;
      end else if (has_term(i_feed_rxd[feed], i_feed_rxc[feed])) begin
        feed_in_frame_r[feed] <= 1'b0;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_rx_start[port]) begin
        port_rx_in_frame_r[port] <= 1'b1;
      end else if (has_term(i_port_rxd[port], i_port_rxc[port])) begin
        port_rx_in_frame_r[port] <= 1'b0;
      end
    end
  end

  assign first_cycle = in_reset_r && i_rst_n;

  // corner cases of the dedup front
  logic [7:0] fcs_window_r;
  int lookups_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fcs_window_r <= '0;
      lookups_r <= 0;
    end else begin
      if (vrd_valid[0] && !vrd[0].good && vrd[0].reason == VRD_FCS && feed_in_frame_r[1]) begin
        fcs_window_r <= '1;
      end else if (fcs_window_r != '0) begin
        fcs_window_r <= fcs_window_r - 1'b1;
      end
      lookups_r <= lookups_r + int'(xlkp_valid && xlkp_ready) - int'(xlkp_rsp_valid);
    end
  end

  cp_fcs_fail_b_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && !abort_rpt.feed && abort_rpt.vrd_reason == VRD_FCS
      && fcs_window_r != '0);

  cp_copies_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_valid[0] && hdr_valid[1] && hdr[0].id == hdr[1].id);

  cp_swap_during_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_SWAP] && lookups_r != 0);

  cp_exact_full_to_host :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_rpt_valid && trig_rpt_ready && trig_rpt.outcome == OUT_EXACT_FULL);

  cp_ack_not_yet_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    tcp_rx_stat[0][RST_ACK_AHEAD] || tcp_rx_stat[1][RST_ACK_AHEAD]);

  // aborts by late fault, and the takeover that goes with each
  // The takeover can land before or after the scheduler reports the abort, so
  // each is remembered per entry until the entry is free again.
  logic [NUM_ENTRIES-1:0] takeover;
  logic [NUM_ENTRIES-1:0] aborted_r;
  logic [NUM_ENTRIES-1:0] taken_over_r;
  vrd_reason_e [NUM_ENTRIES-1:0] failed_reason_r;
  vrd_reason_e [NUM_ENTRIES-1:0] active_reason;
  logic [NUM_ENTRIES-1:0] abort_done;
  logic [NUM_ENTRIES-1:0] both;
  vrd_reason_e [NUM_ENTRIES-1:0] both_reason;
  logic [NUM_ENTRIES-1:0] takeover_fcs;
  logic [NUM_ENTRIES-1:0] takeover_udp_csum;
  logic [NUM_ENTRIES-1:0] takeover_err_char;
  logic [NUM_ENTRIES-1:0] takeover_long;

  assign takeover = u_dedup.u_table.tko_apply;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      active_reason[entry] = ent_status[entry].copy[ent_status[entry].active_copy].vrd_reason;
      abort_done[entry] = done_valid && frame_done_ready && done.kind == DONE_ABORT
          && done.entry == entry_t'(entry);
      both[entry] = (takeover[entry] && aborted_r[entry])
          || (abort_done[entry] && taken_over_r[entry]);
      both_reason[entry] = takeover[entry] ? active_reason[entry] : failed_reason_r[entry];
      takeover_fcs[entry] = both[entry] && both_reason[entry] == VRD_FCS;
      takeover_udp_csum[entry] = both[entry] && both_reason[entry] == VRD_UDP_CSUM;
      takeover_err_char[entry] = both[entry] && both_reason[entry] == VRD_ERR_CHAR;
      takeover_long[entry] = both[entry] && both_reason[entry] == VRD_LONG;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aborted_r <= '0;
      taken_over_r <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (!ent_status[entry].busy) begin
          aborted_r[entry] <= 1'b0;
          taken_over_r[entry] <= 1'b0;
        end
        if (abort_done[entry]) begin
          aborted_r[entry] <= 1'b1;
        end
        if (takeover[entry]) begin
          taken_over_r[entry] <= 1'b1;
          failed_reason_r[entry] <= active_reason[entry];
        end
      end
    end
  end

  cp_abort_fcs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && abort_rpt.reason == ABORT_VERDICT
      && abort_rpt.vrd_reason == VRD_FCS);

  cp_abort_udp_csum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && abort_rpt.reason == ABORT_VERDICT
      && abort_rpt.vrd_reason == VRD_UDP_CSUM);

  cp_abort_err_char :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && abort_rpt.reason == ABORT_VERDICT
      && abort_rpt.vrd_reason == VRD_ERR_CHAR);

  cp_abort_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && abort_rpt.reason == ABORT_VERDICT
      && abort_rpt.vrd_reason == VRD_LONG);

  cp_abort_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_rpt_valid && abort_rpt.reason == ABORT_LATE);

  cp_takeover_after_fcs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |takeover_fcs);

  cp_takeover_after_udp_csum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |takeover_udp_csum);

  cp_takeover_after_err_char :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |takeover_err_char);

  cp_takeover_after_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |takeover_long);

  // risk check
  logic [NUM_SESSIONS-1:0] risk_in_flight_r;
  logic [NUM_SESSIONS-1:0] risk_vrd_now;
  logic [7:0] risk_reject;
  logic [NUM_PORTS-1:0] risk_grow;
  logic [NUM_PORTS-1:0] risk_shrink_take;
  logic [NUM_PORTS-1:0] risk_void_reject;
  logic [NUM_PORTS-1:0] risk_wire_abort;
  logic [NUM_PORTS-1:0] risk_cancel;
  logic [NUM_ENTRIES-1:0] risk_reject_taken_over;
  logic risk_reject_freed;
  logic risk_adjust;
  sess_t risk_adjust_session;

  always_comb begin
    risk_reject  = '0;
    risk_vrd_now = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (risk_vrd_valid[port]) begin
        risk_vrd_now[risk_vrd[port].session] = 1'b1;
      end
      if (risk_vrd_valid[port] && !risk_vrd[port].pass) begin
        risk_reject[risk_vrd[port].reason] = 1'b1;
      end
      risk_grow[port] = risk_vrd_valid[port] && risk_vrd[port].added
          && (risk_vrd[port].qty != '0 || risk_vrd[port].notional != '0);
      risk_shrink_take[port] = risk_shrink_valid[port] && risk_shrink_ready[port];
      risk_void_reject[port] = u_sched.end_valid[port] && u_sched.end_failed[port]
          && u_sched.end_slot[port].poison && !u_sched.end_slot[port].req.is_hseg
          && u_sched.end_slot[port].risk.checked && u_sched.end_slot[port].risk.known
          && !u_sched.end_slot[port].risk.pass;
      risk_wire_abort[port] = tx_done_valid[port] && tx_done[port].aborted
          && !tx_done[port].cancelled && tx_done[port].reason == ABORT_RISK;
      risk_cancel[port] = tx_done_valid[port] && tx_done[port].cancelled
          && tx_done[port].reason == ABORT_RISK;
    end
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      risk_reject_taken_over[entry] = takeover[entry] && u_sched.rejected[entry]
          && u_sched.reject_copy[entry] == ent_status[entry].active_copy;
    end
    risk_reject_freed = done_valid && frame_done_ready && done.kind == DONE_UNLINK
        && u_sched.rejected[done.entry]
        && u_sched.reject_copy[done.entry] == ent_status[done.entry].active_copy;
  end

  // an adjust sits on the host path in its done cycle
  assign risk_adjust = u_risk.host_valid && !u_risk.host_write;
  assign risk_adjust_session = u_risk.host_session;

  // a session is in flight from the cycle after its request to its verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      risk_in_flight_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (risk_vrd_valid[port]) begin
          risk_in_flight_r[risk_vrd[port].session] <= 1'b0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (risk_chk_valid[port]) begin
          risk_in_flight_r[risk_chk[port].session] <= 1'b1;
        end
      end
    end
  end

  cp_risk_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_KILL]);

  cp_risk_fields :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_FIELDS]);

  cp_risk_band :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_BAND]);

  cp_risk_order_qty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_ORDER_QTY]);

  cp_risk_order_notional :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_ORDER_NOTIONAL]);

  cp_risk_open_qty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_OPEN_QTY]);

  cp_risk_open_notional :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject[RISK_OPEN_NOTIONAL]);

  cp_risk_grow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_grow);

  cp_risk_shrink :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_shrink_take);

  // the adjust lands after the check's read and before its grow
  cp_risk_adjust_in_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    risk_adjust && risk_in_flight_r[risk_adjust_session] && !risk_vrd_now[risk_adjust_session]);

  cp_risk_reject_takeover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_reject_taken_over);

  cp_risk_reject_freed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) risk_reject_freed);

  cp_risk_void_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_void_reject);

  cp_risk_wire_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_wire_abort);

  cp_risk_cancel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |risk_cancel);

  // retransmission
  seq_t [NUM_SESSIONS-1:0] wnd_r;
  close_e [NUM_SESSIONS-1:0] close_r;
  logic [NUM_PORTS-1:0][SEQ_W:0] new_end;
  logic [NUM_PORTS-1:0][SEQ_W:0] resend_end;
  logic [NUM_PORTS-1:0] new_wraps;
  logic [NUM_PORTS-1:0] resend_wraps;
  logic [NUM_PORTS-1:0] fast_jobs;

  always_ff @(posedge i_clk) begin
    // windows start open, so a probe before any update is not taken for a zero window
    if (!i_rst_n) begin
      wnd_r   <= '1;
      close_r <= '0;
    end else begin
      if (wnd_upd_valid) begin
        wnd_r[wnd_upd.session] <= wnd_upd.snd_wnd;
      end
      if (sess_evt_valid[SEV_SRC_TCP_RX] && sess_evt_ready[SEV_SRC_TCP_RX]
          && sess_evt[SEV_SRC_TCP_RX].kind == SEV_FIN) begin
        close_r[sess_evt[SEV_SRC_TCP_RX].session] <= CLOSE_FIN;
      end
      // the host removes a session after its FIN, which still counts as a close by FIN
      if (sess_cmd_valid && sess_cmd.op == SCMD_REMOVE && close_r[sess_cmd.session] != CLOSE_FIN) begin
        close_r[sess_cmd.session] <= CLOSE_REMOVE;
      end
      if (sess_cmd_valid && sess_cmd.op == SCMD_INSTALL) begin
        close_r[sess_cmd.session] <= CLOSE_NONE;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      new_end[port] = {1'b0, tx_req[port].seq} + (SEQ_W + 1)'(tx_req[port].len);
      resend_end[port] = {1'b0, rtx_req[port].seq} + (SEQ_W + 1)'(rtx_req[port].len);
      new_wraps[port] = tx_req_valid[port] && new_end[port][SEQ_W];
      resend_wraps[port] = rtx_req_valid[port] && resend_end[port][SEQ_W];
      fast_jobs[port] = u_retx.job_take[port] && u_retx.job_kind[port] == gsk_retx_pkg::RD_FAST;
    end
  end

  cp_persist_zero_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) probe_valid && wnd_r[probe] == '0);

  cp_persist_short_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) probe_valid && wnd_r[probe] != '0);

  cp_rto_backoff :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    u_retx.u_timer.step_valid_r && u_retx.u_timer.init_done_r && u_retx.u_timer.expire
      && u_retx.u_timer.state.retries != '0);

  cp_rto_retry_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_retx.halt_valid);

  cp_fast_retransmit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |fast_jobs);

  cp_seq_wrap_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |new_wraps);

  cp_seq_wrap_resend :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |resend_wraps);

  cp_drain_remove :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    release_valid && close_r[release_session] == CLOSE_REMOVE);

  cp_drain_fin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    release_valid && close_r[release_session] == CLOSE_FIN);

  cp_handoff_remove :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    hoff_valid && hoff_ready && close_r[hoff.session] == CLOSE_REMOVE);

  cp_handoff_fin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    hoff_valid && hoff_ready && close_r[hoff.session] == CLOSE_FIN);

  // reset in mid-traffic, and an access in the first cycle after it
  cp_reset_feed_mid_frame :
  cover property (@(posedge i_clk) !i_rst_n && !in_reset_r && |feed_in_frame_r);

  cp_reset_port_rx_mid_frame :
  cover property (@(posedge i_clk) !i_rst_n && !in_reset_r && |port_rx_in_frame_r);

  cp_reset_port_tx_mid_frame :
  cover property (@(posedge i_clk) !i_rst_n && !in_reset_r
    && (o_port_txc[0] != 4'hF || o_port_txc[1] != 4'hF));

  cp_reset_host_rx_busy :
  cover property (@(posedge i_clk) !i_rst_n && !in_reset_r && o_hrx_tvalid);

  cp_reset_first_cycle_axil :
  cover property (@(posedge i_clk) first_cycle && (i_axil_awvalid || i_axil_arvalid));

  cp_reset_first_cycle_feed :
  cover property (@(posedge i_clk) first_cycle && |feed_start);

  cp_reset_first_cycle_port_rx :
  cover property (@(posedge i_clk) first_cycle && |port_rx_start);

  cp_reset_first_cycle_host_tx :
  cover property (@(posedge i_clk) first_cycle && i_htx_tvalid);

  // every statistics counter, on any feed or port

  // feed receive counters
  cp_ctr_fst_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_FRAMES] || feed_stat[1][FST_FRAMES]);

  cp_ctr_fst_triggers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_TRIGGERS] || feed_stat[1][FST_TRIGGERS]);

  cp_ctr_fst_not_trigger :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_NOT_TRIGGER] || feed_stat[1][FST_NOT_TRIGGER]);

  cp_ctr_fst_fcs_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_FCS_ERR] || feed_stat[1][FST_FCS_ERR]);

  cp_ctr_fst_err_char :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_ERR_CHAR] || feed_stat[1][FST_ERR_CHAR]);

  cp_ctr_fst_preamble_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_PREAMBLE_ERR] || feed_stat[1][FST_PREAMBLE_ERR]);

  cp_ctr_fst_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_LONG] || feed_stat[1][FST_LONG]);

  cp_ctr_fst_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_SHORT] || feed_stat[1][FST_SHORT]);

  cp_ctr_fst_vlan_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_VLAN_DROP] || feed_stat[1][FST_VLAN_DROP]);

  cp_ctr_fst_ip_hdr_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_IP_HDR_ERR] || feed_stat[1][FST_IP_HDR_ERR]);

  cp_ctr_fst_ip_csum_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_IP_CSUM_ERR] || feed_stat[1][FST_IP_CSUM_ERR]);

  cp_ctr_fst_udp_len_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_UDP_LEN_ERR] || feed_stat[1][FST_UDP_LEN_ERR]);

  cp_ctr_fst_udp_csum_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_UDP_CSUM_ERR] || feed_stat[1][FST_UDP_CSUM_ERR]);

  cp_ctr_fst_mac_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_MAC_MISMATCH] || feed_stat[1][FST_MAC_MISMATCH]);

  cp_ctr_fst_no_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_NO_GROUP] || feed_stat[1][FST_NO_GROUP]);

  cp_ctr_fst_malformed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_MALFORMED] || feed_stat[1][FST_MALFORMED]);

  cp_ctr_fst_raw_fwd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_RAW_FWD] || feed_stat[1][FST_RAW_FWD]);

  cp_ctr_fst_seq_os :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_SEQ_OS] || feed_stat[1][FST_SEQ_OS]);

  cp_ctr_fst_init_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_INIT_DROP] || feed_stat[1][FST_INIT_DROP]);

  cp_ctr_fst_bad_verdict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) feed_stat[0][FST_BAD_VERDICT] || feed_stat[1][FST_BAD_VERDICT]);

  // dedup counters
  cp_ctr_dst_headers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_HEADERS]);

  cp_ctr_dst_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_NEW]);

  cp_ctr_dst_bloom_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_BLOOM_HIT]);

  cp_ctr_dst_attach :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_ATTACH]);

  cp_ctr_dst_same_feed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_SAME_FEED]);

  cp_ctr_dst_dup_compare :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_DUP_COMPARE]);

  cp_ctr_dst_dup_exact :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_DUP_EXACT]);

  cp_ctr_dst_overload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_OVERLOAD]);

  cp_ctr_dst_takeover :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_TAKEOVER]);

  cp_ctr_dst_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_COMMIT]);

  cp_ctr_dst_retire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_RETIRE]);

  cp_ctr_dst_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_DROP]);

  cp_ctr_dst_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_SWAP]);

  cp_ctr_dst_exact_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_EXACT_FULL]);

  cp_ctr_dst_possible_dup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_POSSIBLE_DUP]);

  cp_ctr_dst_ovl_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dedup_stat[DST_OVL_DROP]);

  // exact table counters
  cp_ctr_xst_lookup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_stat[XST_LOOKUP]);

  cp_ctr_xst_found :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_stat[XST_FOUND]);

  cp_ctr_xst_insert :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_stat[XST_INSERT]);

  cp_ctr_xst_insert_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_stat[XST_INSERT_FULL]);

  cp_ctr_xst_scrub :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exact_stat[XST_SCRUB]);

  // scheduler counters
  cp_ctr_sst_enq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_ENQ]);

  cp_ctr_sst_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_ISSUE]);

  cp_ctr_sst_hseg_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_HSEG_ISSUE]);

  cp_ctr_sst_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_COMMIT]);

  cp_ctr_sst_rollback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_ROLLBACK]);

  cp_ctr_sst_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_BACKLOG]);

  cp_ctr_sst_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_STALE]);

  cp_ctr_sst_malformed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_MALFORMED]);

  cp_ctr_sst_no_session :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_NO_SESSION]);

  cp_ctr_sst_tpl_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_TPL_DISABLED]);

  cp_ctr_sst_wnd_block :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_WND_BLOCK]);

  cp_ctr_sst_cap_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sched_stat[SST_CAP_WAIT]);

  // order builder counters
  cp_ctr_ost_orders :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) build_stat[OST_ORDERS]);

  cp_ctr_ost_hsegs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) build_stat[OST_HSEGS]);

  cp_ctr_ost_tpl_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) build_stat[OST_TPL_REFUSED]);

  // tcp transmit counters
  cp_ctr_cst_ack_evt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_ACK_EVT]);

  cp_ctr_cst_ack_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_ACK_OLD]);

  cp_ctr_cst_ack_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_ACK_AHEAD]);

  cp_ctr_cst_dup_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_DUP_ACK]);

  cp_ctr_cst_wnd_upd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_WND_UPD]);

  cp_ctr_cst_wnd_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_WND_BACK]);

  cp_ctr_cst_pure_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_tx_stat[CST_PURE_ACK]);

  // retransmit counters
  cp_ctr_bst_segments :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retx_stat[BST_SEGMENTS]);

  cp_ctr_bst_freed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retx_stat[BST_FREED]);

  cp_ctr_bst_rollback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retx_stat[BST_ROLLBACK]);

  cp_ctr_bst_cap_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retx_stat[BST_CAP_HIT]);

  // tcp receive counters
  cp_ctr_rst_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_FRAMES] || tcp_rx_stat[1][RST_FRAMES]);

  cp_ctr_rst_fcs_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_FCS_ERR] || tcp_rx_stat[1][RST_FCS_ERR]);

  cp_ctr_rst_ip_csum_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_IP_CSUM_ERR] || tcp_rx_stat[1][RST_IP_CSUM_ERR]);

  cp_ctr_rst_tcp_csum_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_TCP_CSUM_ERR] || tcp_rx_stat[1][RST_TCP_CSUM_ERR]);

  cp_ctr_rst_unknown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_UNKNOWN] || tcp_rx_stat[1][RST_UNKNOWN]);

  cp_ctr_rst_not_tcp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_NOT_TCP] || tcp_rx_stat[1][RST_NOT_TCP]);

  cp_ctr_rst_in_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_IN_ORDER] || tcp_rx_stat[1][RST_IN_ORDER]);

  cp_ctr_rst_out_of_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_OUT_OF_ORDER] || tcp_rx_stat[1][RST_OUT_OF_ORDER]);

  cp_ctr_rst_trimmed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_TRIMMED] || tcp_rx_stat[1][RST_TRIMMED]);

  cp_ctr_rst_no_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_NO_ROOM] || tcp_rx_stat[1][RST_NO_ROOM]);

  cp_ctr_rst_syn :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_SYN] || tcp_rx_stat[1][RST_SYN]);

  cp_ctr_rst_fin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_FIN] || tcp_rx_stat[1][RST_FIN]);

  cp_ctr_rst_rst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_RST] || tcp_rx_stat[1][RST_RST]);

  cp_ctr_rst_init_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_INIT_DROP] || tcp_rx_stat[1][RST_INIT_DROP]);

  cp_ctr_rst_not_ours :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_NOT_OURS] || tcp_rx_stat[1][RST_NOT_OURS]);

  cp_ctr_rst_buf_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_BUF_FULL] || tcp_rx_stat[1][RST_BUF_FULL]);

  cp_ctr_rst_ack_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tcp_rx_stat[0][RST_ACK_AHEAD] || tcp_rx_stat[1][RST_ACK_AHEAD]);

  // mac transmit counters
  cp_ctr_tst_frames :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_FRAMES] || mac_stat[1][TST_FRAMES]);

  // the byte count reaches the counter bank on its own path, not as a stat bit
  cp_ctr_tst_bytes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.u_stats.i_mac_bytes != '0);

  cp_ctr_tst_orders :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_ORDERS] || mac_stat[1][TST_ORDERS]);

  cp_ctr_tst_retx :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_RETX] || mac_stat[1][TST_RETX]);

  cp_ctr_tst_acks :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_ACKS] || mac_stat[1][TST_ACKS]);

  cp_ctr_tst_raw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_RAW] || mac_stat[1][TST_RAW]);

  cp_ctr_tst_aborts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mac_stat[0][TST_ABORTS] || mac_stat[1][TST_ABORTS]);

  // host interface counters
  cp_ctr_hst_rx_records :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_RX_RECORDS]);

  cp_ctr_hst_rx_drop_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_RX_DROP_SENT]);

  cp_ctr_hst_rx_drop_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_RX_DROP_ABORT]);

  cp_ctr_hst_rx_drop_raw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_RX_DROP_RAW]);

  cp_ctr_hst_tx_records :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_TX_RECORDS]);

  cp_ctr_hst_tx_bad_type :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_TX_BAD_TYPE]);

  cp_ctr_hst_tx_bad_length :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_TX_BAD_LENGTH]);

  cp_ctr_hst_tx_bad_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_TX_BAD_KEEP]);

  cp_ctr_hst_tx_bad_session :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_host_if.host_stat[HST_TX_BAD_SESSION]);

endmodule

bind gsk_toe gsk_toe_cover u_cover (.*);
