#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

enum class RxKind { kSession, kUnknown, kNotTcp };

const char* kind_name(RxKind kind) {
  switch (kind) {
    case RxKind::kSession: return "session segment";
    case RxKind::kUnknown: return "TCP frame of no session";
    case RxKind::kNotTcp: return "UDP frame";
  }
  return "";
}

Bytes random_bytes(Env& env, size_t size) {
  Bytes data(size);
  for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
  return data;
}

size_t overhead(const Env& env, int port, RxKind kind) {
  size_t ethernet = env.config.ports[port].vlan_enable ? 18 : 14;
  return ethernet + 20 + (kind == RxKind::kNotTcp ? 8 : 20) + gsk::kFcsBytes;
}

// a frame of exactly LENGTH bytes with the FCS, addressed to the port, on
// the 4-tuple of SESSION with its destination port changed for kUnknown
Bytes rx_frame(Env& env, int port, int session, RxKind kind, size_t length, uint32_t seq) {
  ExchangePeer& peer = *env.peers[port];
  const PeerSession& state = peer.sessions.at(session);
  gsk::Packet packet = peer.packet_for(session);
  packet.tcp.seq = seq;
  packet.tcp.ack = state.rcv_nxt;
  packet.tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
  packet.tcp.window = state.window_raw;
  if (kind == RxKind::kUnknown) packet.tcp.destination_port ^= 0x0100;
  if (kind == RxKind::kNotTcp) {
    packet.ip.protocol = gsk::kProtocolUdp;
    packet.udp.source_port = 61111;
    packet.udp.destination_port = 61222;
  }
  packet.payload = random_bytes(env, length - overhead(env, port, kind));
  Bytes frame = gsk::build_frame(packet);
  if (frame.size() != length) {
    env.check.fail("stimulus: " + std::string(kind_name(kind)) + " of " + text(frame.size()) +
                   " bytes built for " + text(length));
  }
  return frame;
}

size_t payload_of(const Bytes& frame) { return gsk::parse_frame(frame).packet.payload.size(); }

void expect_counter(Env& env, const std::string& name, uint32_t address, uint64_t expected) {
  uint32_t value = env.read(address);
  env.check.expect(value == static_cast<uint32_t>(expected),
                   name + " reads " + text(value) + ", expected " + text(expected));
}

}  // namespace

