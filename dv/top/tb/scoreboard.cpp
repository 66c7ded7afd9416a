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

std::string segment_name(const ExpectedSegment& segment) {
  std::string name = segment.host_segment ? "host segment" : "order of trigger " + std::to_string(segment.id);
  if (segment.queue.moved) {
    return name + " (takeover joining in cycles " + std::to_string(segment.queue.earliest) + " to " +
           std::to_string(segment.queue.latest) + ")";
  }
  return name + " (joined in cycle " + std::to_string(segment.queue.earliest) + ")";
}

}  // namespace

const gsk::SessionConfig& Scoreboard::install_config(int session) const {
  auto found = reinstalls.find(session);
  if (found != reinstalls.end() && !found->second.entered) return found->second.before;
  return config_.sessions[session];
}

// segments that joined before the reinstall stay with the old track, which
// must have sent them all by then
void Scoreboard::enter_reinstalls(uint64_t cycle, int port) {
  for (auto& [session, reinstall] : reinstalls) {
    if (reinstall.entered || cycle < reinstall.cycle) continue;
    // ports are replayed one after another, so only this port's frames may
    // enter the reinstall of one of its sessions
    if (port >= 0 && reinstall.before.port != port && config_.sessions[session].port != port) continue;
    SessionTrack& old = track(session);
    std::deque<ExpectedSegment> later;
    std::deque<ExpectedSegment> earlier;
    for (const ExpectedSegment& segment : old.queue) {
      (segment.queue.earliest >= reinstall.cycle ? later : earlier).push_back(segment);
    }
    old.queue = earlier;
    retired.push_back({session, old});
    tracks.erase(session);
    reinstall.entered = true;
    track(session).queue = later;
  }
}

SessionTrack& Scoreboard::track(int session) {
  auto found = tracks.find(session);
  if (found != tracks.end()) return found->second;
  SessionTrack& state = tracks[session];
  const gsk::SessionConfig& config = install_config(session);
  state.model = gsk::SessionModel(config);
  state.stream_end = config.snd_nxt;
  state.previous_end = config.snd_nxt;
  state.rcv_history.push_back({0, config.rcv_nxt});
  state.last_ack = config.rcv_nxt;
  state.whole_ack = config.rcv_nxt;
  state.edge_history.push_back({0, state.model.snd_una + state.model.snd_wnd});
  return state;
}

void Scoreboard::expect_commits(const std::vector<gsk::Commit>& commits) {
  for (const gsk::Commit& commit : commits) {
    if (commit.outcome != gsk::Outcome::kSent) continue;
    ExpectedSegment segment;
    segment.id = commit.id;
    segment.payload = commit.payload;
    segment.queue = commit.queue;
    track(commit.session).queue.push_back(segment);
  }
}

void Scoreboard::expect_host_segment(int session, const Bytes& payload, uint64_t accept_cycle) {
  ExpectedSegment segment;
  segment.host_segment = true;
  segment.payload = payload;
  segment.queue = {accept_cycle, accept_cycle};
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
    if (check_abort_frames) abort_frame(port, frame);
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
    // a persist probe carries snd_una - 1
    bool probe = tcp.seq + 1 == state.model.snd_una;
    probes += probe;
    check_.expect(probe || (seq_le(state.previous_end, tcp.seq) && seq_le(tcp.seq, state.stream_end)),
                  where + " pure ACK sequence " + std::to_string(tcp.seq) +
                      " is outside the segment last sent");
    fields.flags = gsk::kTcpAck;
    compare(gsk::build_order_frame(config_, fields), frame.bytes,
            where + " pure ACK");
    if (!probe && tcp.ack == state.whole_ack) {
      if (state.forced_acks > 0) {
        state.forced_acks--;
      } else {
        state.undue_acks++;
        undue_acks++;
        if (check_due_acks) {
          check_.fail(where + " pure ACK repeats acknowledgment " + std::to_string(tcp.ack) +
                      " of the session's last whole frame with no ACK due");
        }
      }
    }
  } else if (tcp.seq == state.stream_end) {
    if (state.queue.empty()) {
      check_.fail(where + " carries data the model never committed");
      return;
    }
    // the head, or a later segment whose takeover window lets it leave first
    size_t pick = 0;
    fields.payload = state.queue.front().payload;
    if (gsk::build_order_frame(config_, fields) != frame.bytes) {
      for (size_t i = 1; i < state.queue.size(); i++) {
        fields.payload = state.queue[i].payload;
        if (gsk::build_order_frame(config_, fields) == frame.bytes) {
          pick = i;
          break;
        }
      }
    }
    ExpectedSegment expected = state.queue[pick];
    bool allowed = true;
    for (size_t i = 0; i < pick; i++) {
      const ExpectedSegment& ahead = state.queue[i];
      bool may = gsk::may_overtake(expected.queue, ahead.queue);
      allowed &= may;
      check_.expect(may, where + " " + segment_name(expected) + " left ahead of " + segment_name(ahead) +
                             ", which joined the queue before it");
    }
    overtakes += pick != 0 && allowed;
    state.queue.erase(state.queue.begin() + static_cast<std::ptrdiff_t>(pick));
    fields.payload = expected.payload;

    // send window held by the model when the segment starts
    uint32_t end = tcp.seq + static_cast<uint32_t>(expected.payload.size());
    uint32_t edge = state.model.snd_una + state.model.snd_wnd;
    if (state.edge_back_seen && frame.start_cycle <= state.edge_back_cycle + edge_back_slack) {
      uint64_t from = frame.start_cycle > edge_back_slack ? frame.start_cycle - edge_back_slack : 0;
      uint32_t earlier = edge;
      for (const auto& [when, value] : state.edge_history) {
        if (when <= from) earlier = value;
        if (when > from && when <= frame.start_cycle && seq_lt(edge, value)) edge = value;
      }
      if (seq_lt(edge, earlier)) edge = earlier;
    }
    window_checks++;
    check_.expect(seq_le(end, edge),
                  where + " data up to " + std::to_string(end) + " beyond snd_una " +
                      std::to_string(state.model.snd_una) + " + snd_wnd " +
                      std::to_string(state.model.snd_wnd) + " of the model");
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
      orders_by_id[expected.id].push_back(order);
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

  state.whole_ack = tcp.ack;

  // acknowledgments owed
  for (AckDue& due : acks_due) {
    uint64_t bound = due.bound ? due.bound : due.pure ? ack_bound : data_ack_bound;
    if (!due.met && due.session == session && frame.start_cycle > due.after &&
        seq_le(due.ack, tcp.ack) && (!due.pure || parsed.packet.payload.empty()) &&
        frame.start_cycle <= due.after + bound) {
      due.met = true;
    }
  }
}

