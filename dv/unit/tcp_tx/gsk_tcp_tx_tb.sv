`timescale 1ns / 1ps

module gsk_tcp_tx_tb;
  import gsk_pkg::*;

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int TRAFFIC_SESSIONS = 12;
  localparam int HISTORY = 8;
  localparam int MAX_OUTSTANDING = 2;
  // frames sent whole end this far apart on a port, as minimum frames do
  localparam int GOOD_END_GAP = 4;

  // reference model of one session, as RFC 9293 and RFC 5681 describe it

  typedef struct {
    bit        installed;
    bit        ever;
    bit        port;
    bit [15:0] local_port;
    bit [15:0] remote_port;
    bit [31:0] remote_ip;
    bit [31:0] una;
    bit [31:0] nxt;
    bit [31:0] wnd;
    bit [31:0] wl1;
    bit [31:0] wl2;
    bit [3:0]  wscale;
    bit [31:0] ack_sent;
    bit [31:0] wire_ack;
    bit        forced;
    bit        pure_due;
    bit        back;
    bit        halted;
    bit        probe;
    bit [31:0] una_seen;
    bit [31:0] peer_seq;
    int        last_due;
    int        last_ahead;
    int        quiet_until;
  } session_t;

  typedef struct {
    bit        dup;
    bit [31:0] una;
    bit [31:0] wnd;
    bit [31:0] nxt;
    bit        moved;
  } expect_t;

  class frame_c;
    tx_class_e        cls;
    int               port;
    int               session;
    bit        [31:0] seq;
    int               len;
    bit        [15:0] psum;
    bit        [31:0] ack;
    bit        [15:0] wnd;
    bit               vlan;
    int               fate;
    int               psum_due;
    bit               psum_sent;
    int               beats_seen;
    bit        [ 7:0] bytes           [60];
    bit               hdr_done;
    bit               ended;
    int               done_due;
    int               grant_cycle;
    // directed cases: cycles offered before the grant, peer bytes at the offer
    int               hold;
    int               bump;
    bit               probe;
    int               grant_edge;
    int               first_beat_edge;
    // void at its ACK grant, and whether the start check has been made
    bit               void_grant;
    bit               start_checked;
    bit               voided;
    bit               due_reason;
  endclass

  localparam int FATE_GOOD = 0;
  localparam int FATE_ABORT = 1;
  localparam int FATE_CANCEL = 2;

  // dut

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  mac_addr_t   [   NUM_PORTS-1:0]       local_mac;
  mac_addr_t   [   NUM_PORTS-1:0]       next_hop_mac;
  ip_addr_t    [   NUM_PORTS-1:0]       local_ip;
  port_vlan_t  [   NUM_PORTS-1:0]       port_vlan;
  logic        [             7:0]       ip_ttl;
  logic                                 sess_cmd_valid;
  sess_cmd_t                            sess_cmd;
  logic                                 probe_valid;
  sess_t                                probe;
  logic                                 halt_valid;
  sess_t                                halt;
  logic                                 release_valid;
  sess_t                                release_session;
  logic                                 rx_halt_valid;
  sess_t                                rx_halt;
  logic        [   NUM_PORTS-1:0]       void_out;
  logic                                 sess_evt_valid;
  logic                                 sess_evt_ready;
  sess_evt_t                            sess_evt;
  logic        [   NUM_PORTS-1:0]       tx_req_valid;
  logic        [   NUM_PORTS-1:0]       offer_valid_now;
  tx_req_t     [   NUM_PORTS-1:0]       tx_req;
  rtx_req_t    [   NUM_PORTS-1:0]       rtx_req;
  logic        [   NUM_PORTS-1:0]       grant_valid;
  grant_t      [   NUM_PORTS-1:0]       grant;
  logic        [   NUM_PORTS-1:0]       psum_valid;
  csum_t       [   NUM_PORTS-1:0]       psum;
  logic        [   NUM_PORTS-1:0]       ack_req_valid;
  logic        [   NUM_PORTS-1:0]       hdr_valid;
  logic        [   NUM_PORTS-1:0]       hdr_ready;
  beat_t       [   NUM_PORTS-1:0]       hdr;
  logic        [   NUM_PORTS-1:0]       tx_done_valid;
  tx_done_t    [   NUM_PORTS-1:0]       tx_done;
  logic                                 ack_evt_valid;
  logic                                 ack_evt_ready;
  ack_evt_t                             ack_evt;
  seq_t        [NUM_SESSIONS-1:0]       rcv_nxt;
  logic        [NUM_SESSIONS-1:0][15:0] rcv_wnd;
  logic                                 ack_force_valid;
  sess_t                                ack_force;
  logic                                 wnd_upd_valid;
  wnd_upd_t                             wnd_upd;
  logic                                 dupack_valid;
  sess_t                                dupack;
  logic                                 rd_valid;
  sess_t                                rd_session;
  sess_state_t                          rd_state;
  logic        [   CST_COUNT-1:0]       stat;

  gsk_tcp_tx u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_local_mac      (local_mac),
      .i_next_hop_mac   (next_hop_mac),
      .i_local_ip       (local_ip),
      .i_port_vlan      (port_vlan),
      .i_ip_ttl         (ip_ttl),
      .i_sess_cmd_valid (sess_cmd_valid),
      .i_sess_cmd       (sess_cmd),
      .i_probe_valid    (probe_valid),
      .i_probe          (probe),
      .i_halt_valid     (halt_valid),
      .i_halt           (halt),
      .i_release_valid  (release_valid),
      .i_release        (release_session),
      .i_rx_halt_valid  (rx_halt_valid),
      .i_rx_halt        (rx_halt),
      .i_tx_req_valid   (tx_req_valid),
      .i_tx_req         (tx_req),
      .i_rtx_req        (rtx_req),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_psum_valid     (psum_valid),
      .i_psum           (psum),
      .o_ack_req_valid  (ack_req_valid),
      .o_hdr_valid      (hdr_valid),
      .i_hdr_ready      (hdr_ready),
      .o_hdr            (hdr),
      .o_void           (void_out),
      .i_tx_done_valid  (tx_done_valid),
      .i_tx_done        (tx_done),
      .i_ack_evt_valid  (ack_evt_valid),
      .o_ack_evt_ready  (ack_evt_ready),
      .i_ack_evt        (ack_evt),
      .i_rcv_nxt        (rcv_nxt),
      .i_rcv_wnd        (rcv_wnd),
      .i_ack_force_valid(ack_force_valid),
      .i_ack_force      (ack_force),
      .o_wnd_upd_valid  (wnd_upd_valid),
      .o_wnd_upd        (wnd_upd),
      .o_dupack_valid   (dupack_valid),
      .o_dupack         (dupack),
      .o_sess_evt_valid (sess_evt_valid),
      .i_sess_evt_ready (sess_evt_ready),
      .o_sess_evt       (sess_evt),
      .i_rd_valid       (rd_valid),
      .i_rd_session     (rd_session),
      .o_rd_state       (rd_state),
      .o_stat           (stat)
  );

  always #1.6 clk = ~clk;

  // testbench state

  session_t model                            [NUM_SESSIONS];
  expect_t  expected                         [NUM_SESSIONS]                 [$];
  frame_c   frames                           [   NUM_PORTS]                 [$];
  ack_evt_t ack_queue                        [           $];
  frame_c   grant_queue                      [   NUM_PORTS]                 [$];
  // new segment offered by the scheduler, granted once its hold is over
  frame_c   offer                            [   NUM_PORTS];
  int       offer_until                      [   NUM_PORTS];
  // granted in the previous cycle, session fields read in this one
  frame_c   filling                          [   NUM_PORTS];
  bit       drain_acks = 1'b0;
  int       cycle = 0;

  // variable bounds keep the simulators from unrolling the session loops
  int       session_count = NUM_SESSIONS;
  int       traffic_count = TRAFFIC_SESSIONS;

  // knobs of the running phase
  int       traffic_on = 0;
  int       grant_percent = 40;
  int       ready_percent = 70;
  int       abort_percent = 10;
  int       cancel_percent = 5;
  int       ack_percent = 20;
  int       data_percent = 3;
  int       force_percent = 1;
  int       raw_percent = 5;
  int       retx_percent = 10;
  int       probe_percent = 1;
  int       evt_ready_percent = 60;
  bit       evt_hold = 1'b0;
  bit       early_abort = 1'b0;

  // counts from the model
  int       model_stat                       [   CST_COUNT];
  int       dut_stat                         [   CST_COUNT];
  int       offer_start                      [   NUM_PORTS];
  int       due_run                          [   NUM_PORTS];
  int       last_ack_grant                   [   NUM_PORTS];
  bit       rd_pending = 1'b0;
  int       rd_expect_session;

  // what was checked
  int       headers_checked = 0;
  int       pure_acks_checked = 0;
  int       updates_checked = 0;
  int       dupacks_checked = 0;
  int       readbacks_checked = 0;
  int       stats_checked = 0;
  int       offers_checked = 0;
  int       commits_seen = 0;
  int       rollbacks_seen = 0;
  int       resets_done = 0;
  int       wraps_seen = 0;
  int       odd_lengths = 0;
  int       vlan_headers = 0;
  int       held_offers = 0;
  int       last_good_end                    [   NUM_PORTS] = '{-100, -100};
  int       last_header_end                  [   NUM_PORTS];
  bit       beat_follows                     [   NUM_PORTS];
  int       first_beats_checked = 0;
  int       first_beats_at_grant = 0;
  int       beats_followed = 0;
  int       probes_checked = 0;
  int       events_checked = 0;
  int       ack_stall_cycles = 0;
  int       voids_seen = 0;
  int       void_grants = 0;
  int       pure_acks_of                     [NUM_SESSIONS];
  frame_c   last_pure_ack                    [NUM_SESSIONS];

  // window events the model expects, in order
  typedef sess_evt_t window_event_t;
  window_event_t sev_expected[$];

  // helpers

  function automatic bit seq_before(bit [31:0] a, bit [31:0] b);
    bit [31:0] diff = a - b;
    return diff[31];
  endfunction

  function automatic bit seq_at_or_before(bit [31:0] a, bit [31:0] b);
    return a == b || seq_before(a, b);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  function automatic bit [31:0] fold(bit [31:0] sum);
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return sum;
  endfunction

  // payload bytes invented here, summed as the order builder would
  function automatic bit [15:0] payload_sum(int len);
    bit [31:0] sum = 0;
    bit [ 7:0] value;
    bit [ 7:0] high;
    for (int i = 0; i < len; i++) begin
      value = 8'($urandom);
      if (i % 2 == 0) high = value;
      else sum += {16'd0, high, value};
    end
    if (len % 2 == 1) sum += {16'd0, high, 8'd0};
    return 16'(fold(sum));
  endfunction

  function automatic bit [31:0] scaled(bit [15:0] raw, bit [3:0] shift);
    return {16'd0, raw} << (shift > 14 ? 14 : shift);
  endfunction

  // snd_nxt past the new segments granted on the port ahead of frame f
  function automatic bit [31:0] wire_seq(frame_c f);
    bit [31:0] seq_end = model[f.session].nxt;
    for (int i = 0; i < frames[f.port].size() && frames[f.port][i] != f; i++) begin
      if (frames[f.port][i].session == f.session && frames[f.port][i].cls == CLS_NEW &&
          !frames[f.port][i].ended)
        seq_end = frames[f.port][i].seq + 32'(frames[f.port][i].len);
    end
    return seq_end;
  endfunction

  // a new segment offered, or any frame granted and not ended, carries the ACK
  function automatic bit held(int s);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_req_valid[p] && int'(tx_req[p].session) == s) return 1'b1;
      for (int i = 0; i < frames[p].size(); i++) begin
        if (!frames[p][i].ended && frames[p][i].cls != CLS_RAW && frames[p][i].session == s)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit offered(int s);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_req_valid[p] && int'(tx_req[p].session) == s) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a pure ACK request waits only for a segment of the session that is offered
  function automatic bit is_due(int s);
    return model[s].installed && !model[s].halted &&
        (model[s].pure_due && !offered(s) ||
         !held(s) && (model[s].ack_sent != rcv_nxt[s] || model[s].forced || model[s].probe));
  endfunction

  function automatic int outstanding(int port);
    int count = 0;
    for (int i = 0; i < frames[port].size(); i++) if (!frames[port][i].ended) count++;
    return count;
  endfunction

  function automatic bit session_busy(int s);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (offer[p] != null && offer[p].session == s) return 1'b1;
      for (int i = 0; i < frames[p].size(); i++)
      if (frames[p][i].session == s && !frames[p][i].ended) return 1'b1;
    end
    return 1'b0;
  endfunction

  // expected header, byte by byte

  function automatic void build_header(frame_c f, int s, bit [31:0] seq, bit [31:0] ack,
                                       bit [15:0] wnd, output bit [7:0] bytes[60],
                                       output int count);
    bit [7:0] tcp[20];
    bit [7:0] ip[20];
    bit [31:0] sum;
    int n = 0;
    int tcp_len = 20 + f.len;
    bit [7:0] flags = f.cls == CLS_ACK ? 8'h10 : 8'h18;

    foreach (bytes[i]) bytes[i] = 8'h00;
    for (int i = 0; i < 6; i++) bytes[n++] = next_hop_mac[f.port][47-8*i-:8];
    for (int i = 0; i < 6; i++) bytes[n++] = local_mac[f.port][47-8*i-:8];
    if (f.vlan) begin
      bytes[n++] = 8'h81;
      bytes[n++] = 8'h00;
      bytes[n++] = {port_vlan[f.port].pcp, 1'b0, port_vlan[f.port].vlan_id[11:8]};
      bytes[n++] = port_vlan[f.port].vlan_id[7:0];
    end
    bytes[n++] = 8'h08;
    bytes[n++] = 8'h00;

    ip = '{
        8'h45,
        8'h00,
        8'((40 + f.len) >> 8),
        8'(40 + f.len),
        8'h00,
        8'h00,
        8'h40,
        8'h00,
        ip_ttl,
        8'd6,
        8'h00,
        8'h00,
        local_ip[f.port][31:24],
        local_ip[f.port][23:16],
        local_ip[f.port][15:8],
        local_ip[f.port][7:0],
        model[s].remote_ip[31:24],
        model[s].remote_ip[23:16],
        model[s].remote_ip[15:8],
        model[s].remote_ip[7:0]
    };
    sum = 0;
    for (int i = 0; i < 20; i += 2) sum += {16'd0, ip[i], ip[i+1]};
    sum = ~fold(sum);
    ip[10] = sum[15:8];
    ip[11] = sum[7:0];

    tcp = '{
        model[s].local_port[15:8],
        model[s].local_port[7:0],
        model[s].remote_port[15:8],
        model[s].remote_port[7:0],
        seq[31:24],
        seq[23:16],
        seq[15:8],
        seq[7:0],
        ack[31:24],
        ack[23:16],
        ack[15:8],
        ack[7:0],
        8'h50,
        flags,
        wnd[15:8],
        wnd[7:0],
        8'h00,
        8'h00,
        8'h00,
        8'h00
    };
    sum = {16'd0, f.psum};
    for (int i = 12; i < 20; i += 2) sum += {16'd0, ip[i], ip[i+1]};
    sum += 32'd6 + 32'(tcp_len);
    for (int i = 0; i < 20; i += 2) sum += {16'd0, tcp[i], tcp[i+1]};
    sum = ~fold(sum);
    tcp[16] = sum[15:8];
    tcp[17] = sum[7:0];

    foreach (ip[i]) bytes[n++] = ip[i];
    foreach (tcp[i]) bytes[n++] = tcp[i];
    count = n;
  endfunction

  task automatic check_header(frame_c f);
    bit [7:0] want[60];
    int count;
    int s = f.session;
    if (f.cls == CLS_ACK) pure_acks_checked++;
    if (f.probe) probes_checked++;
    build_header(f, s, f.seq, f.ack, f.wnd, want, count);
    if (f.beats_seen != (count + 3) / 4)
      $fatal(
          1, "port %0d header of %0d beats, expected %0d", f.port, f.beats_seen, (count + 3) / 4
      );
    for (int i = 0; i < count; i++) begin
      if (f.bytes[i] !== want[i])
        $fatal(
            1,
            "port %0d session %0d class %0d header byte %0d is %h, expected %h",
            f.port,
            s,
            f.cls,
            i,
            f.bytes[i],
            want[i]
        );
    end
    if (f.vlan) vlan_headers++;
    if (f.len % 2 == 1) odd_lengths++;
    headers_checked++;
  endtask

  // model updates

  task automatic push_update(int s, bit moved);
    expected[s].push_back('{dup: 1'b0, una: model[s].una, wnd: model[s].wnd, nxt: model[s].nxt,
                          moved: moved});
  endtask

  task automatic model_install(sess_cmd_t command);
    int s = int'(command.session);
    model[s].installed = 1'b1;
    model[s].ever = 1'b1;
    model[s].port = command.cfg.port;
    model[s].local_port = command.cfg.local_port;
    model[s].remote_port = command.cfg.remote_port;
    model[s].remote_ip = command.cfg.remote_ip;
    model[s].una = command.cfg.snd_una;
    model[s].nxt = command.cfg.snd_nxt;
    model[s].wscale = command.cfg.snd_wscale;
    model[s].wnd = scaled(command.cfg.snd_wnd_raw, command.cfg.snd_wscale);
    model[s].wl1 = command.cfg.rcv_nxt - 1;
    model[s].wl2 = command.cfg.snd_una;
    model[s].ack_sent = command.cfg.rcv_nxt;
    model[s].wire_ack = command.cfg.rcv_nxt;
    model[s].forced = 1'b0;
    model[s].pure_due = 1'b0;
    model[s].back = 1'b0;
    model[s].halted = 1'b0;
    model[s].probe = 1'b0;
    model[s].peer_seq = command.cfg.rcv_nxt;
    push_update(s, 1'b0);
  endtask

  task automatic model_ack(ack_evt_t event_in);
    int s = int'(event_in.session);
    bit [31:0] window = scaled(event_in.wnd_raw, model[s].wscale);
    bit take_window;
    bit moved;
    bit changed;
    bit edge_back;
    bit [31:0] edge_old;
    model_stat[CST_ACK_EVT]++;
    if (!model[s].installed) return;
    if (seq_before(event_in.ack, model[s].una)) begin
      model_stat[CST_ACK_OLD]++;
      return;
    end
    if (seq_before(model[s].nxt, event_in.ack)) begin
      model_stat[CST_ACK_AHEAD]++;
      model[s].forced = 1'b1;
      model[s].last_ahead = cycle;
      return;
    end
    if (event_in.len == 0 && !event_in.flags[TCP_SYN] && !event_in.flags[TCP_FIN] &&
        event_in.ack == model[s].una && window == model[s].wnd && model[s].nxt != model[s].una) begin
      model_stat[CST_DUP_ACK]++;
      expected[s].push_back('{dup: 1'b1, una: 0, wnd: 0, nxt: 0, moved: 0});
    end
    moved = event_in.ack != model[s].una;
    edge_old = model[s].una + model[s].wnd;
    edge_back = seq_before(event_in.ack + window, edge_old);
    take_window = seq_before(model[s].wl1, event_in.seq) ||
        (model[s].wl1 == event_in.seq && seq_at_or_before(model[s].wl2, event_in.ack));
    // the same update again with a smaller window is an overtaken one
    if (edge_back && event_in.seq == model[s].wl1 && event_in.ack == model[s].wl2)
      take_window = 1'b0;
    changed = moved || (take_window && window != model[s].wnd);
    if (take_window) begin
      model_stat[CST_WND_UPD]++;
      if (edge_back) begin
        model_stat[CST_WND_BACK]++;
        model[s].back = 1'b1;
        sev_expected.push_back('{session: sess_t'(s), kind: SEV_WND_BACK, seq: event_in.seq,
                               ack: event_in.ack});
      end
      model[s].wnd = window;
      model[s].wl1 = event_in.seq;
      model[s].wl2 = event_in.ack;
    end else if (moved) begin
      // the right edge stays where it was
      model[s].wnd = seq_before(edge_old, event_in.ack) ? 0 : edge_old - event_in.ack;
    end
    if (moved && event_in.ack < model[s].una) wraps_seen++;
    model[s].una = event_in.ack;
    if (changed) push_update(s, moved);
  endtask

  // frame end as the mac reports it
  task automatic model_done(frame_c f, frame_c granted_now);
    bit younger = 1'b0;
    int s = f.session;
    f.ended = 1'b1;
    if (f.cls == CLS_RAW) return;
    for (int i = 0; i < frames[f.port].size(); i++) begin
      if (!frames[f.port][i].ended && frames[f.port][i].session == s &&
          frames[f.port][i].cls != CLS_RAW && frames[f.port][i] != granted_now)
        younger = 1'b1;
    end
    if (f.fate == FATE_GOOD) begin
      model[s].wire_ack = f.ack;
      if (f.ack == rcv_nxt[s]) model[s].forced = 1'b0;
      if (f.cls == CLS_NEW) begin
        if (f.seq + 32'(f.len) < model[s].nxt) wraps_seen++;
        model[s].nxt = f.seq + 32'(f.len);
        commits_seen++;
        push_update(s, 1'b0);
      end
    end else begin
      // nothing of a failed frame reached the peer, so its acknowledgment
      // goes back to the last one that did
      if (!younger) model[s].ack_sent = model[s].wire_ack;
      if (f.cls == CLS_NEW) rollbacks_seen++;
    end
  endtask

  // monitor, at the clock edge

  bit [NUM_PORTS-1:0][NUM_SESSIONS-1:0] due_now;
  bit [NUM_PORTS-1:0][NUM_SESSIONS-1:0] urgent_now;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n) begin
      monitor_cycle();
    end
  end

  // A pure ACK that found nothing due at its grant, and a pure ACK or a
  // resend of a halted or released session, must be void when the MAC checks
  // the frame ahead of its start. The check is made in the first cycle in
  // which the frame is the oldest one of its port that has not ended.
  task automatic check_start(int p);
    frame_c f;
    bit want;
    f = null;
    for (int i = 0; i < frames[p].size(); i++) begin
      if (!frames[p][i].ended && frames[p][i].cls != CLS_RAW) begin
        f = frames[p][i];
        break;
      end
    end
    if (f == null || f.start_checked || f.grant_edge < 0 || f.grant_edge >= cycle) return;
    f.start_checked = 1'b1;
    want = f.cls inside {CLS_ACK, CLS_RETX} &&
        (f.void_grant || model[f.session].halted || !model[f.session].installed);
    if (void_out[p] !== want)
      $fatal(
          1,
          "port %0d class %0d session %0d: void %b at the start check, expected %b",
          p,
          f.cls,
          f.session,
          void_out[p],
          want
      );
    if (want) begin
      f.voided = 1'b1;
      f.fate = FATE_CANCEL;
      voids_seen++;
    end
  endtask

  task automatic monitor_cycle();
    frame_c granted[NUM_PORTS];

    // snd_una as the header pipelines see it in this cycle
    if (wnd_upd_valid) model[wnd_upd.session].una_seen = wnd_upd.snd_una;

    // ack due ahead of this edge; an ACK above snd_nxt forces one only once
    // it has passed the event pipeline, so such a session waits to be counted
    for (int s = 0; s < session_count; s++) begin
      due_now[model[s].port][s] = is_due(s);
      due_now[!model[s].port][s] = 1'b0;
      urgent_now[model[s].port][s] = due_now[model[s].port][s] &&
          !(model[s].ack_sent == rcv_nxt[s] && cycle < model[s].last_ahead + HISTORY);
      urgent_now[!model[s].port][s] = 1'b0;
      if (due_now[model[s].port][s]) model[s].last_due = cycle;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ack_req_valid[p] && offer_start[p] < 0) offer_start[p] = cycle;
      if (urgent_now[p] != '0) due_run[p]++;
      else due_run[p] = 0;
      if (due_run[p] > HISTORY && !ack_req_valid[p] && cycle > last_ack_grant[p] + 2)
        $fatal(1, "port %0d has had an ACK due for %0d cycles but offers none", p, due_run[p]);
      if (due_run[p] > HISTORY) offers_checked++;
    end

    // the start check of the oldest frame, as the MAC makes it
    for (int p = 0; p < NUM_PORTS; p++) check_start(p);

    // fields of last cycle's grants, read ahead of this edge
    for (int p = 0; p < NUM_PORTS; p++) begin
      frame_c f = filling[p];
      if (f != null) begin
        f.ack = rcv_nxt[f.session];
        f.wnd = rcv_wnd[f.session];
        // a pure ACK that leaves must carry something its session has not sent
        if (f.cls == CLS_ACK && !f.void_grant && !f.due_reason &&
            f.ack == model[f.session].ack_sent)
          $fatal(1, "pure ACK for session %0d repeats acknowledgment %h", f.session, f.ack);
        if (f.cls == CLS_ACK) begin
          f.probe = model[f.session].probe;
          f.seq   = f.probe ? model[f.session].una_seen - 1 : wire_seq(f);
        end
        if (f.cls == CLS_NEW || f.cls == CLS_ACK && !f.void_grant) model[f.session].probe = 1'b0;
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      granted[p] = null;
      if (grant_valid[p]) begin
        granted[p] = frames[p][$];
        granted[p].grant_edge = cycle;
        if (granted[p].cls == CLS_NEW && !tx_req_valid[p])
          $fatal(1, "test granted a new segment that was not offered");
        if (granted[p].cls == CLS_ACK) begin
          // the choice among due sessions is the design's own, checked here
          int s = int'(u_dut.u_ack.o_pick[p]);
          if (!ack_req_valid[p]) $fatal(1, "test granted an ACK that was not offered");
          granted[p].session = s;
          last_ack_grant[p]  = cycle;
          if (u_dut.u_ack.o_ack_void[p]) begin
            granted[p].void_grant = 1'b1;
            void_grants++;
          end else begin
            if (!model[s].installed || model[s].port != p[0])
              $fatal(1, "pure ACK on port %0d for session %0d of another port", p, s);
            if (model[s].last_due < offer_start[p] - HISTORY &&
                model[s].last_ahead < offer_start[p] - HISTORY)
              $fatal(1, "pure ACK for session %0d, which had no ACK due", s);
            if (model[s].halted) $fatal(1, "pure ACK for halted session %0d", s);
            granted[p].due_reason = model[s].pure_due || model[s].forced || model[s].probe;
            model[s].pure_due = 1'b0;
            model_stat[CST_PURE_ACK]++;
            pure_acks_of[s]++;
            last_pure_ack[s] = granted[p];
          end
        end
      end
    end

    // frame ends, then the fields read this cycle, then the ack event
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_done_valid[p]) begin
        frame_c f;
        f = null;
        for (int i = 0; i < frames[p].size(); i++) begin
          if (!frames[p][i].ended && frames[p][i] != granted[p]) begin
            f = frames[p][i];
            break;
          end
        end
        if (f == null) $fatal(1, "done with no frame");
        if (f == filling[p]) $fatal(1, "test ended a frame in the cycle after its grant");
        model_done(f, granted[p]);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (filling[p] != null) model[filling[p].session].ack_sent = filling[p].ack;
      filling[p] = (granted[p] != null && granted[p].cls != CLS_RAW) ? granted[p] : null;
    end

    if (ack_evt_valid && ack_evt_ready) model_ack(ack_evt);
    // a remove leaves the session installed until its release
    if (sess_cmd_valid && sess_cmd.op == SCMD_INSTALL) model_install(sess_cmd);
    if (release_valid) begin
      model[release_session].installed = 1'b0;
      model[release_session].halted = 1'b1;
      model[release_session].probe = 1'b0;
      model[release_session].pure_due = 1'b0;
    end
    // the pure ACK request of an ACK above snd_nxt is taken where it
    // leaves the event pipeline
    if (ack_force_valid) begin
      model[ack_force].forced   = 1'b1;
      model[ack_force].pure_due = 1'b1;
    end
    if (u_dut.force_valid) model[u_dut.force_session].pure_due = 1'b1;
    if (halt_valid) begin
      model[halt].halted = 1'b1;
      model[halt].probe = 1'b0;
      model[halt].pure_due = 1'b0;
    end
    if (rx_halt_valid) begin
      model[rx_halt].halted = 1'b1;
      model[rx_halt].probe = 1'b0;
      model[rx_halt].pure_due = 1'b0;
    end
    if (probe_valid && model[probe].installed && !model[probe].halted) model[probe].probe = 1'b1;

    // header beats: beat 0 two cycles after the grant or one after the header
    // ahead of it, and every later beat one cycle after the one before
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (beat_follows[p]) begin
        if (!hdr_valid[p]) $fatal(1, "port %0d header beat missing after a taken beat", p);
        beats_followed++;
      end
      beat_follows[p] = hdr_valid[p] && hdr_ready[p] && !hdr[p].last;
      if (hdr_valid[p]) begin
        frame_c f;
        f = null;
        for (int i = 0; i < frames[p].size(); i++) begin
          if (frames[p][i].cls != CLS_RAW && !frames[p][i].hdr_done) begin
            f = frames[p][i];
            break;
          end
        end
        if (f != null && f.beats_seen == 0 && f.first_beat_edge < 0) begin
          int due = f.grant_edge + 2 > last_header_end[p] + 1 ?
              f.grant_edge + 2 : last_header_end[p] + 1;
          f.first_beat_edge = cycle;
          if (cycle != due)
            $fatal(
                1,
                "port %0d header beat 0 in cycle %0d, expected %0d (grant %0d)",
                p,
                cycle,
                due,
                f.grant_edge
            );
          first_beats_checked++;
          if (due == f.grant_edge + 2) first_beats_at_grant++;
        end
        if (hdr_ready[p] && hdr[p].last) last_header_end[p] = cycle;
      end
      if (hdr_valid[p] && hdr_ready[p]) begin
        frame_c f;
        f = null;
        for (int i = 0; i < frames[p].size(); i++) begin
          if (frames[p][i].cls != CLS_RAW && !frames[p][i].hdr_done) begin
            f = frames[p][i];
            break;
          end
        end
        if (f == null) $fatal(1, "port %0d header beat with no frame granted", p);
        if (f.beats_seen >= 15) $fatal(1, "port %0d header too long", p);
        for (int lane = 0; lane < 4; lane++) f.bytes[4*f.beats_seen+lane] = hdr[p].data[8*lane+:8];
        f.beats_seen++;
        if (hdr[p].last) begin
          if (hdr[p].keep !== 4'b0011) $fatal(1, "last header beat keep %b", hdr[p].keep);
          f.hdr_done = 1'b1;
          f.done_due = cycle + f.len / 4 + rand_range(1, 6);
          check_header(f);
        end else if (hdr[p].keep !== 4'b1111) begin
          $fatal(1, "header beat keep %b", hdr[p].keep);
        end
      end
      if (ack_req_valid[p] == 1'b0) offer_start[p] = -1;
    end

    // outputs
    if (wnd_upd_valid) begin
      int s = int'(wnd_upd.session);
      expect_t want;
      if (expected[s].size() == 0) $fatal(1, "session %0d: window update not expected", s);
      want = expected[s].pop_front();
      if (want.dup || wnd_upd.snd_una !== want.una || wnd_upd.snd_wnd !== want.wnd ||
          wnd_upd.snd_nxt !== want.nxt || wnd_upd.una_moved !== want.moved)
        $fatal(
            1,
            "session %0d: update una %h wnd %h nxt %h moved %b, expected dup %b %h %h %h %b",
            s,
            wnd_upd.snd_una,
            wnd_upd.snd_wnd,
            wnd_upd.snd_nxt,
            wnd_upd.una_moved,
            want.dup,
            want.una,
            want.wnd,
            want.nxt,
            want.moved
        );
      updates_checked++;
    end
    if (dupack_valid) begin
      int s = int'(dupack);
      expect_t want;
      if (expected[s].size() == 0) $fatal(1, "session %0d: duplicate ACK not expected", s);
      want = expected[s].pop_front();
      if (!want.dup) $fatal(1, "session %0d: duplicate ACK where an update was expected", s);
      dupacks_checked++;
    end
    for (int i = 0; i < CST_COUNT; i++) if (stat[i]) dut_stat[i]++;
    if (sess_evt_valid && sess_evt_ready) begin
      window_event_t want;
      if (sev_expected.size() == 0) $fatal(1, "session event not expected: %p", sess_evt);
      want = sev_expected.pop_front();
      if (sess_evt !== want) $fatal(1, "session event %p, expected %p", sess_evt, want);
      events_checked++;
    end
    if (ack_evt_valid && !ack_evt_ready) ack_stall_cycles++;

    if (rd_pending) begin
      check_readback();
      rd_pending = 1'b0;
    end
    if (rd_valid) begin
      rd_pending = 1'b1;
      rd_expect_session = int'(rd_session);
    end
  endtask

  // Only INSTALLED is defined for a session whose state the model does not
  // know, which is one never installed or one reset in mid-traffic.
  task automatic check_readback();
    int s = rd_expect_session;
    sess_state_t want;
    want = '0;
    want.installed = model[s].installed;
    if (model[s].ever) begin
      want.snd_una  = model[s].una;
      want.snd_nxt  = model[s].nxt;
      want.snd_wnd  = model[s].wnd;
      want.snd_wl1  = model[s].wl1;
      want.snd_wl2  = model[s].wl2;
      want.ack_sent = model[s].ack_sent;
      if (rd_state !== want) $fatal(1, "session %0d readback %h, expected %h", s, rd_state, want);
    end else if (rd_state.installed !== want.installed) begin
      $fatal(1, "session %0d reads installed %b, expected %b", s, rd_state.installed,
             want.installed);
    end
    readbacks_checked++;
  endtask

  // stimulus, between clock edges

  always @(negedge clk) begin
    grant_valid <= '0;
    psum_valid <= '0;
    tx_done_valid <= '0;
    ack_force_valid <= 1'b0;
    probe_valid <= 1'b0;
    halt_valid <= 1'b0;
    rx_halt_valid <= 1'b0;
    release_valid <= 1'b0;
    if (rst_n) begin
      drive_cycle();
    end else begin
      ack_evt_valid <= 1'b0;
      tx_req_valid  <= '0;
    end
  end

  task automatic drive_cycle();
    // the offer valid vector is assigned once at the end of the cycle, since
    // bit assignments to it in the same cycle get lost under Verilator
    offer_valid_now = {offer[1] != null, offer[0] != null};

    // ack events
    if (!(ack_evt_valid && !ack_evt_ready)) begin
      ack_evt_valid <= 1'b0;
      if (ack_queue.size() > 0) begin
        ack_evt <= ack_queue.pop_front();
        ack_evt_valid <= 1'b1;
      end else if (traffic_on != 0 && chance(ack_percent)) begin
        make_ack();
      end
    end

    sess_evt_ready <= !evt_hold && (drain_acks || chance(evt_ready_percent));

    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_ready[p] <= chance(ready_percent);
      drive_psum(p);
      drive_done(p);
      drive_grant(p);
    end

    if (traffic_on != 0) begin
      for (int s = 0; s < traffic_count; s++) begin
        if (model[s].installed && cycle > model[s].quiet_until && chance(data_percent)) begin
          rcv_nxt[s] <= rcv_nxt[s] + 32'(rand_range(1, 1460));
        end
      end
      if (chance(force_percent)) begin
        int s = rand_range(0, TRAFFIC_SESSIONS - 1);
        if (cycle > model[s].quiet_until) begin
          ack_force <= sess_t'(s);
          ack_force_valid <= 1'b1;
        end
      end
      if (chance(probe_percent)) begin
        int s = rand_range(0, TRAFFIC_SESSIONS - 1);
        if (cycle > model[s].quiet_until) begin
          probe <= sess_t'(s);
          probe_valid <= 1'b1;
        end
      end
    end

    tx_req_valid <= offer_valid_now;
  endtask

  task automatic drive_psum(int p);
    for (int i = 0; i < frames[p].size(); i++) begin
      if (frames[p][i].cls == CLS_NEW && !frames[p][i].psum_sent) begin
        if (cycle >= frames[p][i].psum_due) begin
          psum_valid[p] <= 1'b1;
          psum[p] <= frames[p][i].psum;
          frames[p][i].psum_sent = 1'b1;
        end
        break;
      end
    end
  endtask

  task automatic drive_done(int p);
    for (int i = 0; i < frames[p].size(); i++) begin
      frame_c f = frames[p][i];
      if (!f.ended) begin
        bit ready;
        if (f.cls == CLS_RAW) ready = cycle >= f.done_due;
        else if (f.hdr_done) ready = cycle >= f.done_due;
        else ready = early_abort && f.fate == FATE_ABORT && f.beats_seen > 2 && chance(20);
        if (f.fate == FATE_GOOD && cycle < last_good_end[p] + GOOD_END_GAP) ready = 1'b0;
        if (ready && f.fate == FATE_GOOD) last_good_end[p] = cycle;
        if (ready) begin
          tx_done_valid[p] <= 1'b1;
          tx_done[p] <= '{
              class_id: f.cls,
              aborted: f.fate == FATE_ABORT,
              cancelled: f.fate == FATE_CANCEL,
              reason: ABORT_VERDICT
          };
        end
        break;
      end
    end
    // drop frames that are over
    while (frames[p].size() > 0 && frames[p][0].ended &&
           (frames[p][0].hdr_done || frames[p][0].cls == CLS_RAW))
      void'(frames[p].pop_front());
  endtask

  function automatic frame_c new_frame(int p, tx_class_e cls);
    frame_c f = new();
    f.cls = cls;
    f.port = p;
    f.vlan = port_vlan[p].tag_en;
    f.grant_cycle = cycle;
    f.fate = chance(abort_percent) ?
        FATE_ABORT : (chance(cancel_percent) ? FATE_CANCEL : FATE_GOOD);
    f.done_due = cycle + rand_range(20, 60);
    f.psum_sent = 1'b1;
    f.first_beat_edge = -1;
    f.grant_edge = -1;
    return f;
  endfunction

  task automatic put_offer(int p, frame_c f);
    tx_req[p] <= '{
        is_hseg: 1'b0,
        session: sess_t'(f.session),
        entry: entry_t'($urandom),
        copy: 1'($urandom),
        tpl: tpl_t'($urandom),
        patch_cnt: '0,
        seq: f.seq,
        len: seg_len_t'(f.len),
        hslot: '0,
        hsum: csum_t'($urandom)
    };
    offer_valid_now[p] = 1'b1;
  endtask

  // a hold of 0 grants in the first cycle of the offer
  task automatic make_offer(int p, frame_c f, int hold);
    if (hold == 0) begin
      issue(p, f);
      return;
    end
    put_offer(p, f);
    offer[p] = f;
    offer_until[p] = cycle + hold;
    held_offers++;
  endtask

  task automatic issue(int p, frame_c f);
    if (f.cls == CLS_NEW) begin
      f.psum_sent = 1'b0;
      f.psum_due  = cycle + rand_range(1, 8);
      for (int i = 0; i < frames[p].size(); i++) begin
        if (frames[p][i].cls == CLS_NEW && !frames[p][i].psum_sent && frames[p][i].psum_due >= f.psum_due)
          f.psum_due = frames[p][i].psum_due + 1;
      end
      if (offer[p] == f) offer[p] = null;
      else put_offer(p, f);
    end
    if (f.cls == CLS_RETX) begin
      rtx_req[p] <= '{
          session: sess_t'(f.session),
          seq: f.seq,
          len: seg_len_t'(f.len),
          psum: f.psum,
          first_block: block_t'($urandom)
      };
    end
    f.grant_cycle = cycle;
    frames[p].push_back(f);
    grant_valid[p] <= 1'b1;
    grant[p] <= '{class_id: f.cls};
  endtask

  task automatic drive_grant(int p);
    int candidates[$];
    int s;
    frame_c f;
    if (outstanding(p) >= MAX_OUTSTANDING) return;
    if (offer[p] != null && cycle >= offer_until[p]) begin
      issue(p, offer[p]);
      return;
    end
    if (offer[p] == null && grant_queue[p].size() > 0) begin
      f = grant_queue[p].pop_front();
      if (f.bump != 0) rcv_nxt[f.session] <= rcv_nxt[f.session] + 32'(f.bump);
      if (f.cls == CLS_NEW) make_offer(p, f, f.hold);
      else issue(p, f);
      return;
    end
    if (drain_acks && ack_req_valid[p]) begin
      f = new_frame(p, CLS_ACK);
      f.fate = FATE_GOOD;
      issue(p, f);
      return;
    end
    if (traffic_on == 0 || !chance(grant_percent)) return;

    if (ack_req_valid[p] && chance(60)) begin
      f = new_frame(p, CLS_ACK);
      f.session = -1;
      f.len = 0;
      f.psum = 0;
    end else if (chance(raw_percent)) begin
      f = new_frame(p, CLS_RAW);
      f.session = -1;
    end else if (offer[p] == null) begin
      for (int i = 0; i < traffic_count; i++) begin
        if (model[i].installed && model[i].port == p[0] && !session_busy(
                i
            ) && cycle > model[i].quiet_until)
          candidates.push_back(i);
      end
      if (candidates.size() == 0) return;
      s = candidates[rand_range(0, candidates.size()-1)];
      if (chance(retx_percent)) begin
        bit [31:0] flight = model[s].nxt - model[s].una;
        f = new_frame(p, CLS_RETX);
        f.session = s;
        if (flight == 0) begin
          f.seq = model[s].una - 1;
          f.len = 0;
        end else begin
          f.seq = model[s].una;
          f.len = rand_range(1, flight > 1460 ? 1460 : int'(flight));
        end
        f.psum = payload_sum(f.len);
      end else begin
        bit [31:0] room = model[s].una + model[s].wnd - model[s].nxt;
        if (model[s].back || seq_before(model[s].una + model[s].wnd, model[s].nxt) || room == 0)
          return;
        f = new_frame(p, CLS_NEW);
        f.session = s;
        f.seq = model[s].nxt;
        f.len = rand_range(1, room > 1460 ? 1460 : int'(room));
        f.psum = payload_sum(f.len);
        make_offer(p, f, rand_range(0, 6));
        return;
      end
    end else begin
      return;
    end
    issue(p, f);
  endtask

  // peer behaviour: one acknowledgment for a random session
  task automatic make_ack();
    int s = rand_range(0, TRAFFIC_SESSIONS - 1);
    int kind = rand_range(0, 9);
    ack_evt_t event_out;
    bit [31:0] flight;
    bit [31:0] right;
    bit [31:0] needed;
    if (!model[s].installed || cycle <= model[s].quiet_until) return;
    flight = model[s].nxt - model[s].una;
    right = model[s].una + model[s].wnd;
    event_out = '{
        session: sess_t'(s),
        seq: model[s].peer_seq,
        len: '0,
        flags: 8'h10,
        ack: model[s].una,
        wnd_raw: 16'(model[s].wnd >> model[s].wscale)
    };
    case (kind)
      0, 1, 2: begin
        // advance, keeping the right edge
        if (flight != 0)
          event_out.ack = model[s].una + 32'(rand_range(1, flight > 3000 ? 3000 : int'(flight)));
        needed = right - event_out.ack;
        event_out.wnd_raw =
            16'((needed >> model[s].wscale) + 32'(rand_range(1, 3000) >> model[s].wscale) + 1);
        if (scaled(event_out.wnd_raw, model[s].wscale) < needed) event_out.wnd_raw = 16'hffff;
      end
      3: begin
        // data that repeats the acknowledgment
        event_out.len   = seg_len_t'(rand_range(1, 200));
        event_out.flags = 8'h18;
      end
      4: ;
      5: event_out.ack = model[s].una - 32'(rand_range(1, 5000));
      6: begin
        if (session_busy(s)) return;
        event_out.ack = model[s].nxt + 32'(rand_range(1, 5000));
      end
      7: begin
        // older segment with a larger window
        event_out.seq = model[s].wl1 - 32'(rand_range(1, 100));
        event_out.wnd_raw = 16'hffff;
      end
      8: begin
        // right edge moved back, on rare sessions
        if (s % 4 != 3 || !chance(10)) return;
        event_out.wnd_raw = 16'((model[s].wnd >> model[s].wscale) >> 1);
      end
      default: begin
        event_out.flags = chance(50) ? 8'h11 : 8'h12;
      end
    endcase
    if (event_out.len != 0) model[s].peer_seq = model[s].peer_seq + 32'(event_out.len);
    ack_evt <= event_out;
    ack_evt_valid <= 1'b1;
  endtask

  // sequences

  task automatic install(int s, bit port, bit [31:0] una, bit [31:0] nxt, bit [15:0] wnd_raw,
                         bit [3:0] wscale, bit [31:0] peer);
    sess_cmd_t command;
    command = '0;
    command.op = SCMD_INSTALL;
    command.session = sess_t'(s);
    command.cfg.port = port;
    command.cfg.local_port = 16'(30000 + s);
    command.cfg.remote_port = 16'(20000 + s);
    command.cfg.remote_ip = {8'd10, 8'd1, 8'(s), 8'(rand_range(1, 254))};
    command.cfg.snd_una = una;
    command.cfg.snd_nxt = nxt;
    command.cfg.snd_wnd_raw = wnd_raw;
    command.cfg.snd_wscale = wscale;
    command.cfg.rcv_nxt = peer;
    command.cfg.rcv_wnd_raw = 16'(rand_range(1000, 65535));
    @(negedge clk);
    sess_cmd_valid <= 1'b1;
    sess_cmd <= command;
    rcv_nxt[s] <= peer;
    rcv_wnd[s] <= command.cfg.rcv_wnd_raw;
    model[s].quiet_until = cycle + 8;
    @(negedge clk);
    sess_cmd_valid <= 1'b0;
  endtask

  task automatic remove(int s);
    @(negedge clk);
    sess_cmd_valid <= 1'b1;
    sess_cmd <= '0;
    sess_cmd.op <= SCMD_REMOVE;
    sess_cmd.session <= sess_t'(s);
    @(negedge clk);
    sess_cmd_valid <= 1'b0;
  endtask

  // the retransmit manager's pulses, each in a cycle of its own, set just
  // after the stimulus block has cleared them
  task automatic pulse_release(int s);
    @(negedge clk);
    #0.1;
    release_valid   <= 1'b1;
    release_session <= sess_t'(s);
  endtask

  task automatic pulse_halt(int s);
    @(negedge clk);
    #0.1;
    halt_valid <= 1'b1;
    halt <= sess_t'(s);
  endtask

  task automatic pulse_rx_halt(int s);
    @(negedge clk);
    #0.1;
    rx_halt_valid <= 1'b1;
    rx_halt <= sess_t'(s);
  endtask

  task automatic pulse_probe(int s);
    @(negedge clk);
    #0.1;
    probe_valid <= 1'b1;
    probe <= sess_t'(s);
  endtask

  task automatic install_traffic();
    for (int s = 0; s < session_count; s++) begin
      bit [31:0] start = (s == 5) ? 32'hffff_f000 : $urandom;
      bit [ 3:0] shift = s < TRAFFIC_SESSIONS ? 4'(s % 8) : 4'(rand_range(0, 14));
      if (s == 2) shift = 4'd14;
      install(s, 1'(s % 2), start, start, 16'(rand_range(20000, 65535)), shift, $urandom);
    end
  endtask

  task automatic send_ack(int s, bit [31:0] seq, seg_len_t len, bit [7:0] flags, bit [31:0] ack,
                          bit [15:0] wnd_raw);
    ack_queue.push_back('{session: sess_t'(s), seq: seq, len: len, flags: flags, ack: ack,
                        wnd_raw: wnd_raw});
  endtask

  // every frame ended, every event applied, no ack left due
  task automatic drain();
    int waited = 0;
    traffic_on = 0;
    drain_acks = 1'b1;
    while (outstanding(
        0
    ) + outstanding(
        1
    ) != 0 || ack_queue.size() != 0 || ack_evt_valid || ack_req_valid != '0 || offer[0] != null ||
        offer[1] != null || frames[0].size() + frames[1].size() != 0 || sev_expected.size() != 0 ||
        waited < 10) begin
      @(negedge clk);
      if (outstanding(0) + outstanding(1) == 0 && !ack_evt_valid) waited++;
      else waited = 0;
    end
    drain_acks = 1'b0;
    repeat (6) @(negedge clk);
    for (int s = 0; s < session_count; s++) begin
      if (expected[s].size() != 0)
        $fatal(1, "session %0d: %0d expected outputs never came", s, expected[s].size());
      if (is_due(s)) $fatal(1, "session %0d still has an ACK due after the drain", s);
    end
  endtask

  task automatic check_all_readback();
    for (int s = 0; s < session_count; s++) begin
      @(negedge clk);
      rd_valid   <= 1'b1;
      rd_session <= sess_t'(s);
    end
    @(negedge clk);
    rd_valid <= 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_stats();
    for (int i = 0; i < CST_COUNT; i++) begin
      if (model_stat[i] != dut_stat[i])
        $fatal(1, "statistic %0d counted %0d, expected %0d", i, dut_stat[i], model_stat[i]);
    end
    stats_checked++;
  endtask

  // a reset uninstalls every session and keeps its readback words
  task automatic clear_test_state(bit keep_readback);
    session_t kept;
    for (int s = 0; s < session_count; s++) begin
      kept = model[s];
      model[s] = '{default: 0};
      model[s].last_due = -1000;
      model[s].last_ahead = -1000;
      if (keep_readback) begin
        model[s].ever = kept.ever;
        model[s].una = kept.una;
        model[s].nxt = kept.nxt;
        model[s].wnd = kept.wnd;
        model[s].wl1 = kept.wl1;
        model[s].wl2 = kept.wl2;
        model[s].ack_sent = kept.ack_sent;
      end
      expected[s].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      frames[p].delete();
      offer[p] = null;
      filling[p] = null;
      offer_start[p] = -1;
      due_run[p] = 0;
    end
    ack_queue.delete();
    sev_expected.delete();
    last_header_end = '{-100, -100};
    beat_follows = '{0, 0};
    grant_queue[0].delete();
    grant_queue[1].delete();
    for (int i = 0; i < CST_COUNT; i++) begin
      model_stat[i] = 0;
      dut_stat[i]   = 0;
    end
    rd_pending = 1'b0;
  endtask

  // Events still in flight at a reset in mid-traffic leave the model unsure
  // of the words, so only a reset after a drain keeps them in the model.
  task automatic apply_reset(int cycles, bit keep_readback = 1'b0);
    rst_n <= 1'b0;
    tx_req_valid <= '0;
    sess_cmd_valid <= 1'b0;
    rd_valid <= 1'b0;
    repeat (cycles) @(negedge clk);
    clear_test_state(keep_readback);
    rst_n <= 1'b1;
  endtask

  // one NEW segment on session s, granted and ended as told
  task automatic send_segment(int s, int len, int fate);
    frame_c f;
    int p = int'(model[s].port);
    f = new_frame(p, CLS_NEW);
    f.fate = fate;
    f.session = s;
    f.seq = model[s].nxt;
    f.len = len;
    f.psum = payload_sum(len);
    f.ack = rcv_nxt[s];
    f.wnd = rcv_wnd[s];
    grant_queue[p].push_back(f);
    wait (f.ended);
  endtask

  task automatic expect_count(int index, int earlier, string what);
    if (model_stat[index] <= earlier) $fatal(1, "directed case did not reach %s", what);
  endtask

  task automatic directed();
    int s = 0;
    int earlier;
    bit [31:0] una;
    bit [31:0] wnd_raw;

    // commit, then rollbacks that leave nothing to acknowledge
    directed_abort();
    if (rollbacks_seen == 0 || commits_seen == 0) $fatal(1, "directed commit and rollback missing");

    // ack cases on session 0, two segments outstanding in sequence space
    send_segment(s, 200, FATE_GOOD);
    send_segment(s, 300, FATE_GOOD);
    una = model[s].una;
    wnd_raw = model[s].wnd >> model[s].wscale;

    earlier = model_stat[CST_ACK_OLD];
    send_ack(s, model[s].peer_seq, '0, 8'h10, una - 10, 16'(wnd_raw));
    drain();
    expect_count(CST_ACK_OLD, earlier, "an old ACK");

    earlier = model_stat[CST_DUP_ACK];
    send_ack(s, model[s].peer_seq, '0, 8'h10, una, 16'(wnd_raw));
    send_ack(s, model[s].peer_seq, '0, 8'h10, una, 16'(wnd_raw));
    send_ack(s, model[s].peer_seq, '0, 8'h10, una, 16'(wnd_raw));
    drain();
    if (model_stat[CST_DUP_ACK] != earlier + 3) $fatal(1, "three duplicates not counted");

    earlier = model_stat[CST_DUP_ACK];
    send_ack(s, model[s].peer_seq, 11'd50, 8'h18, una, 16'(wnd_raw));
    model[s].peer_seq += 50;
    send_ack(s, model[s].peer_seq, '0, 8'h11, una, 16'(wnd_raw));
    drain();
    if (model_stat[CST_DUP_ACK] != earlier) $fatal(1, "data or FIN counted as a duplicate");

    send_ack(s, model[s].peer_seq, '0, 8'h10, una + 200, 16'(wnd_raw + 1));
    drain();
    if (model[s].una != una + 200) $fatal(1, "in-range ACK did not advance");

    earlier = model_stat[CST_ACK_AHEAD];
    send_ack(s, model[s].peer_seq, '0, 8'h10, model[s].nxt + 1, 16'(wnd_raw));
    drain();
    expect_count(CST_ACK_AHEAD, earlier, "an ACK above snd_nxt");

    // a reordered old segment must not reopen the window
    earlier = model_stat[CST_WND_UPD];
    send_ack(s, model[s].peer_seq - 500, '0, 8'h10, model[s].una, 16'hffff);
    drain();
    if (model_stat[CST_WND_UPD] != earlier) $fatal(1, "old segment updated the window");

    earlier = model_stat[CST_WND_BACK];
    send_segment(3, 500, FATE_GOOD);
    send_ack(3, model[3].peer_seq, '0, 8'h10, model[3].una,
             16'((model[3].wnd >> model[3].wscale) / 4));
    drain();
    expect_count(CST_WND_BACK, earlier, "a right edge moved back");

    // window scale 14 on session 2, sequence wrap on session 5
    earlier = model_stat[CST_WND_UPD];
    send_ack(2, model[2].peer_seq, '0, 8'h10, model[2].una, 16'hffff);
    drain();
    if (model[2].wnd != 32'hffff << 14) $fatal(1, "window scale not applied in the model");
    for (int i = 0; i < 6; i++) begin
      send_segment(5, 1460, FATE_GOOD);
      send_ack(5, model[5].peer_seq, '0, 8'h10, model[5].nxt, 16'hffff);
      drain();
    end
    if (wraps_seen == 0) $fatal(1, "sequence wrap not reached");

    // pure ack on peer data, then one cancelled pure ack
    rcv_nxt[1] <= rcv_nxt[1] + 32'd77;
    repeat (3) @(negedge clk);
    if (!is_due(1)) $fatal(1, "peer data did not make an ACK due");
    drain();
    check_all_readback();
    check_stats();
  endtask

  task automatic expect_no_ack_for(int s, int cycles, string what);
    repeat (cycles) begin
      @(negedge clk);
      if (ack_req_valid[model[s].port] && u_dut.u_ack.o_pick[model[s].port] == sess_t'(s))
        $fatal(1, "pure ACK offered for session %0d %s", s, what);
    end
  endtask

  // An aborted or cancelled frame takes back nothing but its own
  // acknowledgment. A pure ACK follows it only when rcv_nxt is ahead of the
  // acknowledgment of the last frame of the session that ended whole.
  task automatic directed_abort();
    int s = 0;
    int acks_prior;
    frame_c f;
    frame_c g;

    // nothing new from the peer: no pure ACK after an abort or a cancel
    send_segment(s, 100, FATE_GOOD);
    acks_prior = pure_acks_of[s];
    send_segment(s, 37, FATE_ABORT);
    expect_no_ack_for(s, 30, "after an abort with nothing new to acknowledge");
    send_segment(s, 101, FATE_GOOD);
    send_segment(s, 1460, FATE_CANCEL);
    expect_no_ack_for(s, 30, "after a cancel with nothing new to acknowledge");
    drain();
    if (pure_acks_of[s] != acks_prior) $fatal(1, "pure ACK sent after a failed frame");

    // peer data while the aborted frame is on the wire: one pure ACK for it
    f = queued_segment(s, 400, 0, 0);
    f.fate = FATE_ABORT;
    while (f.beats_seen == 0) @(negedge clk);
    rcv_nxt[s] <= rcv_nxt[s] + 32'd23;
    while (!f.ended) @(negedge clk);
    drain();
    if (pure_acks_of[s] != acks_prior + 1 || last_pure_ack[s].ack != rcv_nxt[s])
      $fatal(1, "expected one pure ACK for data that arrived during an abort");

    // peer data ahead of the grant: the aborted header carried it, but the
    // acknowledgment that reached the wire is older, so one pure ACK follows
    acks_prior = pure_acks_of[s];
    rcv_nxt[s] <= rcv_nxt[s] + 32'd19;
    repeat (2) @(negedge clk);
    f = queued_segment(s, 60, 0, 0);
    f.fate = FATE_ABORT;
    while (!f.ended) @(negedge clk);
    drain();
    if (pure_acks_of[s] != acks_prior + 1 || last_pure_ack[s].ack != rcv_nxt[s])
      $fatal(1, "expected one pure ACK after an abort that took the only new acknowledgment");

    // two frames of the session fail in a row: the second goes back past the
    // first to the acknowledgment of the last whole frame
    acks_prior = pure_acks_of[s];
    send_segment(s, 80, FATE_GOOD);
    rcv_nxt[s] <= rcv_nxt[s] + 32'd11;
    repeat (2) @(negedge clk);
    f = queued_segment(s, 700, 0, 0);
    f.fate = FATE_ABORT;
    g = resend(s, model[s].una, 80);
    g.fate = FATE_ABORT;
    while (!(f.ended && g.ended)) @(negedge clk);
    drain();
    if (pure_acks_of[s] != acks_prior + 1 || last_pure_ack[s].ack != rcv_nxt[s])
      $fatal(1, "expected one pure ACK after two failed frames");
  endtask

  function automatic frame_c queued_segment(int s, int len, int hold, int bump);
    frame_c f;
    int p = int'(model[s].port);
    f = new_frame(p, CLS_NEW);
    f.fate = FATE_GOOD;
    f.session = s;
    f.seq = model[s].nxt;
    f.len = len;
    f.psum = payload_sum(len);
    f.hold = hold;
    f.bump = bump;
    grant_queue[p].push_back(f);
    return f;
  endfunction

  task automatic expect_no_ack_offer(int p, frame_c f, string what);
    while (!f.ended) begin
      @(negedge clk);
      if (ack_req_valid[p]) $fatal(1, "pure ACK offered on port %0d while %s", p, what);
    end
  endtask

  // ACK class against new segments of the same session
  task automatic directed_offer();
    frame_c f;
    frame_c ack;
    int acks_before;
    int other_before;
    int waited;

    foreach (pure_acks_of[i]) pure_acks_of[i] = 0;

    // peer data arrives in the cycle the segment is offered: its header acks it
    f = queued_segment(4, 300, 12, 55);
    expect_no_ack_offer(0, f, "a segment of the due session is offered or on the wire");
    repeat (12) begin
      @(negedge clk);
      if (ack_req_valid[0]) $fatal(1, "pure ACK offered after a segment carried the ACK");
    end
    if (pure_acks_of[4] != 0 || model[4].ack_sent != rcv_nxt[4])
      $fatal(1, "segment header did not carry the pending ACK");
    drain();

    // peer data arrives while the segment is on the wire: one pure ACK after it
    f = queued_segment(7, 600, 3, 0);
    while (f.beats_seen == 0) @(negedge clk);
    @(negedge clk);
    rcv_nxt[7] <= rcv_nxt[7] + 32'd99;
    expect_no_ack_offer(1, f, "the segment that misses the new data is on the wire");
    waited = 0;
    while (!(ack_req_valid[1] && u_dut.u_ack.o_pick[1] == sess_t'(7))) begin
      @(negedge clk);
      if (++waited > HISTORY) $fatal(1, "no pure ACK after the segment ended");
    end
    drain();
    if (pure_acks_of[7] != 1 || last_pure_ack[7].ack != rcv_nxt[7])
      $fatal(1, "expected one pure ACK for the data that arrived on the wire");

    // a pure ACK already offered goes to another due session of the port
    // when a segment of its own session is granted ahead of it
    acks_before  = pure_acks_of[4];
    other_before = pure_acks_of[8];
    rcv_nxt[4] <= rcv_nxt[4] + 32'd31;
    waited = 0;
    while (!(ack_req_valid[0] && u_dut.u_ack.o_pick[0] == sess_t'(4))) begin
      @(negedge clk);
      if (++waited > HISTORY) $fatal(1, "no pure ACK offered for peer data");
    end
    rcv_nxt[8] <= rcv_nxt[8] + 32'd17;
    repeat (2) @(negedge clk);
    f = queued_segment(4, 90, 0, 0);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_GOOD;
    grant_queue[0].push_back(ack);
    while (!(f.ended && ack.ended)) @(negedge clk);
    if (pure_acks_of[4] != acks_before || ack.session != 8 || pure_acks_of[8] != other_before + 1)
      $fatal(1, "pure ACK granted behind a segment went to session %0d, expected 8", ack.session);
    drain();

    // with no other session due the pure ACK is void and its frame is cancelled
    acks_before = pure_acks_of[4];
    rcv_nxt[4] <= rcv_nxt[4] + 32'd33;
    waited = 0;
    while (!(ack_req_valid[0] && u_dut.u_ack.o_pick[0] == sess_t'(4))) begin
      @(negedge clk);
      if (++waited > HISTORY) $fatal(1, "no pure ACK offered for peer data");
    end
    f = queued_segment(4, 120, 0, 0);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_GOOD;
    grant_queue[0].push_back(ack);
    while (!(f.ended && ack.ended)) @(negedge clk);
    if (pure_acks_of[4] != acks_before || !ack.voided || ack.fate != FATE_CANCEL)
      $fatal(
          1,
          "pure ACK behind a segment that carried its acknowledgment was sent (void %b)",
          ack.voided
      );
    drain();
    if (pure_acks_of[4] != acks_before) $fatal(1, "acknowledgment of session 4 repeated");

    // peer data a cycle ahead of the offer: the registered due vector still
    // shows the session when the segment is offered, and its header acks it
    for (int lead = 1; lead <= 2; lead++) begin
      acks_before = pure_acks_of[4];
      rcv_nxt[4] <= rcv_nxt[4] + 32'd21;
      repeat (lead - 1) @(negedge clk);
      f = queued_segment(4, 200, 10, 0);
      expect_no_ack_offer(0, f, "a segment offered just after peer data is on its way");
      drain();
      if (pure_acks_of[4] != acks_before || model[4].ack_sent != rcv_nxt[4])
        $fatal(1, "pure ACK sent for data that a segment header already acknowledged");
    end
    directed_forced();
    directed_forced_abort();
    directed_ahead_segment();
    check_all_readback();
    check_stats();
  endtask

  // A forced ACK on a session with nothing new to acknowledge must outlast a
  // long wait for the ACK-class grant while another session holds the offer.
  task automatic directed_forced();
    int forced_session = 6;
    int other_session = 8;
    int forced_before = pure_acks_of[forced_session];
    int other_before = pure_acks_of[other_session];
    int earlier = model_stat[CST_ACK_AHEAD];
    int waited = 0;

    if (model[forced_session].ack_sent != rcv_nxt[forced_session] ||
        model[forced_session].port != model[other_session].port)
      $fatal(1, "forced ACK case needs a quiet session beside another on its port");

    rcv_nxt[other_session] <= rcv_nxt[other_session] + 32'd45;
    while (!(ack_req_valid[0] && u_dut.u_ack.o_pick[0] == sess_t'(other_session))) begin
      @(negedge clk);
      if (++waited > HISTORY) $fatal(1, "no pure ACK offered for peer data");
    end

    send_ack(forced_session, model[forced_session].peer_seq, '0, 8'h10,
             model[forced_session].nxt + 32'd7,
             16'(model[forced_session].wnd >> model[forced_session].wscale));
    repeat (60) begin
      @(negedge clk);
      if (!ack_req_valid[0]) $fatal(1, "ACK offer dropped while its grant was held back");
    end
    if (model_stat[CST_ACK_AHEAD] != earlier + 1 || !model[forced_session].forced)
      $fatal(1, "ACK above snd_nxt did not force an ACK in the model");

    drain();
    if (pure_acks_of[other_session] != other_before + 1)
      $fatal(1, "expected one pure ACK for the peer data");
    if (pure_acks_of[forced_session] != forced_before + 1 ||
        last_pure_ack[forced_session].ack != rcv_nxt[forced_session])
      $fatal(1, "forced ACK was not sent after its grant was held back");
  endtask

  // A forced ACK whose own frame fails is still owed to the peer, and it must
  // outlast a held ACK-class grant, because nothing else makes that session
  // due again.
  task automatic directed_forced_abort();
    int forced_session = 6;
    int other_session = 8;
    int forced_before = pure_acks_of[forced_session];
    int other_before = pure_acks_of[other_session];
    frame_c ack;

    if (model[forced_session].ack_sent != rcv_nxt[forced_session] ||
        model[forced_session].port != model[other_session].port)
      $fatal(1, "forced abort case needs a quiet session beside another on its port");

    send_ack(forced_session, model[forced_session].peer_seq, '0, 8'h10,
             model[forced_session].nxt + 32'd9,
             16'(model[forced_session].wnd >> model[forced_session].wscale));
    repeat (HISTORY) @(negedge clk);
    wait_ack_offer(0, forced_session);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_ABORT;
    grant_queue[0].push_back(ack);
    while (!ack.ended) @(negedge clk);
    if (ack.session != forced_session || ack.voided)
      $fatal(1, "forced ACK went to session %0d, void %b", ack.session, ack.voided);

    rcv_nxt[other_session] <= rcv_nxt[other_session] + 32'd45;
    repeat (4) @(negedge clk);
    repeat (60) begin
      @(negedge clk);
      if (!ack_req_valid[0]) $fatal(1, "ACK offer dropped while its grant was held back");
    end

    drain();
    if (pure_acks_of[other_session] != other_before + 1)
      $fatal(1, "expected one pure ACK for the peer data");
    if (pure_acks_of[forced_session] != forced_before + 2 ||
        last_pure_ack[forced_session].fate != FATE_GOOD ||
        last_pure_ack[forced_session].ack != rcv_nxt[forced_session])
      $fatal(1, "forced ACK was not sent again after its own frame was aborted");
  endtask

  // An ACK above snd_nxt that arrives while a segment of the session is
  // offered still gets a pure ACK, although the segment carries the same
  // acknowledgment.
  task automatic directed_ahead_segment();
    int s = 6;
    int acks_before = pure_acks_of[s];
    int earlier = model_stat[CST_ACK_AHEAD];
    frame_c f;

    f = queued_segment(s, 300, 40, 0);
    while (offer[0] != f) @(negedge clk);
    send_ack(s, model[s].peer_seq, '0, 8'h10, model[s].nxt + 32'd5000,
             16'(model[s].wnd >> model[s].wscale));
    while (!f.ended) @(negedge clk);
    drain();
    expect_count(CST_ACK_AHEAD, earlier, "an ACK above snd_nxt with a segment offered");
    if (pure_acks_of[s] != acks_before + 1 || last_pure_ack[s].ack != rcv_nxt[s])
      $fatal(
          1,
          "ACK above snd_nxt answered only in a data segment, %0d pure ACKs",
          pure_acks_of[s] - acks_before
      );
  endtask

  function automatic frame_c resend(int s, bit [31:0] seq, int len);
    frame_c f;
    int p = int'(model[s].port);
    f = new_frame(p, CLS_RETX);
    f.fate = FATE_GOOD;
    f.session = s;
    f.seq = seq;
    f.len = len;
    f.psum = payload_sum(len);
    grant_queue[p].push_back(f);
    return f;
  endfunction

  task automatic wait_ack_offer(int p, int s);
    int waited = 0;
    while (!(ack_req_valid[p] && u_dut.u_ack.o_pick[p] == sess_t'(s))) begin
      @(negedge clk);
      if (++waited > HISTORY) $fatal(1, "no pure ACK offered on port %0d for session %0d", p, s);
    end
  endtask

  task automatic expect_probe(int s, bit [31:0] seq, int earlier);
    if (pure_acks_of[s] != earlier + 1 || !last_pure_ack[s].probe || last_pure_ack[s].seq != seq)
      $fatal(
          1,
          "session %0d: %0d pure ACKs, probe %b with sequence %h, expected one probe with %h",
          s,
          pure_acks_of[s] - earlier,
          last_pure_ack[s] != null && last_pure_ack[s].probe,
          last_pure_ack[s] == null ? 0 : last_pure_ack[s].seq,
          seq
      );
  endtask

  // resends, persist probes, halt, release and the window edge
  task automatic directed_session();
    frame_c f[3];
    frame_c ack;
    int earlier;
    int prior;
    int stalls;
    bit [31:0] una;
    bit [31:0] peer;

    // resends back to back, each with the acknowledgment of its own cycle
    install(20, 1'b0, 32'h1234_0000, 32'h1234_0000, 16'hffff, 4'd0, 32'h5000_0000);
    repeat (10) @(negedge clk);
    send_segment(20, 600, FATE_GOOD);
    send_segment(20, 600, FATE_GOOD);
    ready_percent = 100;
    earlier = first_beats_at_grant;
    prior = headers_checked;
    f[0] = resend(20, 32'h1234_0000, 600);
    f[1] = resend(20, 32'h1234_0258, 600);
    f[2] = resend(20, 32'h1234_0000, 1200);
    rcv_nxt[20] <= rcv_nxt[20] + 32'd64;
    while (!f[2].ended) @(negedge clk);
    drain();
    ready_percent = 70;
    if (headers_checked < prior + 3 || first_beats_at_grant == earlier ||
        f[1].first_beat_edge != f[0].first_beat_edge + 14 && f[1].first_beat_edge != f[1].grant_edge + 2)
      $fatal(1, "resend headers were not sent back to back");

    // probes at snd_una 0 and across the wrap
    install(21, 1'b1, 32'd0, 32'd0, 16'd0, 4'd0, 32'h7000_0000);
    repeat (10) @(negedge clk);
    prior = pure_acks_of[21];
    pulse_probe(21);
    drain();
    expect_probe(21, 32'hffff_ffff, prior);

    install(22, 1'b0, 32'hffff_ff00, 32'hffff_ff00, 16'hffff, 4'd2, 32'h0000_fff0);
    repeat (10) @(negedge clk);
    send_segment(22, 1000, FATE_GOOD);
    f[0] = resend(22, 32'hffff_ff00, 1000);
    while (!f[0].ended) @(negedge clk);
    send_ack(22, model[22].peer_seq, '0, 8'h10, 32'h0000_0100, 16'h4000);
    drain();
    if (model[22].una != 32'h100 || model[22].nxt != 32'h2e8) $fatal(1, "wrap case out of step");
    prior = pure_acks_of[22];
    pulse_probe(22);
    drain();
    expect_probe(22, 32'h0000_00ff, prior);

    // a segment granted while a probe waits takes its place
    prior = pure_acks_of[22];
    f[0]  = queued_segment(22, 50, 8, 0);
    while (offer[0] != f[0]) @(negedge clk);
    pulse_probe(22);
    drain();
    if (pure_acks_of[22] != prior) $fatal(1, "probe sent after a segment took its place");

    // a halted session sends no pure ACK and no probe
    rcv_nxt[24] <= rcv_nxt[24] + 32'd10;
    wait_ack_offer(0, 24);
    prior   = pure_acks_of[24];
    earlier = pure_acks_of[26];
    pulse_halt(24);
    rcv_nxt[26] <= rcv_nxt[26] + 32'd10;
    repeat (3) @(negedge clk);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_GOOD;
    grant_queue[0].push_back(ack);
    while (!ack.ended) @(negedge clk);
    if (ack.session != 26 || pure_acks_of[26] != earlier + 1)
      $fatal(1, "pure ACK offered prior the halt went to session %0d", ack.session);
    pulse_probe(24);
    rcv_nxt[24] <= rcv_nxt[24] + 32'd5;
    repeat (30) begin
      @(negedge clk);
      if (ack_req_valid[0] && u_dut.u_ack.o_pick[0] == sess_t'(24))
        $fatal(1, "pure ACK offered for a halted session");
    end
    drain();
    if (pure_acks_of[24] != prior) $fatal(1, "halted session sent a pure ACK");

    // a removed session acknowledges and takes ACKs until its release
    send_segment(28, 300, FATE_GOOD);
    remove(28);
    repeat (6) @(negedge clk);
    prior = updates_checked;
    send_ack(28, model[28].peer_seq, '0, 8'h10, model[28].nxt,
             16'(model[28].wnd >> model[28].wscale));
    rcv_nxt[28] <= rcv_nxt[28] + 32'd40;
    earlier = pure_acks_of[28];
    drain();
    if (updates_checked == prior || pure_acks_of[28] != earlier + 1 || model[28].una != model[28].nxt)
      $fatal(1, "removed session stopped prior its release");
    pulse_release(28);
    repeat (8) @(negedge clk);
    rcv_nxt[28] <= rcv_nxt[28] + 32'd7;
    repeat (20) begin
      @(negedge clk);
      if (ack_req_valid[0] && u_dut.u_ack.o_pick[0] == sess_t'(28))
        $fatal(1, "pure ACK offered for a released session");
    end
    drain();

    // overtaken window update, kept edge, edge kept behind the acknowledgment
    install(30, 1'b0, 32'h4000_0000, 32'h4000_0000, 16'd4000, 4'd0, 32'h6000_0000);
    repeat (10) @(negedge clk);
    send_segment(30, 1000, FATE_GOOD);
    send_segment(30, 1000, FATE_GOOD);
    una = model[30].una;
    peer = model[30].peer_seq;
    earlier = model_stat[CST_WND_BACK];
    send_ack(30, peer, '0, 8'h10, una + 1000, 16'd3500);
    send_ack(30, peer, '0, 8'h10, una + 1000, 16'd3200);
    drain();
    if (model_stat[CST_WND_BACK] != earlier || model[30].wnd != 32'd3500)
      $fatal(1, "overtaken window update moved the edge back");
    send_ack(30, peer - 10, '0, 8'h10, una + 1500, 16'd100);
    drain();
    if (model[30].wnd != 32'd3000) $fatal(1, "advance without a window update moved the edge");
    send_ack(30, peer + 1, '0, 8'h10, una + 1500, 16'd100);
    send_ack(30, peer, '0, 8'h10, una + 2000, 16'hffff);
    drain();
    if (model_stat[CST_WND_BACK] != earlier + 1 || model[30].wnd != 32'd0)
      $fatal(1, "shrink and kept edge behind snd_una not reached");

    // window events held by the host hold back the ACK events
    install(32, 1'b0, 32'h0800_0000, 32'h0800_0000, 16'd60000, 4'd0, 32'h0900_0000);
    repeat (10) @(negedge clk);
    evt_hold = 1'b1;
    earlier  = events_checked;
    stalls   = ack_stall_cycles;
    for (int i = 0; i < 10; i++)
      send_ack(32, 32'h0900_0000 + 32'(i), '0, 8'h10, 32'h0800_0000, 16'(59000 - 1000 * i));
    repeat (60) @(negedge clk);
    if (ack_stall_cycles == stalls || ack_queue.size() == 0)
      $fatal(1, "ACK events went on while the window events waited");
    evt_hold = 1'b0;
    drain();
    if (events_checked != earlier + 10) $fatal(1, "window events lost");

    directed_stop();
    check_all_readback();
    check_stats();
  endtask

  // A pure ACK or a resend of a session that halts or is released after its
  // offer is void, and the MAC cancels it before its start character. The
  // start check one cycle after the halt already sees it.
  task automatic directed_stop();
    frame_c ack;
    frame_c first;
    frame_c later;
    int prior;
    int voids_before;

    // RST halt with the pure ACK offered and no other session due
    drain();
    rcv_nxt[34] <= rcv_nxt[34] + 32'd10;
    wait_ack_offer(0, 34);
    prior = pure_acks_of[34];
    pulse_rx_halt(34);
    repeat (2) @(negedge clk);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_GOOD;
    grant_queue[0].push_back(ack);
    while (!ack.ended) @(negedge clk);
    if (!ack.voided || pure_acks_of[34] != prior)
      $fatal(1, "pure ACK of a halted session was not void");
    drain();

    // retry-limit halt of a resend granted behind a long frame of another session
    first = queued_segment(38, 1400, 0, 0);
    later = resend(36, model[36].una - 32'd100, 100);
    while (later.grant_edge < 0) @(negedge clk);
    pulse_halt(36);
    while (!(first.ended && later.ended)) @(negedge clk);
    if (first.voided || !later.voided) $fatal(1, "resend of a halted session was not void");
    drain();

    // a resend granted in the cycle of the RST halt of its session
    voids_before = voids_seen;
    #0.2;
    later = resend(40, model[40].una - 32'd60, 60);
    pulse_rx_halt(40);
    while (!later.ended) @(negedge clk);
    if (!later.voided || later.start_checked == 0 || voids_seen != voids_before + 1)
      $fatal(1, "resend granted with the halt of its session was not void");
    drain();

    // release with the pure ACK offered
    rcv_nxt[42] <= rcv_nxt[42] + 32'd5;
    wait_ack_offer(0, 42);
    prior = pure_acks_of[42];
    pulse_release(42);
    repeat (2) @(negedge clk);
    ack = new_frame(0, CLS_ACK);
    ack.fate = FATE_GOOD;
    grant_queue[0].push_back(ack);
    while (!ack.ended) @(negedge clk);
    if (!ack.voided || pure_acks_of[42] != prior)
      $fatal(1, "pure ACK of a released session was not void");
    drain();
  endtask

  // A reset after a drain uninstalls every session and keeps all of its
  // readback words, until the session is installed again. Session 0 is
  // opened at snd_una = snd_nxt = 0x1000 first. rcv_nxt then moves for every
  // session, and no ACK may follow for a session that is not installed.
  task automatic directed_reset();
    drain();
    remove(0);
    pulse_release(0);
    repeat (8) @(negedge clk);
    install(0, 1'b0, 32'h1000, 32'h1000, 16'd8000, 4'd0, 32'h5000_0000);
    drain();
    check_all_readback();
    apply_reset(4, 1'b1);
    check_all_readback();
    for (int s = 0; s < session_count; s++) rcv_nxt[s] <= rcv_nxt[s] + 32'd100;
    repeat (40) begin
      @(negedge clk);
      if (ack_req_valid != '0) $fatal(1, "ACK offered after a reset with no session installed");
    end
    check_all_readback();
    install_traffic();
    repeat (10) @(negedge clk);
    check_all_readback();
  endtask

  task automatic random_phase(int cycles, bit with_reset);
    int reset_at = with_reset ? rand_range(cycles / 4, cycles / 2) : -1;
    traffic_on = 1;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (i == reset_at) begin
        traffic_on = 0;
        apply_reset(3);
        resets_done++;
        // the first cycle out of reset carries a readback and an install
        rd_valid   <= 1'b1;
        rd_session <= sess_t'(TRAFFIC_SESSIONS - 1);
        @(negedge clk);
        rd_valid <= 1'b0;
        @(negedge clk);
        install_traffic();
        traffic_on = 1;
      end
    end
    drain();
    check_all_readback();
    check_stats();
  endtask

  initial begin
    sess_cmd_valid = 1'b0;
    sess_cmd = '0;
    tx_req_valid = '0;
    tx_req = '0;
    rtx_req = '0;
    grant_valid = '0;
    grant = '0;
    psum_valid = '0;
    psum = '0;
    hdr_ready = '0;
    tx_done_valid = '0;
    tx_done = '0;
    ack_evt_valid = 1'b0;
    ack_evt = '0;
    ack_force_valid = 1'b0;
    ack_force = '0;
    probe_valid = 1'b0;
    probe = '0;
    halt_valid = 1'b0;
    halt = '0;
    rx_halt_valid = 1'b0;
    rx_halt = '0;
    release_valid = 1'b0;
    release_session = '0;
    sess_evt_ready = 1'b0;
    rd_valid = 1'b0;
    rd_session = '0;
    rcv_nxt = '0;
    rcv_wnd = '0;
    local_mac = {48'h02_00_00_00_01_01, 48'h02_00_00_00_00_01};
    next_hop_mac = {48'h02_aa_00_00_00_02, 48'h02_aa_00_00_00_01};
    local_ip = {32'hc0a8_0102, 32'hc0a8_0101};
    port_vlan[0] = '{tag_en: 1'b0, pcp: 3'd0, vlan_id: 12'd0};
    port_vlan[1] = '{tag_en: 1'b1, pcp: 3'd5, vlan_id: 12'h123};
    ip_ttl = 8'd64;

    @(negedge clk);
    apply_reset(4);
    @(negedge clk);
    install_traffic();
    repeat (10) @(negedge clk);
    check_all_readback();

    directed();
    directed_offer();
    directed_session();
    directed_reset();

    random_phase(20000, 1'b0);
    early_abort   = 1'b1;
    ready_percent = 95;
    grant_percent = 80;
    random_phase(20000, 1'b1);
    ready_percent = 30;
    ack_percent   = 60;
    abort_percent = 30;
    random_phase(20000, 1'b0);

    // remove and release every traffic session and read the final state
    for (int s = 0; s < traffic_count; s++) remove(s);
    repeat (8) @(negedge clk);
    for (int s = 0; s < traffic_count; s++) begin
      if (!model[s].installed) $fatal(1, "session %0d uninstalled by its remove", s);
      pulse_release(s);
    end
    repeat (8) @(negedge clk);
    check_all_readback();

    if (headers_checked < 1000 || pure_acks_checked < 20 || updates_checked < 500 ||
        dupacks_checked < 3 || readbacks_checked < 4 * NUM_SESSIONS || stats_checked < 4 ||
        offers_checked == 0 || held_offers < 100 || commits_seen < 100 || rollbacks_seen < 10 || resets_done == 0 ||
        wraps_seen == 0 || odd_lengths < 10 || vlan_headers < 10 || first_beats_checked < 1000 ||
        first_beats_at_grant < 100 || beats_followed < 10000 || probes_checked < 5 ||
        events_checked < 12 || voids_seen == 0 || void_grants == 0)
      $fatal(
          1,
          "coverage short: headers %0d pure %0d updates %0d dups %0d reads %0d stats %0d offers %0d commits %0d rollbacks %0d resets %0d wraps %0d odd %0d vlan %0d",
          headers_checked,
          pure_acks_checked,
          updates_checked,
          dupacks_checked,
          readbacks_checked,
          stats_checked,
          offers_checked,
          commits_seen,
          rollbacks_seen,
          resets_done,
          wraps_seen,
          odd_lengths,
          vlan_headers
      );
    $display(
        "headers %0d pure ACKs %0d updates %0d duplicates %0d readbacks %0d commits %0d rollbacks %0d",
        headers_checked, pure_acks_checked, updates_checked, dupacks_checked, readbacks_checked,
        commits_seen, rollbacks_seen);
    $display(
        "first beats %0d (%0d at grant + 2) beats followed %0d probes %0d window events %0d voids %0d (%0d at the grant)",
        first_beats_checked, first_beats_at_grant, beats_followed, probes_checked, events_checked,
        voids_seen, void_grants);
    $display("PASS");
    $finish;
  end

endmodule
