module gsk_tcp_tx_select
  import gsk_pkg::*;
  import gsk_tcp_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,
    input logic      i_release_valid,
    input sess_t     i_release,

    input logic    [NUM_PORTS-1:0] i_commit_valid,
    input commit_t [NUM_PORTS-1:0] i_commit,

    input  logic     i_ack_evt_valid,
    output logic     o_ack_evt_ready,
    input  ack_evt_t i_ack_evt,

    // window event queue fill, now and after this cycle
    input logic [SEV_COUNT_W-1:0] i_sev_count,
    input logic [SEV_COUNT_W-1:0] i_sev_count_nxt,

    // event chosen for s0
    output logic         [NUM_PORTS-1:0] o_select_commit,
    output logic                         o_select_ack,
    output logic                         o_select_cmd,
    output logic                         o_select_release,
    output commit_t      [NUM_PORTS-1:0] o_commit,
    output ack_evt_t                     o_ack,
    output install_cmd_t                 o_cmd,
    output sess_t                        o_release
);

  localparam int CMD_W = $bits(install_cmd_t);

  // input holding
  install_cmd_t                 cmd_in;
  install_cmd_t                 cmd_head;
  logic                         cmd_in_ready;
  logic                         cmd_valid;
  logic                         cmd_pop;
  logic         [          1:0] cmd_count;
  logic                         release_in_ready;
  logic                         release_valid;
  sess_t                        release_head;
  logic         [          2:0] release_count;
  logic                         ack_valid_r;
  logic                         ack_valid_nxt;
  ack_evt_t                     ack_r;
  logic         [NUM_PORTS-1:0] commit_valid_r;
  logic         [NUM_PORTS-1:0] commit_valid_nxt;
  logic         [NUM_PORTS-1:0] commit_young_r;
  logic         [NUM_PORTS-1:0] commit_young_nxt;
  logic                         ack_blocked_r;
  logic                         sev_room_r;
  commit_t      [NUM_PORTS-1:0] commit_r;

  // selection
  logic         [NUM_PORTS-1:0] commit_ready;
  logic         [NUM_PORTS-1:0] select_commit;
  logic                         select_ack;
  logic                         select_cmd;
  logic                         select_release;
  logic                         sev_room;

  // input holding

  always_comb begin
    cmd_in.session = i_sess_cmd.session;
    cmd_in.port = i_sess_cmd.cfg.port;
    cmd_in.tuple = '{
        local_port: i_sess_cmd.cfg.local_port,
        remote_ip: i_sess_cmd.cfg.remote_ip,
        remote_port: i_sess_cmd.cfg.remote_port
    };
    cmd_in.snd_una = i_sess_cmd.cfg.snd_una;
    cmd_in.snd_nxt = i_sess_cmd.cfg.snd_nxt;
    cmd_in.snd_wnd_raw = i_sess_cmd.cfg.snd_wnd_raw;
    cmd_in.snd_wscale = i_sess_cmd.cfg.snd_wscale;
    cmd_in.rcv_nxt = i_sess_cmd.cfg.rcv_nxt;
  end

  // A remove leaves the session installed until the release, so only
  // installs enter the pipeline as commands.
  gsk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_cmd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL),
      .o_ready(cmd_in_ready),
      .i_data (cmd_in),
      .o_valid(cmd_valid),
      .i_ready(cmd_pop),
      .o_data (cmd_head),
      .o_count(cmd_count)
  );

  gsk_fifo #(
      .WIDTH($bits(sess_t)),
      .DEPTH(4)
  ) u_release_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_release_valid),
      .o_ready(release_in_ready),
      .i_data (i_release),
      .o_valid(release_valid),
      .i_ready(select_release),
      .o_data (release_head),
      .o_count(release_count)
  );

  // An ACK event that waits in ack_r is older than any commit queued after
  // it, so such a commit is held back until the ACK has gone.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      commit_ready[p] = commit_valid_r[p] && !(commit_young_r[p] && ack_valid_r);
    end
    select_commit[0] = commit_ready[0];
    select_commit[1] = commit_ready[1] && !commit_ready[0];
    select_ack = ack_valid_r && !(|commit_ready);
    select_cmd = cmd_valid && !ack_valid_r && !(|commit_ready);
    select_release = release_valid && !cmd_valid && !ack_valid_r && !(|commit_ready);
  end

  // an accepted ACK event must find room for its window event, so the
  // events still in the pipeline are counted against the queue
  assign sev_room = 32'(i_sev_count) <= SEV_DEPTH - SEV_IN_FLIGHT;

  // The ready leaves the unit, so its terms are registered: ack_blocked_r is
  // a waiting ACK event behind an older commit, and sev_room_r the room of
  // the window event queue, both formed from the next state.
  assign cmd_pop = select_cmd;
  assign o_ack_evt_ready = !ack_blocked_r && !cmd_valid && !release_valid && sev_room_r;

  always_comb begin
    ack_valid_nxt = ack_valid_r;
    commit_valid_nxt = commit_valid_r;
    commit_young_nxt = commit_young_r;
    // the waiting ACK event can leave while a new one is refused
    if (o_ack_evt_ready) begin
      ack_valid_nxt = i_ack_evt_valid;
    end else if (select_ack) begin
      ack_valid_nxt = 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_commit_valid[p]) begin
        commit_valid_nxt[p] = 1'b1;
        commit_young_nxt[p] = ack_valid_r && !select_ack;
      end else begin
        if (select_commit[p]) begin
          commit_valid_nxt[p] = 1'b0;
        end
        if (select_ack) begin
          commit_young_nxt[p] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
      commit_valid_r <= '0;
      commit_young_r <= '0;
      ack_blocked_r <= 1'b0;
      sev_room_r <= 1'b1;
    end else begin
      ack_valid_r <= ack_valid_nxt;
      commit_valid_r <= commit_valid_nxt;
      commit_young_r <= commit_young_nxt;
      ack_blocked_r <= ack_valid_nxt && |(commit_valid_nxt & ~commit_young_nxt);
      sev_room_r <= 32'(i_sev_count_nxt) <= SEV_DEPTH - SEV_IN_FLIGHT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ack_evt_ready && i_ack_evt_valid) begin
      ack_r <= i_ack_evt;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_commit_valid[p]) begin
        commit_r[p] <= i_commit[p];
      end
    end
  end

  // to s0

  assign o_select_commit = select_commit;
  assign o_select_ack = select_ack;
  assign o_select_cmd = select_cmd;
  assign o_select_release = select_release;
  assign o_commit = commit_r;
  assign o_ack = ack_r;
  assign o_cmd = cmd_head;
  assign o_release = release_head;

`ifndef SYNTHESIS
  logic [2:0] selected_count;

  assign selected_count = 3'(select_commit[0]) + 3'(select_commit[1]) + 3'(select_ack) +
      3'(select_cmd) + 3'(select_release);

  one_event_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) selected_count <= 3'd1);

  cmd_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL |-> cmd_in_ready);

  release_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> release_in_ready);

  release_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_valid == (release_count != '0));

  ack_ready_terms_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ack_evt_ready == ((!ack_valid_r || select_ack) && !cmd_valid && !release_valid && sev_room));

  cmd_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid == (cmd_count != '0));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_commit_check
    commit_never_overwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid[p] |-> !commit_valid_r[p] || select_commit[p]);
  end

  ack_evt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_valid_r && !select_ack |=> ack_valid_r && $stable(
      ack_r
  ));

  ack_evt_applied_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_ack && !(o_ack_evt_ready && i_ack_evt_valid) |=> !ack_valid_r);
`endif

endmodule