void Scoreboard::abort_frame(int port, const ReceivedFrame& frame) {
  std::string where = "port " + std::to_string(port) + " aborted frame" + at_cycle(frame.start_cycle);
  const Bytes& bytes = frame.bytes;
  AbortSeen seen;
  seen.port = port;
  seen.start_cycle = frame.start_cycle;
  seen.end_cycle = frame.end_cycle;
  check_.note_check();

  // error word, complemented FCS, terminate in lane 0
  if (frame.error_at < 0 || frame.error_at % 4 != 0) {
    check_.fail(where + ": error word after " + std::to_string(frame.error_at) +
                " bytes, not on a word boundary");
    aborts_seen.push_back(seen);
    return;
  }
  size_t before = static_cast<size_t>(frame.error_at);
  seen.bytes_before_error = before;
  if (bytes.size() != before + 4 || frame.terminate_lane != 0) {
    check_.fail(where + ": " + std::to_string(bytes.size() - before) +
                " bytes after the error word and a terminate in lane " +
                std::to_string(frame.terminate_lane) + ", expected 4 and lane 0");
    aborts_seen.push_back(seen);
    return;
  }
  uint32_t complement = ~gsk::crc32(bytes.data(), before);
  bool fcs_ok = true;
  for (int i = 0; i < 4; i++) fcs_ok &= bytes[before + i] == static_cast<uint8_t>(complement >> (8 * i));
  check_.expect(fcs_ok, where + ": FCS after the error word is not the complement of the bytes sent");

  // the header, as far as it left, must sit at the session's send point
  bool vlan = before > 14 && bytes[12] == 0x81 && bytes[13] == 0x00;
  size_t ip = vlan ? 18 : 14;
  size_t tcp = ip + 20;
  auto word = [&](size_t at) {
    return (static_cast<uint32_t>(bytes[at]) << 24) | (static_cast<uint32_t>(bytes[at + 1]) << 16) |
           (static_cast<uint32_t>(bytes[at + 2]) << 8) | bytes[at + 3];
  };
  if (before >= tcp + 8) {
    uint32_t source = word(ip + 12);
    uint32_t destination = word(ip + 16);
    uint16_t local_port = static_cast<uint16_t>(word(tcp) >> 16);
    uint16_t remote_port = static_cast<uint16_t>(word(tcp));
    for (int s = 0; s < gsk::kNumSessions; s++) {
      const gsk::SessionConfig& config = config_.sessions[s];
      if (config.installed && config.port == port && source == config_.ports[port].local_ip &&
          destination == config.remote_ip && local_port == config.local_port &&
          remote_port == config.remote_port) {
        seen.session = s;
      }
    }
    if (seen.session < 0) {
      check_.fail(where + ": header of no installed session");
    } else {
      SessionTrack& state = track(seen.session);
      seen.seq = word(tcp + 4);
      check_.expect(seen.seq == state.stream_end,
                    where + " session " + std::to_string(seen.session) + ": sequence " +
                        std::to_string(seen.seq) + ", send point " + std::to_string(state.stream_end));

      // an acknowledgment that only left in the aborted header is still owed
      if (before >= tcp + 12) {
        uint32_t ack = word(tcp + 8);
        if (seq_lt(state.last_ack, ack)) {
          AckDue due;
          due.session = seen.session;
          due.ack = ack;
          due.after = frame.end_cycle;
          due.bound = ack_bound;
          due.reason = "ACK that left only in an aborted frame";
          acks_due.push_back(due);
        }
      }
    }
  }
  aborts_seen.push_back(seen);
}

