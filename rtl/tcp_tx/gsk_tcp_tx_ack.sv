module gsk_tcp_tx_ack
  import gsk_pkg::*;
  import gsk_tcp_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_SESSIONS-1:0] i_installed,
    input logic [NUM_SESSIONS-1:0] i_port,
    input seq_t [NUM_SESSIONS-1:0] i_rcv_nxt,

    input logic     i_install_valid,
    input install_t i_install,
    input logic     i_force_valid,
    input sess_t    i_force,
    input logic     i_ack_force_valid,
    input sess_t    i_ack_force,
    input logic     i_probe_valid,
    input sess_t    i_probe,
    input logic     i_halt_valid,
    input sess_t    i_halt,
    input logic     i_rx_halt_valid,
    input sess_t    i_rx_halt,
    input logic     i_release_valid,
    input sess_t    i_release,

    input logic       [NUM_PORTS-1:0]                   i_grant_valid,
    input grant_evt_t [NUM_PORTS-1:0]                   i_grant,
    input logic       [NUM_PORTS-1:0]                   i_done_valid,
    input done_evt_t  [NUM_PORTS-1:0]                   i_done,
    input logic       [NUM_PORTS-1:0][NUM_SESSIONS-1:0] i_busy,
    input logic       [NUM_PORTS-1:0]                   i_offer_valid,
    input sess_t      [NUM_PORTS-1:0]                   i_offer_session,
    input logic       [NUM_PORTS-1:0]                   i_ack_grant,

    output seq_t  [NUM_SESSIONS-1:0] o_ack_sent,
    output seq_t  [NUM_SESSIONS-1:0] o_wire_nxt,
    output sess_t [   NUM_PORTS-1:0] o_pick,
    output logic  [NUM_SESSIONS-1:0] o_probe,
    output logic  [NUM_SESSIONS-1:0] o_stopped,
    output logic  [   NUM_PORTS-1:0] o_ack_req_valid,
    output logic  [   NUM_PORTS-1:0] o_ack_void
);

  localparam int SESS_IDX_W = $clog2(NUM_SESSIONS);

  seq_t  [NUM_SESSIONS-1:0]                   ack_sent_r;
  seq_t  [NUM_SESSIONS-1:0]                   wire_ack_r;
  seq_t  [NUM_SESSIONS-1:0]                   wire_nxt_r;
  logic  [NUM_SESSIONS-1:0]                   forced_r;
  logic  [NUM_SESSIONS-1:0]                   force_set;
  logic  [NUM_SESSIONS-1:0]                   force_clear;
  logic  [NUM_SESSIONS-1:0]                   pure_r;
  logic  [NUM_SESSIONS-1:0]                   pure_set;
  logic  [NUM_SESSIONS-1:0]                   pure_clear;
  logic  [NUM_SESSIONS-1:0]                   stopped_r;
  logic  [NUM_SESSIONS-1:0]                   probe_r;
  logic  [NUM_SESSIONS-1:0]                   probe_set;
  logic  [NUM_SESSIONS-1:0]                   probe_clear;
  logic  [NUM_SESSIONS-1:0]                   offered;
  logic  [NUM_SESSIONS-1:0]                   held;
  logic  [NUM_SESSIONS-1:0]                   due;
  logic  [NUM_SESSIONS-1:0]                   stop_now;
  logic  [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_due;
  logic  [   NUM_PORTS-1:0]                   pick_hold;
  logic  [   NUM_PORTS-1:0]                   pick_offered;
  logic  [   NUM_PORTS-1:0]                   held_offered;
  logic  [   NUM_PORTS-1:0]                   pick_accept;
  logic  [   NUM_PORTS-1:0]                   pick_load;
  logic  [   NUM_PORTS-1:0]                   pick_valid;
  logic  [   NUM_PORTS-1:0][  SESS_IDX_W-1:0] pick_idx;
  logic  [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] pick_one_hot;
  sess_t [   NUM_PORTS-1:0]                   pick_r;
  logic  [   NUM_PORTS-1:0]                   offer_r;
  logic  [   NUM_PORTS-1:0]                   still_due;
  logic  [   NUM_PORTS-1:0]                   pick_usable;
  sess_t [   NUM_PORTS-1:0]                   chosen;
  logic  [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] granted_now;
  logic  [   NUM_PORTS-1:0][NUM_SESSIONS-1:0] port_due_r;

  // forced flag

  always_comb begin
    force_set   = '0;
    force_clear = '0;
    if (i_force_valid) begin
      force_set[i_force] = 1'b1;
    end
    if (i_ack_force_valid) begin
      force_set[i_ack_force] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_done_valid[p] && i_done[p].good && i_done[p].ack == i_rcv_nxt[i_done[p].session]) begin
        force_clear[i_done[p].session] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forced_r <= '0;
    end else begin
      forced_r <= (forced_r & ~force_clear) | force_set;
      if (i_install_valid) begin
        forced_r[i_install.session] <= 1'b0;
      end
    end
  end

  // An ACK above snd_nxt or an out-of-order segment is answered with a pure
  // ACK of its own. A data segment that carries the same acknowledgment
  // does not clear the request, so the pure ACK follows the segment when
  // one of the session is offered or on the wire.
  always_comb begin
    pure_set   = '0;
    pure_clear = '0;
    if (i_force_valid) begin
      pure_set[i_force] = 1'b1;
    end
    if (i_ack_force_valid) begin
      pure_set[i_ack_force] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      pure_clear = pure_clear | granted_now[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pure_r <= '0;
    end else begin
      pure_r <= (pure_r & ~pure_clear & ~stop_now) | pure_set;
      if (i_install_valid) begin
        pure_r[i_install.session] <= 1'b0;
      end
    end
  end

  // halts, releases and persist probes

  // A release stops the session here at once, four cycles before the event
  // pipeline uninstalls it.
  always_comb begin
    stop_now = '0;
    if (i_halt_valid) begin
      stop_now[i_halt] = 1'b1;
    end
    if (i_rx_halt_valid) begin
      stop_now[i_rx_halt] = 1'b1;
    end
    if (i_release_valid) begin
      stop_now[i_release] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= '0;
    end else begin
      stopped_r <= stopped_r | stop_now;
      if (i_install_valid) begin
        stopped_r[i_install.session] <= 1'b0;
      end
    end
  end

  // The header pipeline reads the flag in the cycle after the grant and
  // clears it then. A probe that arrives in that cycle stays pending.
  always_comb begin
    probe_set   = '0;
    probe_clear = '0;
    if (i_probe_valid && !stopped_r[i_probe] && !stop_now[i_probe]) begin
      probe_set[i_probe] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_grant_valid[p] && (i_grant[p].new_seg || i_grant[p].pure_ack)) begin
        probe_clear[i_grant[p].session] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= '0;
    end else begin
      probe_r <= (probe_r & ~probe_clear & ~stop_now) | probe_set;
      if (i_install_valid) begin
        probe_r[i_install.session] <= 1'b0;
      end
    end
  end

  // acknowledgment sent and sequence after the data on the wire

  // A frame that fails takes the acknowledgment back to the one of the last
  // frame that ended whole, so an ACK is due after it only when rcv_nxt has
  // moved past that one. Port 1 is applied after port 0, but a session
  // belongs to one port, so the two never write the same row in one cycle.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_done_valid[p] && i_done[p].good) begin
        wire_ack_r[i_done[p].session] <= i_done[p].ack;
      end
      if (i_done_valid[p] && i_done[p].revert_ack) begin
        ack_sent_r[i_done[p].session] <= wire_ack_r[i_done[p].session];
      end
      if (i_done_valid[p] && i_done[p].rollback) begin
        wire_nxt_r[i_done[p].session] <= i_done[p].seq;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_grant_valid[p]) begin
        ack_sent_r[i_grant[p].session] <= i_grant[p].ack;
        if (i_grant[p].new_seg) begin
          wire_nxt_r[i_grant[p].session] <= i_grant[p].seq_end;
        end
      end
    end
    if (i_install_valid) begin
      ack_sent_r[i_install.session] <= i_install.rcv_nxt;
      wire_ack_r[i_install.session] <= i_install.rcv_nxt;
      wire_nxt_r[i_install.session] <= i_install.snd_nxt;
    end
  end

  assign o_ack_sent = ack_sent_r;
  assign o_wire_nxt = wire_nxt_r;
  assign o_stopped  = stopped_r | stop_now;

  // due sessions, registered

  // A session with a new segment offered, or with a frame granted and not
  // yet ended, gets no pure ACK, because that frame's header carries one.
  always_comb begin
    offered = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_offer_valid[p]) begin
        offered[i_offer_session[p]] = 1'b1;
      end
    end
    held = i_busy[0] | i_busy[1] | offered;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      due[s] = i_installed[s] && !stopped_r[s] && (pure_r[s] ||
          (!held[s] && (ack_sent_r[s] != i_rcv_nxt[s] || forced_r[s] || probe_r[s])));
    end
  end

  // pick per port

  // The due vector of each port is registered with this cycle's halts and
  // pure ACK grant already taken out, so the arbiter starts from flops. It
  // is still a cycle late for a segment offered now, so the offers are
  // compared with the arbiter's result. Otherwise a pure ACK could be picked
  // for a session whose segment is granted ahead of it and already carries
  // the acknowledgment.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      granted_now[p] = '0;
      if (i_ack_grant[p] && !o_ack_void[p]) begin
        granted_now[p][chosen[p]] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_due_r[p] <= '0;
      end else begin
        port_due_r[p] <= due & ~stop_now & ~granted_now[p] & (p == 0 ? ~i_port : i_port);
      end
    end

    assign port_due[p] = port_due_r[p];

    always_comb begin
      pick_offered[p] = 1'b0;
      held_offered[p] = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if (i_offer_valid[q] && i_offer_session[q] == sess_t'(pick_idx[p])) begin
          pick_offered[p] = 1'b1;
        end
        if (i_offer_valid[q] && i_offer_session[q] == pick_r[p]) begin
          held_offered[p] = 1'b1;
        end
      end
    end

    gsk_rr_arb #(
        .N(NUM_SESSIONS)
    ) u_pick_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (port_due[p]),
        .i_accept   (pick_accept[p]),
        .o_valid    (pick_valid[p]),
        .o_grant    (pick_one_hot[p]),
        .o_grant_idx(pick_idx[p])
    );

    // an offered session is kept while it is still due
    assign pick_hold[p] = offer_r[p] && !i_ack_grant[p] && still_due[p];

    // the arbiter may pass over a session whose segment is offered, because
    // that segment carries the acknowledgment
    assign pick_accept[p] = pick_valid[p] && !pick_hold[p];
    assign pick_load[p] = pick_accept[p] && !pick_offered[p];

    // The offer cannot be taken back, so the session is chosen again at the
    // grant. A pick that is no longer due gives way to any other due session
    // of the port. With none left the frame is void, and the MAC cancels it
    // before its start character.
    assign still_due[p] = port_due[p][pick_r[p]] && !held_offered[p];
    assign pick_usable[p] = pick_valid[p] && !pick_offered[p];
    assign chosen[p] = still_due[p] || !pick_usable[p] ? pick_r[p] : sess_t'(pick_idx[p]);
    assign o_ack_void[p] = !still_due[p] && !pick_usable[p];

    // once offered the class stays valid until granted
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_r[p] <= 1'b0;
        pick_r[p]  <= '0;
      end else begin
        offer_r[p] <= (offer_r[p] || pick_load[p]) && !i_ack_grant[p];
        if (pick_load[p]) begin
          pick_r[p] <= sess_t'(pick_idx[p]);
        end
      end
    end
  end

  assign o_pick = chosen;
  assign o_probe = probe_r;
  assign o_ack_req_valid = offer_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_r[p] && !i_ack_grant[p] |=> offer_r[p]);

    ack_grant_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_grant[p] |-> offer_r[p]);

    pick_index_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid[p] |-> pick_one_hot[p] == NUM_SESSIONS'(1) << pick_idx[p]);

    pick_on_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid[p] |-> i_port[pick_idx[p]] == 1'(p));

    ack_grant_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_grant[p] && !o_ack_void[p] |-> port_due[p][chosen[p]]);

    // ack_sent and rcv_nxt of a session not installed are stale, even
    // across a reset, and never lead to a pure ACK
    ack_grant_installed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_grant[p] && !o_ack_void[p] |-> i_installed[chosen[p]]);
  end

  no_due_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (due & stopped_r) == '0);

  no_due_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (due & held & ~pure_r) == '0);

  grants_on_own_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant_valid[0] && i_grant_valid[1] |-> i_grant[0].session != i_grant[1].session);
`endif

endmodule
