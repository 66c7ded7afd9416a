#include "gsk_model.h"

#include <algorithm>
#include <cstdio>
#include <limits>

namespace gsk {

const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::kSent: return "sent";
    case Outcome::kMalformed: return "malformed";
    case Outcome::kNoSession: return "no_session";
    case Outcome::kTemplateDisabled: return "template_disabled";
    case Outcome::kStale: return "stale";
    case Outcome::kBacklog: return "backlog";
    case Outcome::kClosing: return "closing";
    case Outcome::kRemoved: return "removed";
    case Outcome::kOverload: return "overload";
    case Outcome::kExactFull: return "exact_full";
    case Outcome::kPossibleDuplicate: return "possible_duplicate";
    case Outcome::kRisk: return "risk";
  }
  return "unknown";
}

namespace {

int retire_rank(Outcome outcome) {
  switch (outcome) {
    case Outcome::kMalformed: return 0;
    case Outcome::kRemoved: return 1;
    case Outcome::kNoSession: return 2;
    case Outcome::kClosing: return 3;
    case Outcome::kTemplateDisabled: return 4;
    case Outcome::kRisk: return 5;
    case Outcome::kStale: return 6;
    default: return 7;
  }
}

}  // namespace

Outcome first_outcome(Outcome a, Outcome b) {
  if (a == Outcome::kSent) return b;
  if (b == Outcome::kSent) return a;
  return retire_rank(b) < retire_rank(a) ? b : a;
}

// a segment of len bytes with its 16 bytes of header takes 64-byte blocks
int segment_blocks(int len) { return (len + 16 + 63) / 64; }

// the largest segment is one of MSS bytes, and a template of at most 256
// bytes never needs more blocks than a segment of the smallest MSS. The caps
// stop at the built entries and blocks, 64 and 2,048 at the product's sizes.
bool install_refused(const SessionConfig& session) {
  return session.snd_wscale > 14 || session.rcv_wscale > 14 || session.mss < 256 ||
         session.mss > 1460 || session.token_burst == 0 || session.rto_init == 0 ||
         session.rto_init > session.rto_max || session.retry_limit == 0 ||
         session.entry_cap == 0 || session.entry_cap > kNumEntries || session.block_cap == 0 ||
         session.block_cap > kNumBlocks || session.block_cap < segment_blocks(session.mss);
}

const char* fate_name(CopyFate fate) {
  switch (fate) {
    case CopyFate::kNotTrigger: return "not_trigger";
    case CopyFate::kBad: return "bad";
    case CopyFate::kWinner: return "winner";
    case CopyFate::kDuplicate: return "duplicate";
    case CopyFate::kSameFeedDrop: return "same_feed_drop";
    case CopyFate::kLoser: return "loser";
  }
  return "unknown";
}

Bytes encode_trigger(const Trigger& trigger) {
  Bytes payload;
  put64(payload, trigger.id);
  payload.push_back(trigger.session_byte);
  payload.push_back(trigger.template_byte);
  payload.push_back(trigger.patch_count);
  payload.push_back(trigger.reserved);
  int count = std::min<int>(trigger.patch_count, kNumSlots);
  for (int k = 0; k < count; k++) put64(payload, trigger.patches[k]);
  payload.insert(payload.end(), trigger.trail.begin(), trigger.trail.end());
  return payload;
}

namespace {

bool vlan_accepted(const FeedVlanConfig& vlan, const EthernetFields& eth) {
  if (eth.vlan) return (eth.tci & 0x0FFF) == vlan.vlan_id;
  return !vlan.tag_required && vlan.untagged_ok;
}

}  // namespace

