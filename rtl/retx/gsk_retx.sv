module gsk_retx
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,

    // per port, new segments as the mac takes their payload
    input logic     [NUM_PORTS-1:0] i_tx_req_valid,
    input tx_req_t  [NUM_PORTS-1:0] i_tx_req,
    input logic     [NUM_PORTS-1:0] i_grant_valid,
    input grant_t   [NUM_PORTS-1:0] i_grant,
    input logic     [NUM_PORTS-1:0] i_psum_valid,
    input csum_t    [NUM_PORTS-1:0] i_psum,
    input logic     [NUM_PORTS-1:0] i_pay_valid,
    input logic     [NUM_PORTS-1:0] i_pay_ready,
    input beat_t    [NUM_PORTS-1:0] i_pay,
    input logic     [NUM_PORTS-1:0] i_tx_done_valid,
    input tx_done_t [NUM_PORTS-1:0] i_tx_done,

    // acknowledgments
    input logic     i_wnd_upd_valid,
    input wnd_upd_t i_wnd_upd,
    input logic     i_dupack_valid,
    input sess_t    i_dupack,

    // scheduler window and pick state, receive halts
    input logic      [NUM_SESSIONS-1:0] i_wnd_blocked,
    input logic      [NUM_SESSIONS-1:0] i_unoffered,
    input logic                         i_rx_evt_valid,
    input sess_evt_t                    i_rx_evt,

    // per port retransmit class
    output logic     [NUM_PORTS-1:0] o_rtx_req_valid,
    output rtx_req_t [NUM_PORTS-1:0] o_rtx_req,
    output logic     [NUM_PORTS-1:0] o_rtx_pay_valid,
    input  logic     [NUM_PORTS-1:0] i_rtx_pay_ready,
    output beat_t    [NUM_PORTS-1:0] o_rtx_pay,

    output block_cnt_t [NUM_PORTS-1:0]    o_free_blocks,
    output block_cnt_t [NUM_SESSIONS-1:0] o_sess_blocks,

    output logic      o_sess_evt_valid,
    input  logic      i_sess_evt_ready,
    output sess_evt_t o_sess_evt,

    output logic  o_probe_valid,
    output sess_t o_probe,
    output logic  o_halt_valid,
    output sess_t o_halt,
    output logic  o_release_valid,
    output sess_t o_release,

    output logic       o_hoff_valid,
    input  logic       i_hoff_ready,
    output hoff_beat_t o_hoff,
    input  logic       i_hoff_idle,

    output logic o_init_done,

    output logic [BST_COUNT-1:0] o_stat
);

  import gsk_retx_pkg::*;

  localparam int STAT_PEND_W = 3;

  // session settings
  logic        [NUM_SESSIONS-1:0]                   sess_port_r;
  seq_t        [NUM_SESSIONS-1:0]                   snd_una_r;
  logic        [NUM_SESSIONS-1:0]                   flush_r;
  block_cnt_t  [NUM_SESSIONS-1:0]                   block_cap_r;
  block_cnt_t  [NUM_SESSIONS-1:0]                   sess_blocks_r;

  logic        [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] walk_set;

  logic        [   NUM_PORTS-1:0]                   grant_new;
  sess_t       [   NUM_PORTS-1:0]                   offer_session;
  logic        [   NUM_PORTS-1:0]                   beat_valid;
  logic        [   NUM_PORTS-1:0][            31:0] beat_data;
  logic        [   NUM_PORTS-1:0]                   beat_last;
  logic        [   NUM_PORTS-1:0]                   reserve_d_r;
  sess_t       [   NUM_PORTS-1:0]                   reserve_session_d_r;
  block_cnt_t  [NUM_SESSIONS-1:0]                   sess_blocks_base;
  logic        [   NUM_PORTS-1:0]                   done_new;
  logic        [   NUM_PORTS-1:0]                   done_aborted;
  logic        [   NUM_PORTS-1:0]                   reserve_valid;
  sess_t       [   NUM_PORTS-1:0]                   reserve_session;
  seg_blocks_t [   NUM_PORTS-1:0]                   reserve_blocks;
  logic        [   NUM_PORTS-1:0]                   unused_valid;
  sess_t       [   NUM_PORTS-1:0]                   unused_session;
  seg_blocks_t [   NUM_PORTS-1:0]                   unused_blocks;
  logic        [   NUM_PORTS-1:0]                   free_valid;
  sess_t       [   NUM_PORTS-1:0]                   free_session;
  logic        [   NUM_PORTS-1:0]                   init_done;
  logic        [   NUM_PORTS-1:0]                   seg_committed;
  logic        [   NUM_PORTS-1:0]                   seg_freed;
  logic        [   NUM_PORTS-1:0]                   seg_rolled_back;
  logic        [   NUM_PORTS-1:0]                   cap_hit;

  logic        [NUM_SESSIONS-1:0]                   installed_r;
  logic        [NUM_SESSIONS-1:0]                   halted_r;
  seq_t        [NUM_SESSIONS-1:0]                   snd_nxt_r;
  seq_t        [NUM_SESSIONS-1:0]                   tail_end_r;
  logic        [NUM_SESSIONS-1:0]                   rto_req;
  logic        [NUM_SESSIONS-1:0]                   fast_req;
  logic        [NUM_SESSIONS-1:0]                   active;
  logic        [NUM_SESSIONS-1:0]                   halting;
  logic        [NUM_SESSIONS-1:0]                   sendable;
  logic        [NUM_SESSIONS-1:0]                   hoff_req;
  logic        [NUM_SESSIONS-1:0]                   remove_pend;
  logic        [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_pending;
  logic        [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_sessions;
  logic        [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_busy;
  logic        [   NUM_PORTS-1:0]                   commit_valid;
  sess_t       [   NUM_PORTS-1:0]                   commit_session;
  seq_t        [   NUM_PORTS-1:0]                   commit_seq_end;
  logic        [   NUM_PORTS-1:0]                   job_take;
  sess_t       [   NUM_PORTS-1:0]                   job_session;
  rd_kind_e    [   NUM_PORTS-1:0]                   job_kind;
  logic        [   NUM_PORTS-1:0]                   hoff_done;
  sess_t       [   NUM_PORTS-1:0]                   hoff_done_session;
  logic        [   NUM_PORTS-1:0]                   rtx_grant;
  logic        [   NUM_PORTS-1:0]                   rtx_done;
  logic        [   NUM_PORTS-1:0]                   port_hoff_valid;
  logic        [   NUM_PORTS-1:0]                   port_hoff_ready;
  hoff_beat_t  [   NUM_PORTS-1:0]                   port_hoff;
  logic                                             hoff_idle;

  logic                                             timer_init_done;
  logic                                             expire_valid;
  sess_t                                            expire_session;
  logic                                             halt_valid;
  sess_t                                            halt_session;
  logic                                             rx_halt;
  logic                                             release_valid;
  sess_t                                            release_session;

  logic        [   BST_COUNT-1:0][             1:0] stat_events;
  logic        [   BST_COUNT-1:0][ STAT_PEND_W-1:0] stat_pend_r;
  logic        [   BST_COUNT-1:0]                   stat_r;

  // session commands and acknowledgments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_port_r <= '0;
      block_cap_r <= '0;
      installed_r <= '0;
    end else begin
      if (release_valid) begin
        installed_r[release_session] <= 1'b0;
      end
      if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL) begin
        sess_port_r[i_sess_cmd.session] <= i_sess_cmd.cfg.port;
        block_cap_r[i_sess_cmd.session] <= i_sess_cmd.cfg.block_cap;
        installed_r[i_sess_cmd.session] <= 1'b1;
      end
    end
  end

  // A halted session that is removed hands its segments to the host, and
  // only then may the walker free them whatever their sequence numbers.
  assign rx_halt = i_rx_evt_valid && (i_rx_evt.kind == SEV_RST || i_rx_evt.kind == SEV_SYN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r <= '0;
      flush_r  <= '0;
    end else begin
      if (halt_valid) begin
        halted_r[halt_session] <= 1'b1;
      end
      if (rx_halt) begin
        halted_r[i_rx_evt.session] <= 1'b1;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (hoff_done[port]) begin
          flush_r[hoff_done_session[port]] <= 1'b1;
        end
      end
      if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL) begin
        halted_r[i_sess_cmd.session] <= 1'b0;
        flush_r[i_sess_cmd.session]  <= 1'b0;
      end
    end
  end

  assign active = installed_r & ~halted_r;

  // A halt reaches the readers in its own cycle, so no offer goes up for a
  // session in the cycle its halt is registered. The rx halt is compared in
  // the readers rather than decoded here, to keep the input path short.
  always_comb begin
    halting = '0;
    if (halt_valid) begin
      halting[halt_session] = 1'b1;
    end
  end

  assign sendable = active & ~halting;

  // send state copies
  always_ff @(posedge i_clk) begin
    if (i_wnd_upd_valid && i_wnd_upd.una_moved) begin
      snd_una_r[i_wnd_upd.session] <= i_wnd_upd.snd_una;
    end
    if (i_wnd_upd_valid) begin
      snd_nxt_r[i_wnd_upd.session] <= i_wnd_upd.snd_nxt;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (commit_valid[port]) begin
        tail_end_r[commit_session[port]] <= commit_seq_end[port];
      end
    end
    // bytes sent before the install are the host's, so the tail starts at snd_una
    if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL) begin
      snd_una_r[i_sess_cmd.session]  <= i_sess_cmd.cfg.snd_una;
      snd_nxt_r[i_sess_cmd.session]  <= i_sess_cmd.cfg.snd_nxt;
      tail_end_r[i_sess_cmd.session] <= i_sess_cmd.cfg.snd_una;
    end
  end

  always_comb begin
    walk_set = '0;
    if (i_wnd_upd_valid && i_wnd_upd.una_moved) begin
      walk_set[sess_port_r[i_wnd_upd.session]][i_wnd_upd.session] = 1'b1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (hoff_done[port]) begin
        walk_set[sess_port_r[hoff_done_session[port]]][hoff_done_session[port]] = 1'b1;
      end
    end
  end

  // timer wheel
  gsk_retx_timer u_timer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_install_valid  (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL),
      .i_install_session(i_sess_cmd.session),
      .i_rto_init       (i_sess_cmd.cfg.rto_init),
      .i_rto_max        (i_sess_cmd.cfg.rto_max),
      .i_retry_limit    (i_sess_cmd.cfg.retry_limit),
      .i_una_valid      (i_wnd_upd_valid && i_wnd_upd.una_moved),
      .i_una_session    (i_wnd_upd.session),
      .i_snd_una        (snd_una_r),
      .i_tail_end       (tail_end_r),
      .i_active         (active),
      .i_wnd_blocked    (i_wnd_blocked),
      .o_expire_valid   (expire_valid),
      .o_expire         (expire_session),
      .o_probe_valid    (o_probe_valid),
      .o_probe          (o_probe),
      .o_halt_valid     (halt_valid),
      .o_halt           (halt_session),
      .o_init_done      (timer_init_done)
  );

  assign o_halt_valid = halt_valid;
  assign o_halt = halt_session;

  // resend requests and duplicate acknowledgments
  gsk_retx_request u_request (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_install_valid  (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL),
      .i_install_session(i_sess_cmd.session),
      .i_una_valid      (i_wnd_upd_valid && i_wnd_upd.una_moved),
      .i_una_session    (i_wnd_upd.session),
      .i_dupack_valid   (i_dupack_valid),
      .i_dupack         (i_dupack),
      .i_expire_valid   (expire_valid),
      .i_expire         (expire_session),
      .i_active         (active),
      .i_job_take       (job_take),
      .i_job_session    (job_session),
      .i_job_kind       (job_kind),
      .o_rto_req        (rto_req),
      .o_fast_req       (fast_req)
  );

  // port rings
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign grant_new[port] = i_grant_valid[port] && i_grant[port].class_id == CLS_NEW;
    assign rtx_grant[port] = i_grant_valid[port] && i_grant[port].class_id == CLS_RETX;
    assign rtx_done[port] = i_tx_done_valid[port] && i_tx_done[port].class_id == CLS_RETX;
    assign offer_session[port] = i_tx_req[port].session;
    for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_session
      assign port_sessions[port][session] = sess_port_r[session] == 1'(port);
    end
    // beats are registered here to keep the mac's ready off the ring count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_valid[port] <= 1'b0;
      end else begin
        beat_valid[port] <= i_pay_valid[port] && i_pay_ready[port];
      end
    end

    always_ff @(posedge i_clk) begin
      beat_data[port] <= i_pay[port].data;
      beat_last[port] <= i_pay[port].last;
    end

    assign done_new[port] = i_tx_done_valid[port] && i_tx_done[port].class_id == CLS_NEW;
    assign done_aborted[port] = i_tx_done[port].aborted || i_tx_done[port].cancelled;

    gsk_retx_port u_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_grant_valid      (grant_new[port]),
        .i_grant_session    (i_tx_req[port].session),
        .i_grant_seq        (i_tx_req[port].seq),
        .i_grant_len        (i_tx_req[port].len),
        .i_psum_valid       (i_psum_valid[port]),
        .i_psum             (i_psum[port]),
        .i_beat_valid       (beat_valid[port]),
        .i_beat_data        (beat_data[port]),
        .i_beat_last        (beat_last[port]),
        .i_done_valid       (done_new[port]),
        .i_done_aborted     (done_aborted[port]),
        .i_walk_set         (walk_set[port]),
        .i_snd_una          (snd_una_r),
        .i_tail_end         (tail_end_r),
        .i_flush            (flush_r),
        .i_rto_req          (rto_req & port_sessions[port]),
        .i_fast_req         (fast_req & port_sessions[port]),
        .i_hoff_req         (hoff_req & port_sessions[port]),
        .i_sendable         (sendable),
        .i_rx_halt_valid    (rx_halt),
        .i_rx_halt          (i_rx_evt.session),
        .o_job_take         (job_take[port]),
        .o_job_session      (job_session[port]),
        .o_job_kind         (job_kind[port]),
        .o_hoff_done        (hoff_done[port]),
        .o_hoff_done_session(hoff_done_session[port]),
        .o_busy             (port_busy[port]),
        .o_rtx_req_valid    (o_rtx_req_valid[port]),
        .o_rtx_req          (o_rtx_req[port]),
        .i_rtx_grant        (rtx_grant[port]),
        .i_rtx_done         (rtx_done[port]),
        .o_rtx_pay_valid    (o_rtx_pay_valid[port]),
        .i_rtx_pay_ready    (i_rtx_pay_ready[port]),
        .o_rtx_pay          (o_rtx_pay[port]),
        .o_hoff_valid       (port_hoff_valid[port]),
        .i_hoff_ready       (port_hoff_ready[port]),
        .o_hoff             (port_hoff[port]),
        .o_reserve_valid    (reserve_valid[port]),
        .o_reserve_session  (reserve_session[port]),
        .o_reserve_blocks   (reserve_blocks[port]),
        .o_unused_valid     (unused_valid[port]),
        .o_unused_session   (unused_session[port]),
        .o_unused_blocks    (unused_blocks[port]),
        .o_free_valid       (free_valid[port]),
        .o_free_session     (free_session[port]),
        .o_free_blocks      (o_free_blocks[port]),
        .o_init_done        (init_done[port]),
        .o_seg_committed    (seg_committed[port]),
        .o_commit_session   (commit_session[port]),
        .o_commit_seq_end   (commit_seq_end[port]),
        .o_seg_freed        (seg_freed[port]),
        .o_seg_rolled_back  (seg_rolled_back[port]),
        .o_pending          (port_pending[port])
    );

    assign commit_valid[port] = seg_committed[port];

    // the cap is checked a cycle after the grant, on the count that holds it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reserve_d_r[port] <= 1'b0;
      end else begin
        reserve_d_r[port] <= reserve_valid[port];
      end
    end

    always_ff @(posedge i_clk) begin
      reserve_session_d_r[port] <= reserve_session[port];
    end

    assign cap_hit[port] = reserve_d_r[port]
        && sess_blocks_r[reserve_session_d_r[port]] >= block_cap_r[reserve_session_d_r[port]];
  end

  // session block counts
  // A session reserves only on its own port, so the late grant term is a
  // single add after the returns that are known early.
  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      sess_blocks_base[session] = sess_blocks_r[session];
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (unused_valid[port] && unused_session[port] == sess_t'(session)) begin
          sess_blocks_base[session] = sess_blocks_base[session] - block_cnt_t'(unused_blocks[port]);
        end
        if (free_valid[port] && free_session[port] == sess_t'(session)) begin
          sess_blocks_base[session] = sess_blocks_base[session] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_blocks_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        logic port;
        port = sess_port_r[session];
        sess_blocks_r[session] <= sess_blocks_base[session]
            + ((reserve_valid[port] && reserve_session[port] == sess_t'(session))
               ? block_cnt_t'(reserve_blocks[port]) : '0);
      end
    end
  end

  assign o_sess_blocks = sess_blocks_r;
  assign o_init_done   = &init_done && timer_init_done;

  // Two ports can count the same event in one cycle, so pulses queue
  // here and leave one a cycle.
  always_comb begin
    stat_events = '0;
    stat_events[BST_SEGMENTS] = seg_committed;
    stat_events[BST_FREED] = seg_freed;
    stat_events[BST_ROLLBACK] = seg_rolled_back;
    stat_events[BST_CAP_HIT] = cap_hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_pend_r <= '0;
      stat_r      <= '0;
    end else begin
      for (int stat = 0; stat < BST_COUNT; stat++) begin
        logic [STAT_PEND_W-1:0] total;
        total = stat_pend_r[stat] + STAT_PEND_W'(stat_events[stat][0])
            + STAT_PEND_W'(stat_events[stat][1]);
        stat_r[stat] <= total != '0;
        stat_pend_r[stat] <= total - STAT_PEND_W'(total != '0);
      end
    end
  end

  assign o_stat = stat_r;

  // handoff stream to the host
  gsk_retx_handoff u_handoff (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_valid(port_hoff_valid),
      .o_port_ready(port_hoff_ready),
      .i_port_beat (port_hoff),
      .o_hoff_valid(o_hoff_valid),
      .i_hoff_ready(i_hoff_ready),
      .o_hoff      (o_hoff),
      .i_hoff_idle (i_hoff_idle),
      .o_idle      (hoff_idle)
  );

  // removals and session events
  gsk_retx_drain u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_valid     (i_sess_cmd_valid),
      .i_cmd_remove    (i_sess_cmd.op == SCMD_REMOVE),
      .i_cmd_session   (i_sess_cmd.session),
      .i_offer_valid   (i_tx_req_valid),
      .i_offer_session (offer_session),
      .i_unoffered     (i_unoffered),
      .i_pending       (port_pending),
      .i_busy          (port_busy),
      .i_installed     (installed_r),
      .i_halted        (halted_r),
      .i_flush         (flush_r),
      .i_sess_blocks   (sess_blocks_r),
      .i_hoff_idle     (hoff_idle),
      .i_halt_valid    (halt_valid),
      .i_halt          (halt_session),
      .i_snd_una       (snd_una_r),
      .i_snd_nxt       (snd_nxt_r),
      .o_hoff_req      (hoff_req),
      .o_remove_pend   (remove_pend),
      .o_sess_evt_valid(o_sess_evt_valid),
      .i_sess_evt_ready(i_sess_evt_ready),
      .o_sess_evt      (o_sess_evt),
      .o_release_valid (release_valid),
      .o_release       (release_session)
  );

  assign o_release_valid = release_valid;
  assign o_release = release_session;

  // verilator lint_off UNUSEDSIGNAL
  // fields of shared types that this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{
    i_wnd_upd.snd_wnd,
    i_rx_evt.seq,
    i_rx_evt.ack,
    i_tx_done[0].reason,
    i_tx_done[1].reason,
    i_tx_req[0].is_hseg,
    i_tx_req[0].entry,
    i_tx_req[0].copy,
    i_tx_req[0].tpl,
    i_tx_req[0].patch_cnt,
    i_tx_req[0].hslot,
    i_tx_req[0].hsum,
    i_tx_req[1].is_hseg,
    i_tx_req[1].entry,
    i_tx_req[1].copy,
    i_tx_req[1].tpl,
    i_tx_req[1].patch_cnt,
    i_tx_req[1].hslot,
    i_tx_req[1].hsum,
    i_pay[0].keep,
    i_pay[1].keep,
    i_sess_cmd.cfg
  };
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS

  logic [NUM_SESSIONS-1:0] handoff_begun_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_begun_r <= '0;
    end else begin
      handoff_begun_r <= handoff_begun_r | hoff_req;
      if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL) begin
        handoff_begun_r[i_sess_cmd.session] <= 1'b0;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    block_cnt_t port_blocks;

    always_comb begin
      port_blocks = '0;
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (sess_port_r[session] == 1'(port)) begin
          port_blocks = port_blocks + sess_blocks_r[session];
        end
      end
    end

    free_and_session_blocks_are_all :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_done[port] |-> int'(o_free_blocks[port]) + int'(port_blocks) == NUM_BLOCKS);

    no_grant_after_handoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_new[port] |-> !handoff_begun_r[i_tx_req[port].session]);

    no_commit_after_handoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit_valid[port] |-> !handoff_begun_r[commit_session[port]]);

    grant_for_own_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_new[port] |-> sess_port_r[i_tx_req[port].session] == 1'(port));

    no_resend_of_halted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_take[port] && job_kind[port] != RD_HOFF |-> active[job_session[port]]);

    handoff_only_when_halted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_take[port] && job_kind[port] == RD_HOFF |-> halted_r[job_session[port]]
      && remove_pend[job_session[port]]);
  end

  stat_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat_pend_r[BST_SEGMENTS] < 3'd6 && stat_pend_r[BST_FREED] < 3'd6
    && stat_pend_r[BST_ROLLBACK] < 3'd6 && stat_pend_r[BST_CAP_HIT] < 3'd6);
`endif

endmodule
