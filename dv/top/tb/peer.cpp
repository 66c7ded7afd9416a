#include "peer.h"

#include <algorithm>
#include <iterator>
#include <cstdio>

namespace tb {

using gsk::Bytes;
using gsk::seq_le;
using gsk::seq_lt;

ExchangePeer::ExchangePeer(int port, const gsk::BlockConfig& config,
                           XgmiiSource& line, Random& random)
    : port_(port), config_(config), line_(line), random_(random) {}

void ExchangePeer::error(uint64_t cycle, const std::string& what) {
  char text[240];
  std::snprintf(text, sizeof text, "peer %d cycle %llu: %s", port_,
                static_cast<unsigned long long>(cycle), what.c_str());
  if (errors.size() < 50) errors.push_back(text);
}

void ExchangePeer::start_session(int session) {
  const gsk::SessionConfig& config = config_.sessions[session];
  PeerSession state;
  state.active = true;
  state.rcv_nxt = config.snd_nxt;
  state.snd_nxt = config.rcv_nxt;
  state.window_raw = config.snd_wnd_raw;
  state.window_scale = config.snd_wscale;
  state.right_edge =
      config.snd_una + (static_cast<uint32_t>(config.snd_wnd_raw) << config.snd_wscale);
  state.snd_una = config.rcv_nxt;
  state.wire_nxt = config.snd_nxt;
  state.wire_una = config.snd_una;
  state.edge_history.push_back({0, state.right_edge});
  sessions[session] = state;
}

uint16_t ExchangePeer::advertised_window(const PeerSession& state) const {
  if (!state.hold_edge) return state.window_raw;
  uint32_t edge = state.shrunk ? state.shrunk_edge : state.right_edge;
  if (seq_le(edge, state.rcv_nxt)) return 0;
  uint32_t room = (edge - state.rcv_nxt) >> state.window_scale;
  return static_cast<uint16_t>(std::min<uint32_t>(room, 0xFFFF));
}

uint32_t ExchangePeer::edge_at(const PeerSession& state, uint64_t cycle) const {
  uint32_t edge = state.edge_history.front().second;
  for (const auto& [when, value] : state.edge_history) {
    if (when >= cycle) break;
    edge = value;
  }
  return edge;
}

gsk::Packet ExchangePeer::packet_for(int session) const {
  const gsk::SessionConfig& config = config_.sessions[session];
  const gsk::PortConfig& port = config_.ports[port_];
  gsk::Packet packet;
  packet.eth.destination = port.local_mac;
  packet.eth.source = port.next_hop_mac;
  packet.eth.vlan = port.vlan_enable;
  packet.eth.tci = static_cast<uint16_t>((port.vlan_pcp << 13) | port.vlan_id);
  packet.ip.protocol = gsk::kProtocolTcp;
  packet.ip.source = config.remote_ip;
  packet.ip.destination = port.local_ip;
  packet.ip.ttl = 60;
  packet.tcp.source_port = config.remote_port;
  packet.tcp.destination_port = config.local_port;
  return packet;
}

uint64_t ExchangePeer::send_frame(const Bytes& frame, uint64_t earliest) {
  return line_.enqueue(frame, std::max(earliest, cycle_ + 1)).start_cycle;
}

void ExchangePeer::send_segment(int session, const gsk::TcpFields& tcp,
                                const Bytes& payload, uint64_t earliest) {
  gsk::Packet packet = packet_for(session);
  packet.tcp.seq = tcp.seq;
  packet.tcp.ack = tcp.ack;
  packet.tcp.flags = tcp.flags;
  packet.tcp.window = tcp.window;
  packet.payload = payload;
  send_frame(gsk::build_frame(packet), earliest);
}

void ExchangePeer::send_ack(int session) {
  PeerSession& state = sessions[session];
  state.ack_scheduled = false;
  if (state.withhold_acks) return;
  gsk::Packet packet = packet_for(session);
  packet.tcp.seq = state.snd_nxt;
  packet.tcp.ack = state.rcv_nxt;
  packet.tcp.flags = gsk::kTcpAck;
  packet.tcp.window = advertised_window(state);
  uint32_t edge =
      state.rcv_nxt + (static_cast<uint32_t>(packet.tcp.window) << state.window_scale);
  if (seq_lt(state.right_edge, edge)) state.right_edge = edge;
  bool lost = cycle_ < state.drop_acks_until || (drop_ack_if && drop_ack_if(session));
  if (lost || chance(random_, faults.drop_ack)) {
    state.dropped_acks++;
    return;
  }
  Bytes frame = gsk::build_frame(packet);
  if (faults.delay_ack > 0 && chance(random_, faults.delay_ack)) {
    state.delayed_acks++;
    outbox_.insert({cycle_ + pick(random_, faults.ack_hold_min, faults.ack_hold_max), frame});
    return;
  }
  if (chance(random_, faults.reorder)) {
    held_.push_back(frame);
    return;
  }
  send_frame(frame);
  if (chance(random_, faults.duplicate_ack)) send_frame(frame);
  while (!held_.empty()) {
    send_frame(held_.front());
    held_.pop_front();
  }
}

void ExchangePeer::set_window(int session, uint16_t window_raw) {
  sessions[session].window_raw = window_raw;
  send_ack(session);
}

// the edge never moves back, so a test can only open the window
void ExchangePeer::open_window(int session, uint32_t bytes, bool deliver) {
  PeerSession& state = sessions[session];
  uint32_t edge = state.rcv_nxt + bytes;
  if (seq_lt(edge, state.right_edge)) error(cycle_, "a test moved the right edge back");
  state.right_edge = edge;
  state.hold_edge = true;
  state.shrunk = false;
  if (deliver) {
    send_ack(session);
  } else {
    state.dropped_acks++;
  }
}

// right_edge keeps the highest edge advertised, which still bounds the block
void ExchangePeer::shrink_window(int session, uint32_t bytes) {
  PeerSession& state = sessions[session];
  state.shrunk = true;
  state.shrunk_edge = state.rcv_nxt + bytes;
  state.hold_edge = true;
  send_ack(session);
}

void ExchangePeer::ack_storm(int session, int count) {
  PeerSession& state = sessions[session];
  gsk::Packet packet = packet_for(session);
  packet.tcp.seq = state.snd_nxt;
  packet.tcp.ack = state.rcv_nxt;
  packet.tcp.flags = gsk::kTcpAck;
  packet.tcp.window = advertised_window(state);
  Bytes frame = gsk::build_frame(packet);
  for (int i = 0; i < count; i++) send_frame(frame);
}

void ExchangePeer::send_ack_ahead(int session, uint32_t distance) {
  PeerSession& state = sessions[session];
  gsk::Packet packet = packet_for(session);
  packet.tcp.seq = state.snd_nxt;
  packet.tcp.ack = state.wire_nxt + distance;
  packet.tcp.flags = gsk::kTcpAck;
  packet.tcp.window = advertised_window(state);
  send_frame(gsk::build_frame(packet));
}

// acknowledgments as they reach the block bound what it may send
void ExchangePeer::line_done(const ScheduledFrame& frame) {
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  if (!parsed.fcs_ok || !parsed.is_tcp || !parsed.l4_checksum_ok) return;
  const gsk::TcpFields& tcp = parsed.packet.tcp;
  if (!(tcp.flags & gsk::kTcpAck) || (tcp.flags & (gsk::kTcpSyn | gsk::kTcpRst))) return;
  int session = gsk::find_session(config_, port_, parsed.packet);
  auto found = sessions.find(session);
  if (found == sessions.end()) return;
  PeerSession& state = found->second;
  if (seq_lt(state.wire_nxt, tcp.ack) || seq_lt(tcp.ack, state.wire_una)) return;
  state.wire_una = tcp.ack;
  uint32_t edge = tcp.ack + (static_cast<uint32_t>(tcp.window) << state.window_scale);
  if (seq_lt(state.edge_history.back().second, edge)) {
    state.edge_history.push_back({frame.end_cycle, edge});
  }
}

void ExchangePeer::send_data(int session, const Bytes& data) {
  PeerSession& state = sessions[session];
  size_t mss = std::max<size_t>(1, config_.sessions[session].mss);
  for (size_t offset = 0; offset < data.size(); offset += mss) {
    size_t length = std::min(mss, data.size() - offset);
    gsk::Packet packet = packet_for(session);
    packet.tcp.seq = state.snd_nxt;
    packet.tcp.ack = state.rcv_nxt;
    packet.tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
    packet.tcp.window = state.window_raw;
    packet.payload.assign(data.begin() + offset, data.begin() + offset + length);
    if (state.sent_segments.empty()) state.retransmit_due = cycle_ + faults.retransmit_cycles;
    state.sent_segments[state.snd_nxt] = packet.payload;
    state.snd_nxt += static_cast<uint32_t>(length);
    send_frame(gsk::build_frame(packet));
  }

  // the data carried the acknowledgment
  state.ack_scheduled = false;
}

void ExchangePeer::receive_data(PeerSession& state, int session, uint32_t seq,
                                const Bytes& payload, uint64_t cycle) {
  uint32_t base = config_.sessions[session].snd_nxt;
  uint32_t end = seq + static_cast<uint32_t>(payload.size());

  // anything already delivered must match what was delivered
  for (size_t i = 0; i < payload.size(); i++) {
    uint32_t at = seq + static_cast<uint32_t>(i);
    if (!seq_lt(at, state.rcv_nxt)) break;
    uint32_t index = at - base;
    if (index < state.delivered.size() && state.delivered[index] != payload[i]) {
      error(cycle, "retransmitted byte differs from the first copy");
      break;
    }
  }

  if (seq_le(end, state.rcv_nxt)) {
    state.retransmits++;
    send_ack(session);
    return;
  }
  if (seq_lt(state.rcv_nxt, seq)) {
    state.out_of_order[seq] = payload;
    send_ack(session);
    return;
  }
  uint32_t trim = state.rcv_nxt - seq;
  state.delivered.insert(state.delivered.end(), payload.begin() + trim, payload.end());
  state.rcv_nxt = end;
  // held segments are keyed by raw sequence, so sweep again after a merge
  // to join those past the 2^32 wrap
  bool merged = true;
  while (merged) {
    merged = false;
    for (auto held = state.out_of_order.begin(); held != state.out_of_order.end();) {
      uint32_t held_end = held->first + static_cast<uint32_t>(held->second.size());
      if (seq_le(held_end, state.rcv_nxt)) {
        held = state.out_of_order.erase(held);
      } else if (seq_le(held->first, state.rcv_nxt)) {
        uint32_t skip = state.rcv_nxt - held->first;
        state.delivered.insert(state.delivered.end(), held->second.begin() + skip,
                               held->second.end());
        state.rcv_nxt = held_end;
        held = state.out_of_order.erase(held);
        merged = true;
      } else {
        ++held;
      }
    }
  }
  if (!state.ack_scheduled) {
    state.ack_scheduled = true;
    state.ack_due = cycle + pick(random_, faults.ack_delay_min, faults.ack_delay_max);
  }
}

void ExchangePeer::on_frame(const ReceivedFrame& frame) {
  uint64_t cycle = frame.end_cycle;
  if (frame.error_char) {
    // an abort ends with the complement of the FCS of the bytes before it
    aborted_frames++;
    size_t size = frame.bytes.size();
    bool complement = size >= 4;
    if (complement) {
      uint32_t fcs = ~gsk::crc32(frame.bytes.data(), size - 4);
      for (int i = 0; i < 4; i++) {
        complement &= frame.bytes[size - 4 + i] == static_cast<uint8_t>(fcs >> (8 * i));
      }
    }
    if (!complement) error(cycle, "aborted frame does not end with the complemented FCS");
    return;
  }
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  const gsk::Packet& packet = parsed.packet;
  if (!parsed.fcs_ok) {
    error(cycle, "frame with a bad FCS and no error character");
    return;
  }

  int session = -1;
  if (parsed.is_tcp) {
    for (int s = 0; s < gsk::kNumSessions; s++) {
      const gsk::SessionConfig& config = config_.sessions[s];
      if (config.installed && config.port == port_ &&
          packet.ip.source == config_.ports[port_].local_ip &&
          packet.ip.destination == config.remote_ip &&
          packet.tcp.source_port == config.local_port &&
          packet.tcp.destination_port == config.remote_port) {
        session = s;
      }
    }
  }
  if (session < 0 || !sessions.count(session)) {
    unknown_frames++;
    if (on_unknown) on_unknown(frame, parsed);
    return;
  }

  // headers
  const gsk::PortConfig& port = config_.ports[port_];
  if (packet.eth.destination != port.next_hop_mac ||
      packet.eth.source != port.local_mac) {
    error(cycle, "MAC addresses differ from the port's");
  }
  if (packet.eth.vlan != port.vlan_enable) error(cycle, "VLAN tag presence wrong");
  if (!parsed.ip_checksum_ok) error(cycle, "IPv4 header checksum wrong");
  if (!parsed.l4_length_ok || !parsed.l4_checksum_ok) error(cycle, "TCP checksum wrong");
  if (packet.ip.ihl != 5 || packet.ip.flags_fragment != 0x4000 ||
      packet.ip.identification != 0 || packet.ip.ttl != config_.ip_ttl) {
    error(cycle, "IPv4 header fields wrong");
  }
  if (packet.tcp.data_offset != 5 ||
      (packet.tcp.flags & (gsk::kTcpSyn | gsk::kTcpFin | gsk::kTcpRst)) ||
      !(packet.tcp.flags & gsk::kTcpAck)) {
    error(cycle, "TCP header flags or offset wrong");
  }

  PeerSession& state = sessions[session];
  bool data = !packet.payload.empty();
  uint32_t data_end = packet.tcp.seq + static_cast<uint32_t>(packet.payload.size());
  bool resent = data && seq_lt(packet.tcp.seq, state.wire_nxt);
  if (data && check_window) {
    // snd_una <= snd_nxt <= snd_una + snd_wnd at the frame's start
    state.window_checks++;
    uint32_t edge = edge_at(state, frame.start_cycle);
    if (seq_lt(edge, data_end)) {
      error(cycle, "segment " + std::to_string(packet.tcp.seq) + "+" +
                       std::to_string(packet.payload.size()) + " passes snd_una + snd_wnd = " +
                       std::to_string(edge) + " as acknowledged to the block");
    }
    if (seq_lt(state.wire_nxt, packet.tcp.seq)) {
      error(cycle, "segment " + std::to_string(packet.tcp.seq) + " leaves a gap after snd_nxt " +
                       std::to_string(state.wire_nxt));
    }
  }
  if (data && seq_lt(state.wire_nxt, data_end)) state.wire_nxt = data_end;
  if (resent) state.resends.push_back({packet.tcp.seq, packet.payload.size(), frame.start_cycle});
  if (seq_lt(state.snd_nxt, packet.tcp.ack)) {
    error(cycle, "block acknowledges data the peer never sent");
  }

  // the peer's own data, released as the block acknowledges it
  if (seq_lt(state.snd_una, packet.tcp.ack)) {
    state.snd_una = packet.tcp.ack;
    state.retransmit_due = cycle + faults.retransmit_cycles;
  }
  for (auto held = state.sent_segments.begin(); held != state.sent_segments.end();) {
    uint32_t end = held->first + static_cast<uint32_t>(held->second.size());
    held = seq_le(end, state.snd_una) ? state.sent_segments.erase(held) : std::next(held);
  }
  if (state.ack_seen && seq_lt(packet.tcp.ack, state.highest_ack_seen)) {
    error(cycle, "block acknowledgment moved back");
  }
  state.ack_seen = true;
  state.highest_ack_seen = packet.tcp.ack;

  if (packet.payload.empty()) {
    state.pure_acks++;
    // a probe lies below rcv_nxt and is answered like any unacceptable segment
    if (seq_lt(packet.tcp.seq, state.rcv_nxt)) {
      state.probes.push_back({packet.tcp.seq, frame.start_cycle});
      send_ack(session);
    }
    return;
  }
  state.data_frames++;
  uint32_t end = packet.tcp.seq + static_cast<uint32_t>(packet.payload.size());
  if (seq_lt(state.right_edge, end)) {
    error(cycle, "segment beyond the advertised window");
  }

  SegmentSeen seen;
  seen.session = session;
  seen.seq = packet.tcp.seq;
  seen.length = packet.payload.size();
  seen.resent = resent;
  seen.cycle = frame.start_cycle;
  seen.index = state.new_segments;
  if (!resent) {
    if (state.new_segments == 0) state.first_data_cycle = frame.start_cycle;
    state.new_segments++;
  }
  if (state.shrunk && seq_lt(state.shrunk_edge, end)) {
    state.dropped_past_edge++;
    send_ack(session);
    return;
  }
  if ((drop_segment_if && drop_segment_if(seen)) || chance(random_, faults.drop_data)) {
    state.dropped_segments++;
    return;
  }
  if (faults.delay_data > 0 && chance(random_, faults.delay_data)) {
    state.delayed_segments++;
    uint64_t release = cycle + pick(random_, faults.data_delay_min, faults.data_delay_max);
    delayed_.push_back({release, session, packet.tcp.seq, packet.payload});
    return;
  }
  receive_data(state, session, packet.tcp.seq, packet.payload, cycle);
  if (faults.duplicate_data > 0 && chance(random_, faults.duplicate_data)) {
    state.duplicated_segments++;
    receive_data(state, session, packet.tcp.seq, packet.payload, cycle);
  }
}

void ExchangePeer::step(uint64_t cycle) {
  cycle_ = cycle;
  while (!outbox_.empty() && outbox_.begin()->first <= cycle) {
    send_frame(outbox_.begin()->second);
    outbox_.erase(outbox_.begin());
  }
  for (size_t i = 0; i < delayed_.size();) {
    if (delayed_[i].release > cycle) {
      i++;
      continue;
    }
    Delayed item = delayed_[i];
    delayed_.erase(delayed_.begin() + static_cast<long>(i));
    auto found = sessions.find(item.session);
    if (found != sessions.end()) receive_data(found->second, item.session, item.seq, item.payload, cycle);
  }
  for (auto& [session, state] : sessions) {
    if (state.ack_scheduled && state.ack_due <= cycle) send_ack(session);
    if (!state.sent_segments.empty() && state.retransmit_due <= cycle) {
      for (const auto& [seq, payload] : state.sent_segments) {
        gsk::Packet packet = packet_for(session);
        packet.tcp.seq = seq;
        packet.tcp.ack = state.rcv_nxt;
        packet.tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
        packet.tcp.window = state.window_raw;
        packet.payload = payload;
        send_frame(gsk::build_frame(packet));
        state.peer_retransmits++;
      }
      state.retransmit_due = cycle + faults.retransmit_cycles;
    }
  }
}

}  // namespace tb