CopyClass classify_copy(const BlockConfig& config, int feed, const Bytes& frame,
                        const LineFlags& line) {
  CopyClass result;
  ParsedFrame parsed = parse_frame(frame);
  const Packet& packet = parsed.packet;

  // filters that act before the trigger bytes arrive
  if (!parsed.is_ipv4) return result;
  if (!vlan_accepted(config.feed_vlan[feed], packet.eth)) return result;
  if (packet.eth.destination != multicast_mac(packet.ip.destination)) {
    return result;
  }
  if (!parsed.ip_header_ok || packet.ip.ihl != 5) return result;
  if ((packet.ip.flags_fragment & 0x3FFF) != 0) return result;
  if (!parsed.ip_checksum_ok || packet.ip.protocol != kProtocolUdp) {
    return result;
  }
  const uint8_t* l4 = frame.data() + parsed.l4_offset;
  uint16_t destination_port = get16(l4 + 2);
  bool subscribed = false;
  for (const GroupConfig& group : config.groups) {
    if (group.valid && group.ip == packet.ip.destination &&
        group.udp_port == destination_port && group.feed_enable[feed]) {
      subscribed = true;
    }
  }
  if (!subscribed || !config.enable) return result;
  if (parsed.l4_offset + 8u + kTriggerFixedBytes > frame.size()) return result;
  uint16_t udp_length = get16(l4 + 4);
  if (udp_length < 8u + kTriggerFixedBytes) return result;
  result.is_trigger = true;

  // trigger fields
  const uint8_t* body = l4 + 8;
  Trigger& trigger = result.trigger;
  trigger.id = get64(body);
  trigger.session_byte = body[8];
  trigger.template_byte = body[9];
  trigger.patch_count = body[10];
  trigger.reserved = body[11];
  size_t payload_bytes = udp_length - 8u;
  int count = std::min<int>(trigger.patch_count, kNumSlots);
  for (int k = 0; k < count; k++) {
    size_t at = kTriggerFixedBytes + 8u * k;
    if (at + 8 <= payload_bytes && parsed.l4_offset + 8 + at + 8 <= frame.size()) {
      trigger.patches[k] = get64(body + at);
    }
  }
  // a session byte past the last built session is malformed, which at the
  // product's sizes is bits 7:6 set
  size_t needed = kTriggerFixedBytes + 8u * trigger.patch_count;
  result.malformed = trigger.session_byte >= kBuiltSessions ||
                     (trigger.template_byte & 0x80) != 0 ||
                     trigger.patch_count > kNumSlots || trigger.reserved != 0 ||
                     payload_bytes < needed ||
                     payload_bytes > needed + kMaxTrailBytes;

  // late verdict, the frame may carry up to the padding of a 46-byte packet
  size_t total = packet.ip.total_length;
  size_t longest = parsed.l2_bytes + std::max<size_t>(total, 46) + kFcsBytes;
  size_t shortest =
      std::max<size_t>(parsed.l2_bytes + total + kFcsBytes, kMinFrameBytes);
  if (line.error_char) {
    result.reason = VerdictReason::kErrorChar;
  } else if (line.bad_preamble) {
    result.reason = VerdictReason::kPreamble;
  } else if (line.never_ends || frame.size() > longest) {
    result.reason = VerdictReason::kLong;
  } else if (line.truncated || frame.size() < shortest) {
    result.reason = VerdictReason::kTruncated;
  } else if (!parsed.fcs_ok) {
    result.reason = VerdictReason::kFcs;
  } else if (total < 20u || udp_length != total - 20u) {
    result.reason = VerdictReason::kLength;
  } else if (!parsed.l4_checksum_ok) {
    result.reason = VerdictReason::kUdpChecksum;
  }
  result.good = result.reason == VerdictReason::kGood;
  return result;
}

Bytes apply_template(const TemplateConfig& tpl, const Trigger& trigger) {
  Bytes payload = tpl.payload;
  for (int k = 0; k < trigger.patch_count && k < kNumSlots; k++) {
    const SlotConfig& slot = tpl.slots[k];
    for (int i = 0; i < slot.width; i++) {
      size_t at = slot.offset + i;
      int shift = 8 * (slot.width - 1 - i);
      if (at < payload.size()) {
        payload[at] = static_cast<uint8_t>(trigger.patches[k] >> shift);
      }
    }
  }
  return payload;
}

Bytes DedupModel::order_payload(const Trigger& trigger,
                                Outcome& outcome) const {
  const SessionConfig& session = config_.sessions[trigger.session_byte & (kBuiltSessions - 1)];
  const TemplateConfig& tpl = config_.templates[trigger.template_byte & 0x7F];
  if (trigger.patch_count > tpl.slot_count) {
    outcome = Outcome::kMalformed;
    return {};
  }
  if (!session.installed) {
    outcome = Outcome::kNoSession;
    return {};
  }
  if (!tpl.enabled) {
    outcome = Outcome::kTemplateDisabled;
    return {};
  }
  outcome = Outcome::kSent;
  return apply_template(tpl, trigger);
}