// Frames around the longest one an order port takes, of every receive
// kind, each followed at the shortest gap by a good one. Later a long bad
// frame arrives while held decisions fill the receive buffer to its limit,
// and a frame of the longest length must still fit behind it.
bool tc_rx_frame_length(Env& env) {
  TopTest test(env);
  test.default_config(4);
  std::vector<int> base = test.sessions;

  // their FIN events hold the session decisions later
  constexpr int kHeldEvents = gsk::kEventsAheadOfPriority + 1;
  int closing[gsk::kNumPorts][kHeldEvents];
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (int i = 0; i < kHeldEvents; i++) {
      int session = 44 + kHeldEvents * p + i;
      closing[p][i] = session;
      env.config.sessions[session] = test.session_defaults(session, p);
      test.sessions.push_back(session);
    }
  }
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  // Dropped long segments are sent again shorter, so the capture shows the
  // block acknowledging part of a segment. The burst runs ahead of rcv_nxt
  // and its duplicate ACKs are the ones the block must send.
  test.allowed_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.ack_lost_segment"};
  test.allowed_peer_flags = {"tcp.analysis.retransmission", "tcp.analysis.out_of_order",
                             "tcp.analysis.lost_segment", "tcp.analysis.fast_retransmission"};

  int data_session[gsk::kNumPorts] = {-1, -1};
  for (int session : base) {
    int port = env.config.sessions[session].port;
    if (data_session[port] < 0) data_session[port] = session;
  }
  auto slot = [&] { return test.feeds_free() + 40; };
  uint64_t pairs = 0;
  auto orders = [&](int count) {
    for (int i = 0; i < count; i++, pairs++) {
      int session = base[env.random() % base.size()];
      int skew = static_cast<int>(env.random() % 3);
      test.send_pair(test.random_trigger(session), skew, {}, {}, true, true, slot());
    }
  };

  // frame lengths around the limit, each kind, with orders and peer data between
  constexpr size_t kLengths[] = {1521, 1522, 1523, 1600, 2000, 2100};
  constexpr RxKind kKinds[] = {RxKind::kSession, RxKind::kUnknown, RxKind::kNotTcp};
  uint64_t planned_bad[gsk::kNumPorts] = {0, 0};
  for (size_t length : kLengths) {
    bool good = length <= gsk::kOrderMaxFrameBytes;
    for (RxKind kind : kKinds) {
      for (int p = 0; p < gsk::kNumPorts; p++) {
        ExchangePeer& peer = *env.peers[p];
        PeerSession& state = peer.sessions[data_session[p]];
        Bytes frame = rx_frame(env, p, data_session[p], kind, length, state.snd_nxt);
        peer.send_frame(frame);
        if (kind == RxKind::kSession && good) {
          state.snd_nxt += static_cast<uint32_t>(payload_of(frame));
        }
        planned_bad[p] += !good;
        size_t short_length = 64 + env.random() % 200;
        Bytes next =
            rx_frame(env, p, data_session[p], RxKind::kSession, short_length, state.snd_nxt);
        peer.send_frame(next);
        state.snd_nxt += static_cast<uint32_t>(payload_of(next));
      }
      env.run(1500);
    }
    orders(2);
    for (int session : base) {
      ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
      peer.send_data(session, random_bytes(env, 100 + env.random() % 300));
    }
    env.run(2000);
  }

  // Per port: decisions held by a FIN event that cannot leave, then frames
  // that fill the buffer to exactly its admission limit, two long bad frames
  // taken at that limit, a frame of the longest length and one to refuse.
  constexpr int kMalformed = 16;
  uint64_t planned_refused[gsk::kNumPorts] = {0, 0};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    ExchangePeer& peer = *env.peers[p];
    int session = data_session[p];
    PeerSession& state = peer.sessions[session];
    env.drain(100000);
    for (const auto& [index, peer_state] : peer.sessions) {
      if (!peer_state.sent_segments.empty()) {
        check.fail("stimulus: session " + text(index) + " has peer data unacknowledged");
      }
    }

    env.host_rx->stalled = true;
    for (int i = 0; i < kMalformed; i++) {
      gsk::Trigger trigger = test.random_trigger(base[i % base.size()], 0);
      trigger.patch_count = 0;
      trigger.trail.clear();
      trigger.reserved = 1;
      test.send_one(0, test.trigger_frame(0, trigger), slot());
    }
    env.run(test.feeds_free() - env.cycle + 500);

    size_t held_words = 0;
    for (int closer : closing[p]) {
      PeerSession& closer_state = peer.sessions[closer];
      gsk::TcpFields fin;
      fin.seq = closer_state.snd_nxt;
      fin.ack = closer_state.rcv_nxt;
      fin.flags = gsk::kTcpAck | gsk::kTcpFin;
      fin.window = closer_state.window_raw;
      gsk::Packet packet = peer.packet_for(closer);
      packet.tcp.seq = fin.seq;
      packet.tcp.ack = fin.ack;
      packet.tcp.flags = fin.flags;
      packet.tcp.window = fin.window;
      Bytes frame = gsk::build_frame(packet);
      held_words = (frame.size() + 3) / 4;
      peer.send_frame(frame);
      closer_state.snd_nxt++;
      test.expected_events[closer].push_back({static_cast<int>(gsk::SessionEvent::kFin), 0});
      env.run(300);
    }

    size_t fill = (gsk::kRxAdmitWords - held_words) / 2 * 4;
    struct Planned {
      RxKind kind;
      size_t length;
    };
    const Planned plan[] = {{RxKind::kUnknown, fill},
                            {RxKind::kSession, 4 * (gsk::kRxAdmitWords - held_words) - fill},
                            {RxKind::kSession, 2000},
                            {RxKind::kUnknown, 2100},
                            {RxKind::kSession, gsk::kOrderMaxFrameBytes},
                            {RxKind::kUnknown, 200}};
    std::vector<size_t> lengths;
    std::vector<bool> good;
    for (const Planned& frame : plan) {
      lengths.push_back(frame.length);
      good.push_back(frame.length <= gsk::kOrderMaxFrameBytes);
    }
    std::vector<bool> admits = gsk::rx_buffer_admits(lengths, good, held_words);
    for (size_t i = 0; i < lengths.size(); i++) {
      Bytes frame = rx_frame(env, p, session, plan[i].kind, plan[i].length, state.snd_nxt);
      uint64_t start = peer.send_frame(frame);
      if (!admits[i]) test.refused_starts[p].insert(start);
      planned_refused[p] += !admits[i];
      planned_bad[p] += admits[i] && !good[i];
      if (plan[i].kind == RxKind::kSession && admits[i] && good[i]) {
        state.snd_nxt += static_cast<uint32_t>(payload_of(frame));
      }
    }
    env.run(4000);
    env.host_rx->stalled = false;
    env.drain(100000);

    // a burst of the longest frames, out of order but the last
    constexpr int kBurst = 8;
    for (int i = 0; i < kBurst; i++) {
      uint32_t seq = state.snd_nxt + (i + 1 < kBurst ? 100000u + 4000u * i : 0u);
      Bytes frame = rx_frame(env, p, session, RxKind::kSession, gsk::kOrderMaxFrameBytes, seq);
      peer.send_frame(frame);
      if (i + 1 == kBurst) state.snd_nxt += static_cast<uint32_t>(payload_of(frame));
    }
    env.run(5000);
    orders(2);
  }

  test.min_orders = pairs;
  bool ok = test.finish();

  // the stimulus as the model saw it
  const Scoreboard& board = *test.scoreboard;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    const PortRxCounts& counts = board.rx_counts[p];
    std::string port = " of port " + text(p);
    check.expect(counts.bad == planned_bad[p], "model counts " + text(counts.bad) +
                                                   " bad frames" + port + ", the test sent " +
                                                   text(planned_bad[p]) + " too long");
    check.expect(counts.buffer_full == planned_refused[p],
                 "model counts " + text(counts.buffer_full) + " refused frames" + port + ", " +
                     text(planned_refused[p]) + " planned");
    check.expect(counts.frames == env.peer_frames[p].size(),
                 "model replayed " + text(counts.frames) + " peer frames" + port + " of " +
                     text(env.peer_frames[p].size()));
  }

  // rcv_nxt of each data session is the end of the peer's in-order data
  for (int p = 0; p < gsk::kNumPorts; p++) {
    int session = data_session[p];
    uint32_t rcv_nxt = env.read(reg::session_word(session, 7));
    uint32_t sent = env.peers[p]->sessions[session].snd_nxt;
    check.expect(rcv_nxt == sent, "session " + text(session) + ": rcv_nxt reads " + text(rcv_nxt) +
                                      ", the peer's in-order data ends at " + text(sent));
  }

  // receive counters against the model
  const char* names[reg::kPortRxCounters] = {
      "RST_FRAMES",   "RST_FCS_ERR",  "RST_IP_CSUM_ERR",  "RST_TCP_CSUM_ERR", "RST_UNKNOWN",
      "RST_NOT_TCP",  "RST_IN_ORDER", "RST_OUT_OF_ORDER", "RST_TRIMMED",      "RST_NO_ROOM",
      "RST_SYN",      "RST_FIN",      "RST_RST",          "RST_INIT_DROP",    "RST_NOT_OURS",
      "RST_BUF_FULL", "RST_ACK_AHEAD"};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    const PortRxCounts& counts = board.rx_counts[p];
    const uint64_t expected[reg::kPortRxCounters] = {
        counts.frames,       counts.bad, 0, 0, counts.unknown, counts.not_tcp, counts.in_order,
        counts.out_of_order, 0,          0, 0, counts.fins,    0,              0, 0,
        counts.buffer_full,  0};
    for (int i = 0; i < reg::kPortRxCounters; i++) {
      expect_counter(env, std::string(names[i]) + " " + text(p), reg::port_rx_counter(p, i),
                     expected[i]);
    }
    std::printf("port %d: %llu frames, %llu bad, %llu unknown, %llu not TCP, %llu in order, "
                "%llu out of order, %llu refused\n",
                p, static_cast<unsigned long long>(counts.frames),
                static_cast<unsigned long long>(counts.bad),
                static_cast<unsigned long long>(counts.unknown),
                static_cast<unsigned long long>(counts.not_tcp),
                static_cast<unsigned long long>(counts.in_order),
                static_cast<unsigned long long>(counts.out_of_order),
                static_cast<unsigned long long>(counts.buffer_full));
  }
  expect_counter(env, "HST_RX_DROP_RAW", reg::host_counter(3), 0);
  return ok && check.failures.empty();
}

namespace {

const bool registered = [] {
  added_tests()["tc_rx_frame_length"] = tc_rx_frame_length;
  return true;
}();

}  // namespace

}  // namespace tb
