#include "scoreboard.h"

#include <algorithm>
#include <cstdio>

namespace tb {

using gsk::Bytes;
using gsk::seq_le;
using gsk::seq_lt;

namespace {

std::string field_at(const Bytes& frame, size_t offset) {
  bool vlan = frame.size() > 14 && frame[12] == 0x81 && frame[13] == 0x00;
  size_t ip = vlan ? 18 : 14;
  size_t tcp = ip + 20;
  if (offset < 12) return "MAC address";
  if (offset < ip) return "ethernet type or tag";
  if (offset < ip + 10) return "IPv4 header";
  if (offset < ip + 12) return "IPv4 checksum";
  if (offset < tcp) return "IPv4 address";
  if (offset < tcp + 4) return "TCP ports";
  if (offset < tcp + 8) return "TCP sequence";
  if (offset < tcp + 12) return "TCP acknowledgment";
  if (offset < tcp + 14) return "TCP offset or flags";
  if (offset < tcp + 16) return "TCP window";
  if (offset < tcp + 18) return "TCP checksum";
  if (offset < tcp + 20) return "TCP urgent pointer";
  if (offset + 4 >= frame.size()) return "FCS";
  return "payload";
}

std::string at_cycle(uint64_t cycle) {
  return " at cycle " + std::to_string(cycle);
}

}  // namespace

SessionTrack& Scoreboard::track(int session) {
  auto found = tracks.find(session);
  if (found != tracks.end()) return found->second;
  SessionTrack& state = tracks[session];
  const gsk::SessionConfig& config = config_.sessions[session];
  state.model = gsk::SessionModel(config);
  state.stream_end = config.snd_nxt;
  state.previous_end = config.snd_nxt;
  state.rcv_history.push_back({0, config.rcv_nxt});
  state.last_ack = config.rcv_nxt;
  return state;
}

void Scoreboard::expect_commits(const std::vector<gsk::Commit>& commits) {
  for (const gsk::Commit& commit : commits) {
    if (commit.outcome != gsk::Outcome::kSent) continue;
    ExpectedSegment segment;
    segment.id = commit.id;
    segment.payload = commit.payload;
    track(commit.session).queue.push_back(segment);
  }
}

void Scoreboard::expect_host_segment(int session, const Bytes& payload) {
  ExpectedSegment segment;
  segment.host_segment = true;
  segment.payload = payload;
  track(session).queue.push_back(segment);
}

bool Scoreboard::compare(const Bytes& expected, const Bytes& observed,
                         const std::string& what) {
  frames_compared++;
  check_.note_check();
  if (expected == observed) return true;
  size_t offset = 0;
  while (offset < expected.size() && offset < observed.size() &&
         expected[offset] == observed[offset]) {
    offset++;
  }
  std::string field = offset < expected.size() && offset < observed.size()
                          ? field_at(expected, offset)
                          : "frame length";
  check_.fail(what + ": byte " + std::to_string(offset) + " (" + field +
              ") differs, expected " + gsk::hex(expected) + " observed " +
              gsk::hex(observed));
  return false;
}

void Scoreboard::block_frame(int port, const ReceivedFrame& frame) {
  std::string where = "port " + std::to_string(port) + " frame" +
                      at_cycle(frame.start_cycle);
  if (frame.error_char) {
    aborted++;
    if (!allow_aborts) check_.fail(where + " aborted with no bad copy to cause it");
    return;
  }
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  int session = -1;
  if (parsed.is_tcp) {
    for (int s = 0; s < gsk::kNumSessions; s++) {
      const gsk::SessionConfig& config = config_.sessions[s];
      if (config.installed && config.port == port &&
          parsed.packet.ip.source == config_.ports[port].local_ip &&
          parsed.packet.ip.destination == config.remote_ip &&
          parsed.packet.tcp.source_port == config.local_port &&
          parsed.packet.tcp.destination_port == config.remote_port) {
        session = s;
      }
    }
  }
  if (session < 0) {
    if (raw_expected_[port].empty()) {
      check_.fail(where + " belongs to no session and no raw frame was sent");
      return;
    }
    compare(raw_expected_[port].front(), frame.bytes, where + " raw host frame");
    raw_expected_[port].pop_front();
    return;
  }

  SessionTrack& state = track(session);
  where += " session " + std::to_string(session);
  const gsk::TcpFields& tcp = parsed.packet.tcp;

  // acknowledgment: a value the block had reached, never moving back
  bool known = false;
  for (const auto& [when, value] : state.rcv_history) {
    if (when < frame.start_cycle && value == tcp.ack) known = true;
  }
  check_.expect(known, where + " acknowledges " + std::to_string(tcp.ack) +
                           ", a value the receive side never had by then");
  check_.expect(seq_le(state.last_ack, tcp.ack), where + " acknowledgment moved back");
  state.last_ack = tcp.ack;

  gsk::OrderFields fields;
  fields.session = session;
  fields.seq = tcp.seq;
  fields.ack = tcp.ack;
  fields.window = expected_window ? expected_window(session)
                                  : config_.sessions[session].rcv_wnd_raw;

  if (parsed.packet.payload.empty()) {
    state.pure_acks++;
    pure_acks++;
    check_.expect(seq_le(state.previous_end, tcp.seq) && seq_le(tcp.seq, state.stream_end),
                  where + " pure ACK sequence " + std::to_string(tcp.seq) +
                      " is outside the segment last sent");
    fields.flags = gsk::kTcpAck;
    compare(gsk::build_order_frame(config_, fields), frame.bytes,
            where + " pure ACK");
  } else if (tcp.seq == state.stream_end) {
    if (state.queue.empty()) {
      check_.fail(where + " carries data the model never committed");
      return;
    }
    ExpectedSegment expected = state.queue.front();
    state.queue.pop_front();
    fields.payload = expected.payload;
    compare(gsk::build_order_frame(config_, fields), frame.bytes,
            where + (expected.host_segment ? " host segment" : " order"));
    state.sent[tcp.seq] = expected.payload;
    state.previous_end = state.stream_end;
    state.stream_end += static_cast<uint32_t>(expected.payload.size());
    state.model.snd_nxt = state.stream_end;
    if (!expected.host_segment) {
      state.orders++;
      orders_compared++;
      state.order_start_cycles.push_back(frame.start_cycle);
      SentOrder order;
      order.session = session;
      order.port = port;
      order.seq = tcp.seq;
      order.start_cycle = frame.start_cycle;
      sent_orders[expected.id] = order;
    }
  } else if (seq_lt(tcp.seq, state.stream_end) && state.sent.count(tcp.seq)) {
    state.retransmits++;
    retransmits++;
    fields.payload = state.sent[tcp.seq];
    compare(gsk::build_order_frame(config_, fields), frame.bytes,
            where + " retransmission");
  } else {
    check_.fail(where + " sequence " + std::to_string(tcp.seq) +
                " is neither the send point " + std::to_string(state.stream_end) +
                " nor an earlier segment start");
  }

  // acknowledgments owed
  for (AckDue& due : acks_due) {
    uint64_t bound = due.pure ? ack_bound : data_ack_bound;
    if (!due.met && due.session == session && frame.start_cycle > due.after &&
        seq_le(due.ack, tcp.ack) && (!due.pure || parsed.packet.payload.empty()) &&
        frame.start_cycle <= due.after + bound) {
      due.met = true;
    }
  }
}

void Scoreboard::peer_frame(int port, const ScheduledFrame& frame) {
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  bool good = parsed.fcs_ok && frame.fault.error_char_at < 0 &&
              frame.fault.truncate_to < 0 && !frame.fault.bad_preamble &&
              frame.fault.never_ends_bytes == 0 && frame.bytes.size() >= gsk::kMinFrameBytes;
  if (!good) return;

  // checksum failures of IPv4 or TCP are dropped, anything else good but
  // not for a session goes raw to the host
  const gsk::Packet& packet = parsed.packet;
  const gsk::PortConfig& settings = config_.ports[port];
  bool addressed = packet.eth.destination == settings.local_mac &&
                   packet.eth.vlan == settings.vlan_enable &&
                   (!packet.eth.vlan || (packet.eth.tci & 0xFFF) == settings.vlan_id) &&
                   parsed.is_ipv4 && parsed.ip_header_ok && packet.ip.ihl == 5 &&
                   (packet.ip.flags_fragment & 0x3FFF) == 0 &&
                   packet.ip.destination == settings.local_ip;
  if (parsed.is_ipv4 && parsed.ip_header_ok && !parsed.ip_checksum_ok) {
    ip_checksum_drops++;
    return;
  }
  if (parsed.is_tcp && parsed.ip_length_ok && !parsed.l4_checksum_ok) {
    tcp_checksum_drops++;
    return;
  }
  // frames for another MAC address or VLAN are not for the block and are dropped
  bool broadcast = packet.eth.destination == gsk::MacAddress{0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0xFF};
  bool ours = (packet.eth.destination == settings.local_mac || broadcast) &&
              packet.eth.vlan == settings.vlan_enable &&
              (!packet.eth.vlan || (packet.eth.tci & 0xFFF) == settings.vlan_id);
  if (!ours) {
    not_ours_drops++;
    return;
  }
  int session = addressed && parsed.is_tcp ? gsk::find_session(config_, port, packet) : -1;
  if (session < 0) {
    raw_to_host[port].push_back(frame.bytes);
    return;
  }
  SessionTrack& state = track(session);
  if (state.control_seen) return;
  data_segments += !parsed.packet.payload.empty() && (parsed.packet.tcp.flags & gsk::kTcpAck) &&
                   !(parsed.packet.tcp.flags & (gsk::kTcpSyn | gsk::kTcpRst)) &&
                   gsk::seq_le(parsed.packet.tcp.ack, state.stream_end);
  gsk::SegmentAction action =
      state.model.receive(parsed.packet.tcp, parsed.packet.payload);
  out_of_order += action.out_of_order;
  trimmed += action.trimmed;
  ack_ahead += action.ack_ahead;
  if (action.event != gsk::SessionEvent::kNone) {
    events.push_back({session, static_cast<int>(action.event)});
  }
  if (action.event == gsk::SessionEvent::kSyn || action.event == gsk::SessionEvent::kRst) {
    state.control_seen = true;
    return;
  }
  AckDue due;
  due.session = session;
  due.after = frame.end_cycle;
  due.ack = state.model.rcv_nxt;
  if (action.accepted) {
    state.host_payload.insert(state.host_payload.end(), action.delivered.begin(),
                              action.delivered.end());
    state.rcv_history.push_back({frame.end_cycle, state.model.rcv_nxt});
    due.reason = "ACK of peer data";
    acks_due.push_back(due);
  } else if (action.event == gsk::SessionEvent::kFin) {
    state.rcv_history.push_back({frame.end_cycle, state.model.rcv_nxt});
    due.reason = "ACK of a FIN";
    acks_due.push_back(due);
  } else if (action.duplicate_ack || action.ack_ahead) {
    due.pure = true;
    due.reason = action.ack_ahead ? "ACK for an acknowledgment of unsent data"
                                  : "duplicate ACK for an out-of-order segment";
    acks_due.push_back(due);
  }
}

void Scoreboard::check_port(int port, const std::vector<ReceivedFrame>& block,
                            const std::vector<ScheduledFrame>& peer) {
  // replay both directions in pin order
  size_t b = 0;
  size_t p = 0;
  while (b < block.size() || p < peer.size()) {
    bool take_peer = p < peer.size() &&
                     (b >= block.size() || peer[p].end_cycle < block[b].start_cycle);
    if (take_peer) {
      peer_frame(port, peer[p++]);
    } else {
      block_frame(port, block[b++]);
    }
  }
  while (!raw_expected_[port].empty()) {
    check_.fail("port " + std::to_string(port) + ": a raw host frame never left");
    raw_expected_[port].pop_front();
  }
}

void Scoreboard::finish() {
  for (auto& [session, state] : tracks) {
    check_.expect(state.queue.empty(),
                  "session " + std::to_string(session) + ": " +
                      std::to_string(state.queue.size()) +
                      " committed segments never left");
  }
  for (const AckDue& due : acks_due) {
    check_.expect(due.met, "session " + std::to_string(due.session) + ": " +
                               due.reason + " up to " + std::to_string(due.ack) +
                               " not seen within " +
                               std::to_string(due.pure ? ack_bound : data_ack_bound) +
                               " cycles of cycle " + std::to_string(due.after));
  }
}

}  // namespace tb