// A copy for an empty queue reaches its head within 12 cycles of byte 11.
// The removal is in progress from 4 cycles after its write response until
// it completes, which is no later than its SEV_REMOVED record. Between the
// two bounds the outcome is open, and a stimulus there is refused.
Outcome DedupModel::removal_outcome(uint64_t queued, uint64_t when, int session) {
  constexpr uint64_t kHeadLatency = 12;
  constexpr uint64_t kHoldLatency = 4;
  auto found = removals.find(session);
  if (found == removals.end()) return Outcome::kSent;
  const Removal& removal = found->second;
  auto region = [&](uint64_t cycle) {
    if (cycle < removal.response_cycle + kHoldLatency) return 0;
    if (removal.event_cycle == 0 || cycle + kHeadLatency < removal.event_cycle) return 1;
    if (cycle > removal.event_cycle) return 2;
    return -1;
  };

  // A copy that takes over after the removal took hold reaches the head
  // during it, and an entry queued before the hold is left to the test.
  int first = region(queued);
  int last = region(when);
  if (last == 1 && first <= 1 && first >= 0) return Outcome::kRemoved;
  if (last == 2 && first == 2) return Outcome::kNoSession;
  if (last != 0 || first != 0) {
    stimulus_errors_.push_back("copy at cycle " + std::to_string(when) +
                               " too near the end of the removal of session " +
                               std::to_string(session));
  }
  return Outcome::kSent;
}

uint64_t frame_end_cycle(const FeedCopy& copy) {
  ParsedFrame parsed = parse_frame(copy.frame);
  if (!parsed.is_ipv4) return copy.end_cycle;
  size_t longest = parsed.l2_bytes + std::max<size_t>(parsed.packet.ip.total_length, 46) + kFcsBytes;
  return std::min(copy.end_cycle, copy.start_cycle + (kFeedLeadBytes + longest) / 4);
}

// The decision follows the end of the failed copy's frame. A standby whose
// byte 11 comes after that end attaches only then, so the decision is taken
// to follow its byte 11 by up to the same span, with every trigger whose
// byte 11 comes earlier still ahead.
QueueJoin DedupModel::takeover_join(const FeedCopy& failed, const FeedCopy& standby) const {
  QueueJoin join;
  join.moved = true;
  join.anchor = frame_end_cycle(failed);
  join.earliest = join.anchor + kTakeoverAhead + 1;
  if (standby.header_cycle > join.anchor) {
    join.anchor = standby.header_cycle;
    join.earliest = standby.header_cycle;
  }
  join.latest = join.anchor + kTakeoverBehind - 1;
  return join;
}

bool may_overtake(const QueueJoin& later, const QueueJoin& earlier) {
  if (!later.moved && !earlier.moved) return false;
  if (later.moved && earlier.moved) {
    uint64_t apart = later.anchor > earlier.anchor ? later.anchor - earlier.anchor
                                                   : earlier.anchor - later.anchor;
    if (apart < kTakeoverApart) return true;
  }
  return later.earliest <= earlier.latest;
}

int DedupModel::add(const FeedCopy& copy) {
  copies_.push_back(copy);
  return static_cast<int>(copies_.size()) - 1;
}

size_t DedupModel::count(CopyFate fate) const {
  size_t total = 0;
  for (const CopyResult& result : results_) total += result.fate == fate;
  return total;
}

