module gsk_tcp_tx_event
  import gsk_pkg::*;
  import gsk_tcp_tx_pkg::*;
#(
    parameter int SESSIONS = NUM_SESSIONS
) (
    input logic i_clk,
    input logic i_rst_n,

    input ip_addr_t [NUM_PORTS-1:0] i_local_ip,
    input logic     [          7:0] i_ip_ttl,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,
    input logic      i_release_valid,
    input sess_t     i_release,

    input logic    [NUM_PORTS-1:0] i_commit_valid,
    input commit_t [NUM_PORTS-1:0] i_commit,

    input  logic     i_ack_evt_valid,
    output logic     o_ack_evt_ready,
    input  ack_evt_t i_ack_evt,

    output logic     o_wnd_upd_valid,
    output wnd_upd_t o_wnd_upd,
    output logic     o_dupack_valid,
    output sess_t    o_dupack,

    output logic      o_sess_evt_valid,
    input  logic      i_sess_evt_ready,
    output sess_evt_t o_sess_evt,

    // session fields for the header and ack-due logic
    output logic                      o_install_valid,
    output install_t                  o_install,
    output logic                      o_force_valid,
    output sess_t                     o_force,
    output logic       [SESSIONS-1:0] o_installed,
    output logic       [SESSIONS-1:0] o_port,
    output tuple_t     [SESSIONS-1:0] o_tuple,
    output base_sums_t [SESSIONS-1:0] o_base,
    output seq_t       [SESSIONS-1:0] o_snd_una,

    input  logic                       i_rd_valid,
    input  sess_t                      i_rd_session,
    input  seq_t        [SESSIONS-1:0] i_ack_sent,
    output sess_state_t                o_rd_state,

    output logic [CST_COUNT-1:0] o_stat
);

  typedef enum logic [1:0] {
    EV_ACK     = 2'd0,
    EV_COMMIT  = 2'd1,
    EV_INSTALL = 2'd2,
    EV_REMOVE  = 2'd3
  } event_kind_e;

  // fields are shared between kinds, see the s0 mux
  typedef struct packed {
    event_kind_e kind;
    sess_t       session;
    logic        installed;
    logic        bare;
    seq_t        seq;
    seq_t        ack;
    seq_t        wnd;
  } event_t;

  typedef struct packed {
    logic       port;
    tuple_t     tuple;
    logic [3:0] wscale;
    seq_t       snd_nxt;
    seq_t       rcv_nxt;
  } install_fields_t;

  localparam int ADDR_W = $clog2(SESSIONS);
  localparam int STATE_W = $bits(snd_state_t);

  // per-session flops
  logic            [   SESSIONS-1:0]      installed_r;
  logic            [   SESSIONS-1:0]      back_r;
  logic            [   SESSIONS-1:0]      port_r;
  logic            [   SESSIONS-1:0][3:0] wscale_r;
  seq_t            [   SESSIONS-1:0]      snd_nxt_r;
  tuple_t          [   SESSIONS-1:0]      tuple_r;
  base_sums_t      [   SESSIONS-1:0]      base_r;

  // s0 select
  logic            [  NUM_PORTS-1:0]      select_commit;
  logic                                   select_ack;
  logic                                   select_cmd;
  logic                                   select_release;
  commit_t         [  NUM_PORTS-1:0]      commit_held;
  ack_evt_t                               ack_held;
  install_cmd_t                           cmd_head;
  sess_t                                  release_head;
  logic                                   s0_valid;
  event_t                                 s0_event;
  install_fields_t                        s0_install;
  logic                                   s0_installed;
  logic            [            3:0]      s0_wscale;
  // s1 compare
  logic                                   s1_valid;
  event_t                                 s1_event;
  install_fields_t                        s1_install;
  snd_state_t                             ram_rdata;
  snd_state_t                             state;
  seq_t                                   snd_nxt;
  logic                                   from_s2_r;
  logic                                   from_fwd_r;
  snd_state_t                             fwd_state_r;
  logic                                   is_ack;
  logic                                   ack_old;
  logic                                   ack_ahead;
  logic                                   ack_in_range;
  logic                                   una_advance;
  logic                                   wnd_take;
  logic                                   dup_ack;
  seq_t                                   new_right;
  logic                                   right_same;
  logic                                   right_behind;
  logic                                   edge_back;
  logic                                   same_update;
  logic                                   window_take;
  logic                                   keep_edge;
  ip_addr_t        [  NUM_PORTS-1:0]      local_ip_r;
  logic            [            7:0]      ip_ttl_r;
  ip_addr_t                               s1_local_ip;
  logic            [           18:0]      ip_sum;
  logic            [           18:0]      tcp_sum;

  // s2 apply
  logic                                   s2_valid;
  event_t                                 s2_event;
  install_fields_t                        s2_install;
  snd_state_t                             s2_state;
  seq_t                                   s2_snd_nxt;
  logic                                   s2_is_ack;
  logic                                   s2_ack_old;
  logic                                   s2_ack_ahead;
  logic                                   s2_una_advance;
  logic                                   s2_wnd_take;
  seq_t                                   s2_new_right;
  logic                                   s2_right_same;
  logic                                   s2_right_behind;
  logic                                   s2_shrink;
  logic                                   s2_keep_edge;
  logic            [           18:0]      s2_ip_sum;
  logic            [           18:0]      s2_tcp_sum;
  logic                                   changed;
  logic                                   s2_dup_ack;
  snd_state_t                             state_new;
  seq_t                                   snd_nxt_new;
  logic                                   state_write;
  logic                                   nxt_write;
  logic                                   unused_s2_bits;

  // window event queue fill
  logic            [SEV_COUNT_W-1:0]      sev_count;
  logic            [SEV_COUNT_W-1:0]      sev_count_nxt;

  // input holding and selection
  gsk_tcp_tx_select u_select (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sess_cmd_valid(i_sess_cmd_valid),
      .i_sess_cmd      (i_sess_cmd),
      .i_release_valid (i_release_valid),
      .i_release       (i_release),
      .i_commit_valid  (i_commit_valid),
      .i_commit        (i_commit),
      .i_ack_evt_valid (i_ack_evt_valid),
      .o_ack_evt_ready (o_ack_evt_ready),
      .i_ack_evt       (i_ack_evt),
      .i_sev_count     (sev_count),
      .i_sev_count_nxt (sev_count_nxt),
      .o_select_commit (select_commit),
      .o_select_ack    (select_ack),
      .o_select_cmd    (select_cmd),
      .o_select_release(select_release),
      .o_commit        (commit_held),
      .o_ack           (ack_held),
      .o_cmd           (cmd_head),
      .o_release       (release_head)
  );

  // s0: pick one event, read its state

  assign s0_valid = (|select_commit) || select_ack || select_cmd || select_release;

  // installs and removes in s1 and s2 have not reached the flops yet
  always_comb begin
    s0_installed = installed_r[ack_held.session];
    s0_wscale = wscale_r[ack_held.session];
    if (s2_valid && s2_event.session == ack_held.session) begin
      if (s2_event.kind == EV_INSTALL) begin
        s0_installed = 1'b1;
        s0_wscale = s2_install.wscale;
      end else if (s2_event.kind == EV_REMOVE) begin
        s0_installed = 1'b0;
      end
    end
    if (s1_valid && s1_event.session == ack_held.session) begin
      if (s1_event.kind == EV_INSTALL) begin
        s0_installed = 1'b1;
        s0_wscale = s1_install.wscale;
      end else if (s1_event.kind == EV_REMOVE) begin
        s0_installed = 1'b0;
      end
    end
  end

  always_comb begin
    s0_event   = '0;
    s0_install = '0;
    if (select_commit[0] || select_commit[1]) begin
      s0_event.kind = EV_COMMIT;
      s0_event.session = select_commit[0] ? commit_held[0].session : commit_held[1].session;
      s0_event.seq = select_commit[0] ? commit_held[0].seq : commit_held[1].seq;
      s0_event.ack = select_commit[0] ? commit_held[0].seq_end : commit_held[1].seq_end;
    end else if (select_ack) begin
      s0_event.kind = EV_ACK;
      s0_event.session = ack_held.session;
      s0_event.installed = s0_installed;
      s0_event.bare = ack_held.len == '0 && !ack_held.flags[TCP_SYN] && !ack_held.flags[TCP_FIN];
      s0_event.seq = ack_held.seq;
      s0_event.ack = ack_held.ack;
      s0_event.wnd = scale_window(ack_held.wnd_raw, s0_wscale);
    end else if (select_release) begin
      s0_event.kind = EV_REMOVE;
      s0_event.session = release_head;
    end else begin
      s0_event.kind = EV_INSTALL;
      s0_event.session = cmd_head.session;
      s0_event.seq = cmd_head.rcv_nxt - 1'b1;
      s0_event.ack = cmd_head.snd_una;
      s0_event.wnd = scale_window(cmd_head.snd_wnd_raw, cmd_head.snd_wscale);
      s0_install.port = cmd_head.port;
      s0_install.tuple = cmd_head.tuple;
      s0_install.wscale = cmd_head.snd_wscale;
      s0_install.snd_nxt = cmd_head.snd_nxt;
      s0_install.rcv_nxt = cmd_head.rcv_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_event   <= s0_event;
      s1_install <= s0_install;
    end
  end

  // forwarding selects for s1, decided while the events move up a stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      from_s2_r  <= 1'b0;
      from_fwd_r <= 1'b0;
    end else begin
      from_s2_r  <= s1_valid && s1_event.session == s0_event.session;
      from_fwd_r <= s2_valid && s2_event.session == s0_event.session;
    end
  end

  gsk_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (state_write),
      .i_wr_addr(ADDR_W'(s2_event.session)),
      .i_wr_data(state_new),
      .i_rd_en  (s0_valid),
      .i_rd_addr(ADDR_W'(s0_event.session)),
      .o_rd_data(ram_rdata)
  );

  // s1: compare against the state as the older events leave it

  // The event in s2 writes the ram at the end of this cycle and the one
  // before it wrote the ram in the cycle of our read, so both are forwarded.
  // Their state is forwarded whether it changed or not, which keeps the
  // selects registered.
  always_comb begin
    if (from_s2_r) begin
      state = state_new;
    end else if (from_fwd_r) begin
      state = fwd_state_r;
    end else begin
      state = ram_rdata;
    end
  end

  assign snd_nxt = from_s2_r ? snd_nxt_new : snd_nxt_r[s1_event.session];

  assign is_ack = s1_valid && s1_event.kind == EV_ACK && s1_event.installed;
  assign ack_old = seq_before(s1_event.ack, state.una);
  assign ack_ahead = seq_before(snd_nxt, s1_event.ack);
  assign ack_in_range = is_ack && !ack_old && !ack_ahead;
  assign una_advance = ack_in_range && s1_event.ack != state.una;
  assign wnd_take = ack_in_range && (seq_before(
      state.wl1, s1_event.seq
  ) || (state.wl1 == s1_event.seq && (state.wl2 == s1_event.ack || seq_before(
      state.wl2, s1_event.ack
  ))));
  // with the acknowledgment at snd_una, an equal right edge is an equal window
  assign new_right = prefix_add(s1_event.ack, s1_event.wnd, 1'b0);
  assign right_same = new_right == state.right;
  assign dup_ack = ack_in_range && s1_event.bare && s1_event.ack == state.una && right_same &&
      snd_nxt != state.una;

  // The right edge moves back only for an update newer than the last one
  // taken. The same sequence and acknowledgment with a smaller window is an
  // older update overtaken by a newer one, and is left alone.
  assign edge_back = seq_before(new_right, state.right);
  assign right_behind = seq_before(state.right, s1_event.ack);
  assign same_update = s1_event.seq == state.wl1 && s1_event.ack == state.wl2;
  assign window_take = wnd_take && !(edge_back && same_update);
  assign keep_edge = una_advance && !window_take;

  // Base sums of an install, from the port's address and the ttl. Both are
  // registered here because they come straight from the host registers and
  // the sums take most of the cycle.
  always_ff @(posedge i_clk) begin
    local_ip_r <= i_local_ip;
    ip_ttl_r   <= i_ip_ttl;
  end

  assign s1_local_ip = local_ip_r[s1_install.port];
  assign ip_sum = 19'h04500 + 19'h04000 + {3'd0, ip_ttl_r, 8'd6} +
      {3'd0, s1_local_ip[31:16]} + {3'd0, s1_local_ip[15:0]} +
      {3'd0, s1_install.tuple.remote_ip[31:16]} + {3'd0, s1_install.tuple.remote_ip[15:0]};
  assign tcp_sum = {3'd0, s1_local_ip[31:16]} + {3'd0, s1_local_ip[15:0]} +
      {3'd0, s1_install.tuple.remote_ip[31:16]} + {3'd0, s1_install.tuple.remote_ip[15:0]} +
      19'd6 + {3'd0, s1_install.tuple.local_port} + {3'd0, s1_install.tuple.remote_port};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_is_ack <= 1'b0;
      s2_ack_old <= 1'b0;
      s2_ack_ahead <= 1'b0;
      s2_una_advance <= 1'b0;
      s2_wnd_take <= 1'b0;
      s2_shrink <= 1'b0;
      s2_keep_edge <= 1'b0;
      s2_dup_ack <= 1'b0;
    end else begin
      s2_is_ack <= is_ack;
      s2_ack_old <= is_ack && ack_old;
      s2_ack_ahead <= is_ack && !ack_old && ack_ahead;
      s2_una_advance <= una_advance;
      s2_wnd_take <= window_take;
      s2_shrink <= window_take && edge_back;
      s2_keep_edge <= keep_edge;
      s2_dup_ack <= dup_ack;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_event <= s1_event;
      s2_install <= s1_install;
      s2_state <= state;
      s2_snd_nxt <= snd_nxt;
      s2_new_right <= new_right;
      s2_right_same <= right_same;
      s2_right_behind <= right_behind;
      s2_ip_sum <= ip_sum;
      s2_tcp_sum <= tcp_sum;
    end
  end

  // s2: apply the event

  assign unused_s2_bits = ^{s2_event.installed, s2_event.bare, s2_event.wnd};

  always_comb begin
    changed = 1'b0;
    if (s2_valid) begin
      case (s2_event.kind)
        EV_ACK:     changed = s2_una_advance || (s2_wnd_take && !s2_right_same);
        EV_COMMIT:  changed = s2_event.ack != s2_snd_nxt;
        EV_INSTALL: changed = 1'b1;
        default:    ;
      endcase
    end
  end

  // The new state is formed whether or not s2 holds an event, and only the
  // write enables look at s2_valid. That keeps the valid bit, which has a
  // large fanout, off the data paths into s3 and the forwarding mux.
  always_comb begin
    state_new   = s2_state;
    snd_nxt_new = s2_snd_nxt;
    case (s2_event.kind)
      EV_ACK: begin
        if (s2_una_advance) begin
          state_new.una = s2_event.ack;
        end
        if (s2_wnd_take) begin
          state_new.right = s2_new_right;
          state_new.wl1   = s2_event.seq;
          state_new.wl2   = s2_event.ack;
        end else if (s2_keep_edge && s2_right_behind) begin
          // an edge kept behind the new snd_una closes the window
          state_new.right = s2_event.ack;
        end
      end
      EV_COMMIT: snd_nxt_new = s2_event.ack;
      EV_INSTALL: begin
        state_new.una = s2_event.ack;
        state_new.right = s2_new_right;
        state_new.wl1 = s2_event.seq;
        state_new.wl2 = s2_event.ack;
        snd_nxt_new = s2_install.snd_nxt;
      end
      default:   ;
    endcase
  end

  assign state_write = s2_valid && (s2_event.kind == EV_INSTALL ||
      (s2_event.kind == EV_ACK && (s2_una_advance || s2_wnd_take)));
  assign nxt_write = s2_valid && (s2_event.kind == EV_INSTALL || s2_event.kind == EV_COMMIT);

  always_ff @(posedge i_clk) begin
    fwd_state_r <= state_new;
  end

  // session flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r <= '0;
      back_r <= '0;
    end else if (s2_valid) begin
      case (s2_event.kind)
        EV_INSTALL: begin
          installed_r[s2_event.session] <= 1'b1;
          back_r[s2_event.session] <= 1'b0;
        end
        EV_REMOVE: installed_r[s2_event.session] <= 1'b0;
        EV_ACK: begin
          if (s2_shrink) begin
            back_r[s2_event.session] <= 1'b1;
          end
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (nxt_write) begin
      snd_nxt_r[s2_event.session] <= snd_nxt_new;
    end
    if (s2_valid && s2_event.kind == EV_INSTALL) begin
      port_r[s2_event.session]   <= s2_install.port;
      wscale_r[s2_event.session] <= s2_install.wscale;
      tuple_r[s2_event.session]  <= s2_install.tuple;
      base_r[s2_event.session]   <= '{ip: csum_fold19(s2_ip_sum), tcp: csum_fold19(s2_tcp_sum)};
    end
  end

  assign o_installed = installed_r;
  assign o_port = port_r;
  assign o_tuple = tuple_r;
  assign o_base = base_r;

  assign o_install_valid = s2_valid && s2_event.kind == EV_INSTALL;
  assign o_install = '{
          session: s2_event.session,
          snd_nxt: s2_install.snd_nxt,
          rcv_nxt: s2_install.rcv_nxt
      };

  // s3 onwards, window events and readback
  gsk_tcp_tx_announce #(
      .SESSIONS(SESSIONS)
  ) u_announce (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_changed       (changed),
      .i_dup_ack       (s2_dup_ack),
      .i_state_write   (state_write),
      .i_nxt_write     (nxt_write),
      .i_una_advance   (s2_una_advance),
      .i_shrink        (s2_shrink),
      .i_session       (s2_event.session),
      .i_seq           (s2_event.seq),
      .i_ack           (s2_event.ack),
      .i_state         (state_new),
      .i_snd_nxt       (snd_nxt_new),
      .o_wnd_upd_valid (o_wnd_upd_valid),
      .o_wnd_upd       (o_wnd_upd),
      .o_dupack_valid  (o_dupack_valid),
      .o_dupack        (o_dupack),
      .o_sess_evt_valid(o_sess_evt_valid),
      .i_sess_evt_ready(i_sess_evt_ready),
      .o_sess_evt      (o_sess_evt),
      .o_sev_count     (sev_count),
      .o_sev_count_nxt (sev_count_nxt),
      .o_snd_una       (o_snd_una),
      .i_rd_valid      (i_rd_valid),
      .i_rd_session    (i_rd_session),
      .i_installed     (installed_r),
      .i_ack_sent      (i_ack_sent),
      .o_rd_state      (o_rd_state)
  );

  // outputs from s2, registered

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_force_valid <= 1'b0;
      o_stat <= '0;
    end else begin
      o_force_valid <= s2_ack_ahead;
      o_stat <= '0;
      o_stat[CST_ACK_EVT] <= s2_valid && s2_event.kind == EV_ACK;
      o_stat[CST_ACK_OLD] <= s2_ack_old;
      o_stat[CST_ACK_AHEAD] <= s2_ack_ahead;
      o_stat[CST_DUP_ACK] <= s2_dup_ack;
      o_stat[CST_WND_UPD] <= s2_wnd_take;
      o_stat[CST_WND_BACK] <= s2_shrink;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_is_ack) begin
      o_force <= s2_event.session;
    end
  end

