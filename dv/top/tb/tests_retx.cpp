#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;
using gsk::seq_le;
using gsk::seq_lt;

namespace {

constexpr uint64_t kTick = 1024;
// a resend waits for the frame on the wire and its header, a probe only for the frame
constexpr uint64_t kResendSlack = 400;
constexpr uint64_t kProbeSlack = 200;
// session events pass through the host receive FIFO
constexpr uint64_t kEventSlack = 600;
constexpr int kEventRtoHalt = 3;
constexpr int kEventRemoved = 4;
constexpr int kEventFin = 1;
constexpr int kTcpTxDupAck = 3;
constexpr int kPortRxAckAhead = 16;
constexpr int kIrqCommandDone = 1 << 1;

const std::vector<std::string> kLossFlags = {
    "tcp.analysis.retransmission",
    "tcp.analysis.fast_retransmission",
    "tcp.analysis.spurious_retransmission",
    "tcp.analysis.out_of_order",
    "tcp.analysis.lost_segment",
    "tcp.analysis.ack_lost_segment",
    "tcp.analysis.duplicate_ack",
    "tcp.analysis.window_update",
    "tcp.analysis.window_full",
    "tcp.analysis.zero_window",
    "tcp.analysis.zero_window_probe",
    "tcp.analysis.zero_window_probe_ack",
    "tcp.analysis.keep_alive",
    "tcp.analysis.keep_alive_ack",
};

struct WireFrame {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t seq = 0;
  Bytes payload;
  bool resent = false;
};

struct EventSeen {
  int code = 0;
  uint32_t seq = 0;
  uint32_t ack = 0;
  size_t index = 0;
  uint64_t cycle = 0;
};

struct UnackedSeen {
  uint32_t seq = 0;
  Bytes payload;
  size_t index = 0;
};

std::string text(uint64_t value) { return std::to_string(value); }

class Bench {
 public:
  explicit Bench(Env& env) : env(env), test(env) {}

  void watch() {
    env.on_block_frame = [this](int port, const ReceivedFrame& frame) { record(port, frame); };
    test.allowed_flags = kLossFlags;
  }

  ExchangePeer& peer(int session) { return *env.peers[env.config.sessions[session].port]; }
  PeerSession& state(int session) { return peer(session).sessions[session]; }
  gsk::SessionConfig& config(int session) { return env.config.sessions[session]; }

  void retry_settings(int session, int init, int max, int limit) {
    config(session).rto_init = static_cast<uint16_t>(init);
    config(session).rto_max = static_cast<uint16_t>(max);
    config(session).retry_limit = static_cast<uint8_t>(limit);
  }

  void send_order(int session, int tpl, uint64_t gap = 40) {
    test.send_pair(test.random_trigger(session, tpl), 0, {}, {}, true, true, test.feeds_free() + gap);
    orders++;
  }

  bool wait_new_segments(int session, uint64_t count, uint64_t limit) {
    return env.run_until([&] { return originals(session).size() >= count; }, limit,
                         "session " + text(session) + " sending " + text(count) + " segments");
  }

  bool wait_event(int session, int code, uint64_t limit) {
    return env.run_until([&] { return find_event(session, code) != nullptr; }, limit,
                         "session " + text(session) + " event " + text(code));
  }

  std::vector<WireFrame> originals(int session) {
    std::vector<WireFrame> list;
    for (const WireFrame& frame : data[session]) {
      if (!frame.resent) list.push_back(frame);
    }
    return list;
  }

  std::vector<WireFrame> resends(int session, uint64_t from = 0) {
    std::vector<WireFrame> list;
    for (const WireFrame& frame : data[session]) {
      if (frame.resent && frame.start >= from) list.push_back(frame);
    }
    return list;
  }

  // resends closer than a tick belong to one expiry
  std::vector<std::vector<WireFrame>> sweeps(int session) {
    std::vector<std::vector<WireFrame>> list;
    for (const WireFrame& frame : resends(session)) {
      if (list.empty() || frame.start > list.back().back().end + kTick / 2) list.emplace_back();
      list.back().push_back(frame);
    }
    return list;
  }

  std::vector<EventSeen> events(int session) {
    std::vector<EventSeen> list;
    const auto& records = env.host_rx->records;
    for (size_t i = 0; i < records.size(); i++) {
      gsk::HostRecord record = gsk::decode_record(records[i].bytes);
      if (record.type != static_cast<int>(gsk::RecordType::kSessionEvent) || record.source != session) {
        continue;
      }
      list.push_back({static_cast<int>(record.word(0) & 7), record.word(1), record.word(2), i,
                      records[i].first_cycle});
    }
    return list;
  }

  const EventSeen* find_event(int session, int code) {
    event_cache = events(session);
    for (const EventSeen& event : event_cache) {
      if (event.code == code) return &event;
    }
    return nullptr;
  }

  std::vector<UnackedSeen> unacked(int session) {
    std::vector<UnackedSeen> list;
    const auto& records = env.host_rx->records;
    for (size_t i = 0; i < records.size(); i++) {
      gsk::HostRecord record = gsk::decode_record(records[i].bytes);
      if (record.type != static_cast<int>(gsk::RecordType::kUnacked) || record.source != session) {
        continue;
      }
      UnackedSeen seen;
      seen.seq = record.word(0);
      if (record.body.size() >= 4) seen.payload.assign(record.body.begin() + 4, record.body.end());
      seen.index = i;
      list.push_back(seen);
      env.check.expect(record.error.empty() && record.body.size() > 4,
                       "session " + text(session) + ": unacknowledged data record " + text(i) +
                           " malformed: " + record.error);
    }
    return list;
  }

  void expect_between(const std::string& what, uint64_t value, uint64_t low, uint64_t high) {
    env.check.expect(value >= low && value <= high,
                     what + " after " + text(value) + " cycles, expected " + text(low) + " to " +
                         text(high));
  }

  // what the peer reassembled, then what the host was handed, against the
  // model's committed orders and the host segments in queue order
  void expect_stream(int session, const Bytes& handed = {}) {
    std::vector<std::pair<uint64_t, const Bytes*>> joined;
    for (const gsk::Commit& commit : test.dedup->commits()) {
      if (commit.session == session && commit.outcome == gsk::Outcome::kSent) {
        joined.push_back({commit.queue.earliest, &commit.payload});
      }
    }
    for (const HostSegment& segment : test.host_segments) {
      if (segment.session == session) joined.push_back({segment.accept_cycle, &segment.payload});
    }
    std::stable_sort(joined.begin(), joined.end(),
                     [](const auto& a, const auto& b) { return a.first < b.first; });
    Bytes want;
    for (const auto& [cycle, payload] : joined) want.insert(want.end(), payload->begin(), payload->end());
    auto saved = forgotten.find(session);
    Bytes seen = saved != forgotten.end() ? saved->second : state(session).delivered;
    seen.insert(seen.end(), handed.begin(), handed.end());
    env.check.expect(seen == want, "session " + text(session) + ": peer reassembled " +
                                       text(seen.size() - handed.size()) + " bytes and the host got " +
                                       text(handed.size()) + ", committed orders hold " +
                                       text(want.size()) + ", or the bytes differ");
  }

  // a halted or removed session's bytes are checked by the test itself, so
  // the common peer stream check must not see it
  void forget(int session) {
    forgotten[session] = state(session).delivered;
    peer(session).sessions.erase(session);
  }

  // the block's own send state against the wire, once every ACK has arrived
  void expect_readback(int session) {
    uint32_t una = env.read(reg::session_word(session, 1));
    uint32_t nxt = env.read(reg::session_word(session, 2));
    uint32_t wnd = env.read(reg::session_word(session, 3));
    const PeerSession& wire = state(session);
    std::string where = "session " + text(session) + ": ";
    env.check.expect(una == wire.wire_una, where + "R_SND_UNA " + text(una) + ", acknowledged " +
                                               text(wire.wire_una));
    env.check.expect(nxt == wire.wire_nxt, where + "R_SND_NXT " + text(nxt) + ", sent " +
                                               text(wire.wire_nxt));
    env.check.expect(seq_le(una, nxt) && nxt - una <= wnd,
                     where + "snd_una " + text(una) + ", snd_nxt " + text(nxt) + ", snd_wnd " + text(wnd));
  }

  Env& env;
  TopTest test;
  std::map<int, std::vector<WireFrame>> data;
  std::vector<EventSeen> event_cache;
  std::map<int, Bytes> forgotten;
  int orders = 0;