void DedupModel::resolve() {
  results_.assign(copies_.size(), CopyResult{});
  commits_.clear();
  stimulus_errors_.clear();

  std::vector<Commit> duplicate_reports;
  std::vector<int> order;
  for (size_t i = 0; i < copies_.size(); i++) {
    const FeedCopy& copy = copies_[i];
    results_[i].copy_class =
        classify_copy(config_, copy.feed, copy.frame, copy.line);
    if (results_[i].copy_class.is_trigger) order.push_back(static_cast<int>(i));
  }
  std::set<uint64_t> feed_a_headers;
  for (int index : order) {
    if (copies_[index].feed == 0) feed_a_headers.insert(copies_[index].header_cycle);
  }
  std::stable_sort(order.begin(), order.end(), [&](int a, int b) {
    if (copies_[a].header_cycle != copies_[b].header_cycle) {
      return copies_[a].header_cycle < copies_[b].header_cycle;
    }
    return copies_[a].feed < copies_[b].feed;
  });

  struct Entry {
    uint64_t id = 0;
    int session = 0;
    uint64_t queue_cycle = 0;
    int feed = 0;
    std::vector<int> members;
    int winner = -1;
    uint64_t verdict_cycle = 0;
  };
  struct CloseCall {
    int entry = 0;
    uint64_t when = 0;
  };
  std::vector<CloseCall> close_calls;
  std::vector<Entry> entries;
  std::map<uint64_t, int> open;
  std::map<uint64_t, uint64_t> recorded;

  // an ID leaves the window at the second close after its commit
  auto closes_between = [&](uint64_t after, uint64_t until) {
    size_t count = 0;
    for (uint64_t close : closes) count += close > after && close <= until;
    return count;
  };
  auto expired = [&](uint64_t id, uint64_t when) {
    auto found = recorded.find(id);
    if (found == recorded.end() || closes.empty()) return false;
    uint64_t verdict = found->second;
    bool surely = closes_between(verdict + close_margin, when > close_margin ? when - close_margin : 0) >= 2;
    bool maybe = closes_between(verdict, when + close_margin) >= 2;
    if (surely != maybe) {
      stimulus_errors_.push_back("copy of id " + std::to_string(id) + " at cycle " +
                                 std::to_string(when) + " too near the end of its dedup window");
    }
    return surely;
  };

  for (int index : order) {
    const FeedCopy& copy = copies_[index];
    CopyResult& result = results_[index];
    const CopyClass& cls = result.copy_class;
    uint64_t id = cls.trigger.id;
    uint64_t when = copy.header_cycle;
    uint64_t known = std::max(when, copy.verdict_cycle ? copy.verdict_cycle : copy.end_cycle);
    uint64_t sample = when + sample_delay + (copy.feed == 1 && feed_a_headers.count(when) ? 1 : 0);

    if (expired(id, sample)) {
      recorded.erase(id);
      open.erase(id);
    }
    if (recorded.count(id)) {
      result.fate = CopyFate::kDuplicate;
      auto reported = duplicate_report.find(id);
      if (reported != duplicate_report.end() && cls.is_trigger && cls.good) {
        Commit report;
        report.id = id;
        report.session = cls.trigger.session_byte & (kBuiltSessions - 1);
        report.feed = copy.feed;
        report.copy_index = index;
        report.outcome = reported->second;
        report.queue = {when, when};
        report.verdict_cycle = copy.end_cycle;
        report.fields_cycle = copy.fields_cycle;
        duplicate_reports.push_back(report);
      }
      continue;
    }

    auto found = open.find(id);
    if (found != open.end()) {
      Entry& entry = entries[found->second];
      bool alive = entry.winner >= 0 || when < entry.verdict_cycle + timing.free_min;
      bool freed = entry.winner < 0 && when >= entry.verdict_cycle + timing.free_max;
      if (!alive && !freed) {
        close_calls.push_back({found->second, when});
      }
      if (!freed) {
        bool same_feed = false;
        for (int member : entry.members) {
          same_feed |= copies_[member].feed == copy.feed;
        }
        result.entry_index = found->second;
        if (same_feed) {
          result.fate = CopyFate::kSameFeedDrop;
          continue;
        }
        entry.members.push_back(index);
        if (cls.good) {
          entry.winner = index;
          recorded[id] = known;
        } else {
          entry.verdict_cycle = std::max(entry.verdict_cycle, known);
        }
        continue;
      }
      open.erase(found);
    }

    Entry entry;
    entry.id = id;
    entry.session = cls.trigger.session_byte & (kBuiltSessions - 1);
    entry.queue_cycle = when;
    entry.feed = copy.feed;
    entry.members.push_back(index);
    entry.verdict_cycle = known;
    if (cls.good) {
      entry.winner = index;
      recorded[id] = known;
    }
    result.entry_index = static_cast<int>(entries.size());
    open[id] = result.entry_index;
    entries.push_back(entry);
  }

  // fates and commits
  entries_without_outcome_ = 0;
  for (size_t e = 0; e < entries.size(); e++) {
    const Entry& entry = entries[e];
    for (int member : entry.members) {
      CopyResult& result = results_[member];
      if (member == entry.winner) {
        result.fate = CopyFate::kWinner;
      } else if (!result.copy_class.good) {
        result.fate = CopyFate::kBad;
      } else {
        result.fate = CopyFate::kLoser;
      }
    }
    if (entry.winner < 0) {
      entries_without_outcome_++;
      continue;
    }
    const FeedCopy& copy = copies_[entry.winner];
    const CopyClass& cls = results_[entry.winner].copy_class;
    Commit commit;
    commit.id = entry.id;
    // a takeover copy is sent on its own session
    commit.session = cls.trigger.session_byte & (kBuiltSessions - 1);
    commit.feed = copy.feed;
    commit.copy_index = entry.winner;
    commit.queue = {entry.queue_cycle, entry.queue_cycle};
    const FeedCopy& first = copies_[entry.members.front()];
    if (entry.winner != entry.members.front() && commit.session != entry.session) {
      commit.queue = takeover_join(first, copy);
    }
    commit.verdict_cycle = copy.end_cycle;
    commit.fields_cycle = copy.fields_cycle;
    if (cls.malformed) {
      commit.outcome = Outcome::kMalformed;
    } else {
      commit.payload = order_payload(cls.trigger, commit.outcome);
    }
    Outcome removed = removal_outcome(entry.queue_cycle, copy.header_cycle, commit.session);
    commit.outcome = first_outcome(commit.outcome, removed);
    auto overridden = outcome_override.find(commit.id);
    if (overridden != outcome_override.end()) {
      commit.outcome = first_outcome(commit.outcome, overridden->second);
    }
    if (commit.outcome != Outcome::kSent) commit.payload.clear();
    commits_.push_back(commit);
  }
  commits_.insert(commits_.end(), duplicate_reports.begin(), duplicate_reports.end());

  // a copy near its entry's free point may join it or start a new one, which
  // only matters if another entry of the session was queued in between
  for (const CloseCall& call : close_calls) {
    const Entry& entry = entries[call.entry];
    for (const Entry& other : entries) {
      if (other.winner >= 0 && other.session == entry.session &&
          other.queue_cycle > entry.queue_cycle && other.queue_cycle <= call.when) {
        stimulus_errors_.push_back("copy of id " + std::to_string(entry.id) +
                                   " near its entry's free point at cycle " +
                                   std::to_string(call.when));
        break;
      }
    }
  }

  std::stable_sort(commits_.begin(), commits_.end(),
                   [](const Commit& a, const Commit& b) {
                     if (a.queue.earliest != b.queue.earliest) {
                       return a.queue.earliest < b.queue.earliest;
                     }
                     return a.feed < b.feed;
                   });
}

