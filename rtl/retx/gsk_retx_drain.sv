module gsk_retx_drain
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_cmd_valid,
    input logic  i_cmd_remove,
    input sess_t i_cmd_session,

    input logic  [   NUM_PORTS-1:0] i_offer_valid,
    input sess_t [   NUM_PORTS-1:0] i_offer_session,
    input logic  [NUM_SESSIONS-1:0] i_unoffered,

    input logic       [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_pending,
    input logic       [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_busy,
    input logic       [NUM_SESSIONS-1:0]                   i_installed,
    input logic       [NUM_SESSIONS-1:0]                   i_halted,
    input logic       [NUM_SESSIONS-1:0]                   i_flush,
    input block_cnt_t [NUM_SESSIONS-1:0]                   i_sess_blocks,
    input logic                                            i_hoff_idle,

    input logic  i_halt_valid,
    input sess_t i_halt,

    input seq_t [NUM_SESSIONS-1:0] i_snd_una,
    input seq_t [NUM_SESSIONS-1:0] i_snd_nxt,

    output logic [NUM_SESSIONS-1:0] o_hoff_req,
    output logic [NUM_SESSIONS-1:0] o_remove_pend,

    output logic      o_sess_evt_valid,
    input  logic      i_sess_evt_ready,
    output sess_evt_t o_sess_evt,

    output logic  o_release_valid,
    output sess_t o_release
);

  logic      [NUM_SESSIONS-1:0]      new_held;
  logic      [NUM_SESSIONS-1:0]      new_held_r;
  logic      [NUM_SESSIONS-1:0]      new_held_d_r;
  logic      [NUM_SESSIONS-1:0]      rtx_busy;
  logic      [NUM_SESSIONS-1:0]      offered;

  logic      [NUM_SESSIONS-1:0]      remove_pend_r;
  logic      [NUM_SESSIONS-1:0]      remove_ready_r;
  logic      [NUM_SESSIONS-1:0][1:0] remove_settle_r;
  logic                              removed_pick_valid;
  logic      [NUM_SESSIONS-1:0]      removed_pick;
  logic      [      SESS_W-1:0]      removed_pick_idx;
  logic                              removed_load;

  logic      [NUM_SESSIONS-1:0]      halt_evt_pend_r;
  logic                              halt_pick_valid;
  logic      [NUM_SESSIONS-1:0]      halt_pick;
  sess_t                             halt_pick_idx;
  logic                              halt_load;

  logic                              evt_move;
  logic                              pick_valid_r;
  sess_t                             pick_session_r;
  logic                              pick_halt_r;
  logic                              evt_valid_r;
  sess_evt_t                         evt_r;
  logic                              release_valid_r;
  sess_t                             release_r;

  // A new segment granted before the halt can still commit after it, behind
  // a long frame on the MAC, and an order whose risk check was in flight at
  // the halt is still offered after a passing verdict. The handoff therefore
  // waits until the removal has settled and the session has no new frame
  // picked, offered or granted and not yet in its list, so that the walk
  // meets every committed segment.
  always_comb begin
    new_held = offered | i_unoffered;
    for (int port = 0; port < NUM_PORTS; port++) begin
      new_held = new_held | i_pending[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_held_r   <= '0;
      new_held_d_r <= '0;
    end else begin
      new_held_r   <= new_held;
      new_held_d_r <= new_held_r;
    end
  end

  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      o_hoff_req[session] = i_installed[session] && i_halted[session] && remove_pend_r[session]
          && !i_flush[session] && remove_settle_r[session][1]
          && !new_held_r[session] && !new_held_d_r[session];
    end
  end

  // A removal completes once every block of the session is back and no
  // resend of it is queued or on the wire. After a handoff it also waits
  // until the host interface has framed every unacknowledged record,
  // because SEV_REMOVED takes the priority path and would overtake them.
  always_comb begin
    rtx_busy = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rtx_busy = rtx_busy | i_busy[port];
    end
  end

  // An offer cannot be withdrawn, so a session with a new frame picked or
  // offered holds its removal until the grant reserves the frame's blocks.
  // The scheduler can still pick the session in the cycle after the remove,
  // which shows here two cycles after it, so the check starts only once the
  // remove has settled for two cycles.
  always_comb begin
    offered = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_offer_valid[port]) begin
        offered[i_offer_session[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remove_pend_r   <= '0;
      remove_settle_r <= '0;
      remove_ready_r  <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        remove_settle_r[session] <= {remove_settle_r[session][0], remove_pend_r[session]};
        remove_ready_r[session] <= remove_pend_r[session] && remove_settle_r[session][1]
            && i_sess_blocks[session] == '0 && !offered[session] && !i_unoffered[session]
            && !rtx_busy[session] && !(removed_load && removed_pick[session])
            && (i_hoff_idle || !i_flush[session]);
      end
      if (removed_load) begin
        remove_pend_r[removed_pick_idx] <= 1'b0;
      end
      if (i_cmd_valid) begin
        remove_pend_r[i_cmd_session] <= i_cmd_remove;
      end
    end
  end

  assign o_remove_pend = remove_pend_r;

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

  // halts are reported ahead of removals
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_evt_pend_r <= '0;
    end else begin
      if (halt_load) begin
        halt_evt_pend_r[halt_pick_idx] <= 1'b0;
      end
      if (i_halt_valid) begin
        halt_evt_pend_r[i_halt] <= 1'b1;
      end
    end
  end

  gsk_rr_arb #(
      .N(NUM_SESSIONS)
  ) u_halt_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (halt_evt_pend_r),
      .i_accept   (halt_load),
      .o_valid    (halt_pick_valid),
      .o_grant    (halt_pick),
      .o_grant_idx(halt_pick_idx)
  );

  // The pick is registered before the send state is read, so the event
  // leaves two cycles after its arbitration.
  assign evt_move = pick_valid_r && (!evt_valid_r || i_sess_evt_ready);
  assign halt_load = halt_pick_valid && (!pick_valid_r || evt_move);
  assign removed_load = removed_pick_valid && !halt_pick_valid && (!pick_valid_r || evt_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else if (halt_load || removed_load) begin
      pick_valid_r <= 1'b1;
    end else if (evt_move) begin
      pick_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (halt_load || removed_load) begin
      pick_session_r <= halt_load ? halt_pick_idx : removed_pick_idx;
      pick_halt_r    <= halt_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
      evt_r       <= '0;
    end else if (evt_move) begin
      evt_valid_r   <= 1'b1;
      evt_r.session <= pick_session_r;
      evt_r.kind    <= pick_halt_r ? SEV_RTO_HALT : SEV_REMOVED;
      evt_r.seq     <= i_snd_una[pick_session_r];
      evt_r.ack     <= i_snd_nxt[pick_session_r];
    end else if (i_sess_evt_ready) begin
      evt_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= removed_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (removed_load) begin
      release_r <= removed_pick_idx;
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release = release_r;

  assign o_sess_evt_valid = evt_valid_r;
  assign o_sess_evt = evt_r;

  // verilator lint_off UNUSEDSIGNAL
  // the halt index alone is needed
  logic unused_pick;
  assign unused_pick = ^halt_pick;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS

  removed_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sess_evt_valid && !i_sess_evt_ready |=> o_sess_evt_valid && $stable(
      o_sess_evt
  ));

  removed_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      removed_load |-> i_sess_blocks[removed_pick_idx] == '0);

  removed_with_no_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      removed_load |-> !offered[removed_pick_idx]);

  removed_with_no_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      removed_load |-> !i_unoffered[removed_pick_idx]);

  handoff_with_no_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_hoff_req & i_unoffered) == '0);

  cp_handoff_waits_for_new :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_installed & i_halted & remove_pend_r & ~i_flush & (new_held_r | new_held_d_r)));
`endif

endmodule