 private:
  void record(int port, const ReceivedFrame& frame) {
    if (frame.error_char) return;
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (!parsed.is_tcp || parsed.packet.payload.empty()) return;
    const gsk::Packet& packet = parsed.packet;
    for (int s = 0; s < gsk::kNumSessions; s++) {
      const gsk::SessionConfig& session = env.config.sessions[s];
      if (!session.installed || session.port != port || packet.ip.destination != session.remote_ip ||
          packet.tcp.source_port != session.local_port ||
          packet.tcp.destination_port != session.remote_port) {
        continue;
      }
      auto& list = data[s];
      uint32_t end = packet.tcp.seq + static_cast<uint32_t>(packet.payload.size());
      auto found = sent_end.find(s);
      bool resent = found != sent_end.end() && seq_lt(packet.tcp.seq, found->second);
      if (!resent) sent_end[s] = end;
      list.push_back({frame.start_cycle, frame.end_cycle, packet.tcp.seq, packet.payload, resent});
      return;
    }
  }

  std::map<int, uint32_t> sent_end;
};

Bytes concat(const std::vector<UnackedSeen>& records) {
  Bytes bytes;
  for (const UnackedSeen& record : records) bytes.insert(bytes.end(), record.payload.begin(), record.payload.end());
  return bytes;
}

// the unacknowledged segments reach the host one record each, in order,
// before the removal is reported
void expect_handoff(Bench& bench, int session, const std::vector<WireFrame>& segments,
                    const EventSeen* removed) {
  Env& env = bench.env;
  std::vector<UnackedSeen> handed = bench.unacked(session);
  std::string where = "session " + text(session) + ": ";
  env.check.expect(handed.size() == segments.size(), where + text(handed.size()) +
                                                         " unacknowledged data records, expected " +
                                                         text(segments.size()));
  for (size_t i = 0; i < std::min(handed.size(), segments.size()); i++) {
    env.check.expect(handed[i].seq == segments[i].seq && handed[i].payload == segments[i].payload,
                     where + "unacknowledged record " + text(i) + " has sequence " + text(handed[i].seq) +
                         " and " + text(handed[i].payload.size()) + " bytes, segment " +
                         text(segments[i].seq) + " has " + text(segments[i].payload.size()));
    if (removed) {
      env.check.expect(handed[i].index < removed->index,
                       where + "unacknowledged record " + text(i) + " after SEV_REMOVED");
    }
  }
}

void expect_removed_state(Bench& bench, int session, uint32_t una, uint32_t nxt) {
  Env& env = bench.env;
  std::string where = "session " + text(session) + ": ";
  const EventSeen* removed = bench.find_event(session, kEventRemoved);
  if (!removed) {
    env.check.fail(where + "no SEV_REMOVED");
    return;
  }
  // later peer frames of the session are forwarded raw
  bench.test.removed_at[session] = removed->cycle;
  env.check.expect(removed->seq == una && removed->ack == nxt,
                   where + "SEV_REMOVED carries " + text(removed->seq) + " and " + text(removed->ack) +
                       ", expected snd_una " + text(una) + " and snd_nxt " + text(nxt));
  env.check.expect((env.read(reg::session_word(session, 0)) & 1) == 0, where + "still installed after SEV_REMOVED");
  env.check.expect(env.read(reg::session_word(session, 1)) == una, where + "final R_SND_UNA");
  env.check.expect(env.read(reg::session_word(session, 2)) == nxt, where + "final R_SND_NXT");
  env.check.expect((env.read(reg::kIrqStatus) & kIrqCommandDone) != 0, where + "IRQ_STATUS.CMD_DONE not set");
  env.check.expect((env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0, where + "CMD_BUSY after the removal");
  env.write(reg::kIrqStatus, kIrqCommandDone);
}

uint32_t stream_end(const std::vector<WireFrame>& segments) {
  const WireFrame& last = segments.back();
  return last.seq + static_cast<uint32_t>(last.payload.size());
}

}  // namespace

bool tc_retx_rto_halt(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  int other = test.sessions[1];
  bench.retry_settings(victim, 2, 6, 3);
  if (!test.bring_up()) return false;
  bench.watch();
  bench.peer(victim).drop_segment_if = [victim](const SegmentSeen& seen) { return seen.session == victim; };

  for (int tpl : {1, 2, 4}) bench.send_order(victim, tpl, 4);
  bench.send_order(other, 2);
  if (!bench.wait_new_segments(victim, 3, 20000)) return false;
  bench.wait_event(victim, kEventRtoHalt, 40 * kTick);
  env.run(4 * kTick);

  // backoff 2, 4, 6 and 6 ticks, the last expiry halts
  std::vector<WireFrame> sent = bench.originals(victim);
  auto sweeps = bench.sweeps(victim);
  env.check.expect(sweeps.size() == 3, "session " + text(victim) + ": " + text(sweeps.size()) +
                                           " resend sweeps before the halt, RETRY_LIMIT is 3");
  const uint64_t ticks[] = {2, 4, 6, 6};
  uint64_t previous = sent[0].end;
  for (size_t k = 0; k < sweeps.size() && k < 3; k++) {
    std::vector<uint32_t> seqs;
    for (const WireFrame& frame : sweeps[k]) seqs.push_back(frame.seq);
    env.check.expect(seqs.size() == 3 && seqs[0] == sent[0].seq && seqs[1] == sent[1].seq &&
                         seqs[2] == sent[2].seq,
                     "sweep " + text(k) + " does not resend the three segments once in sequence order");
    uint64_t low = ticks[k] * kTick - (k == 0 ? 0 : kResendSlack);
    bench.expect_between("sweep " + text(k), sweeps[k][0].start - previous, low,
                         (ticks[k] + 1) * kTick + kResendSlack);
    previous = sweeps[k][0].start;
  }
  const EventSeen* halt = bench.find_event(victim, kEventRtoHalt);
  uint32_t una = bench.config(victim).snd_una;
  uint32_t nxt = stream_end(sent);
  if (halt) {
    EventSeen copy = *halt;
    if (sweeps.size() == 3) {
      bench.expect_between("SEV_RTO_HALT", copy.cycle - previous, 6 * kTick - kResendSlack,
                           7 * kTick + kEventSlack);
    }
    env.check.expect(copy.seq == una && copy.ack == nxt, "SEV_RTO_HALT carries " + text(copy.seq) + " and " +
                                                             text(copy.ack));
    env.check.expect(bench.resends(victim, copy.cycle + 100).empty(), "resends after SEV_RTO_HALT");
  } else {
    env.check.fail("session " + text(victim) + ": no SEV_RTO_HALT");
  }

  // remove hands the unacknowledged bytes to the host
  test.driver.expect_ok(test.driver.session_command(victim, 1), "remove of the halted session");
  bench.wait_event(victim, kEventRemoved, 20000);
  const EventSeen* removed = bench.find_event(victim, kEventRemoved);
  EventSeen removed_copy = removed ? *removed : EventSeen{};
  expect_handoff(bench, victim, sent, removed ? &removed_copy : nullptr);
  expect_removed_state(bench, victim, una, nxt);
  test.expected_events[victim] = {{kEventRtoHalt, 0}, {kEventRemoved, 0}};

  bench.forget(victim);
  for (int i = 0; i < 6; i++) bench.send_order(other, i % 5);
  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim, concat(bench.unacked(victim)));
  bench.expect_stream(other);
  bench.expect_readback(other);
  return ok && env.check.failures.empty();
}