Bytes build_order_frame(const BlockConfig& config, const OrderFields& fields) {
  const SessionConfig& session = config.sessions[fields.session];
  const PortConfig& port = config.ports[session.port];
  Packet packet;
  packet.eth.destination = port.next_hop_mac;
  packet.eth.source = port.local_mac;
  packet.eth.vlan = port.vlan_enable;
  packet.eth.tci =
      static_cast<uint16_t>((port.vlan_pcp << 13) | (port.vlan_id & 0x0FFF));
  packet.ip.tos = 0;
  packet.ip.identification = 0;
  packet.ip.flags_fragment = 0x4000;
  packet.ip.ttl = config.ip_ttl;
  packet.ip.protocol = kProtocolTcp;
  packet.ip.source = port.local_ip;
  packet.ip.destination = session.remote_ip;
  packet.tcp.source_port = session.local_port;
  packet.tcp.destination_port = session.remote_port;
  packet.tcp.seq = fields.seq;
  packet.tcp.ack = fields.ack;
  packet.tcp.flags = fields.flags;
  packet.tcp.window = fields.window;
  packet.payload = fields.payload;
  return build_frame(packet);
}

SessionModel::SessionModel(const SessionConfig& config)
    : snd_una(config.snd_una),
      snd_nxt(config.snd_nxt),
      snd_wnd(static_cast<uint32_t>(config.snd_wnd_raw) << config.snd_wscale),
      snd_wl1(config.rcv_nxt - 1),
      snd_wl2(config.snd_una),
      snd_wscale(config.snd_wscale),
      rcv_nxt(config.rcv_nxt),
      rcv_window(static_cast<uint32_t>(config.rcv_wnd_raw) << config.rcv_wscale) {}

