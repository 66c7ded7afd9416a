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
    bit        pay_done;
    byte       data[];
  } frame_t;

  typedef struct {
    seq_t  seq;
    int    len;
    int    blocks;
    csum_t psum;
    byte   data[];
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

  gsk_retx dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sess_cmd_valid(sess_cmd_valid),
      .i_sess_cmd      (sess_cmd),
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
      .o_init_done     (init_done),
      .o_stat          (stat)
  );

  // reference model
  seq_t       snd_una                      [NUM_SESSIONS];
  seq_t       snd_nxt                      [NUM_SESSIONS];
  int         block_cap                    [NUM_SESSIONS];
  int         session_count = NUM_SESSIONS;
  bit         busy                         [NUM_SESSIONS];
  bit         withheld                     [NUM_SESSIONS];
  segment_t   seg_list                     [NUM_SESSIONS] [$];
  int         reserved                     [NUM_SESSIONS];
  frame_t     frames                       [   NUM_PORTS] [$];
  frame_t     payloads                     [   NUM_PORTS] [$];
  psum_item_t psums                        [   NUM_PORTS] [$];
  int         beat_index                   [   NUM_PORTS];
  longint     pay_start                    [   NUM_PORTS];
  longint     last_psum_due                [   NUM_PORTS];
  frame_t     directed                     [   NUM_PORTS] [$];
  sess_cmd_t  cmd_queue                    [           $];
  int         ack_session                  [           $];
  seq_t       ack_una                      [           $];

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

  // results
  int         checks;
  longint     commits;
  longint     rollbacks;
  longint     stat_seen                    [   BST_COUNT];
  longint     other_blocks_sent;
  longint     zero_free_cycles;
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
  endfunction

  function automatic void install(int session, seq_t una, int cap);
    sess_cmd_t cmd;
    cmd = '0;
    cmd.op = SCMD_INSTALL;
    cmd.session = sess_t'(session);
    cmd.cfg.port = 1'(port_of(session));
    cmd.cfg.snd_una = una;
    cmd.cfg.snd_nxt = una;
    cmd.cfg.block_cap = block_cnt_t'(cap);
    snd_una[session] = una;
    snd_nxt[session] = una;
    block_cap[session] = cap;
    seg_list[session].delete();
    cmd_queue.push_back(cmd);
  endfunction

  int removed_expected[$];
  int removed_seen;

  function automatic void remove(int session);
    sess_cmd_t cmd;
    removed_expected.push_back(session);
    cmd = '0;
    cmd.op = SCMD_REMOVE;
    cmd.session = sess_t'(session);
    seg_list[session].delete();
    cmd_queue.push_back(cmd);
  endfunction

  // one session picked among those of the port that can take a segment
  function automatic int pick_session(int port, int len);
    int candidates[$];
    int blocks;
    blocks = blocks_of(len);
    for (int s = port; s < session_count; s += NUM_PORTS) begin
      if (!busy[s] && s < active_sessions && int'(sess_blocks[s]) + blocks <= block_cap[s]) begin
        candidates.push_back(s);
      end
    end
    if (candidates.size() == 0 || int'(free_blocks[port]) < blocks) begin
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
    frame.grant_cycle = cycle;
    frame.done_after = cycle + longint'(rand_range(2, 40));
    busy[frame.session] = 1;
    reserved[frame.session] += frame.blocks;
    grant_valid[port] <= 1'b1;
    grant[port].class_id <= CLS_NEW;
    tx_req[port] <= '0;
    tx_req[port].session <= sess_t'(frame.session);
    tx_req[port].seq <= frame.seq;
    tx_req[port].len <= seg_len_t'(frame.len);
    frames[port].push_back(frame);
    payloads[port].push_back(frame);
    if (last_psum_due[port] < cycle) begin
      last_psum_due[port] = cycle;
    end
    last_psum_due[port] = last_psum_due[port] + longint'(rand_range(1, 4));
    if (last_psum_due[port] > cycle + 8) begin
      last_psum_due[port] = cycle + 8;
    end
    psums[port].push_back('{due: last_psum_due[port], psum: frame.psum});
    if (payloads[port].size() == 1) begin
      pay_start[port] = cycle + longint'(rand_range(1, 12));
    end
  endtask

  // stimulus, one port
  task automatic drive_port(int port);
    frame_t frame;
    int session;
    bit hold;

    grant_valid[port] <= 1'b0;
    psum_valid[port] <= 1'b0;
    tx_done_valid[port] <= 1'b0;

    // grant
    if (init_done && directed[port].size() > 0 && frames[port].size() < MAX_OUTSTANDING
        && payloads[port].size() < MAX_PAYLOADS) begin
      grant_segment(port, directed[port].pop_front());
    end else if (traffic_on && init_done && frames[port].size() < MAX_OUTSTANDING
        && payloads[port].size() < MAX_PAYLOADS && chance(
            grant_pct
        )) begin
      if (chance(other_class_pct)) begin
        frame.is_new = 0;
        frame.class_id = tx_class_e'(rand_range(1, 3));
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
        pay_start[port]  = cycle + longint'(rand_range(0, 6));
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

    // frame end, in grant order
    if (frames[port].size() > 0 && cycle >= frames[port][0].done_after
        && (!frames[port][0].is_new || frames[port][0].fate != FATE_COMMIT
            || frames[port][0].pay_done)) begin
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
          segment.data = frame.data;
          seg_list[session].push_back(segment);
          snd_nxt[session] = frame.seq + seq_t'(frame.len);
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
    if (ack_session.size() > 0) begin
      ack_to(ack_session.pop_front(), ack_una.pop_front());
      return;
    end
    if (!(acks_on && init_done && chance(ack_pct))) begin
      return;
    end
    for (int s = 0; s < session_count; s++) begin
      if (seg_list[s].size() > 0 && !withheld[s]) candidates.push_back(s);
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
      psum_valid <= '0;
      pay_valid <= '0;
      tx_done_valid <= '0;
      wnd_upd_valid <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        drive_port(port);
      end
      drive_acks();
    end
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
      if (init_done && free_blocks[0] == '0) zero_free_cycles++;
      if (init_done && int'(free_blocks[0]) < min_free) min_free = int'(free_blocks[0]);
      if (sess_evt_valid && sess_evt_ready) begin
        if (sess_evt.kind != SEV_REMOVED || removed_expected.size() == 0
            || !(int'(sess_evt.session) inside {removed_expected})) begin
          fail($sformatf(
               "unexpected session event %0d for session %0d", sess_evt.kind, sess_evt.session));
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
      if (rtx_req_valid != '0 || rtx_pay_valid != '0) begin
        fail("retransmit class raised");
      end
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

  function automatic logic [ROW_BITS-1:0] read_row(int port, block_t block, int row);
    logic [ROW_ADDR_W-1:0] addr;
    addr = {block, 1'(row)};
    if (port == 0) return dut.g_port[0].u_port.u_data_ram.g_flops.mem[addr];
    return dut.g_port[1].u_port.u_data_ram.g_flops.mem[addr];
  endfunction

  function automatic block_t read_link(int port, block_t block);
    if (port == 0) return dut.g_port[0].u_port.u_list.u_link_ram.g_flops.mem[block];
    return dut.g_port[1].u_port.u_list.u_link_ram.g_flops.mem[block];
  endfunction

  function automatic logic list_live(int port, int session);
    if (port == 0) return dut.g_port[0].u_port.u_list.live_r[session];
    return dut.g_port[1].u_port.u_list.live_r[session];
  endfunction

  function automatic block_t list_head(int port, int session);
    if (port == 0) return dut.g_port[0].u_port.u_list.head_r[session];
    return dut.g_port[1].u_port.u_list.head_r[session];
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

  task automatic test_unit();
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

    // removal frees a session whatever its sequence
    remove(3);
    remove(8);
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
    rtx_pay_ready = '1;
    sess_evt_ready = 1'b1;
    model_reset();
    reset_dut(5);
    install_all(NUM_BLOCKS);
    wait_init();

    case (test_name)
      "unit": test_unit();
      "withheld": test_withheld();
      default: fail({"unknown test ", test_name});
    endcase

    wait_cycles(10);
    if (checks == 0 || commits == 0) fail("no check ran");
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