bool tc_retx_rto_timing(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  // the first segment uses every retry, so a count that is not reset halts later
  bench.retry_settings(victim, 3, 10, 4);
  if (!test.bring_up()) return false;
  bench.watch();
  std::map<uint32_t, int> losses;
  std::map<uint32_t, int> seen;
  bench.peer(victim).drop_segment_if = [&](const SegmentSeen& segment) {
    return segment.session == victim && seen[segment.seq]++ < losses[segment.seq];
  };
  auto next_seq = [&] { return bench.state(victim).wire_nxt; };

  // one segment lost four times: 3, 6, 10 and 10 ticks
  losses[next_seq()] = 4;
  bench.send_order(victim, 0);
  if (!bench.wait_new_segments(victim, 1, 20000)) return false;
  env.run_until([&] { return bench.state(victim).rcv_nxt == next_seq(); }, 40 * kTick, "backoff delivery");
  env.run(12 * kTick);
  WireFrame first = bench.originals(victim)[0];
  std::vector<WireFrame> again = bench.resends(victim);
  env.check.expect(again.size() == 4, text(again.size()) + " resends of a segment lost four times");
  const uint64_t backoff[] = {3, 6, 10, 10};
  uint64_t previous = first.end;
  for (size_t k = 0; k < again.size() && k < 4; k++) {
    uint64_t low = backoff[k] * kTick - (k == 0 ? 0 : kResendSlack);
    bench.expect_between("resend " + text(k), again[k].start - previous, low,
                         (backoff[k] + 1) * kTick + kResendSlack);
    previous = again[k].start;
  }

  // after an advance the timeout is back at RTO_INIT
  size_t resent_before = bench.resends(victim).size();
  losses[next_seq()] = 1;
  bench.send_order(victim, 1);
  if (!bench.wait_new_segments(victim, 2, 20000)) return false;
  env.run_until([&] { return bench.state(victim).rcv_nxt == next_seq(); }, 20 * kTick, "second delivery");
  std::vector<WireFrame> later = bench.resends(victim);
  if (later.size() == resent_before + 1) {
    bench.expect_between("resend after an advance", later.back().start - bench.originals(victim)[1].end,
                         3 * kTick, 4 * kTick + kResendSlack);
  } else {
    env.check.fail(text(later.size() - resent_before) + " resends of a segment lost once");
  }

  // an ACK that leaves data outstanding restarts the timer at RTO_INIT
  uint32_t first_seq = next_seq();
  losses[first_seq] = 1;
  bench.send_order(victim, 2, 4);
  if (!bench.wait_new_segments(victim, 3, 20000)) return false;
  uint32_t second_seq = next_seq();
  losses[second_seq] = 2;
  bench.send_order(victim, 2, 4);
  if (!bench.wait_new_segments(victim, 4, 20000)) return false;
  env.run_until([&] { return bench.state(victim).rcv_nxt == next_seq(); }, 30 * kTick, "third delivery");
  std::vector<WireFrame> tail;
  for (const WireFrame& frame : bench.resends(victim)) {
    if (frame.seq == second_seq) tail.push_back(frame);
  }
  // the ACK of the first segment's resend, which leaves the second outstanding
  uint64_t first_resent = 0;
  for (const WireFrame& frame : bench.resends(victim)) {
    if (frame.seq == first_seq && first_resent == 0) first_resent = frame.start;
  }
  uint64_t advance = 0;
  for (const ScheduledFrame& frame : env.peer_frames[bench.config(victim).port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (parsed.is_tcp && parsed.packet.tcp.ack == second_seq && first_resent != 0 &&
        frame.start_cycle > first_resent && advance == 0) {
      advance = frame.end_cycle;
    }
  }
  if (tail.size() == 2 && advance != 0) {
    bench.expect_between("resend after a partial advance", tail[1].start - advance, 3 * kTick,
                         4 * kTick + kResendSlack);
  } else {
    env.check.fail("the second segment was resent " + text(tail.size()) +
                   " times, or the first was never acknowledged alone");
  }

  env.check.expect(bench.find_event(victim, kEventRtoHalt) == nullptr,
                   "SEV_RTO_HALT although every advance returns the retry count to zero");

  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim);
  bench.expect_readback(victim);
  return ok && env.check.failures.empty();
}

bool tc_retx_fast(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  // the timeout stays far away, so every resend here is a fast retransmit
  bench.retry_settings(victim, 100, 200, 8);
  bench.config(victim).snd_wnd_raw = 0x8000;
  if (!test.bring_up()) return false;
  bench.watch();
  ExchangePeer& peer = bench.peer(victim);
  PeerSession& state = bench.state(victim);
  int port = bench.config(victim).port;
  uint32_t lost_seq = 0;
  bool lose = false;
  bool lose_acks = false;
  peer.drop_segment_if = [&](const SegmentSeen& segment) {
    return lose && segment.session == victim && !segment.resent && segment.seq == lost_seq;
  };
  peer.drop_ack_if = [&](int session) { return lose_acks && session == victim; };
  auto burst = [&](int count) {
    lost_seq = state.wire_nxt;
    lose = true;
    size_t before = bench.originals(victim).size();
    for (int i = 0; i < count; i++) bench.send_order(victim, 1, 4);
    bench.wait_new_segments(victim, before + count, 30000);
  };
  auto resends_of = [&](uint32_t seq, uint64_t from) {
    uint64_t count = 0;
    for (const WireFrame& frame : bench.resends(victim, from)) count += frame.seq == seq;
    return count;
  };
  auto delivered = [&](const std::string& what) {
    return env.run_until([&] { return state.rcv_nxt == state.wire_nxt; }, 20000, what);
  };

  // the first segment of a burst lost, the peer's duplicates resend it once
  uint64_t phase = env.cycle;
  burst(6);
  delivered("fast retransmit of a lost first segment");
  uint64_t third = 0;
  int duplicates = 0;
  for (const ScheduledFrame& frame : env.peer_frames[port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (frame.start_cycle < phase || !parsed.is_tcp || !parsed.packet.payload.empty() ||
        parsed.packet.tcp.ack != lost_seq || gsk::find_session(env.config, port, parsed.packet) != victim) {
      continue;
    }
    if (++duplicates == 3) third = frame.end_cycle;
  }
  env.check.expect(duplicates >= 3, "only " + text(duplicates) + " duplicate ACKs from the peer");
  env.check.expect(resends_of(lost_seq, phase) == 1,
                   text(resends_of(lost_seq, phase)) + " resends after " + text(duplicates) + " duplicate ACKs");
  std::vector<WireFrame> fast = bench.resends(victim, phase);
  if (!fast.empty() && third != 0) {
    env.check.expect(fast[0].start > third && fast[0].start < third + 3000,
                     "fast retransmit at cycle " + text(fast[0].start) + ", third duplicate ACK at " +
                         text(third));
  }

  // a storm of ten duplicates resends once
  phase = env.cycle;
  lose_acks = true;
  burst(4);
  env.run(300);
  env.check.expect(resends_of(lost_seq, phase) == 0, "resend with every duplicate ACK lost");
  lose_acks = false;
  peer.ack_storm(victim, 10);
  delivered("fast retransmit after an ACK storm");
  env.run(2000);
  env.check.expect(resends_of(lost_seq, phase) == 1,
                   text(resends_of(lost_seq, phase)) + " resends after a storm of ten duplicate ACKs");

  // window updates and data-bearing ACKs are not duplicates
  phase = env.cycle;
  lose_acks = true;
  burst(3);
  env.run(300);
  for (int i = 0; i < 4; i++) {
    state.window_raw = static_cast<uint16_t>(state.window_raw + 1);
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = state.rcv_nxt;
    tcp.flags = gsk::kTcpAck;
    tcp.window = state.window_raw;
    peer.send_segment(victim, tcp, {});
    env.run(200);
  }
  for (int i = 0; i < 4; i++) {
    Bytes message(16 + 8 * i);
    for (uint8_t& byte : message) byte = static_cast<uint8_t>(env.random());
    peer.send_data(victim, message);
    env.run(300);
  }
  env.run(15000);
  env.check.expect(resends_of(lost_seq, phase) == 0,
                   text(resends_of(lost_seq, phase)) + " resends after window updates and data-bearing ACKs");
  lose_acks = false;
  peer.ack_storm(victim, 3);
  delivered("fast retransmit after three duplicates");
  env.check.expect(resends_of(lost_seq, phase) == 1, "no resend on the third duplicate after non-duplicates");

  // an acknowledgment of data never sent is dropped, answered and counted
  env.drain(20000);
  uint32_t una = env.read(reg::session_word(victim, 1));
  uint32_t ahead_tx = env.read(reg::tcp_tx_counter(reg::kTcpTxAckAhead));
  uint32_t ahead_rx = env.read(reg::port_rx_counter(port, kPortRxAckAhead));
  uint32_t dup_before = env.read(reg::tcp_tx_counter(kTcpTxDupAck));
  peer.send_ack_ahead(victim, 5000);
  env.run(2000);
  env.check.expect(env.read(reg::tcp_tx_counter(reg::kTcpTxAckAhead)) == ahead_tx + 1, "CST_ACK_AHEAD did not count");
  env.check.expect(env.read(reg::port_rx_counter(port, kPortRxAckAhead)) == ahead_rx + 1,
                   "RST_ACK_AHEAD did not count");
  env.check.expect(env.read(reg::session_word(victim, 1)) == una, "snd_una moved on an ACK ahead of snd_nxt");
  env.check.expect(env.read(reg::tcp_tx_counter(kTcpTxDupAck)) == dup_before, "an ACK ahead counted as duplicate");

  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim);
  bench.expect_readback(victim);
  return ok && env.check.failures.empty();
}