SegmentAction SessionModel::receive(const TcpFields& tcp,
                                    const Bytes& payload) {
  SegmentAction action;
  if (halted) {
    action.dropped = true;
    return action;
  }

  // reset, synchronize, no acknowledgment
  if (tcp.flags & kTcpRst) {
    action.dropped = true;
    if (seq_le(rcv_nxt, tcp.seq) && seq_lt(tcp.seq, rcv_nxt + rcv_window)) {
      halted = true;
      action.event = SessionEvent::kRst;
    }
    return action;
  }
  if (tcp.flags & kTcpSyn) {
    halted = true;
    action.dropped = true;
    action.event = SessionEvent::kSyn;
    return action;
  }
  if (!(tcp.flags & kTcpAck)) {
    action.dropped = true;
    return action;
  }

  // acknowledgment
  if (seq_lt(snd_nxt, tcp.ack)) {
    action.ack_ahead = true;
    action.dropped = true;
    return action;
  }
  if (seq_le(snd_una, tcp.ack)) {
    uint32_t window = static_cast<uint32_t>(tcp.window) << snd_wscale;
    bool duplicate = payload.empty() && !(tcp.flags & kTcpFin) &&
                     tcp.ack == snd_una && window == snd_wnd && snd_una != snd_nxt;
    duplicate_acks += duplicate;

    // RFC 9293 window update, where an overtaken update never moves the
    // right edge back and an advance without an update keeps the edge
    uint32_t edge = snd_una + snd_wnd;
    uint32_t offered = tcp.ack + window;
    bool newer = seq_lt(snd_wl1, tcp.seq) ||
                 (snd_wl1 == tcp.seq && seq_le(snd_wl2, tcp.ack));
    bool overtaken = snd_wl1 == tcp.seq && snd_wl2 == tcp.ack && seq_lt(offered, edge);
    if (seq_lt(snd_una, tcp.ack)) {
      snd_una = tcp.ack;
      action.snd_una_moved = true;
    }
    if (newer && !overtaken) {
      action.window_back = seq_lt(offered, edge);
      window_back += action.window_back;
      snd_wnd = window;
      snd_wl1 = tcp.seq;
      snd_wl2 = tcp.ack;
    } else {
      snd_wnd = seq_lt(snd_una, edge) ? edge - snd_una : 0;
    }
  }

  // payload and FIN at rcv_nxt
  bool fin = tcp.flags & kTcpFin;
  if (payload.empty() && !fin) return action;
  uint32_t end = tcp.seq + static_cast<uint32_t>(payload.size());
  bool in_order = !payload.empty() && seq_le(tcp.seq, rcv_nxt) && seq_lt(rcv_nxt, end);
  if (in_order) {
    uint32_t trim = rcv_nxt - tcp.seq;
    action.accepted = true;
    action.trimmed = trim != 0;
    action.delivered_seq = rcv_nxt;
    action.delivered.assign(payload.begin() + trim, payload.end());
    rcv_nxt = end;
  }
  if (fin && end == rcv_nxt) {
    rcv_nxt++;
    closing = true;
    action.event = SessionEvent::kFin;
    return action;
  }
  if (!in_order) {
    action.out_of_order = true;
    action.duplicate_ack = true;
    action.dropped = true;
  }
  return action;
}

