module gsk_sched_session
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,

    input logic  i_sess_close_valid,
    input sess_t i_sess_close,
    input logic  i_halt_valid,
    input sess_t i_halt,
    input logic  i_release_valid,
    input sess_t i_release,

    // entries that leave a removed session: head actions, takeovers to
    // another session, commits and returned frames of taken entries
    input logic                            i_action_pop,
    input queue_t                          i_action_queue,
    input logic                            i_take_valid,
    input sess_t                           i_take_session,
    input logic                            i_take_head,
    input logic                            i_take_linked,
    input logic                            i_take_late,
    input logic    [   NUM_PORTS-1:0]      i_commit,
    input sess_t   [   NUM_PORTS-1:0]      i_commit_session,
    input logic    [   NUM_PORTS-1:0][1:0] i_drop,
    input sess_t   [   NUM_PORTS-1:0]      i_drop_session,
    input qlen_t   [NUM_SESSIONS-1:0]      i_queue_len,
    // queues that take returned nodes this cycle, not yet in the length
    input logic    [NUM_SESSIONS-1:0]      i_requeue,
    input flight_t [NUM_SESSIONS-1:0]      i_flight,

    output logic       [NUM_SESSIONS-1:0] o_installed,
    output logic       [NUM_SESSIONS-1:0] o_closing,
    output logic       [NUM_SESSIONS-1:0] o_draining,
    output logic       [NUM_SESSIONS-1:0] o_port,
    output ent_cnt_t   [NUM_SESSIONS-1:0] o_entry_cap,
    output block_cnt_t [NUM_SESSIONS-1:0] o_block_cap,
    output cyc_t       [NUM_SESSIONS-1:0] o_deadline,
    output logic                          o_cmd,
    output sess_t                         o_cmd_session
);

  logic       [NUM_SESSIONS-1:0] installed_r;
  logic       [NUM_SESSIONS-1:0] closing_r;
  logic       [NUM_SESSIONS-1:0] removing_r;
  logic       [NUM_SESSIONS-1:0] head_removed_r;
  qlen_t      [NUM_SESSIONS-1:0] drain_r;
  logic       [NUM_SESSIONS-1:0] port_r;
  ent_cnt_t   [NUM_SESSIONS-1:0] entry_cap_r;
  block_cnt_t [NUM_SESSIONS-1:0] block_cap_r;
  cyc_t       [NUM_SESSIONS-1:0] deadline_r;
  qlen_t      [NUM_SESSIONS-1:0] gone;
  logic                          install;
  logic                          remove;
  logic                          cmd_r;
  sess_t                         cmd_session_r;

  assign install = i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL;
  assign remove = i_sess_cmd_valid && i_sess_cmd.op == SCMD_REMOVE;

  assign o_installed = installed_r;
  assign o_closing = closing_r;
  assign o_port = port_r;
  assign o_entry_cap = entry_cap_r;
  assign o_block_cap = block_cap_r;
  assign o_deadline = deadline_r;
  assign o_cmd = cmd_r;
  assign o_cmd_session = cmd_session_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= 1'b0;
    end else begin
      cmd_r <= i_sess_cmd_valid;
    end
    cmd_session_r <= i_sess_cmd.session;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r <= '0;
      closing_r <= '0;
      removing_r <= '0;
      head_removed_r <= '0;
      drain_r <= '0;
      port_r <= '0;
      entry_cap_r <= '0;
      block_cap_r <= '0;
      deadline_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (drain_r[s] != '0) begin
          drain_r[s] <= drain_r[s] - gone[s];
        end
        if ((i_sess_close_valid && i_sess_close == sess_t'(s))
            || (i_halt_valid && i_halt == sess_t'(s))) begin
          closing_r[s] <= 1'b1;
        end
        if (i_release_valid && i_release == sess_t'(s)) begin
          installed_r[s] <= 1'b0;
          removing_r[s]  <= 1'b0;
        end

        // A head reached while the removal is in progress keeps that outcome
        // after the release. One reached later finds the session uninstalled.
        head_removed_r[s] <= (removing_r[s] && !(i_release_valid && i_release == sess_t'(s)))
            || ((removing_r[s] || head_removed_r[s]) && (i_queue_len[s] != '0 || i_requeue[s])
                && !(i_action_pop && i_action_queue == queue_t'(s))
                && !(i_take_valid && i_take_head && i_take_session == sess_t'(s)));

        if (i_sess_cmd_valid && i_sess_cmd.session == sess_t'(s)) begin
          if (install) begin
            installed_r[s] <= 1'b1;
            closing_r[s] <= 1'b0;
            head_removed_r[s] <= 1'b0;
            port_r[s] <= i_sess_cmd.cfg.port;
            entry_cap_r[s] <= i_sess_cmd.cfg.entry_cap;
            block_cap_r[s] <= i_sess_cmd.cfg.block_cap;
            deadline_r[s] <= i_sess_cmd.cfg.deadline;
          end else if (remove) begin
            removing_r[s] <= 1'b1;
            drain_r[s] <= i_queue_len[s] + qlen_t'(i_flight[s]) - gone[s];
          end
        end
      end
    end
  end

  // Entries counted in the drain that leave each session this cycle. A taken
  // entry with its frame still at a port stays counted until that frame
  // commits or comes back and is not put on the queue, because the frame
  // stays in flight for the old session whether the take came before the
  // remove or after it. An entry that joined after the remove is not counted.
  always_comb begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      gone[s] = qlen_t'(i_action_pop && i_action_queue == queue_t'(s))
          + qlen_t'(i_take_valid && i_take_linked && !i_take_late && i_take_session == sess_t'(s));
      for (int p = 0; p < NUM_PORTS; p++) begin
        gone[s] = gone[s] + qlen_t'(i_commit[p] && i_commit_session[p] == sess_t'(s))
            + (i_drop_session[p] == sess_t'(s) ? qlen_t'(i_drop[p]) : '0);
      end
      o_draining[s] = removing_r[s] || head_removed_r[s] || drain_r[s] != '0;
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_check
    drain_never_wraps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r[s] != '0 |-> gone[s] <= drain_r[s]);

    // every counted entry is still queued or has a frame in flight
    drain_within_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(drain_r[s]) <= int'(i_queue_len[s]) + int'(i_flight[s]));

    removal_keeps_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) removing_r[s] |-> installed_r[s]);
  end
`endif

endmodule