// the window closes at a held right edge, probes carry snd_una - 1 and are
// answered with the window, and the head issues once the window opens
bool persist_case(Env& env, bool zero_window) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  bench.retry_settings(victim, 2, 8, 8);
  // an unscaled window, so the held edge is advertised exactly
  bench.config(victim).snd_wscale = 0;
  bench.config(victim).snd_wnd_raw = zero_window ? 64 : 42;
  if (!test.bring_up()) return false;
  bench.watch();
  ExchangePeer& peer = bench.peer(victim);
  PeerSession& state = bench.state(victim);
  state.hold_edge = true;
  int port = bench.config(victim).port;

  int fitting = zero_window ? 2 : 1;
  for (int i = 0; i <= fitting; i++) bench.send_order(victim, 1, 4);
  if (!bench.wait_new_segments(victim, fitting, 20000)) return false;
  env.run_until([&] { return state.wire_una == state.wire_nxt; }, 20000, "ACK of the fitting orders");
  uint64_t closed = 0;
  for (const ScheduledFrame& frame : env.peer_frames[port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (parsed.is_tcp && parsed.packet.tcp.ack == state.wire_nxt && closed == 0) closed = frame.end_cycle;
  }

  size_t wanted = zero_window ? 4 : 2;
  const uint64_t backoff[] = {2, 4, 8, 8};
  uint64_t reopen = 0;
  env.run_until(
      [&] {
        if (!zero_window && state.probes.size() == 1 && reopen == 0) {
          // reopened past the head segment, and that update is lost
          peer.open_window(victim, 200, false);
          reopen = env.cycle;
        }
        return state.probes.size() >= wanted;
      },
      30 * kTick, "persist probes");
  env.check.expect(bench.originals(victim).size() == static_cast<size_t>(fitting),
                   "the head segment left before the window opened");
  uint64_t previous = closed;
  for (size_t k = 0; k < state.probes.size() && k < wanted; k++) {
    const ProbeSeen& probe = state.probes[k];
    env.check.expect(probe.seq == state.wire_una - 1, "probe " + text(k) + " carries " + text(probe.seq) +
                                                          ", snd_una - 1 is " + text(state.wire_una - 1));
    uint64_t low = backoff[k] * kTick - (k == 0 ? 0 : kProbeSlack);
    bench.expect_between("probe " + text(k), probe.start_cycle - previous, low,
                         (backoff[k] + 1) * kTick + kProbeSlack);
    previous = probe.start_cycle;
  }

  uint64_t opened = 0;
  if (zero_window) {
    peer.open_window(victim, 1000);
    opened = env.cycle;
  } else if (state.probes.size() >= 2) {
    opened = state.probes[1].start_cycle;
  }
  bench.wait_new_segments(victim, fitting + 1, 3 * kTick);
  std::vector<WireFrame> sent = bench.originals(victim);
  if (sent.size() > static_cast<size_t>(fitting) && opened != 0) {
    env.check.expect(sent[fitting].start > opened && sent[fitting].start < opened + 2000,
                     "head segment at cycle " + text(sent[fitting].start) + ", window known open at " +
                         text(opened));
  }
  size_t probes = state.probes.size();
  env.run(10 * kTick);
  env.check.expect(state.probes.size() == probes, "probes after the window opened");
  if (!zero_window) {
    peer.open_window(victim, 1000);
    env.run(500);
  }

  for (int i = 0; i < 4; i++) bench.send_order(victim, i % 5);
  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim);
  bench.expect_readback(victim);
  return ok && env.check.failures.empty();
}

bool tc_persist_zero_window(Env& env) { return persist_case(env, true); }

bool tc_model_short_window_persist(Env& env) { return persist_case(env, false); }

bool tc_model_close_drain(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(4);
  env.config.speculation = true;
  int drained = test.sessions[0];
  int finished = test.sessions[1];
  int silent = test.sessions[2];
  bench.retry_settings(drained, 2, 4, 6);
  bench.retry_settings(finished, 2, 4, 6);
  bench.retry_settings(silent, 2, 4, 2);
  if (!test.bring_up()) return false;
  bench.watch();
  // one rule for both ports: the first copies of two sessions are lost, the
  // third session loses everything
  for (auto& peer : env.peers) {
    peer->drop_segment_if = [=](const SegmentSeen& seen) {
      return ((seen.session == drained || seen.session == finished) && !seen.resent) ||
             seen.session == silent;
    };
  }

  // remove with both orders lost once: resent until acknowledged, then removed
  bench.send_order(drained, 1, 4);
  bench.send_order(drained, 2, 4);
  if (!bench.wait_new_segments(drained, 2, 20000)) return false;
  std::vector<WireFrame> sent = bench.originals(drained);
  test.driver.expect_ok(test.driver.session_command(drained, 1), "remove with data unacknowledged");
  uint64_t command = env.cycle;
  env.check.expect((env.read(reg::kStatus) & reg::kStatusCommandBusy) != 0, "CMD_BUSY clear while draining");
  bench.wait_event(drained, kEventRemoved, 20 * kTick);
  for (const WireFrame& frame : sent) {
    uint64_t count = 0;
    for (const WireFrame& again : bench.resends(drained)) count += again.seq == frame.seq;
    env.check.expect(count >= 1, "segment " + text(frame.seq) + " never resent after the remove");
  }
  for (const WireFrame& frame : bench.data[drained]) {
    env.check.expect(frame.resent || frame.start < command, "new segment after the remove");
  }
  env.check.expect(bench.unacked(drained).empty(), "data handed to the host though the peer acknowledged it");
  env.check.expect(bench.find_event(drained, kEventRtoHalt) == nullptr, "SEV_RTO_HALT while draining");
  expect_removed_state(bench, drained, stream_end(sent), stream_end(sent));
  bench.forget(drained);

  // FIN with both orders lost once: resent and acknowledged, then a remove
  bench.send_order(finished, 2, 4);
  bench.send_order(finished, 4, 4);
  if (!bench.wait_new_segments(finished, 2, 20000)) return false;
  sent = bench.originals(finished);
  PeerSession& state = bench.state(finished);
  gsk::TcpFields fin;
  fin.seq = state.snd_nxt;
  fin.ack = bench.config(finished).snd_una;
  fin.flags = gsk::kTcpAck | gsk::kTcpFin;
  fin.window = state.window_raw;
  bench.peer(finished).send_segment(finished, fin, {});
  state.snd_nxt += 1;
  bench.wait_event(finished, kEventFin, 2000);
  env.run_until([&] { return state.rcv_nxt == stream_end(sent) && state.highest_ack_seen == state.snd_nxt; },
                20 * kTick, "retransmission after FIN");
  env.check.expect(bench.resends(finished).size() >= 2, "orders not resent after FIN");
  env.run(1000);
  test.driver.expect_ok(test.driver.session_command(finished, 1), "remove after FIN");
  bench.wait_event(finished, kEventRemoved, 20000);
  env.check.expect(bench.unacked(finished).empty(), "data handed to the host after FIN though acknowledged");
  expect_removed_state(bench, finished, stream_end(sent), stream_end(sent));
  bench.forget(finished);

  // remove with the peer silent: retry limit, handoff, removed
  bench.send_order(silent, 1, 4);
  bench.send_order(silent, 3, 4);
  if (!bench.wait_new_segments(silent, 2, 20000)) return false;
  std::vector<WireFrame> stuck = bench.originals(silent);
  test.driver.expect_ok(test.driver.session_command(silent, 1), "remove with the peer silent");
  bench.wait_event(silent, kEventRemoved, 40 * kTick);
  env.check.expect(bench.sweeps(silent).size() == 2, text(bench.sweeps(silent).size()) +
                                                         " resend sweeps with RETRY_LIMIT 2");
  const EventSeen* halt = bench.find_event(silent, kEventRtoHalt);
  env.check.expect(halt != nullptr, "no SEV_RTO_HALT at the retry limit during a remove");
  const EventSeen* removed = bench.find_event(silent, kEventRemoved);
  EventSeen removed_copy = removed ? *removed : EventSeen{};
  expect_handoff(bench, silent, stuck, removed ? &removed_copy : nullptr);
  expect_removed_state(bench, silent, bench.config(silent).snd_una, stream_end(stuck));
  bench.forget(silent);

  test.expected_events[drained] = {{kEventRemoved, 0}};
  test.expected_events[finished] = {{kEventFin, 0}, {kEventRemoved, 0}};
  test.expected_events[silent] = {{kEventRtoHalt, 0}, {kEventRemoved, 0}};
  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(drained);
  bench.expect_stream(finished);
  bench.expect_stream(silent, concat(bench.unacked(silent)));
  return ok && env.check.failures.empty();
}