const uint64_t kBloomRows[4][15] = {
    {0xb84bf8a9df3300b8ull, 0x98aed7176197fadeull, 0x873260b9c8f0b40aull, 0x21f59bd159d8ec20ull, 0x97b7a305a150d124ull, 0x57db3efe963397ccull, 0x6a83f937c6d5bfb7ull, 0xf781dbf872b1410aull, 0x4fd98ab5822d7de7ull, 0xf7cef3b958980f0eull, 0xb1dcfcf3a0c2d72bull, 0x6d0ca95ce49717f0ull, 0x621473183c3efd07ull, 0x2c1729c8bdbc3f04ull, 0x01f9f0f59bcc92c9ull},
    {0xe7b14cb3b0f26d6eull, 0x9924ad71622d70f8ull, 0x88c5736fd5cbc8a2ull, 0xcbdc2919ff3c8ceeull, 0xd387f34c57ea7b53ull, 0xc7e9535b9a7bbc5bull, 0xadb103ce47464531ull, 0x168a96b53486d2e4ull, 0xc0c7336c8939f83eull, 0x4502e5020947e409ull, 0x92ce5b22e61c5188ull, 0x13cf98e88a9d4323ull, 0x09da14a28364ef14ull, 0xd97424f54606cdaaull, 0xb52c23f9b22cfb16ull},
    {0xd5e3d64ab12a5786ull, 0x5a4cf932ea44e114ull, 0xa8a58222eef06adfull, 0x7da881926451888aull, 0xff379a2b75332d5dull, 0x39c89bb02a368544ull, 0x8cad834641d1a057ull, 0x98bf14c0b890e856ull, 0xbbb3dfe9a3a51267ull, 0xe80fc3c20ee39550ull, 0x41cf9048c403a805ull, 0xb5e27f9da258b547ull, 0x74164230086c22c9ull, 0x156ad7f76db2ba06ull, 0x2133e83be84f233full},
    {0xddbc744182a30b5bull, 0x515f98511bc603dcull, 0xb6aa2c4acec58415ull, 0xe864855ed6c6f567ull, 0x1e1c31800e59da76ull, 0xc119536359e200dfull, 0x982475395494bde0ull, 0x78b576086cc1b06dull, 0xc4e0e12e635feffeull, 0xf1fd88b053bf2d79ull, 0x1949aae81154e094ull, 0xb1484714c497b01cull, 0x1be680f027706c17ull, 0x9b0625df6bf35b48ull, 0xe6599a9863af129dull},
};

const uint64_t kExactRows[2][11] = {
    {0x110b653641be612dull, 0xaca12d2a1a3fbe8full, 0xd84399ff332f16aaull, 0x09414262e4260862ull, 0xa8abea76094e6081ull, 0x4307761b7828e191ull, 0xa148825fb5ab54faull, 0xe49906d70e565678ull, 0x8dceaa444f9c57b2ull, 0x5cbe5bec165ea0fcull, 0x8ccd660ac1069245ull},
    {0x2b816a9eb2917004ull, 0xb210f82ad8f7d26eull, 0x5f6d9f8bd55cae5dull, 0x0b768b35381a8f8cull, 0xa3180a2beee9848eull, 0xebafd62ade84ececull, 0x520dbbbfdf32c78eull, 0x3a71505ace1c52b4ull, 0xa2153607ad7b8d9eull, 0x4d4e4ae40ca0370dull, 0x79065abaa2042fefull},
};

uint32_t h3_hash(const uint64_t* rows, int bits, uint64_t id) {
  uint32_t hash = 0;
  for (int j = 0; j < bits; j++) {
    hash |= static_cast<uint32_t>(__builtin_parityll(id & rows[j])) << j;
  }
  return hash;
}

uint32_t bloom_hash(int partition, uint64_t id) {
  return h3_hash(kBloomRows[partition], kBloomHashBits, id);
}

uint32_t exact_hash(int bank, uint64_t id) {
  return h3_hash(kExactRows[bank], kExactHashBits, id);
}

std::vector<uint64_t> gf2_null_space(std::vector<uint64_t> rows) {
  // reduced row echelon form
  std::vector<int> pivots;
  size_t rank = 0;
  for (int column = 63; column >= 0 && rank < rows.size(); column--) {
    uint64_t bit = 1ull << column;
    size_t found = rank;
    while (found < rows.size() && !(rows[found] & bit)) found++;
    if (found == rows.size()) continue;
    std::swap(rows[rank], rows[found]);
    for (size_t i = 0; i < rows.size(); i++) {
      if (i != rank && (rows[i] & bit)) rows[i] ^= rows[rank];
    }
    pivots.push_back(column);
    rank++;
  }

  // one vector per free column
  uint64_t pivot_mask = 0;
  for (int column : pivots) pivot_mask |= 1ull << column;
  std::vector<uint64_t> basis;
  for (int column = 0; column < 64; column++) {
    uint64_t bit = 1ull << column;
    if (pivot_mask & bit) continue;
    uint64_t vector = bit;
    for (size_t i = 0; i < rank; i++) {
      if (rows[i] & bit) vector |= 1ull << pivots[i];
    }
    basis.push_back(vector);
  }
  return basis;
}

