module gsk_sched_window
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_install_valid,
    input sess_t     i_install_session,
    // verilator lint_off UNUSEDSIGNAL
    // the install and the update carry fields for other units as well
    input sess_cfg_t i_install_cfg,

    input logic     i_wnd_upd_valid,
    input wnd_upd_t i_wnd_upd,
    // verilator lint_on UNUSEDSIGNAL

    input logic     [NUM_PORTS-1:0] i_issue_valid,
    input logic     [NUM_PORTS-1:0] i_issue_order,
    input sess_t    [NUM_PORTS-1:0] i_issue_session,
    input seq_t     [NUM_PORTS-1:0] i_issue_seq,
    input seg_len_t [NUM_PORTS-1:0] i_issue_len,

    input logic  [NUM_PORTS-1:0] i_rollback_valid,
    input sess_t [NUM_PORTS-1:0] i_rollback_session,
    input seq_t  [NUM_PORTS-1:0] i_rollback_seq,

    output logic                     o_upd_valid,
    output sess_t                    o_upd_session,
    output seq_t  [NUM_SESSIONS-1:0] o_issue_nxt,
    output seq_t  [NUM_SESSIONS-1:0] o_usable,
    output logic  [NUM_SESSIONS-1:0] o_token_ok
);

  localparam int REFILL_CYCLES = 64;
  localparam int REFILL_W = $clog2(REFILL_CYCLES);

  seq_t    [NUM_SESSIONS-1:0] edge_r;
  seq_t    [NUM_SESSIONS-1:0] issue_nxt_r;
  seq_t    [NUM_SESSIONS-1:0] usable_r;
  credit_t [NUM_SESSIONS-1:0] credit_r;
  token_t  [NUM_SESSIONS-1:0] rate_r;
  credit_t [NUM_SESSIONS-1:0] full_r;
  logic    [    REFILL_W-1:0] refill_r;
  seq_t    [   NUM_PORTS-1:0] issue_end;

  // install and window update, registered before they reach the sessions
  logic                       install_r;
  sess_t                      install_session_r;
  seq_t                       install_una_r;
  seq_t                       install_wnd_r;
  seq_t                       install_nxt_r;
  token_t                     install_rate_r;
  token_t                     install_burst_r;
  seq_t                       install_edge;
  seq_t                       update_edge;
  logic                       upd_r;
  logic    [   NUM_PORTS-1:0] spend_r;
  sess_t   [   NUM_PORTS-1:0] spend_session_r;
  sess_t                      upd_session_r;
  seq_t                       upd_una_r;
  seq_t                       upd_wnd_r;

  assign o_issue_nxt = issue_nxt_r;
  assign o_usable = usable_r;
  assign o_upd_valid = upd_r;
  assign o_upd_session = upd_session_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_r <= 1'b0;
      upd_r <= 1'b0;
      spend_r <= '0;
    end else begin
      install_r <= i_install_valid;
      upd_r <= i_wnd_upd_valid;
      spend_r <= i_issue_valid & i_issue_order;
    end
  end

  always_ff @(posedge i_clk) begin
    install_session_r <= i_install_session;
    install_una_r <= i_install_cfg.snd_una;
    install_wnd_r <= seq_t'(i_install_cfg.snd_wnd_raw) << i_install_cfg.snd_wscale;
    install_nxt_r <= i_install_cfg.snd_nxt;
    install_rate_r <= i_install_cfg.token_rate;
    install_burst_r <= i_install_cfg.token_burst;
    upd_session_r <= i_wnd_upd.session;
    spend_session_r <= i_issue_session;
    upd_una_r <= i_wnd_upd.snd_una;
    upd_wnd_r <= i_wnd_upd.snd_wnd;
  end

  assign install_edge = install_una_r + install_wnd_r;
  assign update_edge  = upd_una_r + upd_wnd_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_issue_end
    assign issue_end[p] = i_issue_seq[p] + seq_t'(i_issue_len[p]);
  end

  // right edge and issue_nxt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r      <= '0;
      issue_nxt_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (install_r && install_session_r == sess_t'(s)) begin
          edge_r[s]      <= install_edge;
          issue_nxt_r[s] <= install_nxt_r;
        end else begin
          if (upd_r && upd_session_r == sess_t'(s)) begin
            edge_r[s] <= update_edge;
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (i_issue_valid[p] && i_issue_session[p] == sess_t'(s)) begin
              issue_nxt_r[s] <= issue_end[p];
            end
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (i_rollback_valid[p] && i_rollback_session[p] == sess_t'(s)) begin
              issue_nxt_r[s] <= i_rollback_seq[p];
            end
          end
        end
      end
    end
  end

  // usable window, one cycle behind its operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        usable_r[s] <= edge_r[s] - issue_nxt_r[s];
      end
    end
  end

  // Credit is kept in sixty-fourths of a token. The token of an order is
  // taken a cycle after its grant, which is safe because the grant holds the
  // session's ready bit low for two cycles. An aborted order keeps it spent.
  // Session s is refilled when the refill count equals s modulo its period,
  // so the period stays 64 cycles whatever the number of sessions.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= '0;
      credit_r <= '0;
      rate_r   <= '0;
      full_r   <= '0;
    end else begin
      refill_r <= refill_r + 1'b1;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic [CREDIT_W:0] filled;
        filled = {1'b0, credit_r[s]};
        if (refill_r == REFILL_W'(s % REFILL_CYCLES)) begin
          filled = filled + (CREDIT_W + 1)'(rate_r[s]);
        end
        if (filled > {1'b0, full_r[s]}) begin
          filled = {1'b0, full_r[s]};
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (spend_r[p] && spend_session_r[p] == sess_t'(s) && filled >= (CREDIT_W + 1)'(TOKEN_ONE)) begin
            filled = filled - (CREDIT_W + 1)'(TOKEN_ONE);
          end
        end
        if (install_r && install_session_r == sess_t'(s)) begin
          credit_r[s] <= credit_t'(install_burst_r) << TOKEN_FRAC_W;
          rate_r[s]   <= install_rate_r;
          full_r[s]   <= credit_t'(install_burst_r) << TOKEN_FRAC_W;
        end else begin
          credit_r[s] <= credit_t'(filled);
        end
      end
    end
  end

  // a zero rate never refills
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      o_token_ok[s] = credit_r[s][CREDIT_W-1:TOKEN_FRAC_W] != '0;
    end
  end

`ifndef SYNTHESIS
  seq_t    [NUM_SESSIONS-1:0] snd_nxt_r;
  seq_t    [NUM_SESSIONS-1:0] uncommitted_r;
  logic    [NUM_SESSIONS-1:0] tracked_r;
  seq_t                       upd_nxt_r;

  logic                       install_past_r;
  logic    [    REFILL_W-1:0] refill_past_r;
  credit_t [NUM_SESSIONS-1:0] credit_past_r;

  always_ff @(posedge i_clk) begin
    upd_nxt_r <= i_wnd_upd.snd_nxt;
    install_past_r <= install_r;
    refill_past_r <= refill_r;
    credit_past_r <= credit_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
      snd_nxt_r <= '0;
      uncommitted_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        seq_t sent;
        seq_t bytes;
        sent  = (upd_r && upd_session_r == sess_t'(s)) ? upd_nxt_r : snd_nxt_r[s];
        bytes = uncommitted_r[s] - (sent - snd_nxt_r[s]);
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (i_issue_valid[p] && i_issue_session[p] == sess_t'(s)) begin
            bytes = bytes + seq_t'(i_issue_len[p]);
          end
          if (i_rollback_valid[p] && i_rollback_session[p] == sess_t'(s)) begin
            bytes = i_rollback_seq[p] - sent;
          end
        end
        snd_nxt_r[s] <= sent;
        uncommitted_r[s] <= bytes;
        if (install_r && install_session_r == sess_t'(s)) begin
          tracked_r[s] <= 1'b1;
          snd_nxt_r[s] <= install_nxt_r;
          uncommitted_r[s] <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    issue_nxt_is_snd_nxt_plus_uncommitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_r[s] |-> issue_nxt_r[s] == snd_nxt_r[s] + uncommitted_r[s]);

    credit_within_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[s] <= full_r[s]);

    // one refill of each session in every 64 cycles
    credit_rises_at_refill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !install_past_r && credit_r[s] > credit_past_r[s]
        |-> refill_past_r == REFILL_W'(s % REFILL_CYCLES));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    issue_at_issue_nxt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid[p] |-> i_issue_seq[p] == issue_nxt_r[i_issue_session[p]]);

    issued_order_had_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spend_r[p] && !install_r
        |-> credit_r[spend_session_r[p]] >= credit_t'(TOKEN_ONE));

    rollback_behind_issue_nxt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rollback_valid[p] |-> seq_lt(
        i_rollback_seq[p], issue_nxt_r[i_rollback_session[p]]
    ));
  end
`endif

endmodule