// a FIN while both orders are unacknowledged and the peer is silent: the
// session resends to its retry limit, and the remove hands the orders to the
// host
bool tc_fin_handoff(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  int silent = test.sessions[0];
  bench.retry_settings(silent, 2, 4, 2);
  if (!test.bring_up()) return false;
  bench.watch();
  for (auto& peer : env.peers) {
    peer->drop_segment_if = [=](const SegmentSeen& seen) { return seen.session == silent; };
  }

  bench.send_order(silent, 1, 4);
  bench.send_order(silent, 3, 4);
  if (!bench.wait_new_segments(silent, 2, 20000)) return false;
  std::vector<WireFrame> stuck = bench.originals(silent);

  // the peer's FIN acknowledges none of the orders
  PeerSession& state = bench.state(silent);
  gsk::TcpFields fin;
  fin.seq = state.snd_nxt;
  fin.ack = bench.config(silent).snd_una;
  fin.flags = gsk::kTcpAck | gsk::kTcpFin;
  fin.window = state.window_raw;
  bench.peer(silent).send_segment(silent, fin, {});
  state.snd_nxt += 1;
  bool finished = bench.wait_event(silent, kEventFin, 2000);
  env.check.expect(finished, "no SEV_FIN for a FIN at rcv_nxt");
  uint64_t fin_cycle = env.cycle;

  // retransmission goes on after the FIN, up to the retry limit
  bool halted = bench.wait_event(silent, kEventRtoHalt, 40 * kTick);
  env.check.expect(halted, "no SEV_RTO_HALT at the retry limit after FIN");
  env.check.expect(!bench.resends(silent, fin_cycle).empty(), "orders not resent after FIN");
  env.run(4000);
  for (const WireFrame& frame : bench.data[silent]) {
    env.check.expect(frame.resent || frame.start < fin_cycle, "new segment after FIN");
  }
  env.check.expect(bench.unacked(silent).empty(), "unacknowledged data handed over before the remove");

  // the halted session keeps its segments until it is removed
  test.driver.expect_ok(test.driver.session_command(silent, 1), "remove after FIN and the retry limit");
  bench.wait_event(silent, kEventRemoved, 20000);
  const EventSeen* fin_event = bench.find_event(silent, kEventFin);
  EventSeen fin_copy = fin_event ? *fin_event : EventSeen{};
  const EventSeen* removed = bench.find_event(silent, kEventRemoved);
  EventSeen removed_copy = removed ? *removed : EventSeen{};
  expect_handoff(bench, silent, stuck, removed ? &removed_copy : nullptr);
  for (const UnackedSeen& record : bench.unacked(silent)) {
    env.check.expect(fin_event && record.index > fin_copy.index,
                     "unacknowledged data record " + text(record.index) + " before SEV_FIN");
  }
  expect_removed_state(bench, silent, bench.config(silent).snd_una, stream_end(stuck));
  bench.forget(silent);

  test.expected_events[silent] = {{kEventFin, 0}, {kEventRtoHalt, 0}, {kEventRemoved, 0}};
  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(silent, concat(bench.unacked(silent)));
  return ok && env.check.failures.empty();
}

bool tc_retx_seq_wrap(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  bench.retry_settings(victim, 2, 8, 8);
  bench.config(victim).snd_una = 0xFFFFFF80u;
  bench.config(victim).snd_nxt = 0xFFFFFF80u;
  if (!test.bring_up()) return false;
  bench.watch();
  // the three segments around the wrap are lost once
  bench.peer(victim).drop_segment_if = [victim](const SegmentSeen& seen) {
    return seen.session == victim && !seen.resent && seen.index < 3;
  };
  for (int i = 0; i < 5; i++) bench.send_order(victim, 2, 4);
  if (!bench.wait_new_segments(victim, 5, 30000)) return false;
  PeerSession& state = bench.state(victim);
  env.run_until([&] { return state.rcv_nxt == state.wire_nxt && state.wire_una == state.wire_nxt; }, 30 * kTick,
                "resend across the wrap");

  std::vector<WireFrame> sent = bench.originals(victim);
  bool crossing = false;
  for (const WireFrame& frame : sent) {
    crossing |= seq_lt(frame.seq + static_cast<uint32_t>(frame.payload.size()), frame.seq) ||
                frame.seq + frame.payload.size() > 0x100000000ull;
  }
  env.check.expect(crossing, "no segment crosses 2^32");
  for (size_t i = 0; i < 3 && i < sent.size(); i++) {
    uint64_t count = 0;
    for (const WireFrame& again : bench.resends(victim)) count += again.seq == sent[i].seq;
    env.check.expect(count >= 1, "lost segment " + text(sent[i].seq) + " never resent");
  }
  env.check.expect(state.wire_una == 0xFFFFFF80u + 500u, "acknowledged up to " + text(state.wire_una));

  // the last segment of a burst lost gives no duplicate, so the timer resends it
  size_t before = sent.size();
  bench.peer(victim).drop_segment_if = [victim, before](const SegmentSeen& seen) {
    return seen.session == victim && !seen.resent && seen.index == before + 3;
  };
  for (int i = 0; i < 4; i++) bench.send_order(victim, 1, 4);
  if (!bench.wait_new_segments(victim, before + 4, 30000)) return false;
  uint32_t last_seq = bench.originals(victim)[before + 3].seq;
  env.run_until([&] { return state.rcv_nxt == state.wire_nxt; }, 10 * kTick, "resend of a lost last segment");
  uint64_t advanced = 0;
  for (const ScheduledFrame& frame : env.peer_frames[bench.config(victim).port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (parsed.is_tcp && parsed.packet.tcp.ack == last_seq && advanced == 0) advanced = frame.end_cycle;
  }
  std::vector<WireFrame> last;
  for (const WireFrame& again : bench.resends(victim)) {
    if (again.seq == last_seq) last.push_back(again);
  }
  env.check.expect(last.size() == 1, text(last.size()) + " resends of the lost last segment");
  if (!last.empty() && advanced != 0) {
    bench.expect_between("resend of the last segment", last[0].start - advanced, 2 * kTick,
                         3 * kTick + kResendSlack);
  }

  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim);
  bench.expect_readback(victim);
  return ok && env.check.failures.empty();
}

bool tc_model_retx_pin(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  env.config.speculation = true;
  int victim = test.sessions[0];
  bench.retry_settings(victim, 2, 4, 8);
  bench.config(victim).block_cap = 64;
  if (!test.bring_up()) return false;
  bench.watch();
  test.allow_aborts = true;
  test.check_feed_pcaps = false;
  ExchangePeer& peer = bench.peer(victim);
  PeerSession& state = bench.state(victim);

  // An expiry selects every segment of the round before the first resend
  // starts, so an ACK released at the end of that resend covers the rest of
  // the round while they wait for the port.
  constexpr int kRound = 12;
  // time for the ACK frame to cross the wire and update snd_una
  constexpr uint64_t kAckReach = 120;
  int pinned = 0;
  int rounds = 0;
  for (int round = 0; round < 4; round++) {
    state.withhold_acks = true;
    size_t before = bench.originals(victim).size();
    for (int i = 0; i < kRound; i++) bench.send_order(victim, 0, 4);
    if (!bench.wait_new_segments(victim, before + kRound, 20000)) break;
    std::vector<WireFrame> sent = bench.originals(victim);
    std::set<uint32_t> round_seqs;
    for (size_t i = before; i < sent.size(); i++) round_seqs.insert(sent[i].seq);
    uint64_t last_end = sent.back().end;
    if (!env.run_until([&] { return !bench.resends(victim, last_end).empty(); }, 4 * kTick,
                       "first resend of round " + text(round))) {
      break;
    }

    state.withhold_acks = false;
    peer.send_ack(victim);
    uint64_t acked = env.cycle;
    env.run(kTick);
    rounds++;
    // segments of the round left out after the ACK show that it landed
    // while they waited, those resent late that it landed before their read
    int late = 0;
    int after = 0;
    std::set<uint32_t> resent;
    for (const WireFrame& again : bench.resends(victim, last_end)) {
      if (!round_seqs.count(again.seq)) continue;
      resent.insert(again.seq);
      after += again.start > acked;
      late += again.start > acked + kAckReach;
    }
    int skipped = static_cast<int>(round_seqs.size() - resent.size());
    std::printf("round %d: ACK released at cycle %llu, %d of %zu resent after it, %d late, %d left out\n",
                round, static_cast<unsigned long long>(acked), after, round_seqs.size(), late, skipped);
    pinned += late > 0 || (after > 0 && skipped > 0);

    // two new orders follow and the second aborts
    gsk::Trigger good = test.random_trigger(victim, 0);
    test.send_pair(good, 0, {}, {}, true, true, env.cycle + 1);
    bench.orders++;
    gsk::Trigger bad = test.random_trigger(victim, 0);
    Bytes frame = test.trigger_frame(0, bad);
    frame[frame.size() - 2] ^= 0x10;
    test.send_one(0, frame, test.feeds_free() + 2);
    env.run(4 * kTick);
  }
  std::printf("acknowledged while the resend waited in %d of %d rounds\n", pinned, rounds);
  env.check.expect(rounds == 4, "only " + text(rounds) + " of 4 rounds ran");
  env.check.expect(pinned > 0, "no round acknowledged a segment between its selection and its resend");

  test.min_orders = bench.orders;
  bool ok = test.finish();
  bench.expect_stream(victim);
  bench.expect_readback(victim);
  return ok && env.check.failures.empty();
}

