module gsk_retx
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,

    // per port, new segments as the mac takes their payload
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
  logic        [   NUM_PORTS-1:0]                   beat_valid;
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

  logic        [NUM_SESSIONS-1:0]                   remove_pend_r;
  logic        [NUM_SESSIONS-1:0]                   remove_ready_r;
  logic                                             removed_pick_valid;
  logic        [NUM_SESSIONS-1:0]                   removed_pick;
  logic        [      SESS_W-1:0]                   removed_pick_idx;
  logic                                             removed_load;
  logic                                             evt_valid_r;
  sess_evt_t                                        evt_r;

  logic        [   BST_COUNT-1:0][             1:0] stat_events;
  logic        [   BST_COUNT-1:0][ STAT_PEND_W-1:0] stat_pend_r;
  logic        [   BST_COUNT-1:0]                   stat_r;

  // session commands and acknowledgments
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_port_r <= '0;
      flush_r     <= '0;
      block_cap_r <= '0;
    end else if (i_sess_cmd_valid) begin
      if (i_sess_cmd.op == SCMD_INSTALL) begin
        sess_port_r[i_sess_cmd.session] <= i_sess_cmd.cfg.port;
        flush_r[i_sess_cmd.session]     <= 1'b0;
        block_cap_r[i_sess_cmd.session] <= i_sess_cmd.cfg.block_cap;
      end else if (i_sess_cmd.op == SCMD_REMOVE) begin
        flush_r[i_sess_cmd.session] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL) begin
      snd_una_r[i_sess_cmd.session] <= i_sess_cmd.cfg.snd_una;
    end
    if (i_wnd_upd_valid && i_wnd_upd.una_moved) begin
      snd_una_r[i_wnd_upd.session] <= i_wnd_upd.snd_una;
    end
  end

  always_comb begin
    walk_set = '0;
    if (i_wnd_upd_valid && i_wnd_upd.una_moved) begin
      walk_set[sess_port_r[i_wnd_upd.session]][i_wnd_upd.session] = 1'b1;
    end
    if (i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE) begin
      walk_set[sess_port_r[i_sess_cmd.session]][i_sess_cmd.session] = 1'b1;
    end
  end

  // port rings
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign grant_new[port] = i_grant_valid[port] && i_grant[port].class_id == CLS_NEW;
    assign beat_valid[port] = i_pay_valid[port] && i_pay_ready[port];
    assign done_new[port] = i_tx_done_valid[port] && i_tx_done[port].class_id == CLS_NEW;
    assign done_aborted[port] = i_tx_done[port].aborted || i_tx_done[port].cancelled;

    gsk_retx_port u_port (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_grant_valid    (grant_new[port]),
        .i_grant_session  (i_tx_req[port].session),
        .i_grant_seq      (i_tx_req[port].seq),
        .i_grant_len      (i_tx_req[port].len),
        .i_psum_valid     (i_psum_valid[port]),
        .i_psum           (i_psum[port]),
        .i_beat_valid     (beat_valid[port]),
        .i_beat_data      (i_pay[port].data),
        .i_beat_last      (i_pay[port].last),
        .i_done_valid     (done_new[port]),
        .i_done_aborted   (done_aborted[port]),
        .i_walk_set       (walk_set[port]),
        .i_snd_una        (snd_una_r),
        .i_flush          (flush_r),
        .o_reserve_valid  (reserve_valid[port]),
        .o_reserve_session(reserve_session[port]),
        .o_reserve_blocks (reserve_blocks[port]),
        .o_unused_valid   (unused_valid[port]),
        .o_unused_session (unused_session[port]),
        .o_unused_blocks  (unused_blocks[port]),
        .o_free_valid     (free_valid[port]),
        .o_free_session   (free_session[port]),
        .o_free_blocks    (o_free_blocks[port]),
        .o_init_done      (init_done[port]),
        .o_seg_committed  (seg_committed[port]),
        .o_seg_freed      (seg_freed[port]),
        .o_seg_rolled_back(seg_rolled_back[port])
    );

    assign cap_hit[port] = reserve_valid[port]
        && sess_blocks_r[reserve_session[port]] + block_cnt_t'(reserve_blocks[port])
        >= block_cap_r[reserve_session[port]];
  end

  // session block counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sess_blocks_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        block_cnt_t count;
        count = sess_blocks_r[session];
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (reserve_valid[port] && reserve_session[port] == sess_t'(session)) begin
            count = count + block_cnt_t'(reserve_blocks[port]);
          end
          if (unused_valid[port] && unused_session[port] == sess_t'(session)) begin
            count = count - block_cnt_t'(unused_blocks[port]);
          end
          if (free_valid[port] && free_session[port] == sess_t'(session)) begin
            count = count - 1'b1;
          end
        end
        sess_blocks_r[session] <= count;
      end
    end
  end

  assign o_sess_blocks = sess_blocks_r;
  assign o_init_done   = &init_done;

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

  // retransmit class and session events
  assign o_rtx_req_valid = '0;
  assign o_rtx_req = '0;
  assign o_rtx_pay_valid = '0;
  assign o_rtx_pay = '0;

  // removed sessions are reported once every block they held is back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remove_pend_r  <= '0;
      remove_ready_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        remove_ready_r[session] <= remove_pend_r[session] && sess_blocks_r[session] == '0
            && !(removed_load && removed_pick[session]);
      end
      if (removed_load) begin
        remove_pend_r[removed_pick_idx] <= 1'b0;
      end
      if (i_sess_cmd_valid) begin
        remove_pend_r[i_sess_cmd.session] <= i_sess_cmd.op == SCMD_REMOVE;
      end
    end
  end

  gsk_rr_arb #(
      .N(NUM_SESSIONS)
  ) u_removed_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (remove_ready_r & remove_pend_r),
      .i_accept   (removed_load),
      .o_valid    (removed_pick_valid),
      .o_grant    (removed_pick),
      .o_grant_idx(removed_pick_idx)
  );

  assign removed_load = removed_pick_valid && (!evt_valid_r || i_sess_evt_ready)
      && !(i_sess_cmd_valid && i_sess_cmd.session == removed_pick_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
      evt_r       <= '0;
    end else if (removed_load) begin
      evt_valid_r   <= 1'b1;
      evt_r.session <= removed_pick_idx;
      evt_r.kind    <= SEV_REMOVED;
      evt_r.seq     <= snd_una_r[removed_pick_idx];
      evt_r.ack     <= '0;
    end else if (i_sess_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  assign o_sess_evt_valid = evt_valid_r;
  assign o_sess_evt = evt_r;

  // verilator lint_off UNUSEDSIGNAL
  // inputs of the retransmit class, which is not built yet
  logic unused_inputs;
  assign unused_inputs = ^{
    i_wnd_upd.snd_wnd,
    i_wnd_upd.snd_nxt,
    i_dupack_valid,
    i_dupack,
    i_rtx_pay_ready,
    i_sess_evt_ready,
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

  removed_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sess_evt_valid && !i_sess_evt_ready |=> o_sess_evt_valid && $stable(
      o_sess_evt
  ));

  removed_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      removed_load |-> sess_blocks_r[removed_pick_idx] == '0);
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

    grant_for_own_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_new[port] |-> sess_port_r[i_tx_req[port].session] == 1'(port));

    no_new_segment_while_removed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_new[port] |-> !flush_r[i_tx_req[port].session]);
  end

  stat_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat_pend_r[BST_SEGMENTS] < 3'd6 && stat_pend_r[BST_FREED] < 3'd6
    && stat_pend_r[BST_ROLLBACK] < 3'd6 && stat_pend_r[BST_CAP_HIT] < 3'd6);
`endif

endmodule