`ifndef SYNTHESIS
  commit_starts_at_snd_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid && s1_event.kind == EV_COMMIT |-> s1_event.seq == snd_nxt);

  nxt_within_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wnd_upd_valid && !back_r[o_wnd_upd.session] |->
      seq_le(
      o_wnd_upd.snd_nxt, o_wnd_upd.snd_una + o_wnd_upd.snd_wnd
  ));

  // Send window of every state the pipeline writes. The right edge moves back
  // only when the peer shrinks its window in a newer update, and then snd_nxt
  // can stay above it, though never above the highest edge the session has
  // held since its install.
  seq_t [SESSIONS-1:0] edge_max_r;
  logic [SESSIONS-1:0] shrunk_r;
  logic                window_write;
  logic                shrunk_new;
  seq_t                edge_max_new;

  assign window_write = state_write || nxt_write;
  assign shrunk_new = s2_event.kind != EV_INSTALL && (shrunk_r[s2_event.session] || s2_shrink);
  assign edge_max_new = s2_event.kind == EV_INSTALL || seq_lt(
      edge_max_r[s2_event.session], state_new.right
  ) ? state_new.right : edge_max_r[s2_event.session];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shrunk_r <= '0;
    end else if (window_write) begin
      shrunk_r[s2_event.session] <= shrunk_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_write) begin
      edge_max_r[s2_event.session] <= edge_max_new;
    end
  end

  send_una_not_above_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_write |-> seq_le(
      state_new.una, snd_nxt_new
  ));

  send_window_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_write |-> seq_le(
      state_new.una, state_new.right
  ));

  send_nxt_within_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_write |-> seq_le(
      snd_nxt_new, state_new.right
  ) || (shrunk_new && seq_le(
      snd_nxt_new, edge_max_new
  )));

  edge_held_until_shrink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_write && !shrunk_new |-> edge_max_new == state_new.right);

  commit_moves_only_snd_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid && s2_event.kind == EV_COMMIT |->
      !state_write && snd_nxt_new == s2_event.ack && state_new == s2_state);

  snd_nxt_moves_only_by_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nxt_write |-> s2_event.kind inside {EV_COMMIT, EV_INSTALL});

  edge_never_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid && s2_event.kind == EV_ACK && state_write && !s2_shrink |->
      seq_le(
      s2_state.right, state_new.right
  ));

  dupack_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_dup_ack |-> !changed);

  seq_compare_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_ack |-> ack_old == seq_lt(
      s1_event.ack, state.una
  ) && ack_ahead == seq_lt(
      snd_nxt, s1_event.ack
  ));

`endif

endmodule