namespace {

// orders for more than the ports can carry, as in tm_throughput, with part of
// the segments lost on both ports
struct LoadResult {
  double line[gsk::kNumPorts] = {0, 0};
  double goodput[gsk::kNumPorts] = {0, 0};
  uint64_t resends = 0;
  uint64_t window_resends[gsk::kNumPorts] = {0, 0};
  uint64_t backlog = 0;
  bool ok = false;
};

constexpr int kEntries = 64;
// byte 11 on the pins leads the entry's allocation by a few cycles
constexpr uint64_t kAllocSlack = 16;

// In-flight entries rebuilt from the pins. An entry is held from its first
// copy's byte 11 until its report reaches the host at the latest, and until
// its order has ended at the earliest. It stays queued until its order starts.
struct EntrySpan {
  uint64_t id = 0;
  int session = 0;
  int port = 0;
  uint64_t allocated = 0;
  uint64_t queued_until = 0;
  uint64_t held_min = 0;
  uint64_t held_max = 0;
  bool backlog = false;
};

// A backlog report replaces the model's order only when the cap rule can
// hold at the trigger's allocation, with every entry counted as long as it
// can have been held. A trigger that was queued while the rule surely held
// is a failure.
uint64_t allow_backlog(Bench& bench) {
  Env& env = bench.env;
  TopTest& test = bench.test;
  uint64_t busy = std::max(env.feeds[0]->next_free(), env.feeds[1]->next_free());
  env.drain(busy - std::min(busy, env.cycle) + 200000);
  int reserve = static_cast<int>(env.read(reg::kEntryReserve) & 0x3F);
  int port_cap[gsk::kNumPorts];
  for (int p = 0; p < gsk::kNumPorts; p++) {
    port_cap[p] = static_cast<int>(env.read(reg::port_base(p) + reg::kPortEntryCap) & 0x7F);
  }

  // reports by ID
  std::map<uint64_t, std::pair<gsk::TriggerReport, uint64_t>> reports;
  for (const StreamRecord& record : env.host_rx->records) {
    gsk::HostRecord decoded = gsk::decode_record(record.bytes);
    if (decoded.type != static_cast<int>(gsk::RecordType::kTriggerFull)) continue;
    gsk::TriggerReport report;
    if (gsk::parse_trigger_report(decoded, report) && !reports.count(report.id)) {
      reports[report.id] = {report, record.last_cycle};
    }
  }

  // one span per committed ID
  gsk::DedupModel& model = test.model();
  std::map<uint64_t, uint64_t> first_header;
  for (size_t i = 0; i < model.copies().size(); i++) {
    const gsk::CopyResult& copy = model.results()[i];
    if (!copy.copy_class.is_trigger) continue;
    uint64_t id = copy.copy_class.trigger.id;
    uint64_t header = model.copies()[i].header_cycle;
    if (!first_header.count(id) || header < first_header[id]) first_header[id] = header;
  }
  std::vector<EntrySpan> spans;
  for (const gsk::Commit& commit : model.commits()) {
    EntrySpan span;
    span.id = commit.id;
    span.session = commit.session;
    span.port = env.config.sessions[commit.session].port;
    span.allocated = first_header[commit.id];
    auto found = reports.find(commit.id);
    if (found == reports.end()) {
      span.queued_until = span.held_min = span.held_max = UINT64_MAX;
      spans.push_back(span);
      continue;
    }
    const gsk::TriggerReport& report = found->second.first;
    span.backlog = report.outcome == gsk::Outcome::kBacklog;
    span.held_max = found->second.second;
    span.queued_until = span.held_max;
    span.held_min = span.allocated;
    if (report.outcome == gsk::Outcome::kSent) {
      for (const WireFrame& frame : bench.data[commit.session]) {
        if (frame.resent || frame.seq != report.seq) continue;
        span.queued_until = frame.start;
        span.held_min = frame.end;
      }
    }
    spans.push_back(span);
  }

  uint64_t allowed = 0;
  for (const EntrySpan& span : spans) {
    int held_most = 0;
    int held_least = 0;
    int session_most = 0;
    int port_most = 0;
    int session_least = 0;
    int port_least = 0;
    for (const EntrySpan& other : spans) {
      if (&other == &span) continue;
      bool maybe = other.allocated < span.allocated + kAllocSlack && other.held_max > span.allocated;
      bool surely = other.allocated + kAllocSlack < span.allocated &&
                    other.held_min > span.allocated + kAllocSlack;
      held_most += maybe;
      held_least += surely;
      if (other.backlog) continue;
      bool queued_maybe = maybe && other.queued_until > span.allocated;
      bool queued_surely = surely && other.queued_until > span.allocated + kAllocSlack;
      session_most += queued_maybe && other.session == span.session;
      port_most += queued_maybe && other.port == span.port;
      session_least += queued_surely && other.session == span.session;
      port_least += queued_surely && other.port == span.port;
    }
    int cap = env.config.sessions[span.session].entry_cap;
    char id[20];
    std::snprintf(id, sizeof id, "%016llx", static_cast<unsigned long long>(span.id));
    std::string what = "trigger " + std::string(id) + " of session " + text(span.session) +
                       " at cycle " + text(span.allocated) + ": ";
    std::string counts = text(held_most) + " entries held at most (" + text(held_least) +
                         " surely), session " + text(session_most) + ", port " + text(port_most);
    bool may = kEntries - held_most <= reserve || session_most >= cap || port_most >= port_cap[span.port];
    bool must = kEntries - held_least <= reserve || session_least >= cap ||
                port_least >= port_cap[span.port];
    if (span.backlog) {
      env.check.expect(may, what + "backlog report outside the cap rule with " + counts);
      if (may) {
        test.outcome_override[span.id] = gsk::Outcome::kBacklog;
        allowed++;
      }
    } else if (span.held_max != UINT64_MAX) {
      env.check.expect(!must, what + "queued over its cap with " + counts);
    }
  }
  std::printf("backlog retirements within the cap rule: %llu\n",
              static_cast<unsigned long long>(allowed));
  return allowed;
}

LoadResult loaded_ports(Bench& bench, const std::function<void(ExchangePeer&)>& impair) {
  Env& env = bench.env;
  TopTest& test = bench.test;
  LoadResult result;
  test.default_config(8);
  env.config.speculation = true;
  env.watchdog_cycles = 600000;
  for (int session : test.sessions) bench.retry_settings(session, 4, 16, 15);
  if (!test.bring_up()) return result;
  bench.watch();
  test.check_feed_pcaps = false;
  for (auto& peer : env.peers) impair(*peer);

  constexpr uint64_t kWindow = 200000;
  constexpr int kQueued = 14;
  std::vector<int> by_port[gsk::kNumPorts];
  for (int session : test.sessions) by_port[env.config.sessions[session].port].push_back(session);
  uint64_t requested[gsk::kNumPorts] = {0, 0};
  uint64_t start = 0;
  while (start == 0 || env.cycle < start + kWindow + 1000) {
    for (int p = 0; p < gsk::kNumPorts; p++) {
      uint64_t carried = env.block_frames[p].size();
      if (requested[p] < carried + kQueued && env.feeds[0]->next_free() <= env.cycle + 30) {
        int session = by_port[p][env.random() % by_port[p].size()];
        test.send_pair(test.random_trigger(session, 3), 0);
        requested[p]++;
      }
    }
    if (start == 0 && !env.block_frames[0].empty() && !env.block_frames[1].empty()) start = env.cycle + 3000;
    env.step();
  }
  uint64_t load_end = env.cycle;
  for (auto& peer : env.peers) {
    peer->drop_segment_if = nullptr;
    peer->faults.drop_data = 0.0;
  }
  result.backlog = allow_backlog(bench);
  test.min_orders = 4000;
  test.rebuild_frames = false;
  result.ok = test.finish();

  std::set<uint64_t> resent_starts;
  for (const auto& [session, frames] : bench.data) {
    for (const WireFrame& frame : frames) {
      result.resends += frame.resent;
      if (frame.resent) resent_starts.insert(frame.start);
    }
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    uint64_t bytes = 0;
    uint64_t fresh = 0;
    uint64_t first = 0;
    for (const ReceivedFrame& frame : env.block_frames[p]) {
      if (frame.start_cycle < start) continue;
      if (first == 0) first = frame.start_cycle;
      if (frame.start_cycle >= first + kWindow) break;
      uint64_t room = 4 * (first + kWindow - frame.start_cycle);
      uint64_t size = std::min<uint64_t>(frame.bytes.size() + kPreambleBytes + kNominalGap, room);
      bytes += size;
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      bool resent = resent_starts.count(frame.start_cycle) > 0;
      result.window_resends[p] += resent;
      if (!parsed.packet.payload.empty() && !resent) fresh += size;
    }
    result.line[p] = 100.0 * static_cast<double>(bytes) / (4.0 * kWindow);
    result.goodput[p] = 100.0 * static_cast<double>(fresh) / (4.0 * kWindow);
    env.check.expect(first != 0 && first + kWindow <= load_end,
                     "port " + std::to_string(p) + ": no full window under load");
  }
  for (int session : test.sessions) bench.expect_stream(session);
  return result;
}

}  // namespace

