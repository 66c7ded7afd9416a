`timescale 1ns / 1ps

module tb_gsk_tcp_rx;

  import gsk_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 100_000;
  localparam int NUM_TB_SESSIONS = 8;
  localparam int BIG_SPACE = 60000;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  // a frame is refused at its start while the port buffer holds more words
  localparam int BUF_LIMIT_WORDS = 642;

  // random snd_nxt updates stay this far above the model's value
  localparam int SND_JITTER = 1000;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    FAULT_NONE,
    FAULT_FCS,
    FAULT_IP_CSUM,
    FAULT_TCP_CSUM
  } fault_e;

  typedef enum int {
    KIND_TCP,
    KIND_UDP,
    KIND_ARP
  } frame_kind_e;

  typedef struct {
    int          port;
    frame_kind_e kind;
    mac_addr_t   dst_mac;
    logic        is_tagged;
    logic [11:0] vlan_id;
    ip_addr_t    src_ip;
    ip_addr_t    dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    seq_t        seq;
    seq_t        ack;
    logic [7:0]  flags;
    logic [15:0] wnd;
    int          option_words;
    bytes_t      payload;
    fault_e      fault;
  } seg_spec_t;

  typedef struct {
    logic        installed;
    logic        halted;
    int          port;
    logic [15:0] local_port;
    ip_addr_t    remote_ip;
    logic [15:0] remote_port;
    seq_t        rcv_nxt;
    logic [15:0] wnd;
    logic [3:0]  wscale;
    seq_t        snd_nxt;
  } model_sess_t;

  typedef struct {
    seq_t   seq;
    bytes_t data;
  } pay_rec_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  logic [NUM_PORTS-1:0][XGMII_DW-1:0] i_rxd;
  logic [NUM_PORTS-1:0][XGMII_CW-1:0] i_rxc;
  logic i_init_done;
  mac_addr_t [NUM_PORTS-1:0] i_local_mac;
  ip_addr_t [NUM_PORTS-1:0] i_local_ip;
  port_vlan_t [NUM_PORTS-1:0] i_port_vlan;
  logic i_sess_cmd_valid;
  sess_cmd_t i_sess_cmd;
  logic i_wnd_upd_valid;
  wnd_upd_t i_wnd_upd;
  logic i_halt_valid = 1'b0;
  sess_t i_halt = '0;
  logic i_release_valid = 1'b0;
  sess_t i_release = '0;
  logic o_ack_evt_valid;
  logic i_ack_evt_ready;
  ack_evt_t o_ack_evt;
  logic o_ack_force_valid;
  sess_t o_ack_force;
  seq_t [NUM_SESSIONS-1:0] o_rcv_nxt;
  logic [NUM_SESSIONS-1:0][15:0] o_rcv_wnd;
  logic o_sess_close_valid;
  sess_t o_sess_close;
  logic [15:0] i_pay_space;
  logic o_pay_valid;
  logic i_pay_ready;
  beat_t o_pay;
  logic o_pay_first;
  pay_desc_t o_pay_desc;
  logic [NUM_PORTS-1:0] o_raw_valid;
  raw_beat_t [NUM_PORTS-1:0] o_raw;
  logic o_sess_evt_valid;
  logic i_sess_evt_ready;
  sess_evt_t o_sess_evt;
  logic [NUM_PORTS-1:0][RST_COUNT-1:0] o_stat;

  gsk_tcp_rx dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rxd             (i_rxd),
      .i_rxc             (i_rxc),
      .i_init_done       (i_init_done),
      .i_local_mac       (i_local_mac),
      .i_local_ip        (i_local_ip),
      .i_port_vlan       (i_port_vlan),
      .i_sess_cmd_valid  (i_sess_cmd_valid),
      .i_sess_cmd        (i_sess_cmd),
      .i_wnd_upd_valid   (i_wnd_upd_valid),
      .i_wnd_upd         (i_wnd_upd),
      .i_halt_valid      (i_halt_valid),
      .i_halt            (i_halt),
      .i_release_valid   (i_release_valid),
      .i_release         (i_release),
      .o_ack_evt_valid   (o_ack_evt_valid),
      .i_ack_evt_ready   (i_ack_evt_ready),
      .o_ack_evt         (o_ack_evt),
      .o_ack_force_valid (o_ack_force_valid),
      .o_ack_force       (o_ack_force),
      .o_rcv_nxt         (o_rcv_nxt),
      .o_rcv_wnd         (o_rcv_wnd),
      .o_sess_close_valid(o_sess_close_valid),
      .o_sess_close      (o_sess_close),
      .i_pay_space       (i_pay_space),
      .o_pay_valid       (o_pay_valid),
      .i_pay_ready       (i_pay_ready),
      .o_pay             (o_pay),
      .o_pay_first       (o_pay_first),
      .o_pay_desc        (o_pay_desc),
      .o_raw_valid       (o_raw_valid),
      .o_raw             (o_raw),
      .o_sess_evt_valid  (o_sess_evt_valid),
      .i_sess_evt_ready  (i_sess_evt_ready),
      .o_sess_evt        (o_sess_evt),
      .o_stat            (o_stat)
  );

  always #1.6 i_clk = !i_clk;

  // testbench state
  int unsigned cycle;
  int unsigned checks;
  int backpressure;
  int fixed_space;
  logic random_gaps;
  logic host_stall;
  logic event_hold;
  logic jitter;
  int held_words[NUM_PORTS];
  bytes_t tx_queue[NUM_PORTS][$];
  model_sess_t model[NUM_SESSIONS];
  ack_evt_t ack_expect[NUM_SESSIONS][$];
  sess_evt_t evt_expect[NUM_SESSIONS][$];
  int force_expect[NUM_SESSIONS];
  int close_expect[NUM_SESSIONS];
  pay_rec_t pay_expect[NUM_SESSIONS][$];
  bytes_t raw_expect[NUM_PORTS][$];
  int stat_expect[NUM_PORTS][RST_COUNT];
  int stat_seen[NUM_PORTS][RST_COUNT];
  int stat_total[RST_COUNT];
  int unsigned ack_cycle[NUM_SESSIONS];
  int unsigned update_cycle;
  int pay_held;

  function automatic void fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endfunction

  // reference crc, bit at a time
  function automatic logic [31:0] crc32(bytes_t data);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc = crc ^ 32'(data[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ CRC_POLY : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] ones_sum(bytes_t data, int first, int count, logic [31:0] start);
    logic [31:0] sum = start;
    for (int index = 0; index < count; index += 2) begin
      sum += {data[first+index], (index + 1 < count) ? data[first+index+1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = sum[31:16] + sum[15:0];
    return sum[15:0];
  endfunction

  function automatic void put16(ref bytes_t data, input logic [15:0] value);
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref bytes_t data, input logic [31:0] value);
    put16(data, value[31:16]);
    put16(data, value[15:0]);
  endfunction

  // frame without fcs, padded to 60 bytes
  function automatic bytes_t build_frame(seg_spec_t spec);
    bytes_t frame;
    int ip_start;
    int l4_len;
    int total_len;
    logic [15:0] sum;
    logic [31:0] pseudo;
    put32(frame, spec.dst_mac[47:16]);
    put16(frame, spec.dst_mac[15:0]);
    put32(frame, 32'h0200_0000 | 32'(spec.port));
    put16(frame, 16'h00AA);
    if (spec.is_tagged) begin
      put16(frame, 16'h8100);
      put16(frame, {4'h0, spec.vlan_id});
    end
    if (spec.kind == KIND_ARP) begin
      put16(frame, 16'h0806);
      for (int index = 0; index < 28; index++) frame.push_back(8'(index * 7));
    end else begin
      put16(frame, 16'h0800);
      ip_start = frame.size();
      l4_len = spec.kind == KIND_TCP ? 20 + 4 * spec.option_words + spec.payload.size() :
          8 + spec.payload.size();
      total_len = 20 + l4_len;
      frame.push_back(8'h45);
      frame.push_back(8'h00);
      put16(frame, 16'(total_len));
      put16(frame, 16'h1234);
      put16(frame, 16'h4000);
      frame.push_back(8'd64);
      frame.push_back(spec.kind == KIND_TCP ? 8'd6 : 8'd17);
      put16(frame, 16'h0000);
      put32(frame, spec.src_ip);
      put32(frame, spec.dst_ip);
      sum = ~ones_sum(frame, ip_start, 20, 0);
      if (spec.fault == FAULT_IP_CSUM) sum = sum ^ 16'h0101;
      frame[ip_start+10] = sum[15:8];
      frame[ip_start+11] = sum[7:0];
      put16(frame, spec.src_port);
      put16(frame, spec.dst_port);
      if (spec.kind == KIND_TCP) begin
        put32(frame, spec.seq);
        put32(frame, spec.ack);
        frame.push_back({4'(5 + spec.option_words), 4'h0});
        frame.push_back(spec.flags);
        put16(frame, spec.wnd);
        put16(frame, 16'h0000);
        put16(frame, 16'h0000);
        for (int index = 0; index < spec.option_words; index++) put32(frame, 32'h0101_0101);
      end else begin
        put16(frame, 16'(l4_len));
        put16(frame, 16'h0000);
      end
      foreach (spec.payload[index]) frame.push_back(spec.payload[index]);
      if (spec.kind == KIND_TCP) begin
        pseudo = 32'(spec.src_ip[31:16]) + 32'(spec.src_ip[15:0]) + 32'(spec.dst_ip[31:16]) +
            32'(spec.dst_ip[15:0]) + 32'd6 + 32'(l4_len);
        sum = ~ones_sum(frame, ip_start + 20, l4_len, pseudo);
        if (spec.fault == FAULT_TCP_CSUM) sum = sum ^ 16'h0010;
        frame[ip_start+36] = sum[15:8];
        frame[ip_start+37] = sum[7:0];
      end
    end
    while (frame.size() < 60) frame.push_back(8'h00);
    return frame;
  endfunction

  function automatic bytes_t with_fcs(bytes_t frame, logic bad);
    bytes_t line = frame;
    logic [31:0] fcs = crc32(frame);
    if (bad) fcs = fcs ^ 32'h0000_8000;
    for (int lane = 0; lane < 4; lane++) line.push_back(fcs[8*lane+:8]);
    return line;
  endfunction

  // reference receiver
  function automatic void expect_stat(int port, int stat);
    stat_expect[port][stat]++;
  endfunction

  function automatic void model_frame(seg_spec_t spec, bytes_t frame);
    int port = spec.port;
    int session = -1;
    int len = spec.payload.size();
    int offset;
    int trim;
    int deliver;
    logic in_order;
    logic fin_at;
    logic fin = spec.flags[TCP_FIN];
    seq_t window;
    ack_evt_t ack_event;
    sess_evt_t event_out;
    pay_rec_t record;

    if (!i_init_done) begin
      expect_stat(port, RST_INIT_DROP);
      return;
    end
    expect_stat(port, RST_FRAMES);
    if (host_stall && held_words[port] > BUF_LIMIT_WORDS) begin
      expect_stat(port, RST_BUF_FULL);
      return;
    end
    if (spec.fault == FAULT_FCS) begin
      expect_stat(port, RST_FCS_ERR);
      return;
    end
    if (i_port_vlan[port].tag_en ? !(spec.is_tagged && spec.vlan_id == i_port_vlan[port].vlan_id) :
        spec.is_tagged) begin
      expect_stat(port, RST_NOT_OURS);
      return;
    end
    if (spec.dst_mac != i_local_mac[port] && spec.dst_mac != 48'hFFFF_FFFF_FFFF) begin
      expect_stat(port, RST_NOT_OURS);
      return;
    end
    if (spec.kind != KIND_ARP && spec.fault == FAULT_IP_CSUM) begin
      expect_stat(port, RST_IP_CSUM_ERR);
      return;
    end
    if (spec.kind == KIND_TCP && spec.fault == FAULT_TCP_CSUM) begin
      expect_stat(port, RST_TCP_CSUM_ERR);
      return;
    end
    if (host_stall) held_words[port] += (frame.size() + 4 + 3) / 4;
    if (spec.kind != KIND_TCP) begin
      expect_stat(port, RST_NOT_TCP);
      raw_expect[port].push_back(frame);
      return;
    end
    if (spec.dst_ip == i_local_ip[port]) begin
      for (int index = NUM_SESSIONS - 1; index >= 0; index--) begin
        if (model[index].installed && model[index].port == port &&
            model[index].local_port == spec.dst_port && model[index].remote_ip == spec.src_ip &&
            model[index].remote_port == spec.src_port) begin
          session = index;
        end
      end
    end
    if (session < 0) begin
      expect_stat(port, RST_UNKNOWN);
      raw_expect[port].push_back(frame);
      return;
    end
    if (model[session].halted) return;

    event_out.session = sess_t'(session);
    event_out.seq = spec.seq;
    event_out.ack = spec.ack;
    if (spec.flags[TCP_RST]) begin
      window = seq_t'(model[session].wnd) << model[session].wscale;
      if (spec.seq == model[session].rcv_nxt || spec.seq - model[session].rcv_nxt < window) begin
        expect_stat(port, RST_RST);
        event_out.kind = SEV_RST;
        evt_expect[session].push_back(event_out);
        close_expect[session]++;
        model[session].halted = 1'b1;
      end
      return;
    end
    if (spec.flags[TCP_SYN]) begin
      expect_stat(port, RST_SYN);
      event_out.kind = SEV_SYN;
      evt_expect[session].push_back(event_out);
      close_expect[session]++;
      model[session].halted = 1'b1;
      return;
    end
    if (!spec.flags[TCP_ACK]) return;

    ack_event.session = sess_t'(session);
    ack_event.seq = spec.seq;
    ack_event.len = seg_len_t'(len);
    ack_event.flags = spec.flags;
    ack_event.ack = spec.ack;
    ack_event.wnd_raw = spec.wnd;
    ack_expect[session].push_back(ack_event);
    if (seq_lt(model[session].snd_nxt, spec.ack)) begin
      expect_stat(port, RST_ACK_AHEAD);
      return;
    end

    offset   = int'(signed'(spec.seq - model[session].rcv_nxt));
    in_order = len > 0 && (offset == 0 || (offset < 0 && -offset < len));
    if (in_order) begin
      trim = -offset;
      deliver = len - trim;
      if ((deliver + 3) / 4 + 2 <= (fixed_space >= 0 ? fixed_space : BIG_SPACE)) begin
        record.seq  = model[session].rcv_nxt;
        record.data = spec.payload[trim:$];
        pay_expect[session].push_back(record);
        model[session].rcv_nxt += seq_t'(deliver);
        expect_stat(port, RST_IN_ORDER);
        if (trim != 0) expect_stat(port, RST_TRIMMED);
      end else begin
        expect_stat(port, RST_NO_ROOM);
        force_expect[session]++;
      end
    end
    fin_at = fin && spec.seq + seq_t'(len) == model[session].rcv_nxt;
    if (fin_at) begin
      model[session].rcv_nxt += 1;
      expect_stat(port, RST_FIN);
      event_out.kind = SEV_FIN;
      evt_expect[session].push_back(event_out);
      close_expect[session]++;
    end
    if ((len > 0 || fin) && !in_order && !fin_at) begin
      expect_stat(port, RST_OUT_OF_ORDER);
      force_expect[session]++;
    end
  endfunction

  task automatic send(seg_spec_t spec);
    bytes_t frame = build_frame(spec);
    model_frame(spec, frame);
    tx_queue[spec.port].push_back(with_fcs(frame, spec.fault == FAULT_FCS));
  endtask

  // xgmii drivers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drive
    initial begin
      bytes_t frame;
      int position;
      int gap;
      i_rxd[p] = {4{8'h07}};
      i_rxc[p] = 4'hF;
      forever begin
        @(posedge i_clk);
        #0.1;
        if (!i_rst_n || tx_queue[p].size() == 0) begin
          i_rxd[p] = {4{8'h07}};
          i_rxc[p] = 4'hF;
          continue;
        end
        frame = tx_queue[p].pop_front();
        i_rxd[p] = {8'h55, 8'h55, 8'h55, 8'hFB};
        i_rxc[p] = 4'b0001;
        @(posedge i_clk);
        #0.1;
        i_rxd[p] = {8'hD5, 8'h55, 8'h55, 8'h55};
        i_rxc[p] = 4'b0000;
        position = 0;
        while (position <= frame.size()) begin
          @(posedge i_clk);
          #0.1;
          for (int lane = 0; lane < 4; lane++) begin
            if (position + lane < frame.size()) begin
              i_rxd[p][8*lane+:8] = frame[position+lane];
              i_rxc[p][lane] = 1'b0;
            end else if (position + lane == frame.size()) begin
              i_rxd[p][8*lane+:8] = 8'hFD;
              i_rxc[p][lane] = 1'b1;
            end else begin
              i_rxd[p][8*lane+:8] = 8'h07;
              i_rxc[p][lane] = 1'b1;
            end
          end
          position += 4;
        end
        gap = random_gaps ? 2 + $urandom_range(0, 6) : 2;
        for (int index = 0; index < gap; index++) begin
          @(posedge i_clk);
          #0.1;
          i_rxd[p] = {4{8'h07}};
          i_rxc[p] = 4'hF;
        end
      end
    end
  end

  // host side
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    i_ack_evt_ready <= backpressure == 0 || $urandom_range(0, 99) >= backpressure;
    i_sess_evt_ready <= !event_hold &&
        (backpressure == 0 || $urandom_range(0, 99) >= backpressure);
    i_pay_ready <= !host_stall && (backpressure == 0 || $urandom_range(0, 99) >= backpressure);
  end

  // the host fifo drains a word a cycle, so the space only runs out when fixed
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      pay_held = 0;
    end else begin
      if (o_pay_valid && i_pay_ready) pay_held++;
      if (pay_held > 0) pay_held--;
    end
    i_pay_space <= fixed_space >= 0 ? 16'(fixed_space) : 16'(BIG_SPACE - pay_held);
  end

  // output checks
  bytes_t raw_got[NUM_PORTS];
  bytes_t pay_got;
  pay_desc_t pay_desc_got;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int stat = 0; stat < RST_COUNT; stat++) begin
          if (o_stat[port][stat]) begin
            stat_seen[port][stat]++;
            stat_total[stat]++;
          end
        end
        if (o_raw_valid[port]) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (o_raw[port].keep[lane]) raw_got[port].push_back(o_raw[port].data[8*lane+:8]);
          end
          if (o_raw[port].last) begin
            if (raw_expect[port].size() == 0)
              fail($sformatf("unexpected raw frame on port %0d", port));
            if (o_raw[port].bad) fail("raw frame marked bad");
            if (raw_got[port] != raw_expect[port][0]) begin
              fail($sformatf(
                   "raw frame mismatch on port %0d: %0d bytes, expected %0d",
                   port,
                   raw_got[port].size(),
                   raw_expect[port][0].size()
                   ));
            end
            void'(raw_expect[port].pop_front());
            raw_got[port].delete();
            checks++;
          end
        end
      end

      if (o_ack_evt_valid && i_ack_evt_ready) begin
        if (ack_expect[o_ack_evt.session].size() == 0) begin
          fail($sformatf("unexpected ack event for session %0d", o_ack_evt.session));
        end
        if (o_ack_evt != ack_expect[o_ack_evt.session][0]) begin
          fail($sformatf(
               "ack event mismatch for session %0d: %p, expected %p",
               o_ack_evt.session,
               o_ack_evt,
               ack_expect[o_ack_evt.session][0]
               ));
        end
        void'(ack_expect[o_ack_evt.session].pop_front());
        ack_cycle[o_ack_evt.session] = cycle;
        checks++;
      end

      if (o_sess_evt_valid && i_sess_evt_ready) begin
        if (evt_expect[o_sess_evt.session].size() == 0 ||
            o_sess_evt != evt_expect[o_sess_evt.session][0]) begin
          fail($sformatf("unexpected session event %p", o_sess_evt));
        end
        void'(evt_expect[o_sess_evt.session].pop_front());
        checks++;
      end

      if (i_wnd_upd_valid) update_cycle = cycle;

      if (o_ack_force_valid) begin
        if (force_expect[o_ack_force] == 0)
          fail($sformatf("unexpected forced ack %0d", o_ack_force));
        force_expect[o_ack_force]--;
        checks++;
      end

      if (o_sess_close_valid) begin
        if (close_expect[o_sess_close] == 0) fail($sformatf("unexpected close %0d", o_sess_close));
        close_expect[o_sess_close]--;
        checks++;
      end

      if (o_pay_valid && i_pay_ready) begin
        if (o_pay_first) begin
          if (pay_got.size() != 0) fail("payload record started inside another");
          pay_desc_got = o_pay_desc;
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (o_pay.last ? o_pay.keep[lane] : 1'b1) pay_got.push_back(o_pay.data[8*lane+:8]);
        end
        if (o_pay.last) begin
          if (pay_expect[pay_desc_got.session].size() == 0) fail("unexpected payload record");
          if (pay_desc_got.seq != pay_expect[pay_desc_got.session][0].seq ||
              int'(pay_desc_got.len) != pay_got.size() ||
              pay_got != pay_expect[pay_desc_got.session][0].data) begin
            fail($sformatf(
                 "payload mismatch on session %0d seq %h len %0d, expected seq %h len %0d",
                 pay_desc_got.session,
                 pay_desc_got.seq,
                 pay_got.size(),
                 pay_expect[pay_desc_got.session][0].seq,
                 pay_expect[pay_desc_got.session][0].data.size()
                 ));
          end
          void'(pay_expect[pay_desc_got.session].pop_front());
          pay_got.delete();
          checks++;
        end
      end
    end
  end

  // stimulus helpers
  function automatic mac_addr_t local_mac(int port);
    return 48'h0200_5E00_1000 | 48'(port);
  endfunction

  function automatic ip_addr_t local_ip(int port);
    return 32'h0A00_0001 + 32'(port << 8);
  endfunction

  function automatic seg_spec_t base_spec(int session);
    seg_spec_t spec;
    spec.port = model[session].port;
    spec.kind = KIND_TCP;
    spec.dst_mac = local_mac(spec.port);
    spec.is_tagged = i_port_vlan[spec.port].tag_en;
    spec.vlan_id = i_port_vlan[spec.port].vlan_id;
    spec.src_ip = model[session].remote_ip;
    spec.dst_ip = local_ip(spec.port);
    spec.src_port = model[session].remote_port;
    spec.dst_port = model[session].local_port;
    spec.seq = model[session].rcv_nxt;
    spec.ack = model[session].snd_nxt - 32'(session * 7);
    spec.flags = 8'h10;
    spec.wnd = 16'hFFF0;
    spec.option_words = 0;
    spec.payload = {};
    spec.fault = FAULT_NONE;
    return spec;
  endfunction

  function automatic bytes_t random_bytes(int count);
    bytes_t data;
    repeat (count) data.push_back(8'($urandom));
    return data;
  endfunction

  task automatic install(int session, int port, seq_t rcv_nxt, seq_t snd_nxt,
                         logic same_cycle_update = 1'b0, seq_t update_nxt = '0);
    sess_cmd_t command;
    command = '0;
    command.op = SCMD_INSTALL;
    command.session = sess_t'(session);
    command.cfg.port = port[0];
    command.cfg.local_port = 16'(5000 + session);
    command.cfg.remote_ip = 32'hC0A8_0000 + 32'(session);
    command.cfg.remote_port = 16'(40000 + session);
    command.cfg.rcv_nxt = rcv_nxt;
    command.cfg.rcv_wnd_raw = 16'(1000 + session);
    command.cfg.rcv_wscale = 4'(session % 3);
    command.cfg.snd_una = snd_nxt - 32'd100;
    command.cfg.snd_nxt = snd_nxt;
    @(negedge i_clk);
    i_sess_cmd_valid = 1'b1;
    i_sess_cmd = command;
    if (same_cycle_update) begin
      i_wnd_upd_valid = 1'b1;
      i_wnd_upd = '{
          session: sess_t'(session),
          snd_una: update_nxt,
          snd_wnd: '0,
          snd_nxt: update_nxt,
          una_moved: 1'b0
      };
    end
    @(negedge i_clk);
    i_sess_cmd_valid = 1'b0;
    i_wnd_upd_valid = 1'b0;
    model[session] = '{
        installed: 1'b1,
        halted: 1'b0,
        port: port,
        local_port: command.cfg.local_port,
        remote_ip: command.cfg.remote_ip,
        remote_port: command.cfg.remote_port,
        rcv_nxt: rcv_nxt,
        wnd: command.cfg.rcv_wnd_raw,
        wscale: command.cfg.rcv_wscale,
        snd_nxt: snd_nxt
    };
  endtask

  // snd_nxt announced by tcp transmit
  task automatic announce(int session, seq_t snd_nxt);
    @(negedge i_clk);
    i_wnd_upd_valid = 1'b1;
    i_wnd_upd = '{
        session: sess_t'(session),
        snd_una: snd_nxt - 32'd10,
        snd_wnd: 32'd65535,
        snd_nxt: snd_nxt,
        una_moved: 1'b1
    };
    @(negedge i_clk);
    i_wnd_upd_valid = 1'b0;
    model[session].snd_nxt = snd_nxt;
  endtask

  // updates inside the jitter band change no decision of the model
  initial begin
    int session;
    i_wnd_upd_valid = 1'b0;
    i_wnd_upd = '0;
    forever begin
      @(negedge i_clk);
      if (jitter && $urandom_range(0, 3) == 0) begin
        session = $urandom_range(0, NUM_TB_SESSIONS - 1);
        i_wnd_upd_valid = 1'b1;
        i_wnd_upd.session = sess_t'(session);
        i_wnd_upd.snd_nxt = model[session].snd_nxt + 32'($urandom_range(0, SND_JITTER));
        i_wnd_upd.snd_una = i_wnd_upd.snd_nxt - 32'($urandom_range(0, 5000));
        i_wnd_upd.snd_wnd = 32'($urandom);
        i_wnd_upd.una_moved = 1'($urandom);
      end else if (jitter) begin
        i_wnd_upd_valid = 1'b0;
      end
    end
  end

  // a removed session keeps receiving until its release
  task automatic remove(int session);
    @(negedge i_clk);
    i_sess_cmd_valid = 1'b1;
    i_sess_cmd = '0;
    i_sess_cmd.op = SCMD_REMOVE;
    i_sess_cmd.session = sess_t'(session);
    @(negedge i_clk);
    i_sess_cmd_valid = 1'b0;
  endtask

  task automatic release_session(int session);
    @(negedge i_clk);
    i_release_valid = 1'b1;
    i_release = sess_t'(session);
    @(negedge i_clk);
    i_release_valid = 1'b0;
    model[session].installed = 1'b0;
  endtask

  task automatic halt_session(int session);
    @(negedge i_clk);
    i_halt_valid = 1'b1;
    i_halt = sess_t'(session);
    @(negedge i_clk);
    i_halt_valid = 1'b0;
    model[session].halted = 1'b1;
  endtask

  // an install that meets an update of another session in its cycle
  task automatic install_beside_update(int session, int port, seq_t rcv_nxt, seq_t snd_nxt,
                                       int other, seq_t other_nxt);
    fork
      install(session, port, rcv_nxt, snd_nxt);
      begin
        @(negedge i_clk);
        i_wnd_upd_valid = 1'b1;
        i_wnd_upd = '{
            session: sess_t'(other),
            snd_una: other_nxt - 32'd10,
            snd_wnd: 32'd65535,
            snd_nxt: other_nxt,
            una_moved: 1'b0
        };
        @(negedge i_clk);
        i_wnd_upd_valid = 1'b0;
      end
    join
    model[other].snd_nxt = other_nxt;
  endtask

  // output bytes still owed by a port, which bounds what its buffer holds
  function automatic int pending_bytes(int port);
    int total = 0;
    for (int index = 0; index < raw_expect[port].size(); index++) begin
      total += raw_expect[port][index].size();
    end
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (model[session].port == port) begin
        for (int index = 0; index < pay_expect[session].size(); index++) begin
          total += pay_expect[session][index].data.size();
        end
      end
    end
    return total;
  endfunction

  function automatic logic expectations_empty();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (raw_expect[port].size() != 0 || tx_queue[port].size() != 0) return 1'b0;
    end
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (ack_expect[session].size() != 0 || evt_expect[session].size() != 0 ||
          pay_expect[session].size() != 0 || force_expect[session] != 0 ||
          close_expect[session] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase);
    int idle = 0;
    int unsigned limit = cycle + DRAIN_CYCLES;
    while (idle < 400) begin
      @(posedge i_clk);
      idle = expectations_empty() ? idle + 1 : 0;
      if (cycle > WATCHDOG_CYCLES || cycle > limit) begin
        for (int session = 0; session < NUM_SESSIONS; session++) begin
          if (ack_expect[session].size() + evt_expect[session].size() +
              pay_expect[session].size() + force_expect[session] + close_expect[session] != 0) begin
            $display(
                "session %0d waits for %0d acks, %0d events, %0d records, %0d forces, %0d closes",
                session, ack_expect[session].size(), evt_expect[session].size(),
                pay_expect[session].size(), force_expect[session], close_expect[session]);
          end
        end
        for (int port = 0; port < NUM_PORTS; port++) begin
          $display("port %0d waits for %0d raw frames, %0d to send, stats %p expected %p", port,
                   raw_expect[port].size(), tx_queue[port].size(), stat_seen[port],
                   stat_expect[port]);
        end
        fail($sformatf("%s did not drain", phase));
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int stat = 0; stat < RST_COUNT; stat++) begin
        if (stat_seen[port][stat] != stat_expect[port][stat]) begin
          fail($sformatf(
               "%s: port %0d statistic %0d counted %0d, expected %0d",
               phase,
               port,
               stat,
               stat_seen[port][stat],
               stat_expect[port][stat]
               ));
        end
        checks++;
      end
    end
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (model[session].installed && o_rcv_nxt[session] != model[session].rcv_nxt) begin
        fail($sformatf(
             "%s: rcv_nxt of session %0d is %h, expected %h",
             phase,
             session,
             o_rcv_nxt[session],
             model[session].rcv_nxt
             ));
      end
      if (model[session].installed && o_rcv_wnd[session] != model[session].wnd) begin
        fail($sformatf("%s: window of session %0d differs", phase, session));
      end
      checks++;
    end
    $display("phase %s done at cycle %0d, %0d checks", phase, cycle, checks);
  endtask

  task automatic clear_model();
    for (int port = 0; port < NUM_PORTS; port++) begin
      raw_expect[port].delete();
      tx_queue[port].delete();
      raw_got[port].delete();
      held_words[port] = 0;
      for (int stat = 0; stat < RST_COUNT; stat++) begin
        stat_expect[port][stat] = 0;
        stat_seen[port][stat]   = 0;
      end
    end
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      ack_expect[session].delete();
      evt_expect[session].delete();
      pay_expect[session].delete();
      force_expect[session] = 0;
      close_expect[session] = 0;
      model[session] = '{default: '0};
    end
    pay_got.delete();
  endtask

  task automatic reset_dut(int cycles);
    @(negedge i_clk);
    i_rst_n = 1'b0;
    i_init_done = 1'b0;
    clear_model();
    repeat (cycles) @(negedge i_clk);
    if (o_ack_evt_valid || o_pay_valid || o_sess_evt_valid || |o_raw_valid) begin
      fail("output valid during reset");
    end
    i_rst_n = 1'b1;
  endtask

  // session 0 sends across the sequence wrap
  task automatic setup_sessions();
    for (int session = 0; session < NUM_TB_SESSIONS; session++) begin
      install(session, session % NUM_PORTS, 32'hFFFF_F000 + 32'(session * 32'h1000_0000),
              32'hFFFF_FF00 + 32'(session * 32'h2000_0000));
    end
  endtask

  // directed cases
  task automatic directed();
    seg_spec_t spec;
    bytes_t data;
    seq_t start;

    // in order, then a data-bearing ack
    spec = base_spec(0);
    spec.payload = random_bytes(100);
    send(spec);
    spec = base_spec(0);
    spec.seq = model[0].rcv_nxt;
    spec.payload = random_bytes(37);
    spec.flags = 8'h18;
    send(spec);
    drain("in order");

    // retransmission overlapping rcv_nxt is trimmed
    start = model[1].rcv_nxt;
    spec = base_spec(1);
    data = random_bytes(60);
    spec.payload = data;
    send(spec);
    spec = base_spec(1);
    spec.seq = start + 20;
    spec.payload = {data[20:59], random_bytes(45)};
    send(spec);
    drain("trimmed");

    // out of order and full duplicate both force an ack
    spec = base_spec(2);
    spec.seq = model[2].rcv_nxt + 100;
    spec.payload = random_bytes(10);
    send(spec);
    spec = base_spec(2);
    spec.seq = model[2].rcv_nxt - 10;
    spec.payload = random_bytes(10);
    send(spec);
    spec = base_spec(2);
    spec.seq = model[2].rcv_nxt - 1;
    spec.flags = 8'h11;
    send(spec);
    drain("out of order");

    // pure acks, options and odd lengths
    for (int index = 0; index < 6; index++) begin
      spec = base_spec(3);
      spec.option_words = index % 3;
      spec.payload = random_bytes(index * 3 + 1);
      send(spec);
    end
    spec = base_spec(3);
    send(spec);
    drain("options");

    // acknowledgment equal to snd_nxt, then above it
    start = model[3].snd_nxt;
    spec = base_spec(3);
    spec.ack = start;
    spec.payload = random_bytes(20);
    send(spec);
    spec = base_spec(3);
    spec.ack = start + 1;
    spec.payload = random_bytes(20);
    send(spec);
    spec = base_spec(3);
    spec.ack = start + 1;
    spec.flags = 8'h11;
    send(spec);
    spec = base_spec(3);
    spec.ack = start + 32'h10_0000;
    spec.seq = model[3].rcv_nxt + 50;
    spec.payload = random_bytes(10);
    send(spec);
    spec = base_spec(3);
    spec.ack = start - 1;
    spec.payload = random_bytes(21);
    spec.flags = 8'h19;
    send(spec);
    drain("ack ahead");

    // the same across the sequence wrap
    announce(3, 32'hFFFF_FFF0);
    spec = base_spec(3);
    spec.ack = 32'h0000_0010;
    spec.payload = random_bytes(8);
    send(spec);
    spec = base_spec(3);
    spec.ack = 32'hFFFF_FFF0;
    spec.payload = random_bytes(8);
    send(spec);
    drain("ack ahead across the wrap");
    announce(3, 32'h0000_0020);
    spec = base_spec(3);
    spec.ack = 32'h0000_0010;
    spec.payload = random_bytes(8);
    send(spec);
    spec = base_spec(3);
    spec.ack = 32'h0000_0021;
    spec.payload = random_bytes(8);
    send(spec);
    drain("ack after the wrap");

    // room refused only counts for an acceptable acknowledgment
    fixed_space = 4;
    spec = base_spec(3);
    spec.ack = 32'h0000_0021;
    spec.payload = random_bytes(40);
    send(spec);
    drain("ack ahead without room");
    fixed_space = -1;

    // an update in the install cycle belongs to the old session
    start = 32'h8000_0000;
    install(3, 1, model[3].rcv_nxt, start, 1'b1, start + 100);
    spec = base_spec(3);
    spec.ack = start + 50;
    spec.payload = random_bytes(8);
    send(spec);
    drain("update during install");

    // an update of session 5 parked behind the install of session 6
    install_beside_update(6, 0, model[6].rcv_nxt, model[6].snd_nxt, 5, model[5].snd_nxt + 3000);
    spec = base_spec(5);
    spec.ack = model[5].snd_nxt;
    spec.payload = random_bytes(8);
    send(spec);
    drain("parked update, ack at snd_nxt");
    spec = base_spec(5);
    spec.ack = model[5].snd_nxt + 1;
    spec.payload = random_bytes(8);
    send(spec);
    drain("parked update, ack ahead");
    spec = base_spec(6);
    spec.payload = random_bytes(8);
    send(spec);
    drain("install beside an update");

    // a halted session drops its segments like one closed by RST
    halt_session(7);
    for (int index = 0; index < 3; index++) begin
      spec = base_spec(7);
      spec.payload = random_bytes(16);
      spec.flags = index == 2 ? 8'(1 << TCP_ACK | 1 << TCP_FIN) : 8'(1 << TCP_ACK);
      send(spec);
    end
    drain("halted");
    install(7, model[7].port, model[7].rcv_nxt, model[7].snd_nxt);

    // stalled host, the receive buffer fills and refuses frames
    host_stall = 1'b1;
    for (int index = 0; index < 6; index++) begin
      spec = base_spec(0);
      spec.seq = model[0].rcv_nxt;
      spec.payload = random_bytes(1000);
      send(spec);
    end
    while (tx_queue[0].size() > 0) @(posedge i_clk);
    repeat (400) @(posedge i_clk);
    host_stall = 1'b0;
    held_words[0] = 0;
    drain("buffer full");

    // unknown tuple, foreign ip, non-tcp, broadcast arp, foreign mac
    spec = base_spec(4);
    spec.src_port = 16'd1;
    spec.payload = random_bytes(30);
    send(spec);
    spec = base_spec(4);
    spec.dst_ip = 32'h0B00_0001;
    send(spec);
    spec = base_spec(4);
    spec.kind = KIND_UDP;
    spec.payload = random_bytes(200);
    send(spec);
    spec = base_spec(5);
    spec.kind = KIND_ARP;
    spec.dst_mac = 48'hFFFF_FFFF_FFFF;
    send(spec);
    spec = base_spec(5);
    spec.dst_mac = 48'h0200_5E00_2000;
    send(spec);
    drain("raw");

    // bad frames are dropped and counted
    for (int fault = FAULT_FCS; fault <= FAULT_TCP_CSUM; fault++) begin
      spec = base_spec(4);
      spec.payload = random_bytes(50);
      spec.fault = fault_e'(fault);
      send(spec);
      spec = base_spec(5);
      spec.kind = KIND_UDP;
      spec.fault = fault_e'(fault);
      send(spec);
    end
    drain("bad frames");

    // fin in order, fin with data, syn, rst outside and inside the window
    spec = base_spec(6);
    spec.flags = 8'h11;
    send(spec);
    spec = base_spec(6);
    spec.payload = random_bytes(9);
    spec.flags = 8'h19;
    send(spec);
    spec = base_spec(6);
    spec.payload = random_bytes(9);
    send(spec);
    spec = base_spec(7);
    spec.flags = 8'h04;
    spec.seq = model[7].rcv_nxt - 5;
    send(spec);
    spec = base_spec(7);
    spec.flags = 8'h14;
    spec.seq = model[7].rcv_nxt + 3;
    spec.ack = model[7].snd_nxt + 5;
    send(spec);
    spec = base_spec(7);
    spec.payload = random_bytes(12);
    send(spec);
    drain("control");

    // a syn whose session event waits for the host for many cycles
    spec = base_spec(5);
    spec.flags = 8'h12;
    event_hold = 1'b1;
    send(spec);
    wait (o_sess_evt_valid && o_sess_evt.kind == SEV_SYN);
    repeat (40) @(posedge i_clk);
    event_hold = 1'b0;
    spec = base_spec(5);
    spec.payload = random_bytes(12);
    send(spec);
    spec = base_spec(4);
    spec.flags = 8'h00;
    spec.payload = random_bytes(12);
    send(spec);
    drain("control");

    // payload space exhausted, frames spaced so the decision is exact
    fixed_space = 12;
    for (int index = 0; index < 4; index++) begin
      spec = base_spec(0);
      spec.payload = random_bytes(index * 16 + 8);
      send(spec);
      drain("no room");
    end
    fixed_space = -1;

    // a removed session receives until its release, then goes raw, reinstall resumes
    remove(2);
    spec = base_spec(2);
    spec.payload = random_bytes(20);
    send(spec);
    drain("removed");
    release_session(2);
    spec = base_spec(2);
    spec.payload = random_bytes(20);
    send(spec);
    drain("released");
    install(2, 0, 32'h7000_0000, 32'h1234_5678);
    spec = base_spec(2);
    spec.payload = random_bytes(20);
    send(spec);
    drain("reinstalled");

    // vlan on port 1, tagged and untagged frames
    i_port_vlan[1] = '{tag_en: 1'b1, pcp: 3'd0, vlan_id: 12'd77};
    for (int index = 0; index < 4; index++) begin
      spec = base_spec(1);
      spec.payload = random_bytes(40 + index);
      spec.is_tagged = index[0];
      spec.vlan_id = index == 3 ? 12'd78 : 12'd77;
      send(spec);
    end
    spec = base_spec(1);
    spec.kind = KIND_UDP;
    send(spec);
    drain("vlan");
    i_port_vlan[1] = '0;

    update_race();
  endtask

  // An update counts for a segment when it arrives no later than two cycles
  // before the segment's ack event, so sweep it across that edge.
  task automatic update_race();
    seg_spec_t spec;
    bytes_t frame;
    model_sess_t saved;
    seq_t base;
    int port;
    int outcomes[2];
    logic accepted;
    outcomes = '{0, 0};
    for (int delay = 0; delay < 24; delay++) begin
      base = 32'h6000_0000 + 32'(delay * 1000);
      announce(4, base);
      spec = base_spec(4);
      spec.ack = base + 1;
      spec.payload = random_bytes(16);
      port = spec.port;
      frame = build_frame(spec);
      saved = model[4];
      model[4].snd_nxt = base + 1;
      model_frame(spec, frame);
      tx_queue[port].push_back(with_fcs(frame, 1'b0));
      while (tx_queue[port].size() > 0) @(posedge i_clk);
      repeat (frame.size() / 4 + delay) @(negedge i_clk);
      i_wnd_upd_valid = 1'b1;
      i_wnd_upd = '{
          session: sess_t'(4),
          snd_una: base,
          snd_wnd: 32'd1000,
          snd_nxt: base + 1,
          una_moved: 1'b0
      };
      @(negedge i_clk);
      i_wnd_upd_valid = 1'b0;
      while (ack_expect[4].size() > 0) @(posedge i_clk);
      accepted = update_cycle + 2 <= ack_cycle[4];
      outcomes[accepted]++;
      if (!accepted) begin
        void'(pay_expect[4].pop_back());
        model[4].rcv_nxt = saved.rcv_nxt;
        stat_expect[port][RST_IN_ORDER]--;
        expect_stat(port, RST_ACK_AHEAD);
      end
      drain("update race");
    end
    if (outcomes[0] == 0 || outcomes[1] == 0) fail("update race did not cover both outcomes");
  endtask

  // An update in every cycle while installs follow one another one to three
  // cycles apart, on random sessions. Every session's snd_nxt is then read
  // back through two acknowledgments, one equal to the expected value and
  // one above it, and the ACK-ahead count is checked after each session.
  task automatic update_storm(int installs);
    int session;
    int other;
    int gap;
    seq_t value;
    sess_cmd_t command;
    seg_spec_t spec;
    int order[NUM_SESSIONS];
    for (int index = 0; index < NUM_SESSIONS; index++) order[index] = index;
    order.shuffle();
    gap = 0;
    for (int index = 0; index < installs;) begin
      @(negedge i_clk);
      other = $urandom_range(0, NUM_SESSIONS - 1);
      value = 32'($urandom);
      i_wnd_upd_valid = 1'b1;
      i_wnd_upd = '{
          session: sess_t'(other),
          snd_una: value - 32'($urandom_range(0, 5000)),
          snd_wnd: 32'($urandom),
          snd_nxt: value,
          una_moved: 1'($urandom)
      };
      model[other].snd_nxt = value;
      i_sess_cmd_valid = 1'b0;
      if (gap == 0) begin
        session = index < NUM_SESSIONS ? order[index] : $urandom_range(0, NUM_SESSIONS - 1);
        command = '0;
        command.op = SCMD_INSTALL;
        command.session = sess_t'(session);
        command.cfg.port = 1'(session % NUM_PORTS);
        command.cfg.local_port = 16'(5000 + session);
        command.cfg.remote_ip = 32'hC0A8_0000 + 32'(session);
        command.cfg.remote_port = 16'(40000 + session);
        command.cfg.rcv_nxt = 32'($urandom);
        command.cfg.rcv_wnd_raw = 16'(1000 + session);
        command.cfg.rcv_wscale = 4'(session % 3);
        command.cfg.snd_nxt = 32'($urandom);
        command.cfg.snd_una = command.cfg.snd_nxt - 32'd100;
        i_sess_cmd_valid = 1'b1;
        i_sess_cmd = command;
        // the install wins over an update of its own session in its cycle
        model[session] = '{
            installed: 1'b1,
            halted: 1'b0,
            port: session % NUM_PORTS,
            local_port: command.cfg.local_port,
            remote_ip: command.cfg.remote_ip,
            remote_port: command.cfg.remote_port,
            rcv_nxt: command.cfg.rcv_nxt,
            wnd: command.cfg.rcv_wnd_raw,
            wscale: command.cfg.rcv_wscale,
            snd_nxt: command.cfg.snd_nxt
        };
        gap = $urandom_range(0, 2);
        index++;
      end else begin
        gap--;
      end
    end
    @(negedge i_clk);
    i_sess_cmd_valid = 1'b0;
    i_wnd_upd_valid  = 1'b0;

    for (int probe = 0; probe < NUM_SESSIONS; probe++) begin
      spec = base_spec(probe);
      spec.ack = model[probe].snd_nxt;
      send(spec);
      spec.ack = model[probe].snd_nxt + 1;
      send(spec);
      drain($sformatf("snd_nxt readback of session %0d", probe));
    end
  endtask

  // both ports at line rate, minimum frames
  task automatic line_rate(int frames);
    seg_spec_t spec;
    for (int index = 0; index < frames; index++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        spec = base_spec(port + 2 * (index % 4));
        spec.payload = random_bytes(index % 7);
        send(spec);
      end
    end
    drain("line rate");
  endtask

  // random mix with backpressure
  task automatic random_mix(int frames);
    seg_spec_t spec;
    int session;
    int choice;
    int len;
    for (int index = 0; index < frames; index++) begin
      session = $urandom_range(0, NUM_TB_SESSIONS - 1);
      spec = base_spec(session);
      choice = $urandom_range(0, 99);
      len = $urandom_range(0, 3) == 0 ? $urandom_range(0, 1460) : $urandom_range(0, 64);
      spec.payload = random_bytes(len);
      spec.option_words = $urandom_range(0, 3) == 0 ? $urandom_range(1, 10) : 0;
      if (spec.option_words * 4 + len > 1460) spec.option_words = 0;
      if (choice < 10) spec.seq = model[session].rcv_nxt + 32'($urandom_range(1, 5000));
      else if (choice < 20) spec.seq = model[session].rcv_nxt - 32'($urandom_range(1, 3000));
      else if (choice < 24) spec.fault = fault_e'($urandom_range(1, 3));
      else if (choice < 27) spec.kind = KIND_UDP;
      else if (choice < 29) spec.src_port = 16'($urandom);
      else if (choice < 30) spec.flags = 8'h11;
      else if (choice < 32) spec.dst_mac = 48'h0200_5E00_2000;
      else if (choice < 33) spec.is_tagged = !spec.is_tagged;
      if (spec.kind == KIND_UDP && len > 1400) spec.payload = random_bytes(100);
      choice = $urandom_range(0, 99);
      if (choice < 8)
        spec.ack = model[session].snd_nxt + 32'(SND_JITTER + $urandom_range(1, 1 << 20));
      else if (choice < 16) spec.ack = model[session].snd_nxt;
      else if (choice < 20)
        spec.ack = model[session].snd_nxt - 32'($urandom_range(0, 32'h7FFF_0000));
      send(spec);
      // keep the offered load below the host drain so no frame meets a full buffer
      while (tx_queue[spec.port].size() > 0 || pending_bytes(spec.port) > 600) @(posedge i_clk);
    end
    drain("random");
  endtask

  function automatic void check_kept(model_sess_t kept[NUM_SESSIONS], string phase);
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (kept[session].installed && o_rcv_nxt[session] !== kept[session].rcv_nxt) begin
        fail($sformatf(
             "%s: rcv_nxt of session %0d reads %h, %h before the reset",
             phase,
             session,
             o_rcv_nxt[session],
             kept[session].rcv_nxt
             ));
      end
      checks++;
    end
  endfunction

  // A reset uninstalls every session and keeps its rcv_nxt for the host until
  // the session is installed again. Session 0 is opened at 0x12345678 first.
  // A segment on the old 4-tuple of session 1 then goes raw.
  task automatic readback_across_reset();
    seg_spec_t   spec;
    model_sess_t kept [NUM_SESSIONS];
    install(0, 0, 32'h1234_5678, model[0].snd_nxt);
    drain("before the reset");
    kept = model;

    reset_dut(4);
    check_kept(kept, "first cycle after the reset");
    repeat (20) @(negedge i_clk);
    check_kept(kept, "before init done");
    i_init_done = 1'b1;

    model[1] = kept[1];
    model[1].installed = 1'b0;
    spec = base_spec(1);
    spec.payload = random_bytes(24);
    send(spec);
    drain("segment of an uninstalled session");
    check_kept(kept, "after a segment of an uninstalled session");

    setup_sessions();
    drain("installed again");
  endtask

  // reset in the middle of traffic, with a frame in the first cycle after it
  task automatic reset_under_traffic();
    seg_spec_t spec;
    for (int index = 0; index < 40; index++) begin
      spec = base_spec(index % NUM_TB_SESSIONS);
      spec.payload = random_bytes(200);
      send(spec);
    end
    repeat (300) @(posedge i_clk);
    reset_dut(3);
    i_init_done = 1'b0;
    spec = base_spec(0);
    spec.port = 0;
    send(spec);
    drain("init drop");
    i_init_done = 1'b1;
    setup_sessions();
    line_rate(20);
  endtask

  initial begin
    int frames;
    int seed;
    if (!$value$plusargs("frames=%d", frames)) frames = 600;
    cycle = 0;
    checks = 0;
    backpressure = 0;
    fixed_space = -1;
    random_gaps = 1'b0;
    host_stall = 1'b0;
    event_hold = 1'b0;
    jitter = 1'b0;
    i_sess_cmd_valid = 1'b0;
    i_sess_cmd = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      i_local_mac[port] = local_mac(port);
      i_local_ip[port]  = local_ip(port);
      i_port_vlan[port] = '0;
    end
    reset_dut(5);
    repeat (20) @(negedge i_clk);
    i_init_done = 1'b1;
    setup_sessions();

    if ($test$plusargs("storm")) begin
      for (int round = 0; round < 4; round++) update_storm(200);
      readback_across_reset();
      $display("PASS tb_gsk_tcp_rx: %0d checks, %0d cycles", checks, cycle);
      $finish;
    end

    directed();
    line_rate(200);
    backpressure = 30;
    random_gaps = 1'b1;
    jitter = 1'b1;
    random_mix(frames);
    jitter = 1'b0;
    @(negedge i_clk);
    i_wnd_upd_valid = 1'b0;
    backpressure = 0;
    random_gaps = 1'b0;
    readback_across_reset();
    reset_under_traffic();

    // every counter must have been exercised
    for (int stat = 0; stat < RST_COUNT; stat++) begin
      if (stat_total[stat] == 0) fail($sformatf("statistic %0d never counted", stat));
      checks++;
    end
    $display("counted %p", stat_total);
    $display("PASS tb_gsk_tcp_rx: %0d checks, %0d cycles", checks, cycle);
    $finish;
  end

endmodule
