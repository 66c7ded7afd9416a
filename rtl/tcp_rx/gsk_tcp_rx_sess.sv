module gsk_tcp_rx_sess
  import gsk_pkg::*;
  import gsk_tcp_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        [NUM_PORTS-1:0] i_desc_valid,
    output logic        [NUM_PORTS-1:0] o_desc_ready,
    input  frame_desc_t [NUM_PORTS-1:0] i_desc,

    output logic    [NUM_PORTS-1:0] o_action_valid,
    input  logic    [NUM_PORTS-1:0] i_action_ready,
    output action_t                 o_action,

    input logic      i_sess_cmd_valid,
    input sess_cmd_t i_sess_cmd,

    input logic     i_wnd_upd_valid,
    input wnd_upd_t i_wnd_upd,

    input logic  i_halt_valid,
    input sess_t i_halt,
    input logic  i_release_valid,
    input sess_t i_release,

    output logic                              o_ack_evt_valid,
    input  logic                              i_ack_evt_ready,
    output ack_evt_t                          o_ack_evt,
    output logic                              o_ack_force_valid,
    output sess_t                             o_ack_force,
    output seq_t     [NUM_SESSIONS-1:0]       o_rcv_nxt,
    output logic     [NUM_SESSIONS-1:0][15:0] o_rcv_wnd,

    output logic  o_sess_close_valid,
    output sess_t o_sess_close,

    output logic      o_sess_evt_valid,
    input  logic      i_sess_evt_ready,
    output sess_evt_t o_sess_evt,

    input logic [15:0] i_pay_space,
    input logic        i_pay_push,

    output logic [NUM_PORTS-1:0][RST_COUNT-1:0] o_stat
);

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int WORDS_W = SEG_LEN_W - 1;
  localparam int SPACE_W = 17;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MATCH,
    ST_SELECT,
    ST_COMPARE,
    ST_DECIDE,
    ST_ACT
  } state_e;

  typedef logic [WORDS_W-1:0] words_t;

  // session table, flops for what is compared or exported in parallel
  logic           [NUM_SESSIONS-1:0]       valid_r;
  logic           [NUM_SESSIONS-1:0]       halted_r;
  logic           [NUM_SESSIONS-1:0]       port_r;
  logic           [NUM_SESSIONS-1:0][15:0] local_port_r;
  ip_addr_t       [NUM_SESSIONS-1:0]       remote_ip_r;
  logic           [NUM_SESSIONS-1:0][15:0] remote_port_r;
  seq_t           [NUM_SESSIONS-1:0]       rcv_nxt_r;
  logic           [NUM_SESSIONS-1:0][15:0] rcv_wnd_r;

  // snd_nxt shadow and window scale, read for the selected session
  logic                                    install;
  seq_t                                    sel_snd_nxt;
  logic           [             3:0]       wscale_rd_data;

  state_e                                  state_r;
  logic           [      PORT_W-1:0]       last_port_r;
  logic           [      PORT_W-1:0]       seg_port_r;
  frame_desc_t                             seg_r;
  logic           [      PORT_W-1:0]       pick_port;
  logic                                    pick_valid;
  logic                                    restart;

  // lookup
  logic           [NUM_SESSIONS-1:0]       match;
  logic           [NUM_SESSIONS-1:0]       below;
  logic           [NUM_SESSIONS-1:0]       match_r;
  logic                                    hit_r;
  sess_t                                   sel_r;
  sess_t                                   sel_index;
  seq_t                                    sel_rcv_nxt_r;
  logic           [            15:0]       sel_wnd_r;
  logic                                    sel_halted_r;
  seq_t                                    seq_end_r;
  seq_t                                    seq_end_fin_r;

  // sequence compares
  seq_t                                    diff_r;
  seq_t                                    behind_r;
  logic                                    end_at_r;
  seq_t                                    wnd_scaled_r;
  logic                                    table_ahead_r;
  logic                                    update_hit_r;
  logic                                    update_ahead_r;
  logic                                    ack_ahead;

  // decision
  logic                                    at;
  logic                                    behind;
  logic                                    overlap;
  seg_len_t                                trim;
  logic                                    in_order;
  seg_len_t                                deliver_len;
  words_t                                  words;
  logic                                    room;
  logic                                    rst_ok;
  logic                                    deliver;
  logic                                    fin_at;
  logic                                    is_segment;
  logic                                    flag_syn;
  logic                                    flag_fin;
  logic                                    flag_rst;
  logic                                    flag_ack;

  logic                                    dec_ack_r;
  logic                                    dec_evt_r;
  sess_evt_kind_e                          dec_evt_kind_r;
  logic                                    dec_close_r;
  logic                                    dec_halt_r;
  logic                                    dec_force_r;
  logic                                    dec_rcv_write_r;
  logic                                    dec_deliver_r;
  logic                                    dec_room_r;
  seq_t                                    dec_rcv_nxt_r;
  words_t                                  dec_words_r;
  action_t                                 dec_action_r;
  logic           [   RST_COUNT-1:0]       dec_stat_r;
  logic           [   RST_COUNT-1:0]       dec_stat;
  action_t                                 dec_action;

  // act
  logic                                    act_first_r;
  logic                                    ack_done_r;
  logic                                    evt_done_r;
  logic                                    action_done_r;
  logic                                    ack_done;
  logic                                    evt_done;
  logic                                    action_done;
  logic                                    act_end;
  logic                                    rcv_write;
  logic           [     SPACE_W-1:0]       reserved_r;

  // port pick, alternating when both wait
  always_comb begin
    int candidate;
    pick_port  = last_port_r;
    pick_valid = 1'b0;
    for (int step = NUM_PORTS; step >= 1; step--) begin
      candidate = int'(last_port_r) + step;
      if (candidate >= NUM_PORTS) begin
        candidate = candidate - NUM_PORTS;
      end
      if (i_desc_valid[candidate[PORT_W-1:0]] && i_action_ready[candidate[PORT_W-1:0]]) begin
        pick_port  = candidate[PORT_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    o_desc_ready = '0;
    o_desc_ready[pick_port] = state_r == ST_IDLE && pick_valid;
  end

  // a table change between lookup and decision repeats the lookup
  assign restart = (i_sess_cmd_valid || i_halt_valid || i_release_valid)
      && state_r inside {ST_MATCH, ST_SELECT, ST_COMPARE, ST_DECIDE};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      last_port_r <= '0;
      seg_port_r <= '0;
      act_first_r <= 1'b0;
    end else begin
      act_first_r <= 1'b0;
      case (state_r)
        ST_IDLE:
        if (pick_valid) begin
          state_r <= ST_MATCH;
          last_port_r <= pick_port;
          seg_port_r <= pick_port;
        end
        ST_MATCH: state_r <= restart ? ST_MATCH : ST_SELECT;
        ST_SELECT: state_r <= restart ? ST_MATCH : ST_COMPARE;
        ST_COMPARE: state_r <= restart ? ST_MATCH : ST_DECIDE;
        ST_DECIDE: begin
          state_r <= restart ? ST_MATCH : ST_ACT;
          act_first_r <= !restart;
        end
        ST_ACT:
        if (act_end) begin
          state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && pick_valid) begin
      seg_r <= i_desc[pick_port];
    end
  end

  // parallel compare over every session
  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      match[session] = valid_r[session] && seg_r.kind == FRAME_SEGMENT &&
          port_r[session] == seg_port_r &&
          local_port_r[session] == seg_r.local_port &&
          remote_ip_r[session] == seg_r.remote_ip &&
          remote_port_r[session] == seg_r.remote_port;
    end
  end

  // the lowest matching index receives, found with a prefix tree
  always_comb begin
    below = match << 1;
    for (int span = 1; span < NUM_SESSIONS; span = span * 2) begin
      below = below | (below << span);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MATCH) begin
      match_r   <= match & ~below;
      seq_end_r <= seg_r.seq + seq_t'(seg_r.pay_len);
    end
  end

  always_comb begin
    sel_index = '0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (match_r[session]) begin
        sel_index = sel_index | sess_t'(session);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SELECT) begin
      hit_r <= |match_r;
      sel_r <= sel_index;
      sel_rcv_nxt_r <= '0;
      sel_wnd_r <= '0;
      sel_halted_r <= 1'b0;
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (match_r[session]) begin
          sel_rcv_nxt_r <= rcv_nxt_r[session];
          sel_wnd_r <= rcv_wnd_r[session];
          sel_halted_r <= halted_r[session];
        end
      end
      seq_end_fin_r <= seq_end_r + 1'b1;
    end
  end

  // only snd_nxt of the send state is kept here
  // verilator lint_off UNUSEDSIGNAL
  logic unused_send_state;
  assign unused_send_state = ^{i_wnd_upd.snd_una, i_wnd_upd.snd_wnd, i_wnd_upd.una_moved};
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (state_r == ST_COMPARE) begin
      table_ahead_r <= seq_lt(sel_snd_nxt, seg_r.ack);
      update_hit_r <= i_wnd_upd_valid && i_wnd_upd.session == sel_r;
      update_ahead_r <= seq_lt(i_wnd_upd.snd_nxt, seg_r.ack);
      diff_r <= seg_r.seq - sel_rcv_nxt_r;
      behind_r <= sel_rcv_nxt_r - seg_r.seq;
      end_at_r <= seq_end_r == sel_rcv_nxt_r;
      wnd_scaled_r <= seq_t'(sel_wnd_r) << wscale_rd_data;
    end
  end

  // An update in the compare cycle itself is forwarded. Both compares are
  // registered and the choice is made after them, so the update input does
  // not reach a subtractor through the forwarding mux.
  assign ack_ahead = update_hit_r ? update_ahead_r : table_ahead_r;

  // segment classification
  assign flag_syn = seg_r.flags[TCP_SYN];
  assign flag_fin = seg_r.flags[TCP_FIN];
  assign flag_rst = seg_r.flags[TCP_RST];
  assign flag_ack = seg_r.flags[TCP_ACK];
  assign is_segment = seg_r.kind == FRAME_SEGMENT && hit_r;

  assign at = diff_r == '0;
  assign behind = diff_r[SEQ_W-1];
  assign overlap = behind && behind_r[SEQ_W-1:SEG_LEN_W] == '0 &&
      behind_r[SEG_LEN_W-1:0] < seg_r.pay_len;
  assign trim = at ? '0 : behind_r[SEG_LEN_W-1:0];
  assign in_order = seg_r.pay_len != '0 && (at || overlap);
  assign deliver_len = seg_r.pay_len - trim;
  assign words = words_t'((deliver_len + seg_len_t'(3)) >> 2);
  assign room = SPACE_W'(i_pay_space) >= reserved_r + SPACE_W'(words) + SPACE_W'(PAY_HDR_WORDS);
  assign deliver = in_order && room;
  assign fin_at = flag_fin && (end_at_r || deliver);
  assign rst_ok = at || (!behind && diff_r < wnd_scaled_r);

  always_comb begin
    dec_stat = '0;
    dec_action.kind = ACT_FREE;
    dec_action.start = seg_r.start;
    dec_action.words = seg_r.words;
    dec_action.offset = frame_bytes_t'(seg_r.pay_off) + frame_bytes_t'(trim);
    dec_action.length = frame_bytes_t'(deliver_len);
    dec_action.desc.session = sel_r;
    dec_action.desc.seq = at ? seg_r.seq : sel_rcv_nxt_r;
    dec_action.desc.len = deliver_len;
    if (!is_segment) begin
      dec_action.kind   = ACT_RAW;
      dec_action.offset = '0;
      dec_action.length = seg_r.bytes - frame_bytes_t'(FCS_BYTES);
      if (seg_r.kind == FRAME_RAW_OTHER) begin
        dec_stat[RST_NOT_TCP] = 1'b1;
      end else begin
        dec_stat[RST_UNKNOWN] = 1'b1;
      end
    end else if (!sel_halted_r && flag_rst) begin
      dec_stat[RST_RST] = rst_ok;
    end else if (!sel_halted_r && flag_syn) begin
      dec_stat[RST_SYN] = 1'b1;
    end else if (!sel_halted_r && flag_ack && ack_ahead) begin
      dec_stat[RST_ACK_AHEAD] = 1'b1;
    end else if (!sel_halted_r && flag_ack) begin
      if (deliver) begin
        dec_action.kind = ACT_PAYLOAD;
      end
      dec_stat[RST_IN_ORDER] = deliver;
      dec_stat[RST_TRIMMED] = deliver && trim != '0;
      dec_stat[RST_NO_ROOM] = in_order && !room;
      dec_stat[RST_FIN] = fin_at;
      dec_stat[RST_OUT_OF_ORDER] = (seg_r.pay_len != '0 || flag_fin) && !in_order && !fin_at;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DECIDE) begin
      dec_ack_r <= is_segment && !sel_halted_r && !flag_rst && !flag_syn && flag_ack;
      dec_evt_r <= dec_stat[RST_RST] || dec_stat[RST_SYN] || dec_stat[RST_FIN];
      dec_close_r <= dec_stat[RST_RST] || dec_stat[RST_SYN] || dec_stat[RST_FIN];
      dec_halt_r <= dec_stat[RST_RST] || dec_stat[RST_SYN];
      dec_evt_kind_r <= dec_stat[RST_RST] ? SEV_RST : dec_stat[RST_SYN] ? SEV_SYN : SEV_FIN;
      dec_force_r <= dec_stat[RST_NO_ROOM] || dec_stat[RST_OUT_OF_ORDER];
      dec_rcv_write_r <= dec_stat[RST_IN_ORDER] || dec_stat[RST_FIN];
      dec_deliver_r <= dec_stat[RST_IN_ORDER];
      dec_room_r <= room;
      dec_rcv_nxt_r <= fin_at ? seq_end_fin_r : seq_end_r;
      dec_words_r <= words;
      dec_action_r <= dec_action;
      dec_stat_r <= dec_stat;
    end
  end

  // act, each handshake once
  assign ack_done = ack_done_r || !dec_ack_r || i_ack_evt_ready;
  assign evt_done = evt_done_r || !dec_evt_r || i_sess_evt_ready;
  assign action_done = action_done_r || i_action_ready[seg_port_r];
  assign act_end = state_r == ST_ACT && ack_done && evt_done && action_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_ACT) begin
      ack_done_r <= 1'b0;
      evt_done_r <= 1'b0;
      action_done_r <= 1'b0;
    end else begin
      ack_done_r <= ack_done;
      evt_done_r <= evt_done;
      action_done_r <= action_done;
    end
  end

  assign o_ack_evt_valid = state_r == ST_ACT && dec_ack_r && !ack_done_r;
  assign o_ack_evt.session = sel_r;
  assign o_ack_evt.seq = seg_r.seq;
  assign o_ack_evt.len = seg_r.pay_len;
  assign o_ack_evt.flags = seg_r.flags;
  assign o_ack_evt.ack = seg_r.ack;
  assign o_ack_evt.wnd_raw = seg_r.wnd_raw;

  assign o_sess_evt_valid = state_r == ST_ACT && dec_evt_r && !evt_done_r;
  assign o_sess_evt.session = sel_r;
  assign o_sess_evt.kind = dec_evt_kind_r;
  assign o_sess_evt.seq = seg_r.seq;
  assign o_sess_evt.ack = seg_r.ack;

  always_comb begin
    o_action_valid = '0;
    o_action_valid[seg_port_r] = state_r == ST_ACT && !action_done_r;
  end
  assign o_action = dec_action_r;

  assign o_ack_force_valid = act_first_r && dec_force_r;
  assign o_ack_force = sel_r;
  assign o_sess_close_valid = act_first_r && dec_close_r;
  assign o_sess_close = sel_r;

  always_comb begin
    o_stat = '0;
    o_stat[seg_port_r] = act_first_r ? dec_stat_r : '0;
  end

  // payload words promised to the host fifo and not yet written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (act_first_r && dec_deliver_r ? SPACE_W'(dec_words_r) : '0) -
          SPACE_W'(i_pay_push);
    end
  end

  // session table
  assign rcv_write = act_first_r && dec_rcv_write_r;
  assign install   = i_sess_cmd_valid && i_sess_cmd.op == SCMD_INSTALL;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      halted_r <= '0;
      port_r <= '0;
      local_port_r <= '0;
      remote_ip_r <= '0;
      remote_port_r <= '0;
      rcv_wnd_r <= '0;
    end else begin
      if (act_first_r && dec_halt_r) begin
        halted_r[sel_r] <= 1'b1;
      end
      if (i_halt_valid) begin
        halted_r[i_halt] <= 1'b1;
      end

      // a removed session stays installed until its release
      if (i_release_valid) begin
        valid_r[i_release] <= 1'b0;
      end
      if (install) begin
        valid_r[i_sess_cmd.session] <= 1'b1;
        halted_r[i_sess_cmd.session] <= 1'b0;
        port_r[i_sess_cmd.session] <= i_sess_cmd.cfg.port;
        local_port_r[i_sess_cmd.session] <= i_sess_cmd.cfg.local_port;
        remote_ip_r[i_sess_cmd.session] <= i_sess_cmd.cfg.remote_ip;
        remote_port_r[i_sess_cmd.session] <= i_sess_cmd.cfg.remote_port;
        rcv_wnd_r[i_sess_cmd.session] <= i_sess_cmd.cfg.rcv_wnd_raw;
      end
    end
  end

  // rcv_nxt is host readback data that a reset keeps, so it has no reset and
  // is written only out of reset
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (rcv_write) begin
        rcv_nxt_r[sel_r] <= dec_rcv_nxt_r;
      end
      if (install) begin
        rcv_nxt_r[i_sess_cmd.session] <= i_sess_cmd.cfg.rcv_nxt;
      end
    end
  end

  gsk_tcp_rx_snd_table u_snd_nxt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_install_valid  (install),
      .i_install_session(i_sess_cmd.session),
      .i_install_value  (i_sess_cmd.cfg.snd_nxt),
      .i_update_valid   (i_wnd_upd_valid),
      .i_update_session (i_wnd_upd.session),
      .i_update_value   (i_wnd_upd.snd_nxt),
      .i_rd_en          (state_r == ST_SELECT),
      .i_rd_session     (sel_index),
      .o_rd_value       (sel_snd_nxt)
  );

  gsk_ram_1r1w #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(4)
  ) u_wscale (
      .i_clk    (i_clk),
      .i_wr_en  (install),
      .i_wr_addr(i_sess_cmd.session),
      .i_wr_data(i_sess_cmd.cfg.rcv_wscale),
      .i_rd_en  (state_r == ST_SELECT),
      .i_rd_addr(sel_index),
      .o_rd_data(wscale_rd_data)
  );

  assign o_rcv_nxt = rcv_nxt_r;
  assign o_rcv_wnd = rcv_wnd_r;

