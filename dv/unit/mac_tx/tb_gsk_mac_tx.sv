`timescale 1ns / 1ps

module tb_gsk_mac_tx;
  import gsk_pkg::*;

  localparam int HDR = 54;
  localparam int WATCHDOG = 400000;

  typedef enum int {
    V_GOOD,
    V_BAD_EARLY,
    V_BAD_MID,
    V_LATE,
    V_LATE_OK,
    V_BAD_FCS
  } vrd_mode_e;

  class frame_c;
    int            cls;
    int            len;
    byte           hdr           [$];
    byte           pay           [$];
    vrd_mode_e     mode;
    int            bad_after;
    int            stall_beat;
    int            start_cycle;
    bit            started;
    bit            done;
    bit            expect_abort;
    bit            expect_cancel;
    abort_reason_e expect_reason;
    // failed risk check, with the copy's verdict bad (0), unknown (1) or good (2)
    bit            risk;
    int            risk_form;
    // void from the grant (0), from this many cycles after the start, or never
    int            void_from;
  endclass

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic      [NUM_CLASSES-1:0][11:0] quantum;
  logic                              vlan_en = 1'b0;
  logic                              new_valid;
  seg_len_t                          new_len;
  logic                              rtx_valid;
  seg_len_t                          rtx_len;
  logic                              ack_valid;
  logic                              raw_valid;
  seg_len_t                          raw_len;
  logic                              grant_valid;
  grant_t                            grant;
  logic                              hdr_valid;
  logic                              hdr_ready;
  beat_t                             hdr;
  logic      [            2:0]       pay_valid;
  logic      [            2:0]       pay_ready;
  beat_t     [            2:0]       pay;
  wire_vrd_t                         wire_vrd;
  logic                              void_in = 1'b0;
  logic                              tx_start;
  logic                              tx_commit;
  logic                              commit_r = 1'b0;
  logic                              tx_done_valid;
  tx_done_t                          tx_done;
  logic      [   XGMII_DW-1:0]       txd;
  logic      [   XGMII_CW-1:0]       txc;
  logic      [  TST_COUNT-1:0]       stat;
  logic      [            2:0]       stat_bytes;

  always #1.6 clk = !clk;

  gsk_mac_tx #(
      .PORT(0)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_quantum      (quantum),
      .i_vlan_en      (vlan_en),
      .i_new_valid    (new_valid),
      .i_new_len      (new_len),
      .i_rtx_valid    (rtx_valid),
      .i_rtx_len      (rtx_len),
      .i_ack_valid    (ack_valid),
      .i_raw_valid    (raw_valid),
      .i_raw_len      (raw_len),
      .o_grant_valid  (grant_valid),
      .o_grant        (grant),
      .i_hdr_valid    (hdr_valid),
      .o_hdr_ready    (hdr_ready),
      .i_hdr          (hdr),
      .i_new_pay_valid(pay_valid[0]),
      .o_new_pay_ready(pay_ready[0]),
      .i_new_pay      (pay[0]),
      .i_rtx_pay_valid(pay_valid[1]),
      .o_rtx_pay_ready(pay_ready[1]),
      .i_rtx_pay      (pay[1]),
      .i_raw_pay_valid(pay_valid[2]),
      .o_raw_pay_ready(pay_ready[2]),
      .i_raw_pay      (pay[2]),
      .i_wire_vrd     (wire_vrd),
      .i_void         (void_in),
      .o_tx_start     (tx_start),
      .o_tx_commit    (tx_commit),
      .o_tx_done_valid(tx_done_valid),
      .o_tx_done      (tx_done),
      .o_txd          (txd),
      .o_txc          (txc),
      .o_stat         (stat),
      .o_stat_bytes   (stat_bytes)
  );

  // reference crc, bit serial
  function automatic logic [31:0] crc_bytes(input logic [31:0] crc, input byte data[$]);
    foreach (data[i]) begin
      crc ^= 32'(data[i]) & 32'hff;
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hedb88320 : crc >> 1;
    end
    return crc;
  endfunction

  // state of the run
  frame_c offer_q           [NUM_CLASSES] [$];
  frame_c granted_q         [          $];
  frame_c wire_q            [          $];
  frame_c done_q            [          $];
  byte    hdr_q             [          $];
  bit     hdr_last_q        [          $];
  int     hdr_at            [          $];
  byte    pay_q             [          3] [$];
  int     pay_at            [          3] [$];
  int     cycle = 0;
  int     checks = 0;
  int     frames_ok = 0;
  int     aborts_seen = 0;
  int     risk_dones = 0;
  int     cancels_seen = 0;
  int     voids_cancelled = 0;
  int     voids_ignored = 0;
  longint granted_bytes     [NUM_CLASSES];
  int     granted_count     [NUM_CLASSES];
  int     gap_sum = 0;
  int     gap_count = 0;
  int     gap_min = 1000;
  int     start_cycles      [          $];
  int     start_lens        [          $];
  bit     track_gaps = 1'b0;
  int     stall_left = 0;
  int     stat_count        [  TST_COUNT];
  int     sent_count        [NUM_CLASSES];
  longint byte_count = 0;
  longint wire_bytes_seen = 0;
  int     starts_seen = 0;
  int     commits_seen = 0;
  int     first_offer = -1;
  int     first_grant = -1;
  int     first_start = -1;
  int     first_hdr = -1;

  function automatic int data_len(frame_c f);
    int total;
    total = (f.cls == CLS_RAW ? 0 : HDR + (vlan_en ? 4 : 0)) + f.len;
    return total < 60 ? 60 : total;
  endfunction

  function automatic frame_c make_frame(int cls, int len, vrd_mode_e mode);
    frame_c f = new();
    f.cls = cls;
    f.len = (cls == CLS_ACK) ? 0 : len;
    f.mode = (cls == CLS_NEW) ? mode : V_GOOD;
    f.bad_after = 3 + $urandom_range(0, 8);
    f.stall_beat = -1;
    f.void_from = -1;
    // the cycle before the word that carries the first FCS byte
    if (mode == V_BAD_FCS) f.bad_after = data_len(f) / 4 - 1;
    if (cls != CLS_RAW) begin
      for (int i = 0; i < HDR + (vlan_en ? 4 : 0); i++) f.hdr.push_back(byte'($urandom));
    end
    for (int i = 0; i < f.len; i++) f.pay.push_back(byte'($urandom));
    f.expect_cancel = f.mode == V_BAD_EARLY;
    f.expect_abort  = f.mode inside {V_BAD_EARLY, V_BAD_MID, V_LATE, V_BAD_FCS};
    f.expect_reason = f.mode == V_LATE ? ABORT_LATE : ABORT_VERDICT;
    return f;
  endfunction

  // an order whose risk check fails, before the grant or during the frame
  function automatic frame_c risk_frame(int len, vrd_mode_e mode, int form);
    frame_c f = make_frame(CLS_NEW, len, mode);
    f.risk = 1'b1;
    f.risk_form = form;
    f.expect_reason = ABORT_RISK;
    return f;
  endfunction

  // a pure ACK or resend that its owner declares void, from its grant or
  // only once it has started
  function automatic frame_c void_frame(int cls, int len, bit after_start);
    frame_c f = make_frame(cls, len, V_GOOD);
    if (after_start) begin
      f.void_from = 2 + $urandom_range(0, 6);
    end else begin
      f.void_from = 0;
      f.expect_cancel = 1'b1;
      f.expect_abort = 1'b1;
      f.expect_reason = ABORT_VERDICT;
    end
    return f;
  endfunction

  // class offers, driven between clock edges
  always @(negedge clk) begin
    new_valid = offer_q[CLS_NEW].size() != 0;
    rtx_valid = offer_q[CLS_RETX].size() != 0;
    ack_valid = offer_q[CLS_ACK].size() != 0;
    raw_valid = offer_q[CLS_RAW].size() != 0;
    new_len   = new_valid ? seg_len_t'(offer_q[CLS_NEW][0].len) : '0;
    rtx_len   = rtx_valid ? seg_len_t'(offer_q[CLS_RETX][0].len) : '0;
    raw_len   = raw_valid ? seg_len_t'(offer_q[CLS_RAW][0].len) : '0;
  end

  // stream sources, one beat a cycle once the frame is granted
  function automatic beat_t beat_from(ref byte q[$], input int first);
    beat_t b;
    int n;
    n = q.size() - first;
    b = '0;
    for (int i = 0; i < 4 && i < n; i++) begin
      b.data[8*i+:8] = q[first+i];
      b.keep[i] = 1'b1;
    end
    return b;
  endfunction

  int hdr_sizes[$];
  int pay_sizes[3] [$];

  always @(negedge clk) begin
    hdr = '0;
    hdr_valid = hdr_q.size() != 0 && cycle >= hdr_at[0];
    if (hdr_valid) begin
      hdr = beat_from(hdr_q, 0);
      hdr.keep = hdr_sizes[0] >= 4 ? 4'hf : 4'((1 << hdr_sizes[0]) - 1);
      hdr.last = hdr_sizes[0] <= 4;
    end
    for (int s = 0; s < 3; s++) begin
      pay[s] = '0;
      pay_valid[s] = pay_q[s].size() != 0 && cycle >= pay_at[s][0] && !(s == 0 && stall_left > 0);
      if (pay_valid[s]) begin
        pay[s] = beat_from(pay_q[s], 0);
        pay[s].keep = pay_sizes[s][0] >= 4 ? 4'hf : 4'((1 << pay_sizes[s][0]) - 1);
        pay[s].last = pay_sizes[s][0] <= 4;
      end
    end
  end

  function automatic int stream_of(int cls);
    return cls == CLS_NEW ? 0 : cls == CLS_RETX ? 1 : 2;
  endfunction

  function automatic wire_vrd_t bad_verdict(frame_c f);
    if (!f.risk) return '{known: 1'b1, good: 1'b0, reason: VRD_FCS, risk: 1'b0};
    case (f.risk_form)
      0: return '{known: 1'b1, good: 1'b0, reason: VRD_FCS, risk: 1'b1};
      1: return '{known: 1'b0, good: 1'b0, reason: VRD_GOOD, risk: 1'b1};
      default: return '{known: 1'b1, good: 1'b1, reason: VRD_GOOD, risk: 1'b1};
    endcase
  endfunction

  // verdict of the oldest new segment that has not ended, one cycle late
  task automatic update_verdict();
    frame_c oldest;
    oldest = null;
    foreach (granted_q[i]) begin
      if (granted_q[i].cls == CLS_NEW && !granted_q[i].done) begin
        oldest = granted_q[i];
        break;
      end
    end
    wire_vrd <= '0;
    if (oldest != null) begin
      case (oldest.mode)
        V_GOOD: wire_vrd <= '{known: 1'b1, good: 1'b1, reason: VRD_GOOD, risk: 1'b0};
        V_BAD_EARLY: wire_vrd <= bad_verdict(oldest);
        V_BAD_MID, V_BAD_FCS: begin
          if (oldest.started && cycle - oldest.start_cycle >= oldest.bad_after) begin
            wire_vrd <= bad_verdict(oldest);
          end
        end
        V_LATE_OK: begin
          if (oldest.started && cycle - oldest.start_cycle >= 6) begin
            wire_vrd <= '{known: 1'b1, good: 1'b1, reason: VRD_GOOD, risk: 1'b0};
          end
        end
        default: ;
      endcase
    end
  endtask

  // void of the oldest frame with a header that has not ended, one cycle late
  task automatic update_void();
    frame_c oldest;
    oldest = null;
    foreach (granted_q[i]) begin
      if (granted_q[i].cls != CLS_RAW && !granted_q[i].done) begin
        oldest = granted_q[i];
        break;
      end
    end
    void_in <= 1'b0;
    if (oldest != null && oldest.cls inside {CLS_ACK, CLS_RETX} && oldest.void_from >= 0) begin
      if (oldest.void_from == 0 ||
          oldest.started && cycle - oldest.start_cycle >= oldest.void_from)
        void_in <= 1'b1;
    end
  endtask

  // handshakes and grants
  always @(posedge clk) begin
    cycle <= cycle + 1;
    commit_r <= rst_n && tx_commit;
    if (!rst_n) begin
      // sources are reset with the mac
    end else begin
      for (int i = 0; i < TST_COUNT; i++) stat_count[i] += int'(stat[i]);
      byte_count += longint'(stat_bytes);
      if (first_offer < 0 && (new_valid || rtx_valid || ack_valid)) first_offer = cycle;
      if (first_grant < 0 && grant_valid) first_grant = cycle;
      if (first_start < 0 && tx_start) first_start = cycle;
      if (first_hdr < 0 && hdr_valid && hdr_ready) first_hdr = cycle;
      if (tx_start) starts_seen++;
      // the start character follows its commit, and a commit without one leaves idle on the pins
      if ((tx_start && !commit_r) || (commit_r && !tx_start && txc != '1))
        $fatal(1, "start %0b after commit %0b, control %b", tx_start, commit_r, txc);
      if (commit_r && !tx_start) checks++;
      if (tx_commit) commits_seen++;
      if (hdr_valid && hdr_ready) begin
        int n;
        n = hdr_sizes[0] >= 4 ? 4 : hdr_sizes[0];
        repeat (n) void'(hdr_q.pop_front());
        hdr_sizes[0] -= n;
        if (hdr_sizes[0] == 0) begin
          void'(hdr_sizes.pop_front());
          void'(hdr_at.pop_front());
        end
      end
      for (int s = 0; s < 3; s++) begin
        if (pay_valid[s] && pay_ready[s]) begin
          int n;
          n = pay_sizes[s][0] >= 4 ? 4 : pay_sizes[s][0];
          repeat (n) void'(pay_q[s].pop_front());
          pay_sizes[s][0] -= n;
          if (pay_sizes[s][0] == 0) begin
            void'(pay_sizes[s].pop_front());
            void'(pay_at[s].pop_front());
          end
          if (s == 0) begin
            foreach (granted_q[i]) begin
              if (granted_q[i].cls == CLS_NEW && !granted_q[i].done && granted_q[i].stall_beat >= 0) begin
                if (granted_q[i].stall_beat == 0) stall_left <= 6;
                granted_q[i].stall_beat--;
                break;
              end
            end
          end
        end
      end
      if (stall_left > 0) stall_left <= stall_left - 1;
      if (grant_valid) begin
        frame_c f;
        if (offer_q[grant.class_id].size() == 0)
          $fatal(1, "grant of class %0d without an offer", grant.class_id);
        f = offer_q[grant.class_id].pop_front();
        granted_q.push_back(f);
        done_q.push_back(f);
        if (!f.expect_cancel) wire_q.push_back(f);
        granted_bytes[f.cls] += data_len(f);
        granted_count[f.cls]++;
        if (f.cls != CLS_RAW) begin
          foreach (f.hdr[i]) hdr_q.push_back(f.hdr[i]);
          hdr_sizes.push_back(f.hdr.size());
          // beat 0 is due two cycles after the grant
          hdr_at.push_back(cycle + 1 + $urandom_range(0, 1));
        end
        if (f.len != 0) begin
          foreach (f.pay[i]) pay_q[stream_of(f.cls)].push_back(f.pay[i]);
          pay_sizes[stream_of(f.cls)].push_back(f.len);
          pay_at[stream_of(f.cls)].push_back(cycle + 1 + $urandom_range(0, 4));
        end
      end
      if (tx_start) begin
        foreach (granted_q[i]) begin
          if (!granted_q[i].started && !granted_q[i].expect_cancel) begin
            granted_q[i].started = 1'b1;
            granted_q[i].start_cycle = cycle;
            start_lens.push_back(data_len(granted_q[i]));
            break;
          end
        end
        start_cycles.push_back(cycle);
      end
      if (tx_done_valid) begin
        frame_c f;
        if (done_q.size() == 0) $fatal(1, "done without a granted frame");
        f = done_q.pop_front();
        f.done = 1'b1;
        if (tx_done.class_id != tx_class_e'(f.cls) || tx_done.aborted != f.expect_abort
            || tx_done.cancelled != f.expect_cancel || (f.expect_abort && tx_done.reason != f.expect_reason))
          $fatal(
              1,
              "done mismatch: class %0d aborted %0d cancelled %0d reason %0d, expected %0d %0d %0d %0d",
              tx_done.class_id,
              tx_done.aborted,
              tx_done.cancelled,
              tx_done.reason,
              f.cls,
              f.expect_abort,
              f.expect_cancel,
              f.expect_reason
          );
        if (!f.expect_abort) sent_count[f.cls]++;
        if (f.expect_abort && f.expect_reason == ABORT_RISK) risk_dones++;
        if (f.expect_cancel) cancels_seen++;
        if (f.void_from == 0) voids_cancelled++;
        if (f.void_from > 0) voids_ignored++;
        checks++;
        while (granted_q.size() != 0 && granted_q[0].done) void'(granted_q.pop_front());
      end
    end
    update_verdict();
    update_void();
  end

  // xgmii receiver
  typedef enum int {
    R_IDLE,
    R_PRE,
    R_DATA,
    R_BADFCS,
    R_TERM
  } rx_state_e;
  rx_state_e        rx_state = R_IDLE;
  byte              rx_bytes          [$];
  byte              rx_fcs            [$];
  int               idle_bytes = 0;
  bit               seen_frame = 1'b0;
  bit               reset_seen = 1'b0;
  logic      [31:0] abort_crc;

  task automatic finish_frame(input bit aborted);
    frame_c f;
    byte expect_bytes[$];
    if (wire_q.size() == 0) $fatal(1, "frame on the wire that was never granted");
    f = wire_q.pop_front();
    foreach (f.hdr[i]) expect_bytes.push_back(f.hdr[i]);
    foreach (f.pay[i]) expect_bytes.push_back(f.pay[i]);
    while (expect_bytes.size() < 60) expect_bytes.push_back(8'h00);
    if (aborted != f.expect_abort)
      $fatal(1, "frame abort %0d, expected %0d (mode %0d)", aborted, f.expect_abort, f.mode);
    if (!aborted) begin
      logic [31:0] crc;
      if (rx_bytes.size() != expect_bytes.size() + 4)
        $fatal(1, "frame of %0d bytes, expected %0d", rx_bytes.size(), expect_bytes.size() + 4);
      foreach (expect_bytes[i])
      if (rx_bytes[i] != expect_bytes[i])
        $fatal(1, "frame byte %0d is %h, expected %h", i, rx_bytes[i], expect_bytes[i]);
      crc = crc_bytes(32'hffffffff, expect_bytes);
      crc = ~crc;
      for (int i = 0; i < 4; i++)
      if (rx_bytes[expect_bytes.size()+i] != crc[8*i+:8]) $fatal(1, "bad fcs byte %0d", i);
      frames_ok++;
    end else begin
      byte sent[$];
      sent = rx_bytes;
      foreach (sent[i])
      if (sent[i] != expect_bytes[i]) $fatal(1, "aborted frame byte %0d wrong", i);
      abort_crc = crc_bytes(32'hffffffff, sent);
      for (int i = 0; i < 4; i++)
      if (rx_fcs[i] != abort_crc[8*i+:8])
        $fatal(1, "abort fcs byte %0d is %h, expected %h", i, rx_fcs[i], abort_crc[8*i+:8]);
      aborts_seen++;
    end
    checks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_state <= R_IDLE;
      rx_bytes.delete();
      idle_bytes = 0;
      seen_frame = 1'b0;
      if (reset_seen && (txd !== {4{8'h07}} || txc !== 4'hf))
        $fatal(1, "transmit not idle in reset");
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;
      for (int lane = 0; lane < 4; lane++) begin
        logic [7:0] d;
        logic c;
        d = txd[8*lane+:8];
        c = txc[lane];
        case (rx_state)
          R_IDLE: begin
            if (c && d == 8'hfb) begin
              if (lane != 0) $fatal(1, "start outside lane 0");
              if (seen_frame) begin
                if (idle_bytes < 9) $fatal(1, "gap of %0d bytes", idle_bytes);
                if (track_gaps) begin
                  if (idle_bytes > 15) $fatal(1, "back-to-back gap of %0d bytes", idle_bytes);
                  gap_sum += idle_bytes;
                  gap_count++;
                  if (idle_bytes < gap_min) gap_min = idle_bytes;
                end
              end
              rx_state = R_PRE;
              rx_bytes.delete();
              rx_fcs.delete();
              idle_bytes = 0;
            end else if (c && d == 8'h07) begin
              idle_bytes++;
            end else $fatal(1, "unexpected %h/%0d between frames", d, c);
          end
          R_PRE: begin
            if (c) $fatal(1, "control in the preamble");
            rx_bytes.push_back(d);
            if (rx_bytes.size() == 7) begin
              byte pre[$];
              pre = rx_bytes;
              if (pre.size() != 7 || pre[6] != 8'hd5) $fatal(1, "bad preamble");
              for (int i = 0; i < 6; i++) if (pre[i] != 8'h55) $fatal(1, "bad preamble byte");
              rx_bytes.delete();
              rx_state = R_DATA;
            end
          end
          R_DATA: begin
            if (c && d == 8'hfe) begin
              if (lane != 0 || txc != 4'hf || txd != 32'hfefefefe)
                $fatal(1, "abort is not a full error transfer");
              rx_state = R_BADFCS;
              break;
            end else if (c && d == 8'hfd) begin
              finish_frame(1'b0);
              seen_frame = 1'b1;
              idle_bytes = 1;
              rx_state   = R_IDLE;
            end else if (c) $fatal(1, "control %h inside a frame", d);
            else begin
              rx_bytes.push_back(d);
              wire_bytes_seen++;
            end
          end
          R_BADFCS: begin
            if (c) $fatal(1, "control where the inverted fcs belongs");
            rx_fcs.push_back(d);
            wire_bytes_seen++;
            if (lane == 3) rx_state = R_TERM;
          end
          R_TERM: begin
            if (lane == 0) begin
              if (!(c && d == 8'hfd)) $fatal(1, "no terminate after the inverted fcs");
              finish_frame(1'b1);
              seen_frame = 1'b1;
              idle_bytes = 1;
            end else if (!(c && d == 8'h07)) $fatal(1, "no idle after the terminate");
            else idle_bytes++;
            if (lane == 3) rx_state = R_IDLE;
          end
          default: ;
        endcase
      end
    end
  end

  // stimulus helpers
  task automatic wait_idle(input int limit);
    int start;
    start = cycle;
    while ((done_q.size() != 0 || offer_q[0].size() + offer_q[1].size() + offer_q[2].size()
            + offer_q[3].size() != 0) && cycle - start < limit)
      @(posedge clk);
    if (cycle - start >= limit) $fatal(1, "traffic did not drain in %0d cycles", limit);
    repeat (8) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    foreach (offer_q[c]) offer_q[c].delete();
    granted_q.delete();
    wire_q.delete();
    done_q.delete();
    hdr_q.delete();
    hdr_sizes.delete();
    hdr_at.delete();
    for (int s = 0; s < 3; s++) begin
      pay_at[s].delete();
      pay_q[s].delete();
      pay_sizes[s].delete();
    end
    stall_left = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic random_traffic(input int count, input bit verdicts);
    for (int i = 0; i < count; i++) begin
      int cls;
      int len;
      vrd_mode_e mode;
      cls = $urandom_range(0, 3);
      len = $urandom_range(0, 3) == 0 ? $urandom_range(1, 8) : $urandom_range(1, 400);
      if (cls == CLS_RAW) len = $urandom_range(14, 300);
      mode = V_GOOD;
      if (verdicts) begin
        case ($urandom_range(
            0, 9
        ))
          0: mode = V_BAD_EARLY;
          1: mode = V_BAD_MID;
          2: mode = V_LATE;
          3: mode = V_LATE_OK;
          default: mode = V_GOOD;
        endcase
      end
      if (verdicts && cls inside {CLS_ACK, CLS_RETX} && $urandom_range(0, 7) == 0)
        offer_q[cls].push_back(void_frame(cls, len, $urandom_range(0, 1)));
      else if (cls == CLS_NEW && mode inside {V_BAD_EARLY, V_BAD_MID} && $urandom_range(0, 1) == 0)
        offer_q[cls].push_back(risk_frame(len, mode, $urandom_range(0, 2)));
      else offer_q[cls].push_back(make_frame(cls, len, mode));
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 30)) @(posedge clk);
    end
  endtask

  // one frame on an idle port, timed from the offer
  task automatic timed_start(input int cls, input vrd_mode_e mode);
    wait_idle(4000);
    first_offer = -1;
    first_grant = -1;
    first_start = -1;
    first_hdr   = -1;
    offer_q[cls].push_back(make_frame(cls, 40, mode));
    wait_idle(4000);
    if (first_grant - first_offer != 1)
      $fatal(1, "class %0d: grant %0d cycles after the offer", cls, first_grant - first_offer);
    if (mode == V_BAD_EARLY) begin
      if (first_start >= 0) $fatal(1, "start character of a cancelled frame");
    end else begin
      if (first_start - first_offer != 3)
        $fatal(
            1,
            "class %0d: start character %0d cycles after the offer",
            cls,
            first_start - first_offer
        );
      if (first_hdr != first_start)
        $fatal(
            1,
            "class %0d: header beat 0 taken %0d cycles after the start character",
            cls,
            first_hdr - first_start
        );
    end
    checks++;
  endtask

  // backlogged classes must fill the port, with gaps of 9 to 15 bytes averaging 12
  task automatic line_rate(input int classes[$], input int count);
    longint total;
    longint backlog_bytes[NUM_CLASSES];
    bit backlogged;
    longint span_bytes;
    int span;
    foreach (classes[k]) begin
      granted_bytes[classes[k]] = 0;
      granted_count[classes[k]] = 0;
    end
    wait_idle(4000);
    start_cycles.delete();
    start_lens.delete();
    gap_sum = 0;
    gap_count = 0;
    gap_min = 1000;
    seen_frame = 1'b0;
    track_gaps = 1'b1;
    for (int i = 0; i < count; i++) begin
      foreach (classes[k]) begin
        offer_q[classes[k]].push_back(make_frame(classes[k], $urandom_range(1, 600), V_GOOD));
      end
    end

    // shares are taken while every class still has frames waiting
    do begin
      @(posedge clk);
      backlogged = 1'b1;
      foreach (classes[k]) if (offer_q[classes[k]].size() == 0) backlogged = 1'b0;
      foreach (classes[k]) backlog_bytes[classes[k]] = granted_bytes[classes[k]];
    end while (backlogged);
    wait_idle(80000);
    track_gaps = 1'b0;
    span = start_cycles[start_cycles.size()-1] - start_cycles[0];
    span_bytes = 0;
    for (int i = 0; i + 1 < start_lens.size(); i++) span_bytes += 12 + start_lens[i];
    if (start_cycles.size() != count * classes.size() || gap_count != start_cycles.size() - 1)
      $fatal(
          1,
          "%0d starts and %0d gaps for %0d frames",
          start_cycles.size(),
          gap_count,
          count * classes.size()
      );
    if (gap_sum < 12 * gap_count - 3 || gap_sum > 12 * gap_count + 3 || gap_min < 9)
      $fatal(1, "gaps %0d over %0d, minimum %0d", gap_sum, gap_count, gap_min);
    if (4 * longint'(span) != span_bytes + longint'(gap_sum))
      $fatal(
          1,
          "%0d cycles between the first and last start, %0d bytes sent",
          span,
          span_bytes + gap_sum
      );
    total = 0;
    foreach (classes[k]) total += backlog_bytes[classes[k]];
    foreach (classes[k]) begin
      real share;
      real expect_share;
      int  quantum_sum;
      quantum_sum = 0;
      foreach (classes[m]) quantum_sum += int'(quantum[classes[m]]);
      share = real'(backlog_bytes[classes[k]]) / real'(total);
      expect_share = real'(quantum[classes[k]]) / real'(quantum_sum);
      $display("line rate, class %0d: %0d frames, share %f, expected %f", classes[k],
               granted_count[classes[k]], share, expect_share);
      if (share < expect_share - 0.05 || share > expect_share + 0.05)
        $fatal(1, "class %0d share off at line rate", classes[k]);
    end
    $display("line rate: %0d frames in %0d cycles, gaps %0d over %0d", start_cycles.size(), span,
             gap_sum, gap_count);
    checks++;
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: run did not finish");
  end

  initial begin
    quantum = '{12'd1500, 12'd1500, 12'd1500, 12'd1500};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      granted_bytes[c] = 0;
      granted_count[c] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // directed: every class, short and long, verdict kinds
    offer_q[CLS_ACK].push_back(make_frame(CLS_ACK, 0, V_GOOD));
    wait_idle(2000);
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 1, V_GOOD));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 7, V_GOOD));
    offer_q[CLS_RETX].push_back(make_frame(CLS_RETX, 0, V_GOOD));
    offer_q[CLS_RAW].push_back(make_frame(CLS_RAW, 14, V_GOOD));
    offer_q[CLS_RAW].push_back(make_frame(CLS_RAW, 61, V_GOOD));
    wait_idle(4000);
    for (int len = 1; len <= 24; len++)
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, len, V_GOOD));
    wait_idle(20000);
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 40, V_BAD_EARLY));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 300, V_BAD_MID));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 17, V_LATE));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 18, V_LATE));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 100, V_LATE_OK));
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 33, V_GOOD));
    wait_idle(10000);
    if (cancels_seen != 1 || aborts_seen != 3)
      $fatal(1, "cancel %0d abort %0d", cancels_seen, aborts_seen);

    // a failed risk check cancels or aborts like a bad copy, with ABORT_RISK,
    // whatever the copy's own verdict is
    for (int form = 0; form < 3; form++) begin
      int cancels;
      int aborts;
      cancels = cancels_seen;
      aborts  = aborts_seen;
      offer_q[CLS_NEW].push_back(risk_frame(40, V_BAD_EARLY, form));
      offer_q[CLS_NEW].push_back(risk_frame(300, V_BAD_MID, form));
      offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 33, V_GOOD));
      wait_idle(10000);
      if (cancels_seen != cancels + 1 || aborts_seen != aborts + 1 || risk_dones != 2 * (form + 1))
        $fatal(1, "risk form %0d: cancel %0d abort %0d, %0d ABORT_RISK dones", form,
               cancels_seen - cancels, aborts_seen - aborts, risk_dones);
    end
    $display("failed risk checks: cancelled and aborted with ABORT_RISK");

    // a verdict that turns bad as the first FCS byte is due still aborts the
    // frame, for a bad copy and for each form of a failed risk check
    begin
      int fcs_lens[4] = '{6, 7, 10, 46};
      int aborts;
      aborts = aborts_seen;
      foreach (fcs_lens[k]) begin
        offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, fcs_lens[k], V_BAD_FCS));
        wait_idle(4000);
        for (int form = 0; form < 3; form++) begin
          offer_q[CLS_NEW].push_back(risk_frame(fcs_lens[k], V_BAD_FCS, form));
          wait_idle(4000);
        end
      end
      if (aborts_seen != aborts + 16)
        $fatal(1, "%0d of 16 frames aborted by a verdict at the FCS", aborts_seen - aborts);
    end
    $display("bad verdicts at the FCS: aborted");

    // start three cycles after an offer on an idle port, cancel in the preamble cycle
    timed_start(CLS_NEW, V_GOOD);
    timed_start(CLS_NEW, V_LATE_OK);
    timed_start(CLS_RETX, V_GOOD);
    timed_start(CLS_ACK, V_GOOD);
    begin
      int cancels;
      cancels = cancels_seen;
      timed_start(CLS_NEW, V_BAD_EARLY);
      if (cancels_seen != cancels + 1)
        $fatal(1, "frame with a bad verdict at the grant not cancelled");
    end
    $display("idle port: start character 3 cycles after the offer");

    // void pure ACKs and resends are cancelled before their start character,
    // on an idle port and behind a long frame, and sent whole once started
    begin
      int cancels;
      int starts;
      cancels = cancels_seen;
      wait_idle(4000);
      starts = starts_seen;
      offer_q[CLS_ACK].push_back(void_frame(CLS_ACK, 0, 1'b0));
      wait_idle(4000);
      if (starts_seen != starts || cancels_seen != cancels + 1)
        $fatal(1, "void pure ACK on an idle port reached the wire");
      offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 1400, V_GOOD));
      repeat (2) @(posedge clk);
      offer_q[CLS_RETX].push_back(void_frame(CLS_RETX, 300, 1'b0));
      repeat (2) @(posedge clk);
      offer_q[CLS_ACK].push_back(make_frame(CLS_ACK, 0, V_GOOD));
      wait_idle(4000);
      if (starts_seen != starts + 2 || cancels_seen != cancels + 2)
        $fatal(1, "void resend behind a long frame reached the wire");
      offer_q[CLS_ACK].push_back(void_frame(CLS_ACK, 0, 1'b1));
      offer_q[CLS_RETX].push_back(void_frame(CLS_RETX, 200, 1'b1));
      wait_idle(4000);
      if (starts_seen != starts + 4 || cancels_seen != cancels + 2)
        $fatal(1, "frame cut short by a void raised after its start");
    end
    $display("void frames: cancelled before the start, sent whole after it");

    // vlan headers
    vlan_en = 1'b1;
    @(posedge clk);
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 2, V_GOOD));
    offer_q[CLS_ACK].push_back(make_frame(CLS_ACK, 0, V_GOOD));
    offer_q[CLS_RETX].push_back(make_frame(CLS_RETX, 99, V_GOOD));
    wait_idle(4000);
    vlan_en = 1'b0;
    @(posedge clk);

    // back-to-back minimum frames
    for (int i = 0; i < 60; i++) offer_q[CLS_ACK].push_back(make_frame(CLS_ACK, 0, V_GOOD));
    repeat (60) @(posedge clk);
    start_cycles.delete();
    gap_sum = 0;
    gap_count = 0;
    track_gaps = 1'b1;
    wait_idle(4000);
    track_gaps = 1'b0;
    for (int i = 1; i < start_cycles.size(); i++)
    if (start_cycles[i] - start_cycles[i-1] != 21)
      $fatal(1, "minimum frames %0d cycles apart", start_cycles[i] - start_cycles[i-1]);
    if (gap_count < 40 || gap_sum != 12 * gap_count)
      $fatal(1, "minimum frame gaps %0d over %0d", gap_sum, gap_count);
    $display("minimum frames: %0d starts, 21 cycles apart, gap 12", start_cycles.size());
    checks++;

    // back-to-back maximum frames, gap averages 12 through the deficit count
    for (int i = 0; i < 24; i++) offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 1460, V_GOOD));
    repeat (400) @(posedge clk);
    start_cycles.delete();
    gap_sum = 0;
    gap_count = 0;
    gap_min = 1000;
    track_gaps = 1'b1;
    wait_idle(20000);
    track_gaps = 1'b0;
    begin
      int span;
      int frames;
      span   = start_cycles[start_cycles.size()-1] - start_cycles[0];
      frames = start_cycles.size() - 1;
      // 8 preamble + 1518 frame + 12 gap bytes, 4 bytes a cycle
      if (4 * span < 1538 * frames - 4 || 4 * span > 1538 * frames + 4)
        $fatal(1, "maximum frames took %0d cycles for %0d", span, frames);
      if (gap_sum < 12 * gap_count - 3 || gap_sum > 12 * gap_count + 3 || gap_min < 9)
        $fatal(1, "gaps %0d over %0d", gap_sum, gap_count);
      $display("maximum frames: %0d cycles for %0d frames, mean gap %0d/%0d, minimum %0d", span,
               frames, gap_sum, gap_count, gap_min);
    end
    checks++;

    // shares with every class backlogged
    quantum = '{12'd600, 12'd1200, 12'd600, 12'd2400};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      granted_bytes[c] = 0;
      granted_count[c] = 0;
    end
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (offer_q[c].size() < 4)
          offer_q[c].push_back(make_frame(c, $urandom_range(6, 200), V_GOOD));
      end
      repeat (20) @(posedge clk);
    end
    begin
      longint total;
      total = 0;
      for (int c = 0; c < NUM_CLASSES; c++) total += granted_bytes[c];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real share;
        real expect_share;
        share = real'(granted_bytes[c]) / real'(total);
        expect_share = real'(quantum[c]) / 4800.0;
        $display("class %0d: %0d frames, share %f, expected %f", c, granted_count[c], share,
                 expect_share);
        if (share < expect_share - 0.03 || share > expect_share + 0.03)
          $fatal(1, "class %0d share off", c);
      end
    end
    wait_idle(20000);
    checks++;
    quantum = '{12'd1500, 12'd1500, 12'd1500, 12'd1500};

    // resends at line rate alone and beside new segments
    line_rate('{CLS_RETX}, 40);
    quantum[CLS_RETX] = 12'd3000;
    line_rate('{CLS_NEW, CLS_RETX}, 60);
    quantum = '{12'd1500, 12'd1500, 12'd1500, 12'd1500};

    // random classes and verdicts
    random_traffic(300, 1'b1);
    wait_idle(40000);

    // reset in mid-traffic, then traffic right after
    random_traffic(6, 1'b0);
    repeat (30) @(posedge clk);
    do_reset();
    offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 5, V_GOOD));
    offer_q[CLS_ACK].push_back(make_frame(CLS_ACK, 0, V_GOOD));
    wait_idle(4000);
    random_traffic(60, 1'b1);
    wait_idle(20000);

    // underrun of a new segment, aborted and counted once
    if ($test$plusargs("underrun")) begin
      frame_c f;
      int underruns;
      int aborts;
`ifdef VERILATOR
      // assertion control ignores the scope in this build, so only assert
      // directives are turned off and the underrun cover point still counts
      $assertcontrol(4, 255, 1, 0, tb_gsk_mac_tx.dut.no_underrun);
