`define WAIT_UNTIL(cond, limit, what) \
  begin \
    int waited; \
    waited = 0; \
    while (!(cond)) begin \
      @(posedge clk); \
      if (++waited > (limit)) fail({"timed out waiting for ", what}); \
    end \
  end

module tb_gsk_retx;
  import gsk_pkg::*;
  import gsk_retx_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int DRAIN_LIMIT = 40_000;
  localparam int MAX_OUTSTANDING = 2;
  localparam int MAX_PAYLOADS = 2;

  typedef enum int {
    FATE_COMMIT,
    FATE_ABORT,
    FATE_CANCEL
  } fate_e;

  typedef struct {
    bit        is_new;
    tx_class_e class_id;
    int        session;
    seq_t      seq;
    int        len;
    int        pay_len;
    int        blocks;
    csum_t     psum;
    fate_e     fate;
    longint    grant_cycle;
    longint    done_after;
    // fixed delays from the grant for directed frames, random when zero
    int        done_delay;
    int        psum_delay;
    // the end waits for a remove of the session, then remove_gap cycles
    bit        end_on_remove;
    int        remove_gap;
    bit        pay_done;
    byte       data[];
  } frame_t;

  // a resend as the mac model grants it
  typedef struct {
    int     session;
    seq_t   seq;
    int     len;
    longint offer_cycle;
    longint grant_cycle;
    longint end_cycle;
    int     index;
    byte    data[];
  } resend_t;

  typedef struct {
    seq_t   seq;
    int     len;
    int     blocks;
    csum_t  psum;
    longint commit_cycle;
    byte    data[];
  } segment_t;

  typedef struct {
    longint due;
    csum_t  psum;
  } psum_item_t;

  logic                          clk;
  logic                          rst_n;
  longint                        cycle;
  string                         test_name = "unit";

  // dut ports
  logic                          sess_cmd_valid;
  sess_cmd_t                     sess_cmd;
  logic       [   NUM_PORTS-1:0] tx_req_valid;
  tx_req_t    [   NUM_PORTS-1:0] tx_req;
  logic       [   NUM_PORTS-1:0] grant_valid;
  grant_t     [   NUM_PORTS-1:0] grant;
  logic       [   NUM_PORTS-1:0] psum_valid;
  csum_t      [   NUM_PORTS-1:0] psum;
  logic       [   NUM_PORTS-1:0] pay_valid;
  logic       [   NUM_PORTS-1:0] pay_ready;
  beat_t      [   NUM_PORTS-1:0] pay;
  logic       [   NUM_PORTS-1:0] tx_done_valid;
  tx_done_t   [   NUM_PORTS-1:0] tx_done;
  logic                          wnd_upd_valid;
  wnd_upd_t                      wnd_upd;
  logic                          dupack_valid;
  sess_t                         dupack;
  logic       [   NUM_PORTS-1:0] rtx_req_valid;
  rtx_req_t   [   NUM_PORTS-1:0] rtx_req;
  logic       [   NUM_PORTS-1:0] rtx_pay_valid;
  logic       [   NUM_PORTS-1:0] rtx_pay_ready;
  beat_t      [   NUM_PORTS-1:0] rtx_pay;
  block_cnt_t [   NUM_PORTS-1:0] free_blocks;
  block_cnt_t [NUM_SESSIONS-1:0] sess_blocks;
  logic                          sess_evt_valid;
  logic                          sess_evt_ready;
  sess_evt_t                     sess_evt;
  logic                          init_done;
  logic       [   BST_COUNT-1:0] stat;
  logic       [NUM_SESSIONS-1:0] wnd_blocked;
  logic       [NUM_SESSIONS-1:0] unoffered;
  logic                          rx_evt_valid;
  sess_evt_t                     rx_evt;
  logic                          probe_valid;
  sess_t                         probe;
  logic                          halt_valid;
  sess_t                         halt;
  logic                          release_valid;
  sess_t                         release_session;
  logic                          hoff_valid;
  logic                          hoff_ready;
  hoff_beat_t                    hoff;
  logic                          hoff_idle;

  gsk_retx dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sess_cmd_valid(sess_cmd_valid),
      .i_sess_cmd      (sess_cmd),
      .i_tx_req_valid  (tx_req_valid),
      .i_tx_req        (tx_req),
      .i_grant_valid   (grant_valid),
      .i_grant         (grant),
      .i_psum_valid    (psum_valid),
      .i_psum          (psum),
      .i_pay_valid     (pay_valid),
      .i_pay_ready     (pay_ready),
      .i_pay           (pay),
      .i_tx_done_valid (tx_done_valid),
      .i_tx_done       (tx_done),
      .i_wnd_upd_valid (wnd_upd_valid),
      .i_wnd_upd       (wnd_upd),
      .i_dupack_valid  (dupack_valid),
      .i_dupack        (dupack),
      .i_wnd_blocked   (wnd_blocked),
      .i_unoffered     (unoffered),
      .i_rx_evt_valid  (rx_evt_valid),
      .i_rx_evt        (rx_evt),
      .o_rtx_req_valid (rtx_req_valid),
      .o_rtx_req       (rtx_req),
      .o_rtx_pay_valid (rtx_pay_valid),
      .i_rtx_pay_ready (rtx_pay_ready),
      .o_rtx_pay       (rtx_pay),
      .o_free_blocks   (free_blocks),
      .o_sess_blocks   (sess_blocks),
      .o_sess_evt_valid(sess_evt_valid),
      .i_sess_evt_ready(sess_evt_ready),
      .o_sess_evt      (sess_evt),
      .o_probe_valid   (probe_valid),
      .o_probe         (probe),
      .o_halt_valid    (halt_valid),
      .o_halt          (halt),
      .o_release_valid (release_valid),
      .o_release       (release_session),
      .o_hoff_valid    (hoff_valid),
      .i_hoff_ready    (hoff_ready),
      .o_hoff          (hoff),
      .i_hoff_idle     (hoff_idle),
      .o_init_done     (init_done),
      .o_stat          (stat)
  );

  // the ring proof's invariants on both ports, with copies of the RAMs for the macro builds
  bind gsk_retx_port gsk_retx_ring_inv u_ring_inv (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_owned            (owned_r),
      .i_owner            (owner_r),
      .i_record_session   (record_session_r),
      .i_shadow_grant     (shadow_grant_r),
      .i_shadow_pay       (shadow_pay_r),
      .i_init_done        (init_done_r),
      .i_init_done_d      (init_done_d_r),
      .i_init_block       (init_block_r),
      .i_ring_push_d      (ring_push_r),
      .i_avail            (avail_r),
      .i_unused_valid     (o_unused_valid),
      .i_unused_blocks    (o_unused_blocks),
      .i_ring_count       (u_ring.count_r),
      .i_ring_full        (u_ring.full_r),
      .i_ring_ram_count   (u_ring.ram_count_r),
      .i_ring_wr_ptr      (u_ring.wr_ptr_r),
      .i_ring_rd_ptr      (u_ring.rd_ptr_r),
      .i_ring_read_pending(u_ring.read_pending_r),
      .i_ring_slot_count  (u_ring.slot_count_r),
      .i_ring_slots       (u_ring.slot_data_r),
      .i_ring_rdata       (u_ring.ram_rdata),
      .i_ring_ram_write   (u_ring.ram_write),
      .i_ring_ram_data    (ring_push_block),
      .i_ring_mem         ('0),
      .i_rec_count        (u_wr.rec_count_r),
      .i_grant_ptr        (u_wr.grant_ptr_r),
      .i_pay_ptr          (u_wr.pay_ptr_r),
      .i_done_ptr         (u_wr.done_ptr_r),
      .i_retire_ptr       (u_wr.retire_ptr_r),
      .i_rec_session      (u_wr.rec_session_r),
      .i_rec_blocks       (u_wr.rec_blocks_r),
      .i_rec_first        (u_wr.rec_first_r),
      .i_rec_last         (u_wr.rec_last_r),
      .i_rec_taken        (u_wr.rec_taken_r),
      .i_rec_pay_done     (u_wr.rec_pay_done_r),
      .i_rec_done         (u_wr.rec_done_r),
      .i_rec_aborted      (u_wr.rec_aborted_r),
      .i_rec_desc_ready   (u_wr.rec_desc_ready_r),
      .i_rec_desc_done    (u_wr.rec_desc_done_r),
      .i_fresh            (u_wr.fresh_r),
      .i_desc_row         (u_wr.desc_row_r),
      .i_need_block       (u_wr.need_block_r),
      .i_row              (u_wr.row_r),
      .i_word             (u_wr.word_r),
      .i_wr_block         (u_wr.block_r),
      .i_live             (u_list.live_r),
      .i_head             (u_list.head_r),
      .i_tail_first       (u_list.tail_first_r),
      .i_tail_last        (u_list.tail_last_r),
      .i_walk_state       (u_list.state_r),
      .i_abort_job        (u_list.abort_job_r),
      .i_walk_session     (u_list.session_r),
      .i_seg_first        (u_list.seg_first_r),
      .i_walk_tail        (u_list.seg_tail_r),
      .i_walk_block       (u_list.block_r),
      .i_block_from_ram   (u_list.block_from_ram_r),
      .i_left             (u_list.left_r),
      .i_alloc_pend       (u_list.alloc_pend_r),
      .i_alloc_addr       (u_list.alloc_addr_r),
      .i_alloc_data       (u_list.alloc_data_r),
      .i_link_rd_data     (u_list.link_rd_data),
      .i_seg_rd_blocks    (u_list.seg_rd_data.blocks),
      .i_commit           (u_list.commit),
      .i_list_kept        (u_list.list_kept),
      .i_link_wr          (u_list.link_wr),
      .i_link_wr_addr     (u_list.link_wr_addr),
      .i_link_wr_data     (u_list.link_wr_data),
      .i_link_mem         ('0),
      .i_seg_wr           (u_list.seg_wr),
      .i_seg_wr_addr      (u_list.i_retire.first_block),
      .i_seg_wr_blocks    (u_list.seg_wr_data.blocks),
      .i_seg_mem          ('0),
      .i_job_count        (u_list.u_jobs.count_r),
      .i_job_full         (u_list.u_jobs.full_r),
      .i_job_nonempty     (u_list.u_jobs.nonempty_r),
      .i_job_wr_ptr       (u_list.u_jobs.wr_ptr_r),
      .i_job_rd_ptr       (u_list.u_jobs.rd_ptr_r),
      .i_job_push         (u_list.u_jobs.push),
      .i_job_data         (u_list.u_jobs.i_data),
      .i_job_mem          ('0)
  );

  // reference model
  seq_t       snd_una                      [NUM_SESSIONS];
  seq_t       snd_nxt                      [NUM_SESSIONS];
  int         block_cap                    [NUM_SESSIONS];
  int         session_count = NUM_SESSIONS;
  bit         busy                         [NUM_SESSIONS];
  bit         withheld                     [NUM_SESSIONS];
  segment_t   seg_list                     [NUM_SESSIONS] [    $];
  int         reserved                     [NUM_SESSIONS];
  frame_t     frames                       [   NUM_PORTS] [    $];
  frame_t     payloads                     [   NUM_PORTS] [    $];
  psum_item_t psums                        [   NUM_PORTS] [    $];
  int         beat_index                   [   NUM_PORTS];
  longint     pay_start                    [   NUM_PORTS];
  longint     last_psum_due                [   NUM_PORTS];
  frame_t     directed                     [   NUM_PORTS] [    $];
  frame_t     offers                       [   NUM_PORTS] [    $];
  longint     offer_grant_at               [   NUM_PORTS];
  int         offer_delay                  [   NUM_PORTS];
  int         offer_armed                  [   NUM_PORTS];
  bit         offer_checked                [   NUM_PORTS];
  longint     check_pick                   [   NUM_PORTS];
  int         check_cycles                 [   NUM_PORTS];
  sess_cmd_t  cmd_queue                    [           $];
  int         ack_session                  [           $];
  seq_t       ack_una                      [           $];
  int         upd_session                  [           $];
  bit         removed                      [NUM_SESSIONS];
  bit         halted                       [NUM_SESSIONS];
  segment_t   archive                      [NUM_SESSIONS] [seq_t];
  resend_t    rtx_wire                     [   NUM_PORTS] [    $];
  resend_t    resent                       [           $];
  int         rtx_beat                     [   NUM_PORTS];
  longint     rtx_pay_at                   [   NUM_PORTS];
  longint     offer_cycle                  [   NUM_PORTS];
  bit         offer_seen                   [   NUM_PORTS];
  bit         rtx_allowed;
  bit         rtx_hold;
  bit         rtx_line_rate;
  int         rtx_stall_pct;
  int         hoff_stall_pct;
  segment_t   hoff_expected                [NUM_SESSIONS] [    $];
  int         hoff_beat_index;
  int         hoff_segments;
  int         host_words                   [           $];
  longint     probe_cycles                 [NUM_SESSIONS] [    $];
  longint     halt_cycles                  [NUM_SESSIONS] [    $];
  int         halt_expected                [           $];
  int         released                     [           $];
  int         dupack_queue                 [           $];
  int         last_grant_blocks            [   NUM_PORTS];
  int         rst_queue                    [           $];
  int         halt_events;

  // knobs
  bit         traffic_on;
  bit         acks_on;
  int         grant_pct;
  int         ack_pct;
  int         abort_pct;
  int         cancel_pct;
  int         other_class_pct;
  int         max_len;
  int         stall_pct;
  int         active_sessions;
  bit         ack_whole;
  // cycles from a grant or a last beat to the next payload beat, random when negative
  int         pay_gap = -1;

  // results
  int         checks;
  longint     commits;
  longint     rollbacks;
  longint     stat_seen                    [   BST_COUNT];
  longint     other_blocks_sent;
  longint     paired_commits;
  bit         commit_seen;
  // new segments granted and not yet committed or rolled back, from the stat pulses
  int         waiting_segments;
  int         waiting_before;
  int         most_waiting;
  longint     zero_free_cycles;
  longint     last_commit_at;
  longint     last_freed_at;
  int         min_free = NUM_BLOCKS;

  initial begin
    clk = 1'b0;
    forever #1.6 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic int blocks_of(int len);
    return (len + SEG_DESC_BYTES + BLOCK_BYTES - 1) / BLOCK_BYTES;
  endfunction

  function automatic int port_of(int session);
    return session % NUM_PORTS;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  task automatic fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    $fatal(1, "%s", message);
  endtask

  function automatic int model_blocks(int session);
    int total;
    total = reserved[session];
    for (int k = 0; k < seg_list[session].size(); k++) total += seg_list[session][k].blocks;
    return total;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < session_count; s++) begin
      seg_list[s].delete();
      busy[s] = 0;
      reserved[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      frames[p].delete();
      payloads[p].delete();
      psums[p].delete();
      directed[p].delete();
      beat_index[p] = 0;
      last_psum_due[p] = 0;
    end
    cmd_queue.delete();
    ack_session.delete();
    ack_una.delete();
    upd_session.delete();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      removed[s] = 0;
      halted[s]  = 0;
      archive[s].delete();
      hoff_expected[s].delete();
      probe_cycles[s].delete();
      halt_cycles[s].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      rtx_wire[p].delete();
      rtx_beat[p]   = 0;
      offer_seen[p] = 0;
    end
    resent.delete();
    released.delete();
    halt_expected.delete();
    hoff_beat_index = 0;
    host_words.delete();
  endfunction

  // timers default to the longest timeout, which never expires in a test
  function automatic void install_timed(int session, seq_t una, int cap, int rto_init, int rto_max,
                                        int retry_limit);
    sess_cmd_t cmd;
    cmd = '0;
    cmd.op = SCMD_INSTALL;
    cmd.session = sess_t'(session);
    cmd.cfg.port = 1'(port_of(session));
    cmd.cfg.snd_una = una;
    cmd.cfg.snd_nxt = una;
    cmd.cfg.block_cap = block_cnt_t'(cap);
    cmd.cfg.rto_init = 16'(rto_init);
    cmd.cfg.rto_max = 16'(rto_max);
    cmd.cfg.retry_limit = 4'(retry_limit);
    snd_una[session] = una;
    snd_nxt[session] = una;
    block_cap[session] = cap;
    removed[session] = 0;
    halted[session] = 0;
    seg_list[session].delete();
    cmd_queue.push_back(cmd);
  endfunction

  function automatic void install(int session, seq_t una, int cap);
    install_timed(session, una, cap, 16'hffff, 16'hffff, 15);
  endfunction

  int removed_expected[$];
  int removed_seen;

  function automatic void remove(int session);
    sess_cmd_t cmd;
    removed_expected.push_back(session);
    cmd = '0;
    cmd.op = SCMD_REMOVE;
    cmd.session = sess_t'(session);
    removed[session] = 1;
    cmd_queue.push_back(cmd);
  endfunction

  // one session picked among those of the port that can take a segment
  function automatic int pick_session(int port, int len);
    int candidates[$];
    int blocks;
    blocks = blocks_of(len);
    for (int s = port; s < session_count; s += NUM_PORTS) begin
      if (!busy[s] && !removed[s] && !halted[s] && s < active_sessions
          && int'(sess_blocks[s]) + blocks <= block_cap[s]) begin
        candidates.push_back(s);
      end
    end
    // free_blocks does not yet count a grant of the cycle before
    if (candidates.size() == 0 || int'(free_blocks[port]) - last_grant_blocks[port] < blocks) begin
      return -1;
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_len();
    if (chance(70)) begin
      return rand_range(1, 120);
    end
    return rand_range(1, max_len);
  endfunction

  function automatic frame_t new_segment(int session, int len, fate_e fate);
    frame_t frame;
    frame.is_new = 1;
    frame.class_id = CLS_NEW;
    frame.session = session;
    frame.seq = snd_nxt[session];
    frame.len = len;
    frame.pay_len = len;
    frame.blocks = blocks_of(len);
    frame.psum = csum_t'($urandom);
    frame.fate = fate;
    frame.data = new[len];
    foreach (frame.data[k]) frame.data[k] = byte'($urandom);
    return frame;
  endfunction

  task automatic grant_segment(int port, frame_t frame);
    last_grant_blocks[port] = frame.blocks;
    frame.grant_cycle = cycle;
    frame.done_after = cycle +
        longint'(frame.done_delay > 0 ? frame.done_delay : rand_range(2, 40));
    busy[frame.session] = 1;
    reserved[frame.session] += frame.blocks;
    grant_valid[port] <= 1'b1;
    grant[port].class_id <= CLS_NEW;
    tx_req_valid[port] <= 1'b1;
    tx_req[port] <= '0;
    tx_req[port].session <= sess_t'(frame.session);
    tx_req[port].seq <= frame.seq;
    tx_req[port].len <= seg_len_t'(frame.len);
    frames[port].push_back(frame);
    payloads[port].push_back(frame);
    if (last_psum_due[port] < cycle) begin
      last_psum_due[port] = cycle;
    end
    if (frame.psum_delay > 0) begin
      if (last_psum_due[port] < cycle + longint'(frame.psum_delay)) begin
        last_psum_due[port] = cycle + longint'(frame.psum_delay);
      end
    end else begin
      last_psum_due[port] = last_psum_due[port] + longint'(rand_range(1, 4));
    end
    if (last_psum_due[port] > cycle + 8) begin
      last_psum_due[port] = cycle + 8;
    end
    psums[port].push_back('{due: last_psum_due[port], psum: frame.psum});
    if (payloads[port].size() == 1) begin
      pay_start[port] = cycle + longint'(pay_gap >= 0 ? pay_gap : rand_range(1, 12));
    end
  endtask

  // A resend must name a committed segment of its session and carry the
  // length and sum it was first sent with.
  task automatic grant_resend(int port);
    resend_t item;
    frame_t  frame;
    int      session;
    session = int'(rtx_req[port].session);
    if (!rtx_allowed) fail($sformatf("resend offered on port %0d", port));
    if (port_of(session) != port)
      fail($sformatf("resend of session %0d on port %0d", session, port));
    if (!archive[session].exists(rtx_req[port].seq)) begin
      fail($sformatf("resend of session %0d at %h was never sent", session, rtx_req[port].seq));
    end
    if (int'(rtx_req[port].len) != archive[session][rtx_req[port].seq].len
        || rtx_req[port].psum != archive[session][rtx_req[port].seq].psum) begin
      fail($sformatf(
           "resend of session %0d at %h: length %0d sum %h",
           session,
           rtx_req[port].seq,
           rtx_req[port].len,
           rtx_req[port].psum
           ));
    end
    item.session = session;
    item.seq = rtx_req[port].seq;
    item.len = int'(rtx_req[port].len);
    item.offer_cycle = offer_cycle[port];
    item.grant_cycle = cycle;
    item.data = archive[session][rtx_req[port].seq].data;
    item.end_cycle = 0;
    item.index = resent.size();
    if (rtx_wire[port].size() == 0) rtx_pay_at[port] = cycle + 14;
    rtx_wire[port].push_back(item);
    resent.push_back(item);
    offer_seen[port] = 0;
    grant_valid[port] <= 1'b1;
    grant[port].class_id <= CLS_RETX;
    frame.is_new = 0;
    frame.class_id = CLS_RETX;
    frame.grant_cycle = cycle;
    frame.done_after = cycle;
    frame.pay_done = 0;
    frames[port].push_back(frame);
  endtask

  // resend payload as the mac takes it, one beat a cycle once the header is out
  task automatic drive_resend(int port);
    // the offer seen in a grant cycle is the one being granted
    if (rtx_req_valid[port] && !offer_seen[port]
        && !(grant_valid[port] && grant[port].class_id == CLS_RETX)) begin
      offer_seen[port]  = 1;
      offer_cycle[port] = cycle;
    end
    if (rtx_pay_valid[port] && rtx_pay_ready[port]) begin
      resend_t item;
      int first;
      if (rtx_wire[port].size() == 0)
        fail($sformatf("resend beat before a grant on port %0d", port));
      item  = rtx_wire[port][0];
      first = rtx_beat[port] * 4;
      for (int lane = 0; lane < 4; lane++) begin
        if (first + lane < item.len && rtx_pay[port].data[lane*8+:8] !== item.data[first+lane]) begin
          fail($sformatf(
               "resend of session %0d at %h, byte %0d: %h, expected %h",
               item.session,
               item.seq,
               first + lane,
               rtx_pay[port].data[lane*8+:8],
               item.data[first+lane]
               ));
        end
        if (rtx_pay[port].last && rtx_pay[port].keep[lane] != (first + lane < item.len)) begin
          fail($sformatf(
               "resend of session %0d at %h: keep %b", item.session, item.seq, rtx_pay[port].keep));
        end
      end
      if (rtx_pay[port].last != (first + 4 >= item.len)) begin
        fail($sformatf(
             "resend of session %0d at %h: last on beat %0d", item.session, item.seq, rtx_beat[port]
             ));
      end
      if (rtx_pay[port].last) begin
        resent[item.index].end_cycle = cycle;
        void'(rtx_wire[port].pop_front());
        for (int k = 0; k < frames[port].size(); k++) begin
          if (frames[port][k].class_id == CLS_RETX && !frames[port][k].pay_done) begin
            frames[port][k].pay_done = 1;
            break;
          end
        end
        rtx_beat[port]   = 0;
        rtx_pay_at[port] = cycle + 20;
      end else begin
        rtx_beat[port]++;
      end
    end else if (rtx_pay_ready[port] && rtx_line_rate && rtx_wire[port].size() > 0
                 && cycle > rtx_pay_at[port]) begin
      fail($sformatf("resend payload ran dry on port %0d", port));
    end
    if (rtx_wire[port].size() > 0 && cycle + 1 >= rtx_pay_at[port] && !chance(rtx_stall_pct)) begin
      rtx_pay_ready[port] <= 1'b1;
    end else begin
      rtx_pay_ready[port] <= 1'b0;
    end
  endtask

  // stimulus, one port
  task automatic drive_port(int port);
    frame_t frame;
    int session;
    bit hold;

    grant_valid[port] <= 1'b0;
    tx_req_valid[port] <= 1'b0;
    psum_valid[port] <= 1'b0;
    tx_done_valid[port] <= 1'b0;
    if (!grant_valid[port] || grant[port].class_id != CLS_NEW) last_grant_blocks[port] = 0;

    // An offer waits for a remove of its session when it is armed, and goes
    // up offer_delay cycles after the cycle that carries the command.
    if (offers[port].size() > 0 && offer_armed[port] > 0) begin
      offer_armed[port]++;
    end
    if (offers[port].size() > 0 && offer_armed[port] == 0 && !offer_checked[port] && sess_cmd_valid
        && sess_cmd.op == SCMD_REMOVE && int'(sess_cmd.session) == offers[port][0].session) begin
      offer_armed[port] = 1;
    end
    if (offer_armed[port] > 0 && offer_armed[port] >= offer_delay[port]) begin
      offer_armed[port] = -1;
      offer_grant_at[port] = cycle + 30;
    end
    // a checked offer goes up check_cycles after the cycle of its pick
    if (offers[port].size() > 0 && offer_checked[port] && offer_armed[port] == 0
        && cycle == check_pick[port] + longint'(check_cycles[port]) - 1) begin
      offer_armed[port] = -1;
      offer_grant_at[port] = cycle + 30;
    end
    if (offers[port].size() > 0 && offer_armed[port] < 0) begin
      tx_req_valid[port] <= 1'b1;
      tx_req[port] <= '0;
      tx_req[port].session <= sess_t'(offers[port][0].session);
      tx_req[port].seq <= offers[port][0].seq;
      tx_req[port].len <= seg_len_t'(offers[port][0].len);
    end

    // grant, resends first
    if (rtx_req_valid[port] && !rtx_hold && frames[port].size() < MAX_OUTSTANDING
        && (rtx_wire[port].size() == 0 || (rtx_wire[port].size() == 1 && cycle >= rtx_pay_at[port]))
        && !grant_valid[port]) begin
      grant_resend(port);
    end else if (offers[port].size() > 0 && offer_armed[port] < 0
                 && cycle >= offer_grant_at[port] && frames[port].size() < MAX_OUTSTANDING
                 && payloads[port].size() < MAX_PAYLOADS) begin
      grant_segment(port, offers[port].pop_front());
    end else if (offers[port].size() == 0 && init_done && directed[port].size() > 0
                 && frames[port].size() < MAX_OUTSTANDING
        && payloads[port].size() < MAX_PAYLOADS) begin
      grant_segment(port, directed[port].pop_front());
    end else if (traffic_on && init_done && frames[port].size() < MAX_OUTSTANDING
        && payloads[port].size() < MAX_PAYLOADS && chance(
            grant_pct
        )) begin
      if (chance(other_class_pct)) begin
        frame.is_new = 0;
        frame.class_id = chance(50) ? CLS_ACK : CLS_RAW;
        frame.grant_cycle = cycle;
        frame.done_after = cycle + longint'(rand_range(2, 30));
        grant_valid[port] <= 1'b1;
        grant[port].class_id <= frame.class_id;
        tx_req[port] <= '0;
        frames[port].push_back(frame);
      end else begin
        int len;
        len = pick_len();
        session = pick_session(port, len);
        if (session >= 0) begin
          fate_e fate;
          fate  = chance(abort_pct) ? FATE_ABORT : chance(cancel_pct) ? FATE_CANCEL : FATE_COMMIT;
          frame = new_segment(session, len, fate);
          grant_segment(port, frame);
        end
      end
    end

    // payload sum, in grant order and within 8 cycles
    if (psums[port].size() > 0 && psums[port][0].due <= cycle) begin
      psum_valid[port] <= 1'b1;
      psum[port] <= psums[port][0].psum;
      void'(psums[port].pop_front());
    end

    // payload beats
    if (pay_valid[port] && pay_ready[port]) begin
      if (pay[port].last) begin
        frame = payloads[port].pop_front();
        for (int k = 0; k < frames[port].size(); k++) begin
          if (frames[port][k].is_new && frames[port][k].grant_cycle == frame.grant_cycle) begin
            frames[port][k].pay_done = 1;
          end
        end
        beat_index[port] = 0;
        pay_start[port]  = cycle + longint'(pay_gap >= 0 ? pay_gap : rand_range(0, 6));
      end else begin
        beat_index[port]++;
      end
    end else if (pay_valid[port]) begin
      hold = 1;
    end
    pay_ready[port] <= !chance(stall_pct);
    if (hold) begin
      pay_valid[port] <= 1'b1;
    end else if (payloads[port].size() > 0 && cycle >= pay_start[port]
                 && cycle > payloads[port][0].grant_cycle && !chance(
            stall_pct
        )) begin
      int first;
      int count;
      first = beat_index[port] * 4;
      count = payloads[port][0].pay_len - first;
      if (count > 4) count = 4;
      pay_valid[port] <= 1'b1;
      for (int lane = 0; lane < 4; lane++) begin
        pay[port].data[lane*8+:8] <= lane < count ? payloads[port][0].data[first+lane] : 8'hxx;
        pay[port].keep[lane] <= lane < count;
      end
      pay[port].last <= first + 4 >= payloads[port][0].pay_len;
    end else begin
      pay_valid[port] <= 1'b0;
    end

    // A frame held for a remove ends remove_gap cycles after the cycle that
    // carries the command, so the unit sees the end one cycle later still.
    for (int k = 0; k < frames[port].size(); k++) begin
      if (frames[port][k].end_on_remove && sess_cmd_valid && sess_cmd.op == SCMD_REMOVE
          && int'(sess_cmd.session) == frames[port][k].session) begin
        frames[port][k].end_on_remove = 0;
        frames[port][k].done_after = cycle + longint'(frames[port][k].remove_gap);
      end
    end

    // frame end, in grant order
    if (frames[port].size() > 0 && !frames[port][0].end_on_remove
        && cycle >= frames[port][0].done_after
        && (frames[port][0].class_id == CLS_RETX ? frames[port][0].pay_done
            : (!frames[port][0].is_new || frames[port][0].fate != FATE_COMMIT
               || frames[port][0].pay_done))) begin
      frame = frames[port].pop_front();
      tx_done_valid[port] <= 1'b1;
      tx_done[port] <= '0;
      tx_done[port].class_id <= frame.class_id;
      if (frame.is_new) begin
        session = frame.session;
        busy[session] = 0;
        reserved[session] -= frame.blocks;
        tx_done[port].aborted   <= frame.fate == FATE_ABORT;
        tx_done[port].cancelled <= frame.fate == FATE_CANCEL;
        if (frame.fate == FATE_COMMIT) begin
          segment_t segment;
          segment.seq = frame.seq;
          segment.len = frame.len;
          segment.blocks = frame.blocks;
          segment.psum = frame.psum;
          segment.commit_cycle = cycle;
          segment.data = frame.data;
          seg_list[session].push_back(segment);
          archive[session][segment.seq] = segment;
          // a removed, halted session owes the host even a late commit
          if (removed[session] && halted[session]) hoff_expected[session].push_back(segment);
          snd_nxt[session] = frame.seq + seq_t'(frame.len);
          upd_session.push_back(session);
          commits++;
          if (withheld[0] && session != 0 && port == 0) begin
            other_blocks_sent += longint'(frame.blocks);
          end
        end else begin
          rollbacks++;
        end
      end
    end
  endtask

  // acknowledgments, one update a cycle for both ports
  task automatic drive_acks();
    int   candidates[$];
    int   session;
    int   pick;
    seq_t una;

    wnd_upd_valid <= 1'b0;
    dupack_valid  <= 1'b0;
    rx_evt_valid  <= 1'b0;
    if (dupack_queue.size() > 0) begin
      dupack_valid <= 1'b1;
      dupack <= sess_t'(dupack_queue.pop_front());
    end
    if (rst_queue.size() > 0) begin
      session = rst_queue.pop_front();
      halted[session] = 1;
      rx_evt_valid <= 1'b1;
      rx_evt <= '0;
      rx_evt.session <= sess_t'(session);
      rx_evt.kind <= SEV_RST;
    end
    if (ack_session.size() > 0) begin
      ack_to(ack_session.pop_front(), ack_una.pop_front());
      return;
    end
    if (upd_session.size() > 0) begin
      session = upd_session.pop_front();
      wnd_upd_valid <= 1'b1;
      wnd_upd.session <= sess_t'(session);
      wnd_upd.snd_una <= snd_una[session];
      wnd_upd.snd_wnd <= 32'd65535;
      wnd_upd.snd_nxt <= snd_nxt[session];
      wnd_upd.una_moved <= 1'b0;
      return;
    end
    if (!(acks_on && init_done && chance(ack_pct))) begin
      return;
    end
    for (int s = 0; s < session_count; s++) begin
      if (seg_list[s].size() > 0 && !withheld[s] && !halted[s]) candidates.push_back(s);
    end
    if (candidates.size() == 0) begin
      return;
    end
    session = candidates[$urandom%candidates.size()];
    pick = rand_range(0, seg_list[session].size() > 3 ? 3 : seg_list[session].size() - 1);
    una = seg_list[session][pick].seq + seq_t'(seg_list[session][pick].len);
    if (ack_whole) begin
      una = snd_nxt[session];
    end else if (chance(30) && seg_list[session][pick].len > 1) begin
      una = seg_list[session][pick].seq + seq_t'(rand_range(1, seg_list[session][pick].len - 1));
    end
    if (seq_le(una, snd_una[session])) begin
      return;
    end
    ack_to(session, una);
  endtask

  task automatic ack_to(int session, seq_t una);
    wnd_upd_valid <= 1'b1;
    wnd_upd.session <= sess_t'(session);
    wnd_upd.snd_una <= una;
    wnd_upd.snd_wnd <= 32'd65535;
    wnd_upd.snd_nxt <= snd_nxt[session];
    wnd_upd.una_moved <= 1'b1;
    snd_una[session] = una;
    while (seg_list[session].size() > 0 && seq_le(
        seg_list[session][0].seq + seq_t'(seg_list[session][0].len), una
    )) begin
      void'(seg_list[session].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid <= '0;
      rtx_pay_ready <= '0;
      psum_valid <= '0;
      pay_valid <= '0;
      tx_done_valid <= '0;
      wnd_upd_valid <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        drive_resend(port);
        drive_port(port);
      end
      drive_acks();
    end
  end

  // The scheduler marks a session unoffered from the cycle after its pick to
  // the first cycle of its offer, as its unit interface gives it.
  always @(posedge clk) begin
    logic [NUM_SESSIONS-1:0] marked;
    marked = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (offer_checked[p] && offers[p].size() > 0 && cycle >= check_pick[p]
          && cycle < check_pick[p] + longint'(check_cycles[p])) begin
        marked[offers[p][0].session] = 1'b1;
      end
    end
    unoffered <= marked;
  end

  // session commands, one a cycle, the first in the cycle after reset
  always @(posedge clk) begin
    sess_cmd_valid <= 1'b0;
    if (rst_n && cmd_queue.size() > 0) begin
      sess_cmd_valid <= 1'b1;
      sess_cmd <= cmd_queue.pop_front();
    end
  end

  // statistics and pressure
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < BST_COUNT; k++) begin
        if (stat[k]) stat_seen[k]++;
      end
      if (stat[BST_SEGMENTS] && commit_seen) paired_commits++;
      if (stat[BST_SEGMENTS]) last_commit_at = cycle;
      if (stat[BST_FREED]) last_freed_at = cycle;
      commit_seen <= stat[BST_SEGMENTS];
      // a retire shows one cycle late, so a count must hold for two cycles
      waiting_segments += int'(grant_valid[0] && grant[0].class_id == CLS_NEW)
          - int'(stat[BST_SEGMENTS]) - int'(stat[BST_ROLLBACK]);
      if (waiting_segments > most_waiting && waiting_before > most_waiting) begin
        most_waiting = waiting_segments < waiting_before ? waiting_segments : waiting_before;
      end
      waiting_before = waiting_segments;
      if (init_done && free_blocks[0] == '0) zero_free_cycles++;
      if (init_done && int'(free_blocks[0]) < min_free) min_free = int'(free_blocks[0]);
      if (sess_evt_valid && sess_evt_ready && sess_evt.kind == SEV_RTO_HALT) begin
        int session;
        session = int'(sess_evt.session);
        if (halt_cycles[session].size() == 0 || sess_evt.seq != snd_una[session]
            || sess_evt.ack != snd_nxt[session]) begin
          fail($sformatf(
               "halt event of session %0d: seq %h ack %h", session, sess_evt.seq, sess_evt.ack));
        end
        halt_events++;
      end else if (sess_evt_valid && sess_evt_ready) begin
        if (sess_evt.kind != SEV_REMOVED || removed_expected.size() == 0
            || !(int'(sess_evt.session) inside {removed_expected})) begin
          fail($sformatf(
               "unexpected session event %0d for session %0d", sess_evt.kind, sess_evt.session));
        end else if (int'(sess_evt.session) inside {host_words}
                     || hoff_expected[sess_evt.session].size() != 0) begin
          fail($sformatf(
               "removed event of session %0d ahead of its unacknowledged records", sess_evt.session
               ));
        end else if (sess_evt.seq != snd_una[sess_evt.session]
                     || sess_evt.ack != snd_nxt[sess_evt.session]
                     || !(int'(sess_evt.session) inside {released})) begin
          fail($sformatf(
               "removed event of session %0d: seq %h ack %h",
               sess_evt.session,
               sess_evt.seq,
               sess_evt.ack
               ));
        end else begin
          foreach (removed_expected[i]) begin
            if (removed_expected[i] == int'(sess_evt.session)) begin
              removed_expected.delete(i);
              break;
            end
          end
          removed_seen++;
        end
      end
      if (release_valid) begin
        foreach (offers[p]) begin
          if (offers[p].size() > 0 && offers[p][0].session == int'(release_session)) begin
            fail($sformatf("session %0d released with a frame offered", release_session));
          end
        end
        if (!removed[release_session] || model_blocks(release_session) != 0) begin
          fail($sformatf(
               "session %0d released with %0d blocks owed",
               release_session,
               model_blocks(
                   release_session
               )
               ));
        end
        released.push_back(int'(release_session));
      end
      if (probe_valid) begin
        probe_cycles[probe].push_back(cycle);
      end
      if (halt_valid) begin
        if (!rtx_allowed) fail($sformatf("session %0d halted", halt));
        halt_cycles[halt].push_back(cycle);
        halted[halt] = 1;
      end
    end
  end

  // handoff to the host, checked byte by byte against the model
  // The host interface frames the records it took a word at a time, and
  // reports idle only when every one has left.
  always @(posedge clk) begin
    if (!rst_n) begin
      hoff_ready <= 1'b0;
      hoff_idle  <= 1'b1;
      hoff_beat_index = 0;
    end else begin
      if (host_words.size() != 0 && chance(50)) void'(host_words.pop_front());
      if (hoff_valid && hoff_ready) host_words.push_back(int'(hoff.session));
      hoff_idle <= host_words.size() == 0;
      if (hoff_valid && hoff_ready) begin
        segment_t expected;
        int first;
        int session;
        int port;
        session = int'(hoff.session);
        port = port_of(session);
        for (int k = 0; k < frames[port].size(); k++) begin
          if (frames[port][k].is_new && frames[port][k].session == session)
            fail($sformatf("handoff of session %0d with a granted segment not ended", session));
        end
        if (hoff_expected[session].size() == 0) begin
          fail($sformatf("handoff of session %0d at %h not expected", session, hoff.seq));
        end
        expected = hoff_expected[session][0];
        first = hoff_beat_index * 4;
        if (hoff.seq != expected.seq || int'(hoff.len) != expected.len) begin
          fail($sformatf(
               "handoff of session %0d: seq %h len %0d, expected %h %0d",
               session,
               hoff.seq,
               hoff.len,
               expected.seq,
               expected.len
               ));
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (first + lane < expected.len
              && hoff.beat.data[lane*8+:8] !== expected.data[first+lane]) begin
            fail($sformatf("handoff of session %0d at %h, byte %0d", session, hoff.seq, first + lane
                 ));
          end
        end
        if (hoff.beat.last != (first + 4 >= expected.len)
            || (hoff.beat.last && hoff.beat.keep != 4'((1 << (expected.len - first)) - 1))) begin
          fail($sformatf(
               "handoff of session %0d at %h: last %b keep %b on beat %0d",
               session,
               hoff.seq,
               hoff.beat.last,
               hoff.beat.keep,
               hoff_beat_index
               ));
        end
        if (hoff.beat.last) begin
          void'(hoff_expected[session].pop_front());
          if (seg_list[session].size() == 0 || seg_list[session][0].seq != hoff.seq) begin
            fail($sformatf(
                 "handoff of session %0d at %h is not its oldest segment", session, hoff.seq));
          end
          void'(seg_list[session].pop_front());
          hoff_beat_index = 0;
          hoff_segments++;
        end else begin
          hoff_beat_index++;
        end
      end
      hoff_ready <= !chance(hoff_stall_pct);
    end
  end

  // checks
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    traffic_on = 0;
    acks_on = 0;
    waited = 0;
    while (frames[0].size() + frames[1].size() + payloads[0].size() + payloads[1].size() > 0
           || cmd_queue.size() > 0 || ack_session.size() > 0) begin
      @(posedge clk);
      if (++waited > DRAIN_LIMIT) fail("frames did not drain");
    end
    waited = 0;
    while (!counts_match()) begin
      @(posedge clk);
      if (++waited > DRAIN_LIMIT) begin
        report_counts();
        fail("block counts did not settle to the model");
      end
    end
    wait_cycles(20);
    if (!counts_match()) begin
      report_counts();
      fail("block counts moved after settling");
    end
    checks++;
  endtask

  function automatic bit counts_match();
    int used[NUM_PORTS];
    used = '{default: 0};
    for (int s = 0; s < session_count; s++) begin
      if (int'(sess_blocks[s]) != model_blocks(s)) return 0;
      used[port_of(s)] += model_blocks(s);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(free_blocks[p]) != NUM_BLOCKS - used[p]) return 0;
    end
    return 1;
  endfunction

  function automatic void report_counts();
    for (int s = 0; s < session_count; s++) begin
      if (int'(sess_blocks[s]) != model_blocks(s)) begin
        $display("session %0d: blocks %0d, model %0d", s, sess_blocks[s], model_blocks(s));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d: free %0d", p, free_blocks[p]);
    end
  endfunction

  // The buffer RAMs are read from copies kept at their wrapper ports, because
  // the wrappers hold no array that the testbench can reach when they map to macros.
  logic   [ROW_BITS-1:0] row_copy [NUM_PORTS][  NUM_ROWS];
  block_t                link_copy[NUM_PORTS][NUM_BLOCKS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ram_copy
    always @(posedge clk) begin
      if (dut.g_port[p].u_port.u_data_ram.i_en && dut.g_port[p].u_port.u_data_ram.i_we) begin
        row_copy[p][dut.g_port[p].u_port.u_data_ram.i_addr] <=
            dut.g_port[p].u_port.u_data_ram.i_wdata;
      end
      if (dut.g_port[p].u_port.u_list.u_link_ram.i_wr_en) begin
        link_copy[p][dut.g_port[p].u_port.u_list.u_link_ram.i_wr_addr] <=
            dut.g_port[p].u_port.u_list.u_link_ram.i_wr_data;
      end
    end
  end

  function automatic logic [ROW_BITS-1:0] read_row(int port, block_t block, int row);
    logic [ROW_ADDR_W-1:0] addr;
    addr = {block, 1'(row)};
    return row_copy[port][addr];
  endfunction

  function automatic block_t read_link(int port, block_t block);
    return link_copy[port][block];
  endfunction

  function automatic logic list_live(int port, int session);
    if (port == 0) return dut.g_port[0].u_port.u_list.live_r[session];
    return dut.g_port[1].u_port.u_list.live_r[session];
  endfunction

  function automatic block_t list_head(int port, int session);
    if (port == 0) return dut.g_port[0].u_port.u_list.head_r[session];
    return dut.g_port[1].u_port.u_list.head_r[session];
  endfunction

  function automatic block_t list_tail(int port, int session);
    if (port == 0) return dut.g_port[0].u_port.u_list.tail_first_r[session];
    return dut.g_port[1].u_port.u_list.tail_first_r[session];
  endfunction

  // test-only read of the buffer, segment by segment along the session list
  task automatic check_contents();
    for (int s = 0; s < session_count; s++) begin
      int port;
      block_t block;
      port = port_of(s);
      if (list_live(port, s) != (seg_list[s].size() > 0)) begin
        fail($sformatf(
             "session %0d list live %0b, model holds %0d segments",
             s,
             list_live(
                 port, s
             ),
             seg_list[s].size()
             ));
      end
      if (seg_list[s].size() == 0) continue;
      block = list_head(port, s);
      for (int k = 0; k < seg_list[s].size(); k++) begin
        seg_desc_t desc;
        logic [ROW_BITS-1:0] row;
        desc = seg_desc_t'(read_row(port, block, 0) [DESC_BITS-1:0]);
        if (desc.seq != seg_list[s][k].seq || int'(desc.len) != seg_list[s][k].len
            || int'(desc.session) != s || desc.psum != seg_list[s][k].psum
            || int'(desc.blocks) != seg_list[s][k].blocks || desc.first_block != block) begin
          fail($sformatf("session %0d segment %0d descriptor %h", s, k, desc));
        end
        for (int b = 0; b < seg_list[s][k].blocks; b++) begin
          for (int r = 0; r < ROWS_PER_BLOCK; r++) begin
            row = read_row(port, block, r);
            for (int i = 0; i < ROW_BYTES; i++) begin
              int offset;
              offset = b * BLOCK_BYTES + r * ROW_BYTES + i - SEG_DESC_BYTES;
              if (offset >= 0 && offset < seg_list[s][k].len
                  && row[i*8+:8] !== seg_list[s][k].data[offset]) begin
                fail($sformatf(
                     "session %0d segment %0d byte %0d: %h, expected %h",
                     s,
                     k,
                     offset,
                     row[i*8+:8],
                     seg_list[s][k].data[offset]
                     ));
              end
            end
          end
          block = read_link(port, block);
        end
        checks++;
      end
    end
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    model_reset();
    commits   = 0;
    rollbacks = 0;
    foreach (stat_seen[k]) stat_seen[k] = 0;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic install_all(int cap);
    for (int s = 0; s < session_count; s++) begin
      seq_t una;
      una = chance(50) ? 32'hffff_ffff - $urandom_range(40_000, 0) : $urandom;
      install(s, una, cap);
      withheld[s] = 0;
    end
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      if (++waited > 3 * NUM_BLOCKS) fail("ring fill did not finish");
    end
    if (int'(free_blocks[0]) != NUM_BLOCKS || int'(free_blocks[1]) != NUM_BLOCKS) begin
      fail("free count after fill");
    end
  endtask

  task automatic ack_everything();
    for (int s = 0; s < session_count; s++) begin
      if (seg_list[s].size() > 0) begin
        ack_session.push_back(s);
        ack_una.push_back(snd_nxt[s]);
      end
    end
  endtask

  task automatic set_knobs(int grant_rate, int ack, int stall, int len);
    grant_pct = grant_rate;
    ack_pct = ack;
    stall_pct = stall;
    max_len = len;
    abort_pct = 10;
    cancel_pct = 8;
    other_class_pct = 15;
    active_sessions = NUM_SESSIONS;
    ack_whole = 0;
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1;
    acks_on = 1;
    wait_cycles(cycles);
  endtask

  // checks run from one process, so the simulator builds them once
  bit check_req = 0;
  bit check_free = 0;

  always begin
    wait (check_req);
    if (check_free) begin
      check_all_free();
    end else begin
      drain();
      check_contents();
    end
    check_req = 0;
  end

  task automatic checkpoint(bit all_free);
    check_free = all_free;
    check_req  = 1;
    wait (!check_req);
  endtask

  task automatic check_all_free();
    drain();
    ack_everything();
    drain();
    check_contents();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(free_blocks[p]) != NUM_BLOCKS)
        fail($sformatf("port %0d free %0d", p, free_blocks[p]));
    end
    for (int s = 0; s < session_count; s++) begin
      if (sess_blocks[s] != '0) fail($sformatf("session %0d holds %0d blocks", s, sess_blocks[s]));
    end
    checks++;
  endtask

  // aborted and cancelled segments whose payload stream ends early, so they
  // hand back blocks that were reserved and never taken
  task automatic test_short_abort();
    int lengths  [4] = '{1460, 1000, 700, 300};
    int delivered[4] = '{4, 40, 250, 100};
    for (int s = 0; s < 4; s++) begin
      frame_t frame;
      frame = new_segment(s, lengths[s], s < 2 ? FATE_ABORT : FATE_CANCEL);
      frame.pay_len = delivered[s];
      if (blocks_of(frame.pay_len) >= frame.blocks) fail("short stream takes every block");
      directed[port_of(s)].push_back(frame);
    end
    while (directed[0].size() + directed[1].size() > 0) @(posedge clk);
    checkpoint(0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (int'(free_blocks[p]) != NUM_BLOCKS)
        fail($sformatf("port %0d free %0d after short aborts", p, free_blocks[p]));
    end
    for (int s = 0; s < 4; s++) begin
      if (sess_blocks[s] != '0)
        fail($sformatf("session %0d holds %0d blocks after a short abort", s, sess_blocks[s]));
    end
    checks++;
  endtask

  // One expiry resends every unacknowledged segment once, in sequence order,
  // and stops at the tail. The list crosses 2^32.
  task automatic test_rto_round();
    segment_t expected[$];
    longint starts[$];
    int port;
    rtx_allowed = 1;
    rtx_line_rate = 1;
    port = port_of(5);
    install_timed(5, 32'hffff_fc00, NUM_BLOCKS, 2, 8, 3);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    send_segments(5, '{700, 1460, 90});
    expected = seg_list[5];
    `WAIT_UNTIL(count_resent(5) >= 3 && rtx_wire[port].size() == 0, 4 * 1024,
                    "the first round of session 5")
    wait_cycles(300);
    check_rounds(5, expected, 1, starts);
    check_interval("session 5 round", starts[0] - expected[0].commit_cycle, 2);

    // back to timers that never expire
    ack_session_to(5, snd_nxt[5]);
    remove(5);
    `WAIT_UNTIL(removed_expected.size() == 0, 20_000, "the removal of session 5")
    install(5, 32'h0, NUM_BLOCKS);
    checkpoint(1);
    rtx_allowed   = 0;
    rtx_line_rate = 0;
  endtask

  // The second of two segments ends with the beat that takes its second or
  // third block, right behind the first, so its block link is written close to
  // the first commit and its own commit follows at once. The end of the first
  // segment is swept across that beat. Every list is then read back.
  task automatic test_held_link();
    int lens  [8] = '{49, 50, 51, 52, 113, 114, 115, 116};
    int round;
    stall_pct = 0;
    pay_gap = 0;
    round = 0;

    // a segment in every list, so each commit links behind a tail
    for (int session = 0; session < 8; session += NUM_PORTS) send_segments(session, '{20});
    paired_commits = 0;

    foreach (lens[k]) begin
      for (int delay = 2; delay <= 40; delay++) begin
        frame_t first;
        frame_t second;
        first = new_segment(2 * (round % 2), 4, FATE_COMMIT);
        first.done_delay = delay;
        first.psum_delay = 1;
        snd_nxt[first.session] = first.seq + seq_t'(first.len);
        second = new_segment(4 + 2 * (round % 2), lens[k], FATE_COMMIT);
        second.done_delay = 2;
        second.psum_delay = 1;
        snd_nxt[second.session] = second.seq + seq_t'(second.len);
        directed[0].push_back(first);
        directed[0].push_back(second);
        while (directed[0].size() + frames[0].size() + payloads[0].size() > 0) @(posedge clk);
        wait_cycles(4);
        round++;
      end
      checkpoint(0);

      // free the port for the next length
      ack_everything();
      checkpoint(0);
    end

    if (paired_commits == 0) fail("no two commits in consecutive cycles");
    $display("held link: %0d rounds, %0d commits right behind another", round, paired_commits);
    pay_gap = -1;
    checkpoint(1);
  endtask

  // Four one-beat segments end two cycles after their grants while their
  // payload sums come eight cycles after, so the first two wait to retire
  // while the next two are granted.
  task automatic test_records_full();
    int bursts;
    stall_pct = 0;
    pay_gap = 0;
    bursts = 0;
    for (int session = 0; session < 8; session += NUM_PORTS) send_segments(session, '{20});
    waiting_segments = 0;
    most_waiting = 0;

    for (int round = 0; round < 20; round++) begin
      for (int k = 0; k < 4; k++) begin
        frame_t frame;
        frame = new_segment(2 * k, 1 + (round + k) % 4,
                            round % 5 == 4 && k == 1 ? FATE_ABORT : FATE_COMMIT);
        frame.done_delay = 2;
        frame.psum_delay = 8;
        if (frame.fate == FATE_COMMIT) snd_nxt[frame.session] = frame.seq + seq_t'(frame.len);
        directed[0].push_back(frame);
      end
      most_waiting = 0;
      while (directed[0].size() + frames[0].size() + payloads[0].size() > 0) @(posedge clk);
      wait_cycles(12);
      if (most_waiting >= 4) bursts++;
      if (waiting_segments != 0)
        fail($sformatf("%0d segments still wait to retire", waiting_segments));
      if (round % 5 == 4) begin
        checkpoint(0);
        ack_everything();
      end
    end

    if (bursts == 0) fail("four granted segments never waited to retire at once");
    $display("records full: %0d of 20 bursts had four segments waiting to retire", bursts);
    pay_gap = -1;
    checkpoint(1);
  endtask

  function automatic int len_of_blocks(int blocks);
    return blocks * BLOCK_BYTES - SEG_DESC_BYTES > MAX_SEG_BYTES ? MAX_SEG_BYTES
        : blocks * BLOCK_BYTES - SEG_DESC_BYTES;
  endfunction

  // The ring is empty when session 0 has its oldest segment acknowledged, so
  // the first block that the walker returns is the next one taken. A
  // one-beat segment of session 0 is granted as soon as the free count
  // shows it, and commits on that block while the walk of the rest goes on.
  // The acknowledged segment is swept from 24 blocks down to 2, alone in its
  // list or ahead of a second segment that stays.
  task automatic test_walk_reuse();
    int sizes[9] = '{24, 20, 16, 12, 8, 6, 4, 3, 2};
    int fill[$];
    int left;
    int reused;
    int in_walk;
    int least_margin;

    stall_pct = 0;
    pay_gap = 0;
    reused = 0;
    in_walk = 0;
    least_margin = 1 << 30;

    // session 2 keeps all but 25 blocks of port 0
    left = NUM_BLOCKS - 25;
    while (left > 0) begin
      fill.push_back(len_of_blocks(left > 24 ? 24 : left));
      left -= left > 24 ? 24 : left;
    end
    send_segments(2, fill);

    foreach (sizes[k]) begin
      for (int ahead = 0; ahead < 2; ahead++) begin
        frame_t frame;
        block_t first;
        seq_t   una;
        longint rise;
        int     pad;
        bit     taken;

        send_segments(0, '{len_of_blocks(sizes[k])});
        una = snd_nxt[0];
        if (ahead) send_segments(0, '{20});
        pad = 25 - sizes[k] - ahead;
        if (pad > 0) send_segments(4, '{len_of_blocks(pad)});
        wait_cycles(4);
        if (free_blocks[0] != '0)
          fail($sformatf("port 0 free %0d before the walk", free_blocks[0]));
        first = list_head(0, 0);

        ack_session_to(0, una);
        `WAIT_UNTIL(free_blocks[0] != '0, 200, "the first freed block")
        rise = cycle;
        frame = new_segment(0, 4, FATE_COMMIT);
        frame.done_delay = 2;
        frame.psum_delay = 1;
        snd_nxt[0] = frame.seq + seq_t'(frame.len);
        directed[0].push_back(frame);
        while (directed[0].size() + frames[0].size() + payloads[0].size() > 0) @(posedge clk);
        wait_cycles(40);

        taken = list_tail(0, 0) == first;
        if (taken) begin
          reused++;
          if (last_commit_at < last_freed_at) begin
            in_walk++;
            if (int'(last_freed_at - last_commit_at) < least_margin)
              least_margin = int'(last_freed_at - last_commit_at);
          end
        end
        $display("walk reuse: %0d blocks%s, block %0d %s, commit at %0d, walk end at %0d",
                 sizes[k], ahead ? " ahead" : "", first, taken ? "taken again" : "not taken",
                 last_commit_at - rise, last_freed_at - rise);
        checkpoint(0);

        ack_session.push_back(0);
        ack_una.push_back(snd_nxt[0]);
        if (pad > 0) begin
          ack_session.push_back(4);
          ack_una.push_back(snd_nxt[4]);
        end
        checkpoint(0);
      end
    end

    if (in_walk == 0) fail("no first block was committed again before its walk ended");
    $display("walk reuse: %0d of 18 first blocks taken again, %0d in the walk, least margin %0d",
             reused, in_walk, least_margin);
    pay_gap = -1;
    checkpoint(1);
  endtask

  task automatic test_unit();
    int removal[2] = '{3, 8};

    test_short_abort();

    // random traffic with aborts and acknowledgments
    set_knobs(60, 40, 15, MAX_SEG_BYTES);
    run_traffic(20_000);
    checkpoint(0);

    // acknowledgments held back until the buffer fills
    set_knobs(100, 0, 0, MAX_SEG_BYTES);
    other_class_pct = 0;
    run_traffic(50_000);
    if (min_free > 64) fail($sformatf("buffer never filled, least free %0d", min_free));
    checkpoint(0);
    set_knobs(70, 60, 10, 300);
    run_traffic(20_000);
    checkpoint(0);

    // removal completes once the peer has acknowledged every segment
    // A session may hold nothing when the traffic stops, and its removal then
    // completes at once while the other one waits, so each is judged alone.
    foreach (removal[k]) remove(removal[k]);
    checkpoint(0);
    foreach (removal[k]) begin
      if (removal[k] inside {released} && model_blocks(removal[k]) != 0) begin
        fail($sformatf("session %0d released with segments unacknowledged", removal[k]));
      end
      if (!(removal[k] inside {released}) && model_blocks(removal[k]) == 0) begin
        fail($sformatf("session %0d with nothing unacknowledged not released", removal[k]));
      end
    end
    foreach (removed_expected[i]) begin
      ack_session.push_back(removed_expected[i]);
      ack_una.push_back(snd_nxt[removed_expected[i]]);
    end
    checkpoint(0);
    wait_cycles(50);
    if (removed_seen != 2 || removed_expected.size() != 0) begin
      fail($sformatf(
           "%0d removed events seen, %0d still owed", removed_seen, removed_expected.size()));
    end
    install(3, 32'hffff_fff0, NUM_BLOCKS);
    install(8, 32'h7fff_fff0, NUM_BLOCKS);
    checkpoint(0);

    // minimum segments, acknowledged at once
    set_knobs(90, 90, 0, 40);
    run_traffic(15_000);
    checkpoint(1);

    // acknowledgments that land while the walker meets a commit
    set_knobs(100, 30, 0, 40);
    active_sessions = 4;
    ack_whole = 1;
    other_class_pct = 0;
    run_traffic(30_000);
    checkpoint(0);

    // reset in mid-traffic
    set_knobs(70, 40, 10, MAX_SEG_BYTES);
    traffic_on = 1;
    acks_on = 1;
    wait_cycles(rand_range(3_000, 6_000));
    reset_dut(rand_range(1, 8));
    install_all(NUM_BLOCKS);
    wait_init();
    set_knobs(70, 40, 10, MAX_SEG_BYTES);
    run_traffic(20_000);
    checkpoint(1);

    test_rto_round();
  endtask

  // one session never acknowledged while the others run at full rate
  task automatic test_withheld();
    longint sent_start;
    install(0, 32'hffff_ff00, 256);
    checkpoint(0);
    withheld[0] = 1;
    set_knobs(95, 95, 0, 200);
    abort_pct = 2;
    cancel_pct = 2;
    other_class_pct = 0;
    traffic_on = 1;
    acks_on = 1;
    wait_cycles(20_000);
    sent_start = other_blocks_sent;
    wait_cycles(100_000);
    checkpoint(0);
    if (model_blocks(0) < 200)
      fail($sformatf("held session reached only %0d blocks", model_blocks(0)));
    if (other_blocks_sent - sent_start < 3 * NUM_BLOCKS) begin
      fail($sformatf("other sessions sent only %0d blocks", other_blocks_sent - sent_start));
    end
    $display("held session %0d blocks, others %0d blocks in 100000 cycles, free at zero %0d cycles",
             model_blocks(0), other_blocks_sent - sent_start, zero_free_cycles);
    withheld[0] = 0;
    checkpoint(1);
  endtask

  // directed segments of one session, committed in order
  task automatic send_segments(int session, int lens[$]);
    foreach (lens[k]) begin
      frame_t frame;
      frame = new_segment(session, lens[k], FATE_COMMIT);
      snd_nxt[session] = frame.seq + seq_t'(frame.len);
      directed[port_of(session)].push_back(frame);
    end
    while (directed[0].size() + directed[1].size() + frames[0].size() + frames[1].size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
  endtask


  task automatic ack_session_to(int session, seq_t una);
    ack_session.push_back(session);
    ack_una.push_back(una);
    while (ack_session.size() > 0) @(posedge clk);
  endtask

  function automatic int count_resent(int session);
    int total;
    total = 0;
    foreach (resent[k]) if (resent[k].session == session) total++;
    return total;
  endfunction

  function automatic void resent_of(int session, ref resend_t list[$]);
    list.delete();
    foreach (resent[k]) if (resent[k].session == session) list.push_back(resent[k]);
  endfunction

  // an interval that a timer armed for ticks must fall in, with the
  // resend read latency allowed on top
  task automatic check_interval(string what, longint elapsed, int ticks);
    if (elapsed < longint'(ticks) * 1024 || elapsed > longint'(ticks + 1) * 1024) begin
      fail($sformatf("%s after %0d cycles, timer of %0d ticks", what, elapsed, ticks));
    end
    $display("%s after %0d cycles, timer of %0d ticks", what, elapsed, ticks);
    checks++;
  endtask

  // segments resent in rounds, each round the whole list in order and
  // without a gap between frames
  task automatic check_rounds(int session, segment_t expected[$], int rounds,
                              ref longint starts[$]);
    resend_t list[$];
    resent_of(session, list);
    if (list.size() != rounds * expected.size()) begin
      fail($sformatf(
           "session %0d: %0d resends, expected %0d rounds of %0d",
           session,
           list.size(),
           rounds,
           expected.size()
           ));
    end
    starts.delete();
    for (int round = 0; round < rounds; round++) begin
      for (int k = 0; k < expected.size(); k++) begin
        resend_t item;
        item = list[round*expected.size()+k];
        if (item.seq != expected[k].seq) begin
          fail($sformatf(
               "session %0d round %0d resend %0d at %h, expected %h",
               session,
               round,
               k,
               item.seq,
               expected[k].seq
               ));
        end
        if (k > 0 && item.grant_cycle >= list[round*expected.size()+k-1].end_cycle) begin
          fail($sformatf(
               "session %0d round %0d: resend %0d granted after the previous ended",
               session,
               round,
               k
               ));
        end
      end
      starts.push_back(list[round*expected.size()].offer_cycle);
    end
    checks++;
  endtask

  task automatic test_rto();
    segment_t first_list[$];
    segment_t restart_list[$];
    longint starts[$];
    longint ack_cycle;
    rtx_allowed   = 1;
    rtx_line_rate = 1;

    // session 0 crosses 2^32 inside its second segment
    install_timed(0, 32'hffff_fa00, NUM_BLOCKS, 2, 8, 3);
    install_timed(1, 32'h0001_0000, NUM_BLOCKS, 3, 12, 2);
    install_timed(3, 32'h8000_0000, NUM_BLOCKS, 2, 8, 3);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    send_segments(0, '{1460, 1000, 1460, 37});
    send_segments(1, '{200, 300, 64});
    send_segments(3, '{100});
    first_list   = seg_list[0];
    restart_list = seg_list[1];
    ack_session_to(3, snd_nxt[3]);

    // restart on an advancing snd_una, backoff back to the initial timeout
    `WAIT_UNTIL(count_resent(1) >= 3 && rtx_wire[1].size() == 0, 6 * 1024,
                    "the first round of session 1")
    ack_cycle = cycle;
    ack_session_to(1, restart_list[0].seq + seq_t'(restart_list[0].len));
    `WAIT_UNTIL(count_resent(1) >= 5 && rtx_wire[1].size() == 0, 6 * 1024,
                    "the restarted round of session 1")
    begin
      resend_t list[$];
      resent_of(1, list);
      check_interval("session 1 first round", list[0].offer_cycle - restart_list[0].commit_cycle,
                     3);
      check_interval("session 1 round after the ack", list[3].offer_cycle - ack_cycle, 3);
      if (list[3].seq != restart_list[1].seq || list[4].seq != restart_list[2].seq) begin
        fail("session 1 resent an acknowledged segment after the restart");
      end
    end
    ack_session_to(1, snd_nxt[1]);

    // session 0 runs to its retry limit
    `WAIT_UNTIL(halt_cycles[0].size() != 0, 40 * 1024, "the halt of session 0")
    wait_cycles(10 * 1024);
    check_rounds(0, first_list, 3, starts);
    check_interval("session 0 round 1", starts[0] - first_list[0].commit_cycle, 2);
    check_interval("session 0 round 2", starts[1] - starts[0], 4);
    check_interval("session 0 round 3", starts[2] - starts[1], 8);
    check_interval("session 0 halt", halt_cycles[0][0] - first_list[0].commit_cycle, 2 + 4 + 8 + 8);
    if (halt_cycles[0].size() != 1 || halt_events != 1) fail("session 0 halted more than once");
    if (count_resent(3) != 0) fail("session 3 resent after its acknowledgment");
    if (count_resent(1) != 5) fail("session 1 resent after its last acknowledgment");

    // the halted session hands its data to the host on removal
    hoff_expected[0] = seg_list[0];
    remove(0);
    `WAIT_UNTIL(removed_expected.size() == 0 && hoff_expected[0].size() == 0, 20_000,
                "the handoff of session 0")
    install(0, 32'h0, NUM_BLOCKS);
    checkpoint(1);
  endtask

  task automatic test_fast();
    resend_t list[$];
    rtx_allowed   = 1;
    rtx_stall_pct = 20;
    install_timed(4, 32'hffff_ff00, NUM_BLOCKS, 16'hffff, 16'hffff, 15);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    send_segments(4, '{200, 200, 200});

    // two duplicates are not enough, the third resends, the fourth does not
    dupack_queue.push_back(4);
    dupack_queue.push_back(4);
    wait_cycles(400);
    if (count_resent(4) != 0) fail("resend after two duplicate acknowledgments");
    dupack_queue.push_back(4);
    wait_cycles(400);
    dupack_queue.push_back(4);
    dupack_queue.push_back(4);
    wait_cycles(400);
    resent_of(4, list);
    if (list.size() != 1 || list[0].seq != seg_list[4][0].seq) begin
      fail($sformatf("%0d resends after four duplicates", list.size()));
    end

    // the count starts again when snd_una advances, across 2^32
    ack_session_to(4, seg_list[4][0].seq + seq_t'(seg_list[4][0].len));
    dupack_queue.push_back(4);
    dupack_queue.push_back(4);
    wait_cycles(400);
    if (count_resent(4) != 1) fail("resend after two duplicates following an advance");
    dupack_queue.push_back(4);
    wait_cycles(400);
    resent_of(4, list);
    if (list.size() != 2 || list[1].seq != seg_list[4][0].seq) begin
      fail("third duplicate after an advance did not resend the first unacknowledged segment");
    end
    checks++;
    ack_session_to(4, snd_nxt[4]);
    checkpoint(0);
  endtask

  task automatic test_persist();
    longint start;
    longint last;
    rtx_allowed = 1;
    install_timed(6, 32'h1234_0000, NUM_BLOCKS, 1, 4, 1);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(100);

    // probes at 1, 2, 4 and 4 ticks, with no retry limit
    @(negedge clk);
    wnd_blocked[6] = 1'b1;
    start = cycle;
    wait_cycles(13 * 1024);
    if (probe_cycles[6].size() != 4)
      fail($sformatf("%0d probes in 13 ticks", probe_cycles[6].size()));
    check_interval("probe 1", probe_cycles[6][0] - start, 1);
    check_interval("probe 2", probe_cycles[6][1] - probe_cycles[6][0], 2);
    check_interval("probe 3", probe_cycles[6][2] - probe_cycles[6][1], 4);
    check_interval("probe 4", probe_cycles[6][3] - probe_cycles[6][2], 4);
    if (halt_cycles[6].size() != 0) fail("persist timer halted the session");

    // an open window stops the probes
    @(negedge clk);
    wnd_blocked[6] = 1'b0;
    last = probe_cycles[6].size();
    wait_cycles(6 * 1024);
    if (probe_cycles[6].size() != last) fail("probe with the window open");

    // outstanding data runs the retransmission timer instead
    send_segments(6, '{300});
    @(negedge clk);
    wnd_blocked[6] = 1'b1;
    wait_cycles(1500);
    if (probe_cycles[6].size() != last) fail("probe with data outstanding");
    if (count_resent(6) != 1) fail("no resend with data outstanding and the window closed");
    ack_session_to(6, snd_nxt[6]);
    start = cycle;
    wait_cycles(3 * 1024);
    if (probe_cycles[6].size() != last + 1) fail("persist timer did not restart after the ack");
    check_interval("probe after the ack", probe_cycles[6][last] - start, 1);
    @(negedge clk);
    wnd_blocked[6] = 1'b0;
    foreach (probe_cycles[s]) begin
      if (s != 6 && probe_cycles[s].size() != 0) fail($sformatf("probe of session %0d", s));
    end
    checkpoint(0);
  endtask

  task automatic test_drain();
    rtx_allowed = 1;
    hoff_stall_pct = 30;
    install(8, 32'hffff_fff0, NUM_BLOCKS);
    install(10, 32'hffff_fe00, NUM_BLOCKS);
    install_timed(13, 32'h4000_0000, NUM_BLOCKS, 1, 2, 1);
    install(15, 32'h0000_1000, NUM_BLOCKS);
    install(20, 32'hffff_fd00, NUM_BLOCKS);
    install(21, 32'hffff_fd00, NUM_BLOCKS);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);

    // a remove waits for the acknowledgment of every segment
    send_segments(8, '{500, 40});
    remove(8);
    wait_cycles(3000);
    if (released.size() != 0 || sess_blocks[8] == '0) fail("session 8 released with data owed");
    ack_session_to(8, snd_nxt[8]);
    `WAIT_UNTIL(removed_expected.size() == 0, 2000, "the removal of session 8")

    // a reset session hands its unacknowledged segments to the host
    send_segments(10, '{300, 700, 1460});
    ack_session_to(10, seg_list[10][0].seq + seq_t'(seg_list[10][0].len));
    rst_queue.push_back(10);
    wait_cycles(20);
    hoff_expected[10] = seg_list[10];
    remove(10);
    `WAIT_UNTIL(removed_expected.size() == 0 && hoff_expected[10].size() == 0, 20_000,
                "the handoff of session 10")
    if (sess_blocks[10] != '0) fail("session 10 keeps blocks after its handoff");

    // the retry limit halts a session, and its remove hands off the data
    send_segments(13, '{100, 1200});
    `WAIT_UNTIL(halt_cycles[13].size() != 0, 8 * 1024, "the halt of session 13")
    wait_cycles(100);
    if (count_resent(13) != 2) fail($sformatf("session 13 resent %0d segments", count_resent(13)));
    wait_cycles(3000);
    if (count_resent(13) != 2) fail("session 13 resent after its halt");
    hoff_expected[13] = seg_list[13];
    remove(13);
    `WAIT_UNTIL(removed_expected.size() == 0 && hoff_expected[13].size() == 0, 20_000,
                "the handoff of session 13")

    // handoffs of both ports share the host stream a segment at a time
    send_segments(20, '{900, 64, 333});
    send_segments(21, '{1460, 7});
    rst_queue.push_back(20);
    rst_queue.push_back(21);
    wait_cycles(20);
    hoff_expected[20] = seg_list[20];
    hoff_expected[21] = seg_list[21];
    remove(20);
    remove(21);
    `WAIT_UNTIL(
        removed_expected.size() == 0 && hoff_expected[20].size() == 0 && hoff_expected[21].size() == 0,
        20_000, "the handoffs of sessions 20 and 21")

    // a halted session with nothing outstanding is released at once
    rst_queue.push_back(15);
    wait_cycles(20);
    remove(15);
    `WAIT_UNTIL(removed_expected.size() == 0, 2000, "the removal of session 15")
    if (hoff_segments != 9) fail($sformatf("%0d segments handed off, expected 9", hoff_segments));
    if (halt_events != 1) fail($sformatf("%0d halt events, expected 1", halt_events));
    checks++;
    install(8, 32'h0, NUM_BLOCKS);
    install(10, 32'h0, NUM_BLOCKS);
    install(13, 32'h0, NUM_BLOCKS);
    install(15, 32'h0, NUM_BLOCKS);
    install(20, 32'h0, NUM_BLOCKS);
    install(21, 32'h0, NUM_BLOCKS);
    checkpoint(1);
  endtask

  // A frame offered before a remove, or up to three cycles after the cycle
  // that carries it, is granted after the remove. The session must stay
  // until that frame is acknowledged.
  task automatic test_offer();
    int delays[4] = '{0, 1, 2, 3};
    foreach (delays[k]) begin
      int session;
      frame_t frame;
      session = 4 + 2 * k;
      send_segments(session, '{200});
      ack_session_to(session, snd_nxt[session]);
      `WAIT_UNTIL(sess_blocks[session] == '0, 2000, "the acknowledged blocks")
      frame = new_segment(session, 32, FATE_COMMIT);
      offer_delay[0] = delays[k];
      offer_armed[0] = delays[k] == 0 ? -1 : 0;
      offer_grant_at[0] = cycle + 40;
      offers[0].push_back(frame);
      if (delays[k] == 0) wait_cycles(10);
      remove(session);
      `WAIT_UNTIL(offers[0].size() == 0, 500, "the grant of the offered frame")
      `WAIT_UNTIL(frames[0].size() == 0 && payloads[0].size() == 0, 500, "the offered frame")
      wait_cycles(300);
      if (session inside {released} || sess_blocks[session] == '0) begin
        fail($sformatf("session %0d released before its offered frame was acknowledged", session));
      end
      ack_session_to(session, snd_nxt[session]);
      `WAIT_UNTIL(removed_expected.size() == 0, 2000, "the removal after the offered frame")
      if (!(session inside {released})) fail($sformatf("session %0d not released", session));
      checks++;
    end
  endtask

  // One round: an order of the session is picked lead cycles before the
  // cycle that carries its remove (after it when lead is negative) and
  // offered check_len cycles after its pick. With halt set the session is
  // reset between the pick and the remove, so its older segments and the
  // order, once committed, go to the host.
  task automatic check_round(int session, int check_len, int lead, bit halt);
    int port;
    int released_before;
    int handed_before;
    int older;
    longint pick;
    longint command;
    frame_t frame;

    port = port_of(session);
    install(session, $urandom, NUM_BLOCKS);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    older = 0;
    if (halt) begin
      send_segments(session, '{300, 1460});
      older = 2;
    end
    released_before = released.size();
    handed_before = hoff_segments;
    frame = new_segment(session, 40, FATE_COMMIT);

    @(negedge clk);
    command = cycle + 2 + longint'(lead > 0 ? lead : 0);
    pick = command - longint'(lead);
    check_pick[port] = pick;
    check_cycles[port] = check_len;
    offer_checked[port] = 1;
    offer_armed[port] = 0;
    offers[port].push_back(frame);
    if (halt) begin
      while (cycle < pick) @(negedge clk);
      rst_queue.push_back(session);
    end
    while (cycle < command - 1) @(negedge clk);
    if (halt) hoff_expected[session] = seg_list[session];
    remove(session);

    `WAIT_UNTIL(offers[port].size() == 0, 500, "the grant of the checked order")
    `WAIT_UNTIL(frames[port].size() == 0 && payloads[port].size() == 0, 500, "the checked order")
    if (halt) begin
      `WAIT_UNTIL(removed_expected.size() == 0, 20_000, "the removal after the handoff")
      if (hoff_segments - handed_before != older + 1) begin
        fail($sformatf(
             "session %0d handed off %0d segments, expected %0d",
             session,
             hoff_segments - handed_before,
             older + 1
             ));
      end
    end else begin
      wait_cycles(300);
      if (released.size() != released_before || sess_blocks[session] == '0) begin
        fail($sformatf("session %0d released before its checked order was acknowledged", session));
      end
      ack_session_to(session, snd_nxt[session]);
      `WAIT_UNTIL(removed_expected.size() == 0, 2000, "the removal after the checked order")
    end
    if (released.size() != released_before + 1 || released[$] != session)
      fail($sformatf("session %0d not released once", session));
    if (sess_blocks[session] != '0) fail($sformatf("session %0d keeps blocks", session));
    offer_checked[port] = 0;
    checks++;
  endtask

  // A remove or a halt that meets an order between its pick and its offer
  // waits for the order. The check takes nine cycles from the pick with
  // SPEC_EN clear, and one cycle with it set.
  task automatic test_check();
    int leads[7] = '{-1, 0, 1, 3, 6, 8, 10};
    int halt_leads[3] = '{2, 5, 8};
    hoff_stall_pct = 30;
    foreach (leads[k]) check_round(2 + k % 4, 9, leads[k], 0);
    foreach (leads[k]) check_round(2 + k % 4, 1, leads[k], 0);
    foreach (halt_leads[k]) check_round(3 + k % 2, 9, halt_leads[k], 1);
    for (int s = 2; s < 6; s++) install(s, 32'h0, NUM_BLOCKS);
    checkpoint(1);
  endtask

  // an acknowledgment that lands while segments are selected for resending
  task automatic test_pin();
    resend_t  list[$];
    segment_t held[$];
    rtx_allowed = 1;
    rtx_hold = 1;
    install_timed(14, 32'hffff_f800, NUM_BLOCKS, 1, 1, 15);
    withheld[14] = 1;
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    send_segments(14, '{1460, 1460, 1460});
    held = seg_list[14];
    `WAIT_UNTIL(rtx_req_valid[0], 3 * 1024, "a resend offer of session 14")
    wait_cycles(200);
    ack_session_to(14, snd_nxt[14]);

    // new segments on the same port take every free block meanwhile
    set_knobs(100, 80, 0, MAX_SEG_BYTES);
    active_sessions = 14;
    other_class_pct = 0;
    run_traffic(8000);
    if (sess_blocks[14] == '0) fail("pinned segments of session 14 were freed");
    rtx_hold = 0;
    checkpoint(0);
    resent_of(14, list);
    if (list.size() == 0 || list.size() > 3) fail($sformatf("session 14 resent %0d", list.size()));
    foreach (list[k]) begin
      if (list[k].seq != held[k].seq) fail("session 14 resends out of order");
    end
    if (sess_blocks[14] != '0) fail("session 14 keeps blocks after its pins dropped");
    $display("session 14: %0d of 3 acknowledged segments resent under their pins", list.size());
    withheld[14] = 0;
    checks++;
    checkpoint(1);
  endtask

  // A halt drops the resend queued behind the offer at the mac. The offer
  // itself stays up until granted and may still leave.
  task automatic test_halt();
    resend_t list[$];
    segment_t first_list[$];
    longint halt_cycle;
    rtx_allowed = 1;
    rtx_hold = 1;
    install_timed(2, 32'h1000_0000, NUM_BLOCKS, 1, 8, 3);
    install_timed(4, 32'hffff_fc00, NUM_BLOCKS, 1, 8, 3);
    install_timed(6, 32'h3000_0000, NUM_BLOCKS, 1, 8, 3);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);

    // own offer up, own second resend queued
    send_segments(2, '{1460, 700, 300});
    first_list = seg_list[2];
    `WAIT_UNTIL(rtx_req_valid[0], 3 * 1024, "a resend offer of session 2")
    wait_cycles(100);
    if (dut.g_port[0].u_port.u_rd.offer_count_r != 2'd2) fail("session 2 has no queued resend");
    rst_queue.push_back(2);
    while (rst_queue.size() > 0) @(posedge clk);
    halt_cycle = cycle;
    if (!rtx_req_valid[0] || rtx_req[0].session != 2) fail("session 2 lost its offer at the halt");
    rtx_hold = 0;
    wait_cycles(3000);
    resent_of(2, list);
    if (list.size() != 1)
      fail($sformatf("session 2 resent %0d segments after its halt", list.size()));
    else if (list[0].seq != first_list[0].seq || list[0].offer_cycle >= halt_cycle) begin
      fail("session 2 resent a segment that was not up at its halt");
    end
    checks++;

    // offer of another session up, the halted session queued behind it
    rtx_hold = 1;
    send_segments(6, '{200});
    wait_cycles(600);
    send_segments(4, '{400, 1460, 90});
    `WAIT_UNTIL(dut.g_port[0].u_port.u_rd.offer_count_r == 2'd2, 3 * 1024,
                "a resend of session 4 behind session 6")
    if (rtx_req[0].session != 6) fail("session 6 is not the offer up");
    rst_queue.push_back(4);
    while (rst_queue.size() > 0) @(posedge clk);
    rtx_hold = 0;
    wait_cycles(3000);
    if (count_resent(4) != 0) fail($sformatf("session 4 resent %0d segments", count_resent(4)));
    if (count_resent(6) != 2) fail($sformatf("session 6 resent %0d times", count_resent(6)));
    ack_session_to(6, snd_nxt[6]);
    checks++;

    // the halted sessions hand off every segment
    hoff_expected[2] = seg_list[2];
    hoff_expected[4] = seg_list[4];
    remove(2);
    remove(4);
    `WAIT_UNTIL(
        removed_expected.size() == 0 && hoff_expected[2].size() == 0 && hoff_expected[4].size() == 0,
        20_000, "the handoffs of sessions 2 and 4")
    install(2, 32'h0, NUM_BLOCKS);
    install(4, 32'h0, NUM_BLOCKS);
    checkpoint(1);
  endtask

  // One round on one session. A new segment is granted with its frame end
  // held, the session halts by RST or by its retry limit and is removed, and
  // the frame ends gap + 1 cycles after the command cycle.
  task automatic halt_granted_round(int session, bit by_limit, fate_e fate, int gap, int older);
    int lens[3] = '{300, 1460, 45};
    int older_lens[$];
    frame_t frame;
    int port;
    int resent_before;
    int halts_before;
    int handed_before;
    int released_before;
    seq_t una;

    port = port_of(session);
    una  = gap % 2 ? 32'hffff_ffff - seq_t'($urandom_range(3_000, 0)) : seq_t'($urandom);
    if (by_limit) install_timed(session, una, NUM_BLOCKS, 1, 1, 1);
    else install(session, una, NUM_BLOCKS);
    while (cmd_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
    resent_before = count_resent(session);
    halts_before = halt_cycles[session].size();
    handed_before = hoff_segments;
    released_before = released.size();
    for (int k = 0; k < older; k++) older_lens.push_back(lens[(gap+k)%3]);
    if (older > 0) send_segments(session, older_lens);

    // the retry limit of 1 allows one resend round, and the halt follows a tick later
    if (by_limit) begin
      `WAIT_UNTIL(count_resent(session) == resent_before + older, 3 * 1024, "the resend round")
      `WAIT_UNTIL(rtx_wire[port].size() + frames[port].size() == 0, 1024, "the resent frames")
      if (halt_cycles[session].size() != halts_before) fail("session halted before the grant");
    end

    // granted segment, payload written, end held
    frame = new_segment(session, 20 + 97 * gap, fate);
    frame.end_on_remove = 1;
    frame.remove_gap = gap;
    directed[port].push_back(frame);
    `WAIT_UNTIL(directed[port].size() == 0 && payloads[port].size() == 0, 2000,
                "the payload of the held segment")

    if (by_limit) begin
      `WAIT_UNTIL(halt_cycles[session].size() != halts_before, 3 * 1024, "the retry limit")
    end else begin
      rst_queue.push_back(session);
      while (rst_queue.size() > 0) @(posedge clk);
    end
    wait_cycles(3);
    if (frames[port].size() != 1) fail("held segment ended before the remove");

    hoff_expected[session] = seg_list[session];
    remove(session);
    `WAIT_UNTIL(removed_expected.size() == 0, 20_000, "the removal")
    if (frames[port].size() != 0) fail("removal completed with the held segment open");
    if (hoff_expected[session].size() != 0) fail("removal completed ahead of the handoff");
    if (hoff_segments - handed_before != older + int'(fate == FATE_COMMIT)) begin
      fail($sformatf(
           "session %0d handed off %0d segments, expected %0d",
           session,
           hoff_segments - handed_before,
           older + int'(fate == FATE_COMMIT)
           ));
    end
    if (released.size() != released_before + 1 || released[$] != session)
      fail($sformatf("session %0d not released once", session));
    if (count_resent(session) != resent_before + (by_limit ? older : 0))
      fail($sformatf("session %0d resent after its halt", session));
    if (sess_blocks[session] != '0) fail($sformatf("session %0d keeps blocks", session));
    checks++;
    checkpoint(0);
  endtask

  // A new segment granted before its session halts commits or aborts only
  // after the remove. The handoff must wait for it, so a late commit reaches
  // the host behind the older segments and an abort does not.
  task automatic test_halt_granted();
    int rounds;
    rtx_allowed = 1;
    hoff_stall_pct = 30;
    rounds = 0;
    for (int by_limit = 0; by_limit < 2; by_limit++) begin
      for (int aborted = 0; aborted < 2; aborted++) begin
        for (int gap = 0; gap < (by_limit ? 4 : 8); gap++) begin
          int session;
          int older;
          session = rounds % 2 ? 9 : 12;
          older   = by_limit ? 1 + gap % 2 : gap % 3;
          halt_granted_round(session, 1'(by_limit), aborted ? FATE_ABORT : FATE_COMMIT, gap, older);
          rounds++;
        end
      end
    end
    if (halt_events != 8) fail($sformatf("%0d halt events, expected 8", halt_events));
    $display("halt granted: %0d rounds, %0d segments handed off", rounds, hoff_segments);
    install(9, 32'h0, NUM_BLOCKS);
    install(12, 32'h0, NUM_BLOCKS);
    checkpoint(1);
  endtask

  // resends among random traffic, acknowledgments and frees in any order
  task automatic test_mixed();
    rtx_allowed   = 1;
    rtx_stall_pct = 10;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      install_timed(s, $urandom, NUM_BLOCKS, 1, 4, 15);
      withheld[s] = 0;
    end
    while (cmd_queue.size() > 0) @(posedge clk);
    // acknowledgments rare enough that timers expire between them
    set_knobs(60, 2, 10, MAX_SEG_BYTES);
    other_class_pct = 10;
    run_traffic(60_000);
    checkpoint(0);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (int'(sess_blocks[s]) != model_blocks(s)) fail("block counts after mixed traffic");
    end
    if (resent.size() < 20) fail($sformatf("only %0d resends in mixed traffic", resent.size()));
    $display("mixed traffic: %0d resends", resent.size());
    checkpoint(1);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    cycle = 0;
    traffic_on = 0;
    acks_on = 0;
    checks = 0;
    other_blocks_sent = 0;
    zero_free_cycles = 0;
    sess_cmd_valid = 1'b0;
    sess_cmd = '0;
    grant_valid = '0;
    grant = '0;
    tx_req_valid = '0;
    tx_req = '0;
    psum_valid = '0;
    psum = '0;
    pay_valid = '0;
    pay_ready = '0;
    pay = '0;
    tx_done_valid = '0;
    tx_done = '0;
    wnd_upd_valid = 1'b0;
    wnd_upd = '0;
    dupack_valid = 1'b0;
    dupack = '0;
    rtx_pay_ready = '0;
    sess_evt_ready = 1'b1;
    wnd_blocked = '0;
    unoffered = '0;
    offer_checked = '{default: 0};
    check_pick = '{default: -1};
    rx_evt_valid = 1'b0;
    rx_evt = '0;
    rtx_allowed = 0;
    rtx_hold = 0;
    rtx_line_rate = 0;
    rtx_stall_pct = 0;
    hoff_stall_pct = 0;
    hoff_segments = 0;
    model_reset();
    reset_dut(5);
    install_all(NUM_BLOCKS);
    wait_init();

    case (test_name)
      "unit": test_unit();
      "withheld": test_withheld();
      "rto": test_rto();
      "fast": test_fast();
      "persist": test_persist();
      "drain": test_drain();
      "pin": test_pin();
      "mixed": test_mixed();
      "halt": test_halt();
      "halt_granted": test_halt_granted();
      "offer": test_offer();
      "check": test_check();
      "held_link": test_held_link();
      "records_full": test_records_full();
      "walk_reuse": test_walk_reuse();
      default: fail({"unknown test ", test_name});
    endcase

    wait_cycles(10);
    if (checks == 0 || commits == 0) fail("no check ran");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rtx_wire[p].size() != 0) fail($sformatf("port %0d: resend still on the wire", p));
    end
    if (stat_seen[BST_SEGMENTS] != commits || stat_seen[BST_FREED] != commits
        || stat_seen[BST_ROLLBACK] != rollbacks) begin
      fail("statistics differ from the model");
    end
    $display("commits %0d, rollbacks %0d, statistics: segments %0d freed %0d rollback %0d cap %0d",
             commits, rollbacks, stat_seen[BST_SEGMENTS], stat_seen[BST_FREED],
             stat_seen[BST_ROLLBACK], stat_seen[BST_CAP_HIT]);
    $display("PASS tb_gsk_retx %s: %0d checks", test_name, checks);
    $finish;
  end

endmodule