`ifndef SYNTHESIS
  ack_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ack_evt_valid && !i_ack_evt_ready |=> o_ack_evt_valid && $stable(
      o_ack_evt
  ));

  session_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sess_evt_valid && !i_sess_evt_ready |=> o_sess_evt_valid && $stable(
      o_sess_evt
  ));

  // ack_done_r also rises for a segment that owes no ACK event once its act
  // stage lasts a second cycle, so the events are counted on their own.
  logic ack_evt_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != ST_ACT) begin
      ack_evt_sent_r <= 1'b0;
    end else if (o_ack_evt_valid && i_ack_evt_ready) begin
      ack_evt_sent_r <= 1'b1;
    end
  end

  one_ack_event_per_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_end |-> (ack_evt_sent_r || (o_ack_evt_valid && i_ack_evt_ready)) == dec_ack_r);

  no_second_ack_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_evt_valid |-> !ack_evt_sent_r);

  ack_event_only_for_good_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ack_evt_valid |-> seg_r.kind == FRAME_SEGMENT && hit_r && seg_r.flags[TCP_ACK]);

  rcv_nxt_moves_with_checked_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rcv_write && dec_deliver_r |-> dec_room_r && dec_action_r.kind == ACT_PAYLOAD);

  rcv_nxt_moves_only_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rcv_write && !i_sess_cmd_valid |=> $stable(
      rcv_nxt_r
  ));

  // rcv_nxt without a reset keeps its value through one, and a decision reads
  // it only for a session installed since
  rcv_nxt_kept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> $stable(rcv_nxt_r));

  selected_session_installed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_SELECT |-> (match_r & ~valid_r) == '0);

  reservation_never_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pay_push |-> reserved_r != '0);

  halted_session_gets_no_ack_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_evt_valid |-> !sel_halted_r);

  released_session_not_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && !install |=> !valid_r[$past(
      i_release
  )]);

  ack_ahead_moves_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_first_r && dec_stat_r[RST_ACK_AHEAD] |->
      dec_ack_r && !rcv_write && !dec_force_r && !dec_evt_r && dec_action_r.kind == ACT_FREE);

  action_port_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act_first_r |-> i_action_ready[seg_port_r]);
`endif

endmodule