void Scoreboard::peer_frame(int port, const ScheduledFrame& frame) {
  PortRxCounts& counts = rx_counts[port];
  counts.frames++;
  if (refused_starts[port].count(frame.start_cycle)) {
    counts.buffer_full++;
    return;
  }
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  gsk::LineFlags line;
  line.error_char = frame.fault.error_char_at >= 0;
  line.truncated = frame.fault.truncate_to >= 0;
  line.never_ends = frame.fault.never_ends_bytes > 0;
  line.bad_preamble = frame.fault.bad_preamble;
  if (!gsk::order_frame_good(parsed.fcs_ok, frame.bytes.size(), line)) {
    counts.bad++;
    return;
  }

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
  auto removed = removed_at.find(session);
  auto again = reinstalls.find(session);
  bool installed_again = again != reinstalls.end() && frame.start_cycle >= again->second.cycle;
  if (removed != removed_at.end() && frame.start_cycle > removed->second && !installed_again) session = -1;
  if (session < 0) {
    raw_to_host[port].push_back(frame.bytes);
    (parsed.is_tcp ? counts.unknown : counts.not_tcp)++;
    return;
  }
  SessionTrack& state = track(session);
  if (state.control_seen) return;
  data_segments += !parsed.packet.payload.empty() && (parsed.packet.tcp.flags & gsk::kTcpAck) &&
                   !(parsed.packet.tcp.flags & (gsk::kTcpSyn | gsk::kTcpRst)) &&
                   gsk::seq_le(parsed.packet.tcp.ack, state.stream_end);
  gsk::SegmentAction action =
      state.model.receive(parsed.packet.tcp, parsed.packet.payload);
  uint32_t edge = state.model.snd_una + state.model.snd_wnd;
  if (edge != state.edge_history.back().second) state.edge_history.push_back({frame.end_cycle, edge});
  if (action.window_back) {
    state.edge_back_seen = true;
    state.edge_back_cycle = frame.end_cycle;
  }
  out_of_order += action.out_of_order;
  counts.out_of_order += action.out_of_order;
  counts.in_order += action.accepted;
  counts.fins += action.event == gsk::SessionEvent::kFin;
  trimmed += action.trimmed;
  ack_ahead += action.ack_ahead;
  if (action.event != gsk::SessionEvent::kNone) {
    events.push_back({session, static_cast<int>(action.event)});
  }
  if (action.event == gsk::SessionEvent::kFin) {
    state.rcv_history.push_back({frame.end_cycle, state.model.rcv_nxt});
  }
  if (action.event == gsk::SessionEvent::kSyn || action.event == gsk::SessionEvent::kRst) {
    state.control_seen = true;
    state.halt_cycle = frame.end_cycle;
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
    state.forced_acks++;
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
    enter_reinstalls(take_peer ? peer[p].start_cycle : block[b].start_cycle, port);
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
  enter_reinstalls(UINT64_MAX);
  for (const auto& [session, state] : retired) {
    check_.expect(state.queue.empty(), "session " + std::to_string(session) + ": " +
                                           std::to_string(state.queue.size()) +
                                           " committed segments of the install before the last never left");
  }
  for (auto& [session, state] : tracks) {
    check_.expect(state.queue.empty(),
                  "session " + std::to_string(session) + ": " +
                      std::to_string(state.queue.size()) +
                      " committed segments never left");
  }
  for (const AckDue& due : acks_due) {
    // a halt or release within the bound leaves the ACK unsent
    uint64_t bound = due.bound ? due.bound : due.pure ? ack_bound : data_ack_bound;
    uint64_t cut = tracks.count(due.session) ? tracks.at(due.session).halt_cycle : 0;
    auto removed = removed_at.find(due.session);
    if (removed != removed_at.end() && (cut == 0 || removed->second < cut)) cut = removed->second;
    if (!due.met && cut != 0 && cut >= due.after && cut <= due.after + bound) continue;
    check_.expect(due.met, "session " + std::to_string(due.session) + ": " +
                               due.reason + " up to " + std::to_string(due.ack) +
                               " not seen within " +
                               std::to_string(due.bound ? due.bound
                                                        : due.pure ? ack_bound : data_ack_bound) +
                               " cycles of cycle " + std::to_string(due.after));
  }
}

}  // namespace tb
