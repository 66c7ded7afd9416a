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
  sessions[session] = state;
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

void ExchangePeer::send_frame(const Bytes& frame, uint64_t earliest) {
  line_.enqueue(frame, std::max(earliest, cycle_ + 1));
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
  packet.tcp.window = state.window_raw;
  uint32_t edge =
      state.rcv_nxt + (static_cast<uint32_t>(state.window_raw) << state.window_scale);
  if (seq_lt(state.right_edge, edge)) state.right_edge = edge;
  if (chance(random_, faults.drop_ack)) return;
  Bytes frame = gsk::build_frame(packet);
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
    } else {
      ++held;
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
    return;
  }
  state.data_frames++;
  uint32_t end = packet.tcp.seq + static_cast<uint32_t>(packet.payload.size());
  if (seq_lt(state.right_edge, end)) {
    error(cycle, "segment beyond the advertised window");
  }
  if (chance(random_, faults.drop_data)) return;
  receive_data(state, session, packet.tcp.seq, packet.payload, cycle);
}

void ExchangePeer::step(uint64_t cycle) {
  cycle_ = cycle;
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
