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
    input sess_t    [NUM_PORTS-1:0] i_issue_session,
    input seg_len_t [NUM_PORTS-1:0] i_issue_len,

    input logic     [NUM_PORTS-1:0] i_rollback_valid,
    input sess_t    [NUM_PORTS-1:0] i_rollback_session,
    input seq_t     [NUM_PORTS-1:0] i_rollback_seq,
    input seg_len_t [NUM_PORTS-1:0] i_rollback_len,

    input logic  [NUM_PORTS-1:0] i_take_valid,
    input sess_t [NUM_PORTS-1:0] i_take_session,

    output seq_t [NUM_SESSIONS-1:0] o_issue_nxt,
    output seq_t [NUM_SESSIONS-1:0] o_usable,
    output logic [NUM_SESSIONS-1:0] o_token_ok
);

  seq_t   [NUM_SESSIONS-1:0] edge_r;
  seq_t   [NUM_SESSIONS-1:0] issue_nxt_r;
  seq_t   [NUM_SESSIONS-1:0] usable_r;
  token_t [NUM_SESSIONS-1:0] tokens_r;
  token_t [NUM_SESSIONS-1:0] rate_r;
  token_t [NUM_SESSIONS-1:0] burst_r;
  sess_t                     sweep_r;
  seq_t                      install_edge;
  seq_t                      update_edge;
  seq_t   [   NUM_PORTS-1:0] issue_end;

  assign o_issue_nxt = issue_nxt_r;
  assign o_usable = usable_r;

  assign install_edge = i_install_cfg.snd_una
      + (seq_t'(i_install_cfg.snd_wnd_raw) << i_install_cfg.snd_wscale);
  assign update_edge = i_wnd_upd.snd_una + i_wnd_upd.snd_wnd;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_issue_end
    assign issue_end[p] = issue_nxt_r[i_issue_session[p]] + seq_t'(i_issue_len[p]);
  end

  // right edge and issue_nxt
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r      <= '0;
      issue_nxt_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (i_install_valid && i_install_session == sess_t'(s)) begin
          edge_r[s]      <= install_edge;
          issue_nxt_r[s] <= i_install_cfg.snd_nxt;
        end else begin
          if (i_wnd_upd_valid && i_wnd_upd.session == sess_t'(s)) begin
            edge_r[s] <= update_edge;
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (i_issue_valid[p] && i_issue_session[p] == sess_t'(s)) begin
              issue_nxt_r[s] <= issue_end[p];
            end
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

  // token buckets, refilled one session a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r  <= '0;
      tokens_r <= '0;
      rate_r   <= '0;
      burst_r  <= '0;
    end else begin
      sweep_r <= sweep_r + 1'b1;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic [TOKEN_W:0] filled;
        logic             take;
        filled = {1'b0, tokens_r[s]};
        if (sweep_r == sess_t'(s)) begin
          filled = filled + (TOKEN_W + 1)'(rate_r[s]);
          if (filled > (TOKEN_W + 1)'(burst_r[s])) begin
            filled = (TOKEN_W + 1)'(burst_r[s]);
          end
        end
        take = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          take = take || (i_take_valid[p] && i_take_session[p] == sess_t'(s));
        end
        if (take && filled != '0) begin
          filled = filled - 1'b1;
        end
        if (i_install_valid && i_install_session == sess_t'(s)) begin
          tokens_r[s] <= i_install_cfg.token_burst;
          rate_r[s]   <= i_install_cfg.token_rate;
          burst_r[s]  <= i_install_cfg.token_burst;
        end else begin
          tokens_r[s] <= token_t'(filled);
        end
      end
    end
  end

  // a zero rate turns the throttle off
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      o_token_ok[s] = rate_r[s] == '0 || tokens_r[s] != '0;
    end
  end

`ifndef SYNTHESIS
  seq_t [NUM_SESSIONS-1:0] snd_nxt_r;
  seq_t [NUM_SESSIONS-1:0] uncommitted_r;
  logic [NUM_SESSIONS-1:0] tracked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r <= '0;
      snd_nxt_r <= '0;
      uncommitted_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        seq_t bytes;
        bytes = uncommitted_r[s];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (i_issue_valid[p] && i_issue_session[p] == sess_t'(s)) begin
            bytes = bytes + seq_t'(i_issue_len[p]);
          end
          if (i_rollback_valid[p] && i_rollback_session[p] == sess_t'(s)) begin
            bytes = bytes - seq_t'(i_rollback_len[p]);
          end
        end
        if (i_wnd_upd_valid && i_wnd_upd.session == sess_t'(s)) begin
          bytes = bytes - (i_wnd_upd.snd_nxt - snd_nxt_r[s]);
          snd_nxt_r[s] <= i_wnd_upd.snd_nxt;
        end
        uncommitted_r[s] <= bytes;
        if (i_install_valid && i_install_session == sess_t'(s)) begin
          tracked_r[s] <= 1'b1;
          snd_nxt_r[s] <= i_install_cfg.snd_nxt;
          uncommitted_r[s] <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    issue_nxt_is_snd_nxt_plus_uncommitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tracked_r[s] |-> issue_nxt_r[s] == snd_nxt_r[s] + uncommitted_r[s]);

    tokens_within_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tokens_r[s] <= burst_r[s]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    rollback_by_exact_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rollback_valid[p] |->
        issue_nxt_r[i_rollback_session[p]] == i_rollback_seq[p] + seq_t'(i_rollback_len[p]));

  end
`endif

endmodule