bool DedupTables::bloom_hit(uint64_t id) const {
  for (const auto& set : bloom_) {
    bool present = true;
    for (int k = 0; k < kBloomHashes; k++) present &= set.count({k, bloom_hash(k, id)}) != 0;
    if (present) return true;
  }
  return false;
}

int DedupTables::free_ways(const Bucket& bucket) const {
  int count = 0;
  for (const Way& way : bucket.ways) count += !(way.valid && live(way.tag));
  return count;
}

ExactResult DedupTables::lookup(uint64_t id) const {
  bool marked = false;
  bool full = true;
  for (int b = 0; b < kExactBanks; b++) {
    auto found = banks_[b].find(exact_hash(b, id));
    if (found == banks_[b].end()) {
      full = false;
      continue;
    }
    const Bucket& bucket = found->second;
    for (const Way& way : bucket.ways) {
      if (way.valid && live(way.tag) && way.id == id) return ExactResult::kDuplicate;
    }
    marked |= bucket.marked && live(bucket.mark_tag);
    full &= free_ways(bucket) == 0;
  }
  if (marked) return ExactResult::kPossibleDuplicate;
  return full ? ExactResult::kFull : ExactResult::kNew;
}

bool DedupTables::insert(uint64_t id) {
  for (int k = 0; k < kBloomHashes; k++) bloom_[0].insert({k, bloom_hash(k, id)});
  Bucket* buckets[kExactBanks];
  int free[kExactBanks];
  for (int b = 0; b < kExactBanks; b++) {
    buckets[b] = &banks_[b][exact_hash(b, id)];
    free[b] = free_ways(*buckets[b]);
  }
  if (free[0] == 0 && free[1] == 0) {
    for (Bucket* bucket : buckets) {
      bucket->marked = true;
      bucket->mark_tag = tag_;
    }
    return false;
  }
  Bucket& bucket = *buckets[free[1] > free[0] ? 1 : 0];
  for (Way& way : bucket.ways) {
    if (way.valid && live(way.tag)) continue;
    way = {true, tag_, id};
    break;
  }
  return true;
}

void DedupTables::close() {
  bloom_[1] = bloom_[0];
  bloom_[0].clear();
  tag_ = (tag_ + 1) & 3;
}

int find_session(const BlockConfig& config, int port, const Packet& packet) {
  for (int s = 0; s < kNumSessions; s++) {
    const SessionConfig& session = config.sessions[s];
    if (session.installed && session.port == port &&
        packet.ip.destination == config.ports[port].local_ip &&
        packet.ip.source == session.remote_ip &&
        packet.tcp.destination_port == session.local_port &&
        packet.tcp.source_port == session.remote_port) {
      return s;
    }
  }
  return -1;
}

bool order_frame_good(bool fcs_ok, size_t frame_bytes, const LineFlags& line) {
  return fcs_ok && !line.error_char && !line.truncated && !line.never_ends && !line.bad_preamble &&
         frame_bytes >= kMinFrameBytes && frame_bytes <= kOrderMaxFrameBytes;
}

size_t raw_store_kept(const std::vector<size_t>& lengths) {
  size_t words = 0;
  size_t kept = 0;
  for (size_t length : lengths) {
    words += (length + 3) / 4;
    if (kept == kRawStoreFrames || words > kRawStoreWords) break;
    kept++;
  }
  return kept;
}

size_t rx_buffer_taken(const std::vector<size_t>& frame_lengths, size_t held_words) {
  size_t words = held_words;
  size_t taken = 0;
  for (size_t length : frame_lengths) {
    if (taken == kRxWaitFrames || words > kRxAdmitWords) continue;
    words += (length + 3) / 4;
    taken++;
  }
  return taken;
}

std::vector<bool> rx_buffer_admits(const std::vector<size_t>& frame_lengths,
                                   const std::vector<bool>& good, size_t held_words) {
  std::vector<bool> admitted;
  size_t words = held_words;
  size_t taken = 0;
  for (size_t i = 0; i < frame_lengths.size(); i++) {
    bool admit = taken < kRxWaitFrames && words <= kRxAdmitWords;
    admitted.push_back(admit);
    if (!admit || !good[i]) continue;
    words += (frame_lengths[i] + 3) / 4;
    taken++;
  }
  return admitted;
}

}  // namespace gsk