void report_load(Bench& bench, const LoadResult& result, const std::string& name) {
  Env& env = bench.env;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::string port = "_port" + std::to_string(p);
    bench.test.figure(name + port, result.line[p], "%", ">=98");
    bench.test.figure("goodput_" + name + port, result.goodput[p], "%", "-");
    std::printf("port %d: %.2f%% of line rate, %.2f%% new segments, %llu resends in the window\n", p,
                result.line[p], result.goodput[p],
                static_cast<unsigned long long>(result.window_resends[p]));
    env.check.expect(result.line[p] >= 98.0, "port " + std::to_string(p) + " below 98% of line rate");
  }
  std::printf("%llu resends, %llu backlog retirements\n", static_cast<unsigned long long>(result.resends),
              static_cast<unsigned long long>(result.backlog));
  env.check.expect(result.window_resends[0] + result.window_resends[1] >= 8,
                   "only " + text(result.window_resends[0] + result.window_resends[1]) +
                       " resends in the window");
}

bool tm_throughput_loss(Env& env) {
  Bench bench(env);
  LoadResult result = loaded_ports(bench, [](ExchangePeer& peer) { peer.faults.drop_data = 0.01; });
  report_load(bench, result, "throughput_loss");
  return result.ok && env.check.failures.empty();
}

bool tm_throughput_retx(Env& env) {
  Bench bench(env);
  LoadResult result = loaded_ports(bench, [](ExchangePeer& peer) {
    peer.drop_segment_if = [](const SegmentSeen& seen) { return !seen.resent && seen.index % 97 == 40; };
  });
  report_load(bench, result, "throughput_retx");
  return result.ok && env.check.failures.empty();
}

bool tc_retx_random(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(8);
  env.config.speculation = true;
  const uint64_t run_cycles = env.plusarg_count("run_cycles", 180000);
  env.watchdog_cycles = 200000 + 2 * run_cycles;
  for (int session : test.sessions) {
    // no halt, unscaled windows so that a held edge is advertised exactly
    bench.retry_settings(session, 3, 24, 15);
    bench.config(session).snd_wscale = 0;
    bench.config(session).snd_wnd_raw = 0xFFFF;
  }
  if (!test.bring_up()) return false;
  bench.watch();
  for (auto& peer : env.peers) {
    PeerFaults& faults = peer->faults;
    faults.drop_data = 0.03;
    faults.duplicate_data = 0.02;
    faults.delay_data = 0.03;
    faults.drop_ack = 0.04;
    faults.duplicate_ack = 0.04;
    faults.reorder = 0.04;
    faults.delay_ack = 0.04;
  }
  uint32_t ahead_before = env.read(reg::tcp_tx_counter(reg::kTcpTxAckAhead));

  // the last session carries host segments only, so queue order is stream order
  int host_only = test.sessions.back();
  std::vector<int> ordered(test.sessions.begin(), test.sessions.end() - 1);
  std::vector<Bytes> host_payloads;

  uint64_t end = env.cycle + run_cycles;
  std::map<int, uint64_t> held_until;
  int storms = 0;
  int ahead = 0;
  int holds = 0;
  while (env.cycle < end) {
    if (env.cycle % 2500 == 0) {
      Bytes payload(1 + env.random() % 1460);
      for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
      env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, host_only, payload));
      host_payloads.push_back(payload);
    }
    if (test.feeds_free() <= env.cycle + 20) {
      int session = ordered[env.random() % ordered.size()];
      test.send_pair(test.random_trigger(session), static_cast<int>(env.random() % 9) - 4, {}, {}, true,
                     true, env.cycle + 20 + env.random() % 200);
      bench.orders++;
    }
    if (env.cycle % 4000 == 0) {
      int session = test.sessions[env.random() % test.sessions.size()];
      ExchangePeer& peer = bench.peer(session);
      PeerSession& state = bench.state(session);
      switch (env.random() % 4) {
        case 0:
          state.drop_acks_until = env.cycle + 500 + env.random() % 3000;
          break;
        case 1:
          peer.ack_storm(session, 3 + static_cast<int>(env.random() % 8));
          storms++;
          break;
        case 2:
          // far past anything in flight, so it is ahead whenever it arrives
          peer.send_ack_ahead(session, 70000 + static_cast<uint32_t>(env.random() % 100000));
          ahead++;
          break;
        default:
          if (!state.hold_edge && held_until.count(session) == 0) {
            // the application stops reading, later its window opens, the update maybe lost
            state.hold_edge = true;
            held_until[session] = env.cycle + 3000 + env.random() % 20000;
            holds++;
          }
      }
    }
    for (auto held = held_until.begin(); held != held_until.end();) {
      if (env.cycle < held->second) {
        ++held;
        continue;
      }
      ExchangePeer& peer = bench.peer(held->first);
      PeerSession& state = peer.sessions[held->first];
      uint32_t room = seq_lt(state.rcv_nxt, state.right_edge) ? state.right_edge - state.rcv_nxt : 0;
      peer.open_window(held->first, std::max<uint32_t>(room, 0xFFFF), env.random() % 3 != 0);
      state.hold_edge = false;
      state.window_raw = 0xFFFF;
      held = held_until.erase(held);
    }
    env.step();
  }
  for (auto& [session, until] : held_until) {
    bench.peer(session).open_window(session, 0xFFFF);
    bench.state(session).hold_edge = false;
  }
  for (auto& peer : env.peers) peer->faults = PeerFaults{};
  env.run_until([&] { return env.host_tx->idle(); }, 20000, "host segments accepted");
  for (size_t i = 0; i < host_payloads.size() && i < env.host_tx->accept_cycles.size(); i++) {
    test.host_segments.push_back({host_only, host_payloads[i], env.host_tx->accept_cycles[i]});
  }
  std::printf("storms %d, ACKs ahead %d, held windows %d, host segments %zu\n", storms, ahead, holds,
              host_payloads.size());

  test.min_orders = static_cast<uint64_t>(bench.orders) * 9 / 10;
  bool ok = test.finish();
  uint64_t resends = 0;
  for (int session : test.sessions) {
    bench.expect_stream(session);
    bench.expect_readback(session);
    resends += bench.resends(session).size();
  }
  std::printf("resends %llu\n", static_cast<unsigned long long>(resends));
  env.check.expect(resends > 0, "no resend under random loss");
  uint32_t ahead_seen = env.read(reg::tcp_tx_counter(reg::kTcpTxAckAhead)) - ahead_before;
  env.check.expect(ahead_seen == bench.test.scoreboard->ack_ahead,
                   "CST_ACK_AHEAD rose by " + text(ahead_seen) + ", the model saw " +
                       text(bench.test.scoreboard->ack_ahead));
  return ok && env.check.failures.empty();
}

namespace {

constexpr uint64_t kPortBlocks = 2048;

uint64_t blocks_of(size_t length) { return (length + 16 + 63) / 64; }

}  // namespace