`else
      $assertoff(0, tb_gsk_mac_tx.dut.no_underrun);
`endif
      underruns = stat_count[TST_UNDERRUN];
      aborts = stat_count[TST_ABORTS];
      f = make_frame(CLS_NEW, 200, V_GOOD);
      f.stall_beat = 10;
      f.expect_abort = 1'b1;
      f.expect_reason = ABORT_UNDERRUN;
      offer_q[CLS_NEW].push_back(f);
      offer_q[CLS_NEW].push_back(make_frame(CLS_NEW, 30, V_GOOD));
      wait_idle(4000);
      if (underruns != 0 || stat_count[TST_UNDERRUN] != 1 || stat_count[TST_ABORTS] - aborts != 1)
        $fatal(
            1,
            "underrun counted %0d times before and %0d after, aborts %0d",
            underruns,
            stat_count[TST_UNDERRUN],
            stat_count[TST_ABORTS] - aborts
        );
      checks++;
      $display("underrun: aborted with ABORT_UNDERRUN and counted");
    end

    if (commits_seen < starts_seen) $fatal(1, "%0d commits for %0d starts", commits_seen, starts_seen);
    if (stat_count[TST_FRAMES] != starts_seen || stat_count[TST_ABORTS] != aborts_seen)
      $fatal(
          1,
          "counters: %0d frames for %0d starts, %0d aborts for %0d",
          stat_count[TST_FRAMES],
          starts_seen,
          stat_count[TST_ABORTS],
          aborts_seen
      );
    if (byte_count != wire_bytes_seen)
      $fatal(1, "TST_BYTES counted %0d bytes, %0d on the wire", byte_count, wire_bytes_seen);
    checks++;

    // frames of each class sent whole
    if (stat_count[TST_ORDERS] != sent_count[CLS_NEW] || stat_count[TST_RETX] != sent_count[CLS_RETX]
        || stat_count[TST_ACKS] != sent_count[CLS_ACK] || stat_count[TST_RAW] != sent_count[CLS_RAW])
      $fatal(
          1,
          "class counters: orders %0d retx %0d acks %0d raw %0d, sent %0d %0d %0d %0d",
          stat_count[TST_ORDERS],
          stat_count[TST_RETX],
          stat_count[TST_ACKS],
          stat_count[TST_RAW],
          sent_count[CLS_NEW],
          sent_count[CLS_RETX],
          sent_count[CLS_ACK],
          sent_count[CLS_RAW]
      );
    checks++;
    if (!$test$plusargs("underrun") && stat_count[TST_UNDERRUN] != 0)
      $fatal(1, "%0d underruns counted", stat_count[TST_UNDERRUN]);

    if (checks < 400 || frames_ok < 300 || voids_cancelled < 5 || voids_ignored < 5)
      $fatal(
          1,
          "only %0d checks, %0d good frames, %0d void frames cancelled and %0d sent",
          checks,
          frames_ok,
          voids_cancelled,
          voids_ignored
      );
    $display("frames %0d good, %0d aborted, %0d cancelled, %0d checks", frames_ok, aborts_seen,
             cancels_seen, checks);
    $display("PASS");
    $finish;
  end

endmodule