// Host segments of one session at MSS fill the port's retransmit buffer
// while the peer holds its ACKs. From then on the peer acknowledges the
// oldest segment whenever the next one does not fit, so the blocks freed by
// each ACK are taken at once by the next commit. Then one segment is lost, the ACKs
// stop at the hole, and the timer resends the whole list while the ACKs
// resume and new segments commit behind the resends.
bool tc_retx_reuse_full(Env& env) {
  Bench bench(env);
  TopTest& test = bench.test;
  test.default_config(2);
  int session = test.sessions[0];
  // the buffer fills in about 32,000 cycles without an ACK, well inside one timeout
  bench.retry_settings(session, 48, 96, 15);
  const uint64_t reuse_segments = env.plusarg_count("reuse_segments", 160);
  const uint64_t tail_segments = env.plusarg_count("tail_segments", 60);
  env.watchdog_cycles = 400000 + 900 * (reuse_segments + tail_segments);
  if (!test.bring_up()) return false;
  bench.watch();
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.window_update"};
  test.check_feed_pcaps = false;
  env.host_tx->valid_probability = 1.0;
  ExchangePeer& peer = bench.peer(session);
  PeerSession& state = bench.state(session);
  state.withhold_acks = true;

  // full segments with a shorter one now and then, so block boundaries move
  std::vector<Bytes> payloads;
  auto feed_host = [&](uint64_t total) {
    while (payloads.size() < total && payloads.size() < env.host_tx->accepted_records + 3) {
      size_t length = payloads.size() % 9 == 5 ? 1 + env.random() % 1460 : 1460;
      Bytes payload(length);
      for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
      env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, payload));
      payloads.push_back(payload);
    }
  };

  // cumulative ACKs of whole segments, never past what the peer holds in order
  size_t acked = 0;
  auto ack_through = [&](size_t count) {
    std::vector<WireFrame> sent = bench.originals(session);
    count = std::min(count, sent.size());
    while (acked < count) {
      uint32_t end = sent[acked].seq + static_cast<uint32_t>(sent[acked].payload.size());
      if (seq_lt(state.rcv_nxt, end)) break;
      acked++;
    }
    if (acked == 0) return;
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = sent[acked - 1].seq + static_cast<uint32_t>(sent[acked - 1].payload.size());
    tcp.flags = gsk::kTcpAck;
    tcp.window = state.window_raw;
    if (seq_le(tcp.ack, state.wire_una)) return;
    uint32_t edge = tcp.ack + (static_cast<uint32_t>(tcp.window) << state.window_scale);
    if (seq_lt(state.right_edge, edge)) state.right_edge = edge;
    peer.send_segment(session, tcp, {});
  };
  auto outstanding_blocks = [&] {
    uint64_t blocks = 0;
    std::vector<WireFrame> sent = bench.originals(session);
    for (size_t i = acked; i < sent.size(); i++) blocks += blocks_of(sent[i].payload.size());
    return blocks;
  };

  // fill until the session stops for lack of blocks
  uint64_t last_new = env.cycle;
  size_t seen = 0;
  while (env.cycle < last_new + 3000) {
    feed_host(UINT64_MAX);
    env.step();
    size_t now = bench.originals(session).size();
    if (now != seen) {
      seen = now;
      last_new = env.cycle;
    }
    if (env.cycle > 200000) break;
  }
  uint64_t full = outstanding_blocks();
  uint64_t head_blocks = seen < payloads.size() ? blocks_of(payloads[seen].size()) : 0;
  std::printf("buffer full after %zu segments: %llu blocks held, head segment needs %llu\n", seen,
              static_cast<unsigned long long>(full), static_cast<unsigned long long>(head_blocks));
  env.check.expect(full <= kPortBlocks && head_blocks > 0 && full + head_blocks > kPortBlocks,
                   "session stopped with " + text(full) + " of " + text(kPortBlocks) +
                       " blocks held and a head segment of " + text(head_blocks) + " blocks");

  // the oldest segment is acknowledged whenever the next one does not fit
  size_t reuse_end = seen + reuse_segments;
  uint64_t ack_due = 0;
  bool ack_planned = false;
  uint64_t least_free = kPortBlocks;
  last_new = env.cycle;
  while (bench.originals(session).size() < reuse_end) {
    feed_host(UINT64_MAX);
    size_t now = bench.originals(session).size();
    uint64_t free_blocks = kPortBlocks - outstanding_blocks();
    if (now != seen) {
      least_free = std::min(least_free, free_blocks);
      seen = now;
      last_new = env.cycle;
    }
    uint64_t need = seen < payloads.size() ? blocks_of(payloads[seen].size()) : 0;
    if (!ack_planned && free_blocks < need) {
      ack_planned = true;
      ack_due = env.cycle + env.random() % 64;
    }
    if (ack_planned && env.cycle >= ack_due) {
      ack_through(acked + (env.random() % 8 == 0 ? 2 : 1));
      ack_planned = false;
    }
    if (env.cycle > last_new + 20000) {
      env.check.fail("hang: no new segment for 20,000 cycles with " + text(outstanding_blocks()) +
                     " blocks held, at cycle " + text(env.cycle));
      break;
    }
    env.step();
  }
  std::printf("reuse: %zu segments sent, %zu acknowledged, at most %llu blocks free after a commit\n",
              seen, acked, static_cast<unsigned long long>(least_free));

  // a lost segment, ACKs up to it, then the timer's resend of the list
  uint64_t lost_index = state.new_segments + 2;
  peer.drop_segment_if = [lost_index](const SegmentSeen& segment) {
    return !segment.resent && segment.index == lost_index;
  };
  uint64_t lost_at = env.cycle;
  bool resent = env.run_until(
      [&] {
        feed_host(UINT64_MAX);
        if (env.cycle % 97 == 0) ack_through(bench.originals(session).size());
        return !bench.resends(session, lost_at).empty();
      },
      200000, "the resend after the lost segment");
  peer.drop_segment_if = nullptr;
  size_t tail_end = bench.originals(session).size() + tail_segments;
  std::printf("lost segment %llu, first resend at cycle %llu with %llu blocks held\n",
              static_cast<unsigned long long>(lost_index), static_cast<unsigned long long>(env.cycle),
              static_cast<unsigned long long>(outstanding_blocks()));

  // ACKs as the peer likes from the resend picked here, while the rest of
  // the list is still being walked
  const uint64_t held_resends = 2 + env.random() % 12;
  env.run_until(
      [&] {
        feed_host(UINT64_MAX);
        return bench.resends(session, lost_at).size() >= held_resends;
      },
      100000, "resends before the ACKs resume");
  state.withhold_acks = false;
  peer.send_ack(session);
  std::printf("ACKs resume after %llu resends at cycle %llu\n", static_cast<unsigned long long>(held_resends),
              static_cast<unsigned long long>(env.cycle));
  uint64_t tail_start = env.cycle;
  if (resent) {
    env.run_until(
        [&] {
          feed_host(tail_end);
          return bench.originals(session).size() >= tail_end;
        },
        100000, "new segments behind the resends");
  }
  env.run_until([&] { return env.host_tx->idle(); }, 20000, "host segments accepted");
  for (size_t i = 0; i < payloads.size() && i < env.host_tx->accept_cycles.size(); i++) {
    test.host_segments.push_back({session, payloads[i], env.host_tx->accept_cycles[i]});
  }
  env.check.expect(env.host_tx->accept_cycles.size() == payloads.size(),
                   text(env.host_tx->accept_cycles.size()) + " of " + text(payloads.size()) +
                       " host segments accepted");

  bool ok = test.finish();
  bench.expect_stream(session);
  bench.expect_readback(session);
  size_t resends = bench.resends(session, lost_at).size();
  size_t overlapped = 0;
  for (const WireFrame& frame : bench.originals(session)) overlapped += frame.start > tail_start;
  std::printf("resends %zu, new segments after the ACKs resumed %zu, host segments %zu\n", resends,
              overlapped, payloads.size());
  env.check.expect(resends >= 2, "the timer resent " + text(resends) + " segments, the list holds more");
  env.check.expect(least_free < 2 * blocks_of(1460),
                   "the buffer was never nearly full during reuse, " + text(least_free) + " blocks free");
  return ok && env.check.failures.empty();
}

namespace {

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_retx_rto_halt"] = tc_retx_rto_halt;
  tests["tc_retx_rto_timing"] = tc_retx_rto_timing;
  tests["tc_retx_fast"] = tc_retx_fast;
  tests["tc_persist_zero_window"] = tc_persist_zero_window;
  tests["tc_model_short_window_persist"] = tc_model_short_window_persist;
  tests["tc_model_close_drain"] = tc_model_close_drain;
  tests["tc_fin_handoff"] = tc_fin_handoff;
  tests["tc_retx_seq_wrap"] = tc_retx_seq_wrap;
  tests["tc_model_retx_pin"] = tc_model_retx_pin;
  tests["tm_throughput_loss"] = tm_throughput_loss;
  tests["tm_throughput_retx"] = tm_throughput_retx;
  tests["tc_retx_random"] = tc_retx_random;
  tests["tc_retx_reuse_full"] = tc_retx_reuse_full;
  return true;
}();

}  // namespace

}  // namespace tb
