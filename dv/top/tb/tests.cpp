#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "regs.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;

namespace {

constexpr int kSkewMax = 8;

int random_skew(Env& env) { return static_cast<int>(env.random() % (2 * kSkewMax + 1)) - kSkewMax; }

// bad copies of a trigger frame, each with the verdict reason it must get
enum class Damage { kFcs, kErrorChar, kTruncated, kNeverEnds, kUdpChecksum, kPreamble, kLength, kLong };
constexpr int kDamageKinds = 8;

Bytes damage_frame(Bytes frame, Damage kind, LineFault& fault) {
  gsk::ParsedFrame parsed = gsk::parse_frame(frame);
  size_t udp = parsed.l4_offset;
  auto refresh_fcs = [](Bytes& bytes) {
    bytes.resize(bytes.size() - 4);
    uint32_t fcs = gsk::crc32(bytes);
    for (int i = 0; i < 4; i++) bytes.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  };
  switch (kind) {
    case Damage::kFcs:
      frame[frame.size() - 2] ^= 0x10;
      break;
    case Damage::kErrorChar:
      fault.error_char_at = static_cast<int>(frame.size() - 7);
      break;
    case Damage::kTruncated:
      fault.truncate_to = static_cast<int>(frame.size() - 5);
      break;
    case Damage::kNeverEnds:
      fault.never_ends_bytes = 2100;
      break;
    case Damage::kUdpChecksum:
      frame[udp + 6] ^= 0x01;
      if (frame[udp + 6] == 0 && frame[udp + 7] == 0) frame[udp + 7] = 1;
      refresh_fcs(frame);
      break;
    case Damage::kPreamble:
      fault.bad_preamble = true;
      break;
    case Damage::kLength:
      frame[udp + 5] += 2;
      refresh_fcs(frame);
      break;
    case Damage::kLong:
      frame.insert(frame.end() - 4, 40, 0);
      refresh_fcs(frame);
      break;
  }
  return frame;
}

gsk::VerdictReason damage_reason(Damage kind) {
  switch (kind) {
    case Damage::kFcs: return gsk::VerdictReason::kFcs;
    case Damage::kErrorChar: return gsk::VerdictReason::kErrorChar;
    case Damage::kTruncated: return gsk::VerdictReason::kTruncated;
    case Damage::kNeverEnds: return gsk::VerdictReason::kLong;
    case Damage::kUdpChecksum: return gsk::VerdictReason::kUdpChecksum;
    case Damage::kPreamble: return gsk::VerdictReason::kPreamble;
    case Damage::kLength: return gsk::VerdictReason::kLength;
    case Damage::kLong: return gsk::VerdictReason::kLong;
  }
  return gsk::VerdictReason::kGood;
}

// send a prepared pair of frames so that byte 11 of B trails A by skew cycles
void send_frames(TopTest& test, const Bytes& frame_a, const Bytes& frame_b, int skew,
                 const LineFault& fault_a, const LineFault& fault_b, uint64_t earliest) {
  Env& env = test.env;
  auto offset_of = [](const Bytes& frame) {
    return static_cast<int64_t>((kPreambleBytes + gsk::parse_frame(frame).l4_offset + 19) / 4);
  };
  int64_t free_a = std::max({env.feeds[0]->next_free(), env.cycle + 1, earliest});
  int64_t free_b = std::max({env.feeds[1]->next_free(), env.cycle + 1, earliest});
  int64_t offset = offset_of(frame_a) + skew - offset_of(frame_b);
  int64_t start_a = std::max(free_a, free_b - offset);
  test.send_one(0, frame_a, start_a, fault_a);
  test.send_one(1, frame_b, start_a + offset, fault_b);
}

void check_counter(Env& env, uint32_t address, uint64_t expected, const std::string& name) {
  uint32_t value = env.read(address);
  env.check.expect(value == static_cast<uint32_t>(expected),
                   name + " reads " + std::to_string(value) + ", expected " + std::to_string(expected));
}

}  // namespace

bool tc_basic_sf(Env& env) {
  TopTest test(env);
  test.default_config(8);
  if (!test.bring_up()) return false;

  constexpr int kTriggers = 300;
  std::vector<std::pair<uint64_t, Bytes>> late;
  uint64_t slot = test.feeds_free();
  for (int i = 0; i < kTriggers; i++) {
    gsk::Trigger trigger = test.random_trigger();
    slot += 30 + env.random() % 50;
    if (env.random() % 10 == 0) {
      // second copy well after the first has committed, so the Bloom filter
      // and the exact table decide it
      test.send_one(0, test.trigger_frame(0, trigger), slot);
      late.push_back({slot + 400 + env.random() % 1200, test.trigger_frame(1, trigger)});
    } else {
      test.send_pair(trigger, random_skew(env), {}, {}, true, true, slot);
    }
    std::sort(late.begin(), late.end(),
              [](const auto& a, const auto& b) { return a.first < b.first; });
    while (!late.empty() && late.front().first <= slot) {
      test.send_one(1, late.front().second, late.front().first);
      late.erase(late.begin());
    }
  }
  for (const auto& [when, frame] : late) test.send_one(1, frame, when);
  test.min_orders = kTriggers;
  bool ok = test.finish();

  // every second copy is dropped on one of the dedup paths
  uint32_t attached = env.read(reg::dedup_counter(3));
  uint32_t same_feed = env.read(reg::dedup_counter(4));
  uint32_t by_compare = env.read(reg::dedup_counter(5));
  uint32_t by_table = env.read(reg::dedup_counter(6));
  size_t duplicates = test.dedup->count(gsk::CopyFate::kDuplicate) + test.dedup->count(gsk::CopyFate::kLoser);
  env.check.expect(attached + same_feed + by_compare + by_table == duplicates,
                   "DST_ATTACH, DST_SAME_FEED, DST_DUP_COMPARE and DST_DUP_EXACT sum to " +
                       std::to_string(attached + same_feed + by_compare + by_table) + ", model " +
                       std::to_string(duplicates));
  env.check.expect(by_table > 0, "no late copy was dropped by the exact table");
  return ok && env.check.failures.empty();
}

bool tc_bad_copy(Env& env) {
  TopTest test(env);
  test.default_config(6);
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;

  uint64_t bad_copies[gsk::kNumFeeds] = {0, 0};
  std::vector<std::pair<size_t, Damage>> damaged;
  auto mark = [&](int feed, Damage kind) {
    for (size_t i = env.sent_copies.size(); i-- > 0;) {
      if (env.sent_copies[i].feed == feed) {
        damaged.push_back({i, kind});
        return;
      }
    }
  };
  int triggers = 0;
  for (int round = 0; round < 2; round++) {
    for (int k = 0; k < kDamageKinds; k++) {
      Damage kind = static_cast<Damage>(k);
      for (int scenario = 0; scenario < 6; scenario++) {
        gsk::Trigger trigger = test.random_trigger();
        Bytes frame_a = test.trigger_frame(0, trigger);
        Bytes frame_b = test.trigger_frame(1, trigger);
        LineFault fault_a;
        LineFault fault_b;
        uint64_t slot = test.feeds_free() + 40;
        // a bad preamble is known before byte 11, so the other copy comes
        // clearly after that entry is gone
        int gap = kind == Damage::kPreamble ? 24 : 0;
        switch (scenario) {
          case 0:  // A fails while B is mid-frame
            frame_a = damage_frame(frame_a, kind, fault_a);
            send_frames(test, frame_a, frame_b, 2 + gap, fault_a, fault_b, slot);
            mark(0, kind);
            bad_copies[0]++;
            break;
          case 1:  // B fails, A stands
            frame_b = damage_frame(frame_b, kind, fault_b);
            send_frames(test, frame_a, frame_b, 1 + static_cast<int>(env.random() % 8), fault_a,
                        fault_b, slot);
            mark(1, kind);
            bad_copies[1]++;
            break;
          case 2:  // B first and bad, A takes over
            frame_b = damage_frame(frame_b, kind, fault_b);
            send_frames(test, frame_a, frame_b, -3 - gap, fault_a, fault_b, slot);
            mark(1, kind);
            bad_copies[1]++;
            break;
          case 3:  // both bad
            frame_a = damage_frame(frame_a, kind, fault_a);
            frame_b = damage_frame(frame_b, static_cast<Damage>((k + 1) % kDamageKinds), fault_b);
            send_frames(test, frame_a, frame_b, static_cast<int>(env.random() % 5) + gap, fault_a,
                        fault_b, slot);
            mark(0, kind);
            mark(1, static_cast<Damage>((k + 1) % kDamageKinds));
            bad_copies[0]++;
            bad_copies[1]++;
            break;
          case 4:  // A bad and gone before B arrives
            frame_a = damage_frame(frame_a, kind, fault_a);
            test.send_one(0, frame_a, slot, fault_a);
            mark(0, kind);
            test.send_one(1, frame_b, test.env.feeds[0]->next_free() + 700);
            bad_copies[0]++;
            break;
          case 5:  // a second copy on the active copy's feed
            test.send_one(0, frame_a, slot);
            test.send_one(0, frame_a, slot + 2);
            test.send_one(1, damage_frame(frame_b, kind, fault_b), slot + 3, fault_b);
            mark(1, kind);
            bad_copies[1]++;
            break;
        }
        triggers++;
      }
    }
  }

  // the stimulus must be bad for the intended reasons
  gsk::DedupModel& model = test.model();
  for (size_t i = 0; i < model.copies().size(); i++) {
    const gsk::CopyClass& cls = model.results()[i].copy_class;
    if (!cls.is_trigger) env.check.fail("stimulus copy " + std::to_string(i) + " is not a trigger");
  }
  for (const auto& [index, kind] : damaged) {
    const gsk::CopyClass& cls = model.results()[index].copy_class;
    env.check.expect(!cls.good && cls.reason == damage_reason(kind),
                     "stimulus copy " + std::to_string(index) + " has verdict reason " +
                         std::to_string(static_cast<int>(cls.reason)) + ", meant " +
                         std::to_string(static_cast<int>(damage_reason(kind))));
  }

  test.min_orders = static_cast<uint64_t>(triggers) * 5 / 6;
  bool ok = test.finish();
  uint64_t model_bad[gsk::kNumFeeds] = {0, 0};
  for (size_t i = 0; i < test.dedup->copies().size(); i++) {
    const gsk::CopyClass& cls = test.dedup->results()[i].copy_class;
    if (cls.is_trigger && !cls.good) model_bad[test.dedup->copies()[i].feed]++;
  }
  std::map<int, uint64_t> reasons[gsk::kNumFeeds];
  for (size_t i = 0; i < test.dedup->copies().size(); i++) {
    const gsk::CopyClass& cls = test.dedup->results()[i].copy_class;
    if (cls.is_trigger && !cls.good) reasons[test.dedup->copies()[i].feed][static_cast<int>(cls.reason)]++;
  }
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    std::printf("feed %d model verdicts:", f);
    for (const auto& [reason, count] : reasons[f]) {
      std::printf(" reason %d x%llu", reason, static_cast<unsigned long long>(count));
    }
    std::printf("\nfeed %d counters FCS %u ERR_CHAR %u PREAMBLE %u LONG %u SHORT %u UDP_LEN %u UDP_CSUM %u\n",
                f, env.read(reg::feed_counter(f, 3)), env.read(reg::feed_counter(f, 4)),
                env.read(reg::feed_counter(f, 5)), env.read(reg::feed_counter(f, 6)),
                env.read(reg::feed_counter(f, 7)), env.read(reg::feed_counter(f, 11)),
                env.read(reg::feed_counter(f, 12)));
  }
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    env.check.expect(model_bad[f] == bad_copies[f], "model counts " + std::to_string(model_bad[f]) +
                                                        " bad copies on feed " + std::to_string(f) +
                                                        ", stimulus made " + std::to_string(bad_copies[f]));
    check_counter(env, reg::feed_counter(f, reg::kFeedBadVerdict), bad_copies[f],
                  "FST_BAD_VERDICT of feed " + std::to_string(f));
  }
  check_counter(env, reg::dedup_counter(11), test.dedup->entries_without_outcome(), "DST_DROP");
  return ok && env.check.failures.empty();
}

bool tc_skew(Env& env) {
  TopTest test(env);
  test.default_config(8);
  if (!test.bring_up()) return false;
  int triggers = 0;
  for (int repeat = 0; repeat < 6; repeat++) {
    for (int skew = -kSkewMax; skew <= kSkewMax; skew++) {
      test.send_pair(test.random_trigger(), skew, {}, {}, true, true, test.feeds_free() + 30);
      triggers++;
    }
  }
  test.min_orders = static_cast<uint64_t>(triggers);
  bool ok = test.finish();

  // byte 11 decides which feed wins
  for (const gsk::Commit& commit : test.dedup->commits()) {
    const gsk::FeedCopy& winner = test.dedup->copies()[commit.copy_index];
    for (size_t i = 0; i < test.dedup->copies().size(); i++) {
      const gsk::FeedCopy& other = test.dedup->copies()[i];
      if (i == static_cast<size_t>(commit.copy_index) ||
          test.dedup->results()[i].copy_class.trigger.id != commit.id) {
        continue;
      }
      bool first = winner.header_cycle < other.header_cycle ||
                   (winner.header_cycle == other.header_cycle && winner.feed == 0);
      env.check.expect(first, "trigger " + std::to_string(commit.id) + " won by the later copy");
    }
  }
  return ok && env.check.failures.empty();
}

bool tc_patch(Env& env) {
  TopTest test(env);
  test.default_config(6);
  env.config.compact_reports = true;

  // lengths 1 to 256 with slots of every width at odd and even offsets
  const int lengths[] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 15, 16, 17, 31, 33,
                         63, 64, 65, 127, 128, 129, 200, 254, 255, 256};
  int tpl = 10;
  for (int length : lengths) {
    std::vector<gsk::SlotConfig> slots;
    int position = length > 1 ? 1 : 0;
    for (int k = 0; k < gsk::kNumSlots; k++) {
      int width = ((tpl + 3 * k) % 8) + 1;
      if (position >= length || position > 255) break;
      width = std::min(width, length - position);
      slots.push_back({static_cast<uint16_t>(position), static_cast<uint8_t>(width)});
      position += width + static_cast<int>(env.random() % 3);
    }
    if (length == 256) slots.back() = {248, 8};
    test.set_template(tpl++, length, slots);
  }

  // a template left disabled and a session never installed get reports
  int disabled = tpl;
  test.set_template(disabled, 24, {{5, 4}});
  env.config.templates[disabled].enabled = false;
  int absent = 62;
  if (!test.bring_up()) return false;
  for (int i = 0; i < 4; i++) {
    test.send_pair(test.random_trigger(-1, disabled), random_skew(env), {}, {}, true, true,
                   test.feeds_free() + 60);
    test.send_pair(test.random_trigger(absent, 1), random_skew(env), {}, {}, true, true,
                   test.feeds_free() + 60);
  }

  int sent = 0;
  for (int t : test.templates) {
    int slots = env.config.templates[t].slot_count;
    for (int count = 0; count <= gsk::kNumSlots + 1; count++) {
      for (int repeat = 0; repeat < (count <= slots ? 2 : 1); repeat++) {
        gsk::Trigger trigger = test.random_trigger(-1, t);
        trigger.patch_count = static_cast<uint8_t>(count);
        trigger.trail.resize(env.random() % 4 == 0 ? 32 : env.random() % 5);
        test.send_pair(trigger, random_skew(env), {}, {}, true, true, test.feeds_free() + 60);
        sent += count <= slots && t != disabled;
      }
    }
  }
  test.min_orders = static_cast<uint64_t>(sent);
  return test.finish();
}

bool tc_seq_wrap(Env& env) {
  TopTest test(env);
  test.default_config(4);
  for (int session : test.sessions) {
    gsk::SessionConfig& config = env.config.sessions[session];
    config.snd_una = 0xFFFFFFFFu - static_cast<uint32_t>(env.random() % 700);
    config.snd_nxt = config.snd_una;
    config.rcv_nxt = 0xFFFFFF00u + static_cast<uint32_t>(env.random() % 200);
  }
  if (!test.bring_up()) return false;

  constexpr int kTriggers = 160;
  for (int i = 0; i < kTriggers; i++) {
    gsk::Trigger trigger = test.random_trigger(-1, 2 + static_cast<int>(env.random() % 2));
    test.send_pair(trigger, random_skew(env), {}, {}, true, true, test.feeds_free() + 60);
  }
  for (int round = 0; round < 3; round++) {
    env.run(3000);
    for (int session : test.sessions) {
      Bytes data(120 + env.random() % 200);
      for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
      env.peers[env.config.sessions[session].port]->send_data(session, data);
    }
  }
  test.min_orders = kTriggers;
  bool ok = test.finish();
  for (int session : test.sessions) {
    const SessionTrack& track = test.scoreboard->tracks[session];
    env.check.expect(track.stream_end < env.config.sessions[session].snd_nxt,
                     "session " + std::to_string(session) + " never wrapped its sequence");
    uint32_t una = env.read(reg::session_word(session, 1));
    uint32_t nxt = env.read(reg::session_word(session, 2));
    env.check.expect(nxt == track.stream_end, "session " + std::to_string(session) +
                                                  " snd_nxt reads " + std::to_string(nxt));
    env.check.expect(una == track.stream_end, "session " + std::to_string(session) +
                                                  " snd_una reads " + std::to_string(una));
  }
  return ok && env.check.failures.empty();
}

bool tc_ack_ahead(Env& env) {
  TopTest test(env);
  test.default_config(2);
  if (!test.bring_up()) return false;
  test.allowed_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.ack_lost_segment",
                        "tcp.analysis.retransmission", "tcp.analysis.fast_retransmission"};

  for (int i = 0; i < 12; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  env.drain(100000);

  int aheads = 0;
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    PeerSession& state = peer.sessions[session];
    uint32_t una_before = env.read(reg::session_word(session, 1));

    // with payload, then a bare acknowledgment
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = state.rcv_nxt + 100000;
    tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
    tcp.window = state.window_raw;
    peer.send_segment(session, tcp, Bytes(20, 0xA5));
    env.run(400);
    tcp.flags = gsk::kTcpAck;
    tcp.ack = state.rcv_nxt + 7;
    peer.send_segment(session, tcp, {});
    aheads += 2;
    env.drain(20000);
    uint32_t una_after = env.read(reg::session_word(session, 1));
    env.check.expect(una_before == una_after, "session " + std::to_string(session) +
                                                  ": snd_una moved on an acknowledgment of unsent data");
    peer.send_data(session, Bytes(33, 0x5A));
  }
  for (int i = 0; i < 12; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  test.min_orders = 24;
  bool ok = test.finish();
  env.check.expect(test.scoreboard->ack_ahead == static_cast<uint64_t>(aheads),
                   "model saw " + std::to_string(test.scoreboard->ack_ahead) + " ACKs ahead");
  check_counter(env, reg::tcp_tx_counter(reg::kTcpTxAckAhead), aheads, "CST_ACK_AHEAD");
  return ok && env.check.failures.empty();
}

bool tc_peer_data(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  test.allowed_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.out_of_order",
                        "tcp.analysis.retransmission", "tcp.analysis.spurious_retransmission",
                        "tcp.analysis.fast_retransmission", "tcp.analysis.lost_segment",
                        "tcp.analysis.ack_lost_segment"};
  std::map<int, Bytes> sent;
  auto fresh = [&](size_t size) {
    Bytes data(size);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
    return data;
  };

  // in order, several segment sizes, one session at a time so that the
  // payload FIFO, whose size is not specified, is not the subject here
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    for (size_t size : {1, 17, 600, 1460, 2000}) {
      Bytes data = fresh(size);
      peer.send_data(session, data);
      sent[session].insert(sent[session].end(), data.begin(), data.end());
    }
    env.drain(50000);
  }

  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    PeerSession& state = peer.sessions[session];
    const Bytes& history = sent[session];
    gsk::TcpFields tcp;
    tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
    tcp.ack = state.rcv_nxt;
    tcp.window = state.window_raw;

    // a retransmission overlapping new data is trimmed
    Bytes overlap(history.end() - 10, history.end());
    Bytes extra = fresh(25);
    overlap.insert(overlap.end(), extra.begin(), extra.end());
    tcp.seq = state.snd_nxt - 10;
    peer.send_segment(session, tcp, overlap);
    if (state.sent_segments.empty()) state.retransmit_due = env.cycle + peer.faults.retransmit_cycles;
    state.sent_segments[state.snd_nxt] = extra;
    state.snd_nxt += 25;
    sent[session].insert(sent[session].end(), extra.begin(), extra.end());
    env.run(300);

    // a full duplicate
    tcp.seq = state.snd_nxt - 25;
    peer.send_segment(session, tcp, extra);
    env.run(300);

    // out of order, then the gap, then the piece again
    Bytes gap = fresh(50);
    Bytes later = fresh(30);
    tcp.seq = state.snd_nxt + 50;
    peer.send_segment(session, tcp, later);
    env.run(300);
    peer.send_data(session, gap);
    peer.send_data(session, later);
    env.run(300);
  }

  // data that arrives while an order is on the wire
  int armed = 0;
  int session_on_wire = test.sessions[0];
  int port = env.config.sessions[session_on_wire].port;
  env.port_tx[port]->on_start = [&](uint64_t) {
    if (armed > 0) {
      armed--;
      env.peers[port]->send_data(session_on_wire, fresh(6));
    }
  };
  for (int i = 0; i < 6; i++) {
    armed = 1;
    test.send_pair(test.random_trigger(session_on_wire, 3), 0, {}, {}, true, true,
                   test.feeds_free() + 20);
    env.drain(20000);
  }
  env.port_tx[port]->on_start = nullptr;
  for (int i = 0; i < 20; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  test.min_orders = 26;
  bool ok = test.finish();
  env.check.expect(test.scoreboard->trimmed >= test.sessions.size(), "no trimmed segment seen");

  // every data segment for a session is passed, dropped or refused, and a
  // refusal for lack of room is legal, so only the sum is exact
  uint64_t passed = 0;
  uint64_t dropped = 0;
  uint64_t refused = 0;
  uint64_t trimmed = 0;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    passed += env.read(reg::port_rx_counter(p, 6));
    dropped += env.read(reg::port_rx_counter(p, reg::kPortRxOutOfOrder));
    trimmed += env.read(reg::port_rx_counter(p, 8));
    refused += env.read(reg::port_rx_counter(p, 9));
  }
  uint64_t segments = test.scoreboard->data_segments;
  std::printf("peer data segments %llu: passed %llu, dropped %llu, refused %llu, trimmed %llu\n",
              static_cast<unsigned long long>(segments), static_cast<unsigned long long>(passed),
              static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(refused),
              static_cast<unsigned long long>(trimmed));
  env.check.expect(passed + dropped + refused == segments,
                   "RST_IN_ORDER, RST_OUT_OF_ORDER and RST_NO_ROOM sum to " +
                       std::to_string(passed + dropped + refused) + " for " +
                       std::to_string(segments) + " data segments");
  env.check.expect(trimmed >= 1, "RST_TRIMMED did not count the overlapping segments");
  return ok && env.check.failures.empty();
}

bool tc_unknown_session(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;

  for (int p = 0; p < gsk::kNumPorts; p++) {
    ExchangePeer& peer = *env.peers[p];
    int session = -1;
    int other = -1;
    for (int s : test.sessions) {
      if (env.config.sessions[s].port == p && session < 0) session = s;
      if (env.config.sessions[s].port != p && other < 0) other = s;
    }
    std::vector<gsk::Packet> packets;
    gsk::Packet base = peer.packet_for(session);
    base.tcp.flags = gsk::kTcpAck;
    base.tcp.ack = env.config.sessions[session].snd_nxt;
    base.tcp.seq = env.config.sessions[session].rcv_nxt;
    base.payload = Bytes(11, 0x3C);

    gsk::Packet changed = base;
    changed.tcp.destination_port ^= 0x0100;
    packets.push_back(changed);
    changed = base;
    changed.tcp.source_port ^= 0x0001;
    packets.push_back(changed);
    changed = base;
    changed.ip.source ^= 0x00010000;
    packets.push_back(changed);
    changed = base;
    changed.eth.destination[5] ^= 0x40;
    packets.push_back(changed);
    changed = base;
    changed.eth.vlan = !changed.eth.vlan;
    packets.push_back(changed);
    changed = env.peers[1 - p]->packet_for(other);
    changed.eth = base.eth;
    changed.ip.destination = base.ip.destination;
    packets.push_back(changed);
    changed = base;
    changed.ip.protocol = gsk::kProtocolUdp;
    changed.udp.source_port = 1111;
    changed.udp.destination_port = 2222;
    packets.push_back(changed);
    for (gsk::Packet& packet : packets) {
      peer.send_frame(gsk::build_frame(packet));
      env.run(50);
    }

    // other ethertype, then frames that must be dropped
    Bytes other_type = gsk::build_frame(base);
    other_type[base.eth.vlan ? 16 : 12] = 0x88;
    other_type[base.eth.vlan ? 17 : 13] = 0xB5;
    other_type.resize(other_type.size() - 4);
    uint32_t fcs = gsk::crc32(other_type);
    for (int i = 0; i < 4; i++) other_type.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
    peer.send_frame(other_type);
    Bytes bad_tcp = gsk::build_frame(base);
    size_t tcp_at = gsk::parse_frame(bad_tcp).l4_offset;
    bad_tcp[tcp_at + 16] ^= 0x01;
    bad_tcp.resize(bad_tcp.size() - 4);
    fcs = gsk::crc32(bad_tcp);
    for (int i = 0; i < 4; i++) bad_tcp.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
    peer.send_frame(bad_tcp);
    Bytes bad_fcs = gsk::build_frame(changed);
    bad_fcs.back() ^= 0xFF;
    peer.send_frame(bad_fcs);

    // raw frames from the host leave as they are, padded and with an FCS
    for (size_t length : {14, 40, 61, 300}) {
      Bytes frame(length);
      for (uint8_t& byte : frame) byte = static_cast<uint8_t>(env.random());
      env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, p, frame));
      Bytes wire = frame;
      if (wire.size() < 60) wire.resize(60, 0);
      uint32_t crc = gsk::crc32(wire);
      for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
      test.raw_from_host[p].push_back(wire);
    }
    env.drain(20000);
  }

  for (int i = 0; i < 10; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  test.check_pcaps = false;
  test.min_orders = 10;
  bool ok = test.finish();
  check_counter(env, reg::port_rx_counter(0, 3), 1, "RST_TCP_CSUM_ERR of port 0");
  check_counter(env, reg::port_rx_counter(1, 3), 1, "RST_TCP_CSUM_ERR of port 1");
  check_counter(env, reg::port_rx_counter(0, 1), 1, "RST_FCS_ERR of port 0");
  check_counter(env, reg::port_rx_counter(1, 1), 1, "RST_FCS_ERR of port 1");
  // one frame for another MAC address and one with the wrong tagging per port
  check_counter(env, reg::port_rx_counter(0, 14), 2, "RST_NOT_OURS of port 0");
  check_counter(env, reg::port_rx_counter(1, 14), 2, "RST_NOT_OURS of port 1");
  return ok && env.check.failures.empty();
}

bool tc_reset_mid(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;

  // traffic, then reset while frames are on every interface
  for (int i = 0; i < 40; i++) {
    test.send_pair(test.random_trigger(-1, 3), random_skew(env), {}, {}, true, true,
                   test.feeds_free() + 10);
  }
  for (int session : test.sessions) {
    env.peers[env.config.sessions[session].port]->send_data(session, Bytes(900, 0x11));
  }
  env.run_until([&] { return env.port_tx[0]->in_frame() && env.port_tx[1]->in_frame(); }, 20000,
                "both order ports sending");

  // the reset lasts until every line has finished the frame it was sending
  env.begin_reset();
  env.cancel_pending(env.cycle + 1);
  uint64_t first = env.cycle + 40;
  for (const auto& line : env.feeds) first = std::max(first, line->next_free() + 4);
  for (const auto& line : env.port_rx) first = std::max(first, line->next_free() + 4);
  env.run(first - 1 - env.cycle);

  // frames that start in cycle 0 and frames that span the end of reset
  gsk::Trigger early = test.random_trigger();
  const ScheduledFrame& placed_a = env.feeds[0]->enqueue(test.trigger_frame(0, early), first);
  bool feed_a_exact = placed_a.start_cycle == first;
  env.feeds[1]->enqueue(test.trigger_frame(1, early), first - 3);
  gsk::Packet probe = env.peers[0]->packet_for(test.sessions[0]);
  probe.payload = Bytes(10, 0x22);
  bool port_exact = env.port_rx[0]->enqueue(gsk::build_frame(probe), first).start_cycle == first;
  env.port_rx[1]->enqueue(gsk::build_frame(env.peers[1]->packet_for(test.sessions[1])), first - 2);

  // register and stream accesses ready for cycle 0
  env.axil->max_delay = 0;
  int status_read = env.axil->post_read(reg::kStatus);
  int ttl_write = env.axil->post_write(reg::kIpTtl, 0x22);
  int command = env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(test.sessions[0]));
  Bytes raw(46, 0x77);
  env.host_tx->valid_probability = 1.0;
  env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, 0, raw));
  env.run(1);
  env.end_reset();
  env.check.expect(env.cycle == first, "reset bookkeeping off by " +
                                           std::to_string(static_cast<int64_t>(env.cycle - first)));
  for (int p = 0; p < gsk::kNumPorts; p++) test.frames_from_index[p] = env.block_frames[p].size();
  test.host_records_from = env.host_rx->records.size();

  // the host transmit stream stays not ready while STATUS reads INIT_DONE clear
  uint64_t first_ready = 0;
  uint64_t last_clear_read = 0;
  env.run_until([&] { return env.axil->done(command); }, 3000, "cycle 0 accesses");
  env.check.expect(env.axil->done(status_read) && env.axil->result(status_read).response == reg::kOkay &&
                       (env.axil->result(status_read).data & reg::kStatusInitDone) == 0,
                   "STATUS read in cycle 0 must answer OKAY with INIT_DONE clear");
  env.check.expect(env.axil->done(ttl_write) && env.axil->result(ttl_write).response == reg::kOkay,
                   "plain write in cycle 0 must answer OKAY");
  env.check.expect(env.axil->done(command) &&
                       env.axil->result(command).response == reg::kSlaveError,
                   "command during the sweep must answer SLVERR");
  env.axil->max_delay = 3;
  uint64_t limit = first + 2100;
  bool done = false;
  while (!done && env.cycle < limit) {
    int id = env.axil->post_read(reg::kStatus);
    while (!env.axil->done(id) && env.cycle < limit + 300) {
      if (env.top->o_htx_tready && first_ready == 0) first_ready = env.cycle;
      if (env.top->o_hrx_tvalid && first_ready == 0) first_ready = env.cycle;
      env.step();
    }
    if (!env.axil->done(id)) break;
    done = env.axil->result(id).data & reg::kStatusInitDone;
    if (!done) last_clear_read = env.axil->result(id).cycle;
  }
  env.check.expect(done, "INIT_DONE not set by cycle 2048 after reset");
  if (!done) return false;
  test.copies_from_cycle = env.cycle;
  env.check.expect(first_ready == 0 || first_ready + 4 > last_clear_read,
                   "host stream active at cycle " + std::to_string(first_ready) +
                       " while STATUS still read INIT_DONE clear at " + std::to_string(last_clear_read));
  env.check.expect(env.read(reg::kIpTtl) == 0x22, "IP_TTL written in cycle 0 did not take effect");
  check_counter(env, reg::feed_counter(0, reg::kFeedInitDrop), 1, "FST_INIT_DROP of feed A");
  check_counter(env, reg::feed_counter(1, reg::kFeedInitDrop), 0, "FST_INIT_DROP of feed B");
  check_counter(env, reg::feed_counter(1, reg::kFeedFrames), 0, "FST_FRAMES of feed B");
  check_counter(env, reg::port_rx_counter(0, reg::kPortRxInitDrop), 1, "RST_INIT_DROP of port 0");
  check_counter(env, reg::port_rx_counter(1, reg::kPortRxInitDrop), 0, "RST_INIT_DROP of port 1");
  env.check.expect(feed_a_exact && port_exact, "cycle 0 frames could not be placed");

  // second life: reprogram and run checked traffic
  Bytes wire = raw;
  wire.resize(60, 0);
  uint32_t crc = gsk::crc32(wire);
  for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
  test.raw_from_host[0].push_back(wire);
  if (!test.program_after_reset()) return false;
  for (int i = 0; i < 40; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 30);
  }
  test.min_orders = 40;
  test.check_pcaps = false;
  return test.finish();
}

bool tc_axil_errors(Env& env) {
  TopTest test(env);
  test.default_config(2);
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  auto expect_read = [&](uint32_t address, uint8_t response) {
    uint8_t got = 0;
    uint32_t data = env.read(address, &got);
    check.expect(got == response, "read of " + std::to_string(address) + " answered " +
                                      std::to_string(got) + ", expected " + std::to_string(response));
    if (response != reg::kOkay) {
      check.expect(data == 0, "error read of " + std::to_string(address) + " returned data");
    }
    return data;
  };
  auto expect_write = [&](uint32_t address, uint32_t value, uint8_t response, uint8_t strobe = 0xF) {
    uint8_t got = env.write(address, value, strobe);
    check.expect(got == response, "write of " + std::to_string(address) + " answered " +
                                      std::to_string(got) + ", expected " + std::to_string(response));
  };

  // unmapped addresses, including holes inside blocks
  const uint32_t holes[] = {0x00C, 0x02C, 0x03C, 0x040, 0x0FC, 0x104, 0x114, 0x120, 0x130,
                            0x17C, 0x1A4, 0x1BC, 0x1E4, 0x1FC, 0x200, 0x3FC, 0x450, 0x47C,
                            0x4D0, 0x540, 0x594, 0x630, 0x68C, 0x71C, 0x790, 0x844, 0x8C4,
                            0x920, 0x9A0, 0xA24, 0xC00, 0x1200, 0x2004, 0x2008, 0x200C,
                            0x2040, 0x3800, 0x4058, 0x18800, 0x20000, 0x3FFFC};
  uint32_t ctrl = env.read(reg::kCtrl);
  uint32_t ttl = env.read(reg::kIpTtl);
  for (uint32_t address : holes) {
    expect_read(address, reg::kDecodeError);
    expect_write(address, 0xFFFFFFFFu, reg::kDecodeError);
  }
  check.expect(env.read(reg::kCtrl) == ctrl && env.read(reg::kIpTtl) == ttl,
               "a refused write changed a register");
  check.expect(env.read(reg::kCtrl | 2) == ctrl, "address bits 1:0 are not ignored");
  check.expect(expect_read(reg::kId, reg::kOkay) == 0x47534B54u, "ID value");
  check.expect(expect_read(reg::kCaps, reg::kOkay) == 0x00804040u, "CAPS value");

  // read-only registers, counters and readback words
  for (uint32_t address : {reg::kId, reg::kVersion, reg::kCaps, reg::kStatus,
                           reg::feed_counter(0, 0), reg::dedup_counter(1), reg::host_counter(8),
                           reg::session_word(test.sessions[0], 0), reg::session_word(5, 7)}) {
    uint32_t before = env.read(address);
    expect_write(address, ~before, reg::kSlaveError);
    if (address != reg::kStatus) {
      check.expect(env.read(address) == before, "read-only word changed by a write");
    }
  }

  // install refusals, one staging fault at a time
  int idle = 40;
  gsk::SessionConfig good = test.session_defaults(idle, 0);
  std::vector<std::function<void(gsk::SessionConfig&)>> faults = {
      [](gsk::SessionConfig& s) { s.snd_wscale = 15; },
      [](gsk::SessionConfig& s) { s.rcv_wscale = 15; },
      [](gsk::SessionConfig& s) { s.mss = 255; },
      [](gsk::SessionConfig& s) { s.mss = 1461; },
      [](gsk::SessionConfig& s) { s.token_burst = 0; },
      [](gsk::SessionConfig& s) { s.rto_init = 0; },
      [](gsk::SessionConfig& s) { s.rto_init = s.rto_max + 1; },
      [](gsk::SessionConfig& s) { s.retry_limit = 0; },
      [](gsk::SessionConfig& s) { s.entry_cap = 0; },
      [](gsk::SessionConfig& s) { s.entry_cap = 65; },
      [](gsk::SessionConfig& s) { s.block_cap = 0; },
      [](gsk::SessionConfig& s) { s.block_cap = 2049; },
  };
  for (size_t i = 0; i < faults.size(); i++) {
    gsk::SessionConfig staged = good;
    faults[i](staged);
    test.driver.stage_session(staged);
    check.expect(test.driver.session_command(idle, 0) == reg::kSlaveError,
                 "install fault " + std::to_string(i) + " not refused");
    check.expect((env.read(reg::session_word(idle, 0)) & 1) == 0,
                 "refused install left the session installed");
  }
  test.driver.stage_session(env.config.sessions[test.sessions[0]]);
  check.expect(test.driver.session_command(test.sessions[0], 0) == reg::kSlaveError,
               "install of an installed session not refused");
  check.expect(test.driver.session_command(idle, 1) == reg::kSlaveError,
               "remove of an idle session not refused");
  check.expect(test.driver.session_command(idle, 2) == reg::kSlaveError, "operation 2 not refused");
  check.expect(test.driver.session_command(idle, 3) == reg::kSlaveError, "operation 3 not refused");
  expect_write(reg::kSessionCommand, static_cast<uint32_t>(idle), reg::kSlaveError, 0x7);
  check.expect((env.read(reg::session_word(idle, 0)) & 1) == 0, "partial-strobe install took effect");

  // template writes while enabled, and enable refusals
  int enabled = test.templates[1];
  uint32_t word = env.read(reg::template_byte_word(enabled, 4));
  expect_write(reg::template_byte_word(enabled, 4), ~word, reg::kSlaveError);
  check.expect(env.read(reg::template_byte_word(enabled, 4)) == word, "enabled template changed");
  expect_write(reg::template_descriptor(enabled) + reg::kTemplateLength, 3, reg::kSlaveError);
  expect_write(reg::template_descriptor(enabled) + reg::kTemplateControl, 1, reg::kSlaveError);
  expect_write(reg::template_descriptor(enabled) + reg::kTemplateControl, 0, reg::kSlaveError, 0xE);
  int spare = 50;
  uint32_t base = reg::template_descriptor(spare);
  struct Refusal {
    uint32_t length;
    uint32_t slot01;
    uint32_t slot23;
  };
  const Refusal refusals[] = {
      {0, 0, 0},                                    // length zero
      {257, 0, 0},                                  // length above 256
      {16, 0x8000u | (0 << 8) | 2, 0},              // width zero
      {16, 0x8000u | (9 << 8) | 2, 0},              // width above 8
      {16, 0x8000u | (4 << 8) | 13, 0},             // ends past the length
      {16, 0x8000u | (4 << 8) | 2 | ((0x8000u | (4 << 8) | 4) << 16), 0},  // overlap
      {16, ((0x8000u | (2 << 8) | 4) << 16), 0},    // slot 1 without slot 0
      {16, 0x8000u | (2 << 8) | 1, 0x8000u | (2 << 8) | 8},  // slot 2 without slot 1
  };
  for (const Refusal& refusal : refusals) {
    expect_write(base + reg::kTemplateLength, refusal.length, reg::kOkay);
    expect_write(base + reg::kTemplateSlot01, refusal.slot01, reg::kOkay);
    expect_write(base + reg::kTemplateSlot23, refusal.slot23, reg::kOkay);
    expect_write(base + reg::kTemplateControl, 1, reg::kSlaveError);
    if (env.read(base + reg::kTemplateControl) & 1) {
      check.fail("template enabled with length " + std::to_string(refusal.length) + ", slots " +
                 std::to_string(refusal.slot01) + " and " + std::to_string(refusal.slot23));
      env.write(base + reg::kTemplateControl, 0);
    }
  }
  expect_write(base + reg::kTemplateControl, 0, reg::kOkay);

  // a command while another is busy: remove a session with an order on the wire
  expect_write(reg::kIrqStatus, 0xFF, reg::kOkay);
  check.expect((env.read(reg::kIrqStatus) & 0xFE) == 0, "IRQ_STATUS not cleared by W1C");
  int victim = test.sessions[0];
  int port = env.config.sessions[victim].port;
  int busy_reply = -1;
  int second = -1;
  env.port_tx[port]->on_start = [&](uint64_t) {
    if (busy_reply < 0) {
      env.axil->max_delay = 0;
      busy_reply = env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(victim) | (1u << 8));
      second = env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(test.sessions[1]) | (1u << 8));
    }
  };
  test.send_pair(test.random_trigger(victim, 3), 0, {}, {}, true, true, test.feeds_free() + 20);
  env.run_until([&] { return second >= 0 && env.axil->done(second); }, 20000, "remove during an order");
  env.port_tx[port]->on_start = nullptr;
  env.axil->max_delay = 3;
  if (second >= 0 && env.axil->done(second)) {
    check.expect(env.axil->result(busy_reply).response == reg::kOkay, "remove answered an error");
    check.expect(env.axil->result(second).response == reg::kSlaveError,
                 "command while CMD_BUSY not refused");
  }
  env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                "remove completing");
  check.expect((env.read(reg::session_word(test.sessions[1], 0)) & 1) == 1,
               "refused remove took effect");
  check.expect((env.read(reg::session_word(victim, 0)) & 1) == 0, "removed session still installed");
  check.expect(env.read(reg::kSessionCommand) == (static_cast<uint32_t>(victim) | (1u << 8)),
               "SESS_CMD does not read back the last accepted command");
  test.expected_events[victim].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});

  // the removal raises CMD_DONE and SESSION_EVENT, and the interrupt follows the mask
  uint32_t pending = env.read(reg::kIrqStatus);
  check.expect((pending & 0x6) == 0x6, "IRQ_STATUS after a removal reads " + std::to_string(pending));
  check.expect(!env.top->o_irq, "interrupt high while every bit is masked");
  expect_write(reg::kIrqMask, ~0x2u, reg::kOkay);
  env.run(3);
  check.expect(env.top->o_irq, "interrupt low with CMD_DONE pending and unmasked");
  expect_write(reg::kIrqStatus, 0x2, reg::kOkay);
  env.run(3);
  check.expect(!env.top->o_irq, "interrupt high after CMD_DONE was cleared");
  check.expect((env.read(reg::kIrqStatus) & 0x6) == 0x4, "W1C cleared the wrong bits");
  expect_write(reg::kIrqMask, 0xFF, reg::kOkay);
  test.min_orders = 1;
  test.check_pcaps = false;
  return test.finish();
}

bool tm_feed_line_rate(Env& env) {
  TopTest test(env);
  test.default_config(8);
  // a few times the normal run, so that a hang stops on the cycle count
  // well before the runner's wall-clock limit
  env.watchdog_cycles = 300000;
  if (!test.bring_up()) return false;
  constexpr int kTriggers = 2000;
  for (int i = 0; i < kTriggers; i++) {
    gsk::Trigger trigger = test.random_trigger(-1, 0);
    trigger.patch_count = 0;
    trigger.trail.clear();
    test.send_pair(trigger, 0);
  }
  uint64_t first = env.sent_copies.front().frame.start_cycle;
  uint64_t last = env.sent_copies.back().frame.end_cycle;
  test.min_orders = kTriggers;
  bool ok = test.finish();
  double cycles_per_trigger = static_cast<double>(last - first) / kTriggers;
  uint32_t triggers_a = env.read(reg::feed_counter(0, reg::kFeedTriggers));
  uint32_t triggers_b = env.read(reg::feed_counter(1, reg::kFeedTriggers));
  uint32_t overload = env.read(reg::dedup_counter(reg::kDedupOverload));
  uint64_t dropped = (2ull * kTriggers - triggers_a - triggers_b) + overload +
                     (kTriggers - test.scoreboard->orders_compared);
  std::printf("feed line use: %.2f cycles per trigger\n", cycles_per_trigger);
  test.figure("feed_triggers_dropped", static_cast<double>(dropped), "triggers", "0");
  env.check.expect(cycles_per_trigger < 21.5, "feeds not at line rate");
  env.check.expect(triggers_a == kTriggers && triggers_b == kTriggers, "feed trigger counters");
  env.check.expect(dropped == 0, "triggers dropped at line rate");
  return ok && env.check.failures.empty();
}

bool tm_bloom_fp(Env& env) {
  TopTest test(env);
  test.default_config(8);
  env.watchdog_cycles = 1000000;
  if (!test.bring_up()) return false;
  constexpr int kGeneration = 4096;
  constexpr int kMeasured = 3 * kGeneration + 2000;
  auto send = [&](int count) {
    for (int i = 0; i < count; i++) {
      gsk::Trigger trigger = test.random_trigger(-1, 0);
      trigger.id = env.random();
      trigger.patch_count = 0;
      trigger.trail.clear();
      test.send_pair(trigger, 0);
    }
  };
  auto exact_path = [&] {
    return static_cast<double>(env.read(reg::exact_counter(reg::kExactLookup))) -
           static_cast<double>(env.read(reg::exact_counter(reg::kExactFound)));
  };

  // counting starts at the first close, once the previous set holds a full generation
  send(kGeneration);
  test.run_until_quiet();
  uint32_t first_swaps = env.read(reg::dedup_counter(12));
  double path_before = exact_path();
  double fresh_before = env.read(reg::dedup_counter(reg::kDedupNew));
  env.check.expect(first_swaps == 1, "generation closes after the first 4,096 IDs: " +
                                         std::to_string(first_swaps));

  send(kMeasured);
  test.min_orders = kGeneration + kMeasured;
  test.check_feed_pcaps = false;
  test.rebuild_frames = false;
  bool ok = test.finish();
  double path = exact_path() - path_before;
  double fresh = env.read(reg::dedup_counter(reg::kDedupNew)) - fresh_before;
  uint32_t swaps = env.read(reg::dedup_counter(12));
  double fraction = fresh > 0 ? 100.0 * path / fresh : 100.0;
  std::printf("after the first close: exact-path first copies %.0f, new entries %.0f, generation closes %u\n",
              path, fresh, swaps);
  test.figure("bloom_exact_path", fraction, "%", "<=0.1");
  env.check.expect(fresh == kMeasured, "DST_NEW differs from the unique IDs sent");
  env.check.expect(swaps == (kGeneration + kMeasured) / kGeneration,
                   "generation closes other than one per 4,096 commits");
  env.check.expect(fraction <= 0.1, "exact-table path above 0.1% of first copies");
  return ok && env.check.failures.empty();
}

bool tm_throughput(Env& env) { return throughput_test(env, LoadOptions{}); }

bool throughput_test(Env& env, const LoadOptions& options) {
  TopTest test(env);
  test.default_config(8);
  env.watchdog_cycles = 600000;
  if (options.configure) options.configure(test);
  if (!test.bring_up()) return false;
  if (options.prepare && !options.prepare(test)) return false;
  test.check_feed_pcaps = false;

  constexpr uint64_t kWindow = 200000;
  constexpr int kQueued = 14;
  std::vector<int> by_port[gsk::kNumPorts];
  for (int session : test.sessions) {
    std::vector<int>& list = by_port[env.config.sessions[session].port];
    if (!options.one_session_per_port || list.empty()) list.push_back(session);
  }
  uint64_t requested[gsk::kNumPorts] = {0, 0};
  uint64_t start = 0;
  while (start == 0 || env.cycle < start + kWindow + 1000) {
    for (int p = 0; p < gsk::kNumPorts; p++) {
      uint64_t carried = env.block_frames[p].size();
      if (requested[p] < carried + kQueued && env.feeds[0]->next_free() <= env.cycle + 30) {
        int session = by_port[p][env.random() % by_port[p].size()];
        gsk::Trigger trigger = test.random_trigger(session, 3);
        if (options.shape) options.shape(test, trigger);
        test.send_pair(trigger, 0);
        requested[p]++;
      }
    }
    if (start == 0 && !env.block_frames[0].empty() && !env.block_frames[1].empty()) {
      start = env.cycle + 3000;
    }
    env.step();
  }
  uint64_t load_end = env.cycle;
  test.min_orders = 4000;
  test.rebuild_frames = false;
  bool ok = test.finish();
  for (int p = 0; p < gsk::kNumPorts; p++) {
    // wire bytes in the window from the port's first start, a frame that
    // runs past the window counted only up to the window's end
    uint64_t bytes = 0;
    uint64_t first = 0;
    for (const ReceivedFrame& frame : env.block_frames[p]) {
      if (frame.start_cycle < start) continue;
      if (first == 0) first = frame.start_cycle;
      if (frame.start_cycle >= first + kWindow) break;
      uint64_t room = 4 * (first + kWindow - frame.start_cycle);
      bytes += std::min<uint64_t>(frame.bytes.size() + kPreambleBytes + kNominalGap, room);
    }
    double percent = 100.0 * static_cast<double>(bytes) / (4.0 * kWindow);
    test.figure("throughput_port" + std::to_string(p), percent, "%", ">=98");
    env.check.expect(first != 0 && first + kWindow <= load_end,
                     "port " + std::to_string(p) + ": no full window under load");
    env.check.expect(percent >= 98.0, "port " + std::to_string(p) + " below 98% of line rate");
  }
  if (options.check) ok &= options.check(test);
  return ok && env.check.failures.empty();
}

// one latency case: the patch count and the shape of the copy that wins
struct LatencyCase {
  int patches = 0;
  int feed = 0;
  bool tagged = false;
  size_t last_byte = 0;
  uint64_t planned = 0;
  uint64_t orders = 0;
  uint64_t least = ~0ull;
  uint64_t most = 0;
};

bool tm_latency(Env& env) { return latency_test(env, LoadOptions{}); }

bool latency_test(Env& env, const LoadOptions& options) {
  TopTest test(env);
  test.default_config(4);
  env.config.speculation = true;
  // feed B also takes untagged frames, so both shapes run on both feeds
  env.config.feed_vlan[1].tag_required = false;
  env.config.feed_vlan[1].untagged_ok = true;
  env.watchdog_cycles = 500000;
  if (options.configure) options.configure(test);
  if (!test.bring_up()) return false;
  if (options.prepare && !options.prepare(test)) return false;

  constexpr uint64_t kTarget = 12;
  constexpr uint64_t kGap = 1000;
  // the other feed's copy follows the measured one by this many cycles
  constexpr uint64_t kOtherSkew = 4;

  std::vector<LatencyCase> cases;
  for (int patches = 0; patches <= gsk::kNumSlots; patches++) {
    for (int feed = 0; feed < gsk::kNumFeeds; feed++) {
      for (bool tagged : {false, true}) {
        LatencyCase latency_case;
        latency_case.patches = patches;
        latency_case.feed = feed;
        latency_case.tagged = tagged;
        cases.push_back(latency_case);
      }
    }
  }

  // every template that takes the patch count, each with and without trailing bytes
  auto header_word = [](const Bytes& frame) {
    return (kPreambleBytes + gsk::parse_frame(frame).l4_offset + 8 + 11) / 4;
  };
  std::map<uint64_t, size_t> case_of;
  size_t next_session = 0;
  for (size_t index = 0; index < cases.size(); index++) {
    LatencyCase& latency_case = cases[index];
    const std::vector<int>& templates = options.templates.empty() ? test.templates : options.templates;
    for (int tpl : templates) {
      if (env.config.templates[tpl].slot_count < latency_case.patches) continue;
      if (options.take_case && !options.take_case(tpl, latency_case.patches)) continue;
      for (int tail : {0, 32}) {
        int session = test.sessions[next_session++ % test.sessions.size()];
        gsk::Trigger trigger = test.random_trigger(session, tpl);
        trigger.patch_count = static_cast<uint8_t>(latency_case.patches);
        trigger.trail.assign(tail, 0x6B);
        if (options.shape) options.shape(test, trigger);
        int other = 1 - latency_case.feed;
        int tagged = latency_case.tagged ? 1 : 0;
        Bytes first = test.trigger_frame(latency_case.feed, trigger, -1, false, tagged);
        Bytes second = test.trigger_frame(other, trigger, -1, false, tagged);
        int sent = test.send_one(latency_case.feed, first, test.feeds_free() + kGap);
        uint64_t header = env.sent_copies[sent].frame.start_cycle + header_word(first);
        test.send_one(other, second, header + kOtherSkew - header_word(second));
        case_of[trigger.id] = index;
        latency_case.planned++;
      }
    }
  }
  test.min_orders = case_of.size();
  test.allow_aborts = false;
  bool ok = test.finish();

  // each order measured on an idle port, from the last field byte of the copy that won
  for (const gsk::Commit& commit : test.dedup->commits()) {
    auto found = case_of.find(commit.id);
    auto order = test.scoreboard->sent_orders.find(commit.id);
    if (found == case_of.end() || order == test.scoreboard->sent_orders.end()) continue;
    LatencyCase& latency_case = cases[found->second];
    const gsk::FeedCopy& copy = test.dedup->copies()[commit.copy_index];
    std::string what = "trigger " + std::to_string(commit.id);
    if (commit.feed != latency_case.feed) {
      env.check.fail(what + ": won by the later copy");
      continue;
    }
    bool idle = true;
    for (const ReceivedFrame& frame : env.block_frames[order->second.port]) {
      if (frame.start_cycle >= order->second.start_cycle) break;
      idle = idle && frame.end_cycle < commit.fields_cycle;
    }
    if (!idle) {
      env.check.fail(what + ": port not idle after the last field byte");
      continue;
    }
    uint64_t latency = order->second.start_cycle - commit.fields_cycle;
    size_t header = gsk::parse_frame(copy.frame).l4_offset + 8 + 11;
    latency_case.last_byte = header + 8 * latency_case.patches;
    latency_case.orders++;
    latency_case.least = std::min(latency_case.least, latency);
    latency_case.most = std::max(latency_case.most, latency);
  }

  uint64_t worst = 0;
  std::printf(
      "latency table: patches, feed, tag, last field byte, lane, orders, least, most, target\n");
  for (const LatencyCase& latency_case : cases) {
    std::string name = "latency case " + std::to_string(latency_case.patches) + " patches, feed " +
                       (latency_case.feed == 0 ? "A" : "B") +
                       (latency_case.tagged ? ", tagged" : ", untagged");
    if (latency_case.planned == 0) continue;
    if (latency_case.orders == 0) {
      env.check.fail(name + ": not measured");
      continue;
    }
    std::printf("latency row: %d, %s, %s, %zu, %zu, %llu, %llu, %llu, <=%llu\n",
                latency_case.patches, latency_case.feed == 0 ? "A" : "B",
                latency_case.tagged ? "yes" : "no",
                latency_case.last_byte, latency_case.last_byte % 4,
                static_cast<unsigned long long>(latency_case.orders),
                static_cast<unsigned long long>(latency_case.least),
                static_cast<unsigned long long>(latency_case.most),
                static_cast<unsigned long long>(kTarget));
    env.check.expect(latency_case.most <= kTarget,
                     name + ": " + std::to_string(latency_case.most) + " cycles");
    worst = std::max(worst, latency_case.most);
  }
  test.figure("trigger_to_order_latency", static_cast<double>(worst), "cycles", "<=12");
  if (options.check) ok &= options.check(test);
  return ok && env.check.failures.empty();
}

bool tc_host_segments(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};

  // the unspecified staging time of a record must stay well inside this gap
  constexpr uint64_t kGap = 400;
  const std::vector<size_t> sizes = {1, 1460, 3, 64, 700, 1459};
  auto wait_for_feeds = [&] { env.run(test.feeds_free() - env.cycle + kGap); };
  auto send_record = [&](int session) {
    size_t size = test.host_segments.size() < sizes.size() ? sizes[test.host_segments.size()]
                                                          : 1 + env.random() % 1460;
    Bytes payload(size);
    for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, payload));
    bool accepted = env.run_until([&] { return env.host_tx->idle(); }, 20000, "payload record accepted");
    test.host_segments.push_back({session, payload, env.host_tx->accept_cycles.back()});
    env.run(kGap);
    return accepted;
  };

  int triggers = 0;
  bool ok = true;
  for (int round = 0; round < 5; round++) {
    for (int session : test.sessions) {
      ok &= send_record(session);
      if (round % 2 == 1) ok &= send_record(session);
      test.send_pair(test.random_trigger(session), random_skew(env), {}, {}, true, true,
                     test.feeds_free() + 20);
      triggers++;
      wait_for_feeds();
    }
  }

  // host records for every session in one burst, then triggers for all
  for (int session : test.sessions) ok &= send_record(session);
  for (int session : test.sessions) {
    test.send_pair(test.random_trigger(session), random_skew(env), {}, {}, true, true,
                   test.feeds_free() + 20);
    triggers++;
  }
  wait_for_feeds();
  for (int session : test.sessions) ok &= send_record(session);

  test.min_orders = triggers;
  ok &= test.finish();
  check_counter(env, reg::build_counter(1), test.host_segments.size(), "OST_HSEGS");
  return ok && env.check.failures.empty();
}

bool tc_data_ack_not_duplicate(Env& env) {
  TopTest test(env);
  test.default_config(2);
  if (!test.bring_up()) return false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  auto fresh = [&](size_t size) {
    Bytes data(size);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
    return data;
  };

  for (int i = 0; i < 8; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  env.drain(100000);
  uint32_t dup_before = env.read(reg::tcp_tx_counter(3));

  int triggers = 8;
  int pure_duplicates = 0;
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    PeerSession& state = peer.sessions[session];
    uint32_t una = env.read(reg::session_word(session, 1));

    // orders outstanding and not acknowledged
    state.withhold_acks = true;
    for (int i = 0; i < 3; i++) {
      test.send_pair(test.random_trigger(session), 0, {}, {}, true, true, test.feeds_free() + 40);
      triggers++;
    }
    env.run(test.feeds_free() - env.cycle + 600);
    uint32_t nxt = env.read(reg::session_word(session, 2));
    env.check.expect(nxt != una && env.read(reg::session_word(session, 1)) == una,
                     "session " + std::to_string(session) + ": no data outstanding");
    uint64_t frames_before = state.data_frames;

    // data segments repeating the acknowledgment, with orders in between
    for (int i = 0; i < 5; i++) {
      gsk::TcpFields tcp;
      tcp.seq = state.snd_nxt;
      tcp.ack = una;
      tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
      tcp.window = state.window_raw;
      Bytes data = fresh(10 + 7 * i);
      peer.send_segment(session, tcp, data);
      if (state.sent_segments.empty()) state.retransmit_due = env.cycle + peer.faults.retransmit_cycles;
      state.sent_segments[state.snd_nxt] = data;
      state.snd_nxt += static_cast<uint32_t>(data.size());
      env.run(150);
      test.send_pair(test.random_trigger(session), 0, {}, {}, true, true, test.feeds_free() + 20);
      triggers++;
      env.run(test.feeds_free() - env.cycle + 300);
    }
    env.check.expect(state.data_frames - frames_before >= 5,
                     "session " + std::to_string(session) + ": " +
                         std::to_string(state.data_frames - frames_before) +
                         " orders while the acknowledgment repeated, 5 expected");

    // two true duplicates, fewer than the three that resend
    for (int i = 0; i < 2; i++) {
      gsk::TcpFields tcp;
      tcp.seq = state.snd_nxt;
      tcp.ack = una;
      tcp.flags = gsk::kTcpAck;
      tcp.window = state.window_raw;
      peer.send_segment(session, tcp, {});
      pure_duplicates++;
      env.run(100);
    }

    state.withhold_acks = false;
    peer.send_ack(session);
    env.drain(100000);
  }

  test.min_orders = triggers;
  bool ok = test.finish();
  uint64_t modelled = 0;
  for (const auto& [session, track] : test.scoreboard->tracks) modelled += track.model.duplicate_acks;
  env.check.expect(modelled == static_cast<uint64_t>(pure_duplicates),
                   "model counted " + std::to_string(modelled) + " duplicate ACKs, sent " +
                       std::to_string(pure_duplicates));
  check_counter(env, reg::tcp_tx_counter(3), dup_before + modelled, "CST_DUP_ACK");
  env.check.expect(test.scoreboard->retransmits == 0,
                   std::to_string(test.scoreboard->retransmits) + " segments sent again");
  return ok && env.check.failures.empty();
}

bool tc_window_reorder(Env& env) {
  TopTest test(env);
  test.default_config(2);
  if (!test.bring_up()) return false;
  test.allowed_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.retransmission",
                        "tcp.analysis.spurious_retransmission", "tcp.analysis.window_full",
                        "tcp.analysis.window_update"};
  auto fresh = [&](size_t size) {
    Bytes data(size);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
    return data;
  };

  for (int i = 0; i < 8; i++) {
    test.send_pair(test.random_trigger(), random_skew(env), {}, {}, true, true, test.feeds_free() + 40);
  }
  env.drain(100000);

  // 40 << 4 = 640 bytes holds at most two orders of the largest template
  constexpr uint16_t kSmallWindow = 40;
  std::map<int, uint64_t> frames_before;
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    PeerSession& state = peer.sessions[session];
    uint32_t older_seq = state.snd_nxt;
    Bytes older = fresh(12);
    peer.send_data(session, older);
    env.run(300);

    state.window_raw = kSmallWindow;
    uint32_t newer_seq = state.snd_nxt;
    peer.send_data(session, fresh(8));
    state.right_edge = state.rcv_nxt + (static_cast<uint32_t>(kSmallWindow) << state.window_scale);
    env.run(300);

    // the first segment again, reordered, still advertising the large window
    gsk::TcpFields tcp;
    tcp.seq = older_seq;
    tcp.ack = state.rcv_nxt;
    tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
    tcp.window = 0xFFFF;
    peer.send_segment(session, tcp, older);
    env.run(300);

    uint32_t window = env.read(reg::session_word(session, 3));
    uint32_t wl1 = env.read(reg::session_word(session, 4));
    env.check.expect(window == (static_cast<uint32_t>(kSmallWindow) << state.window_scale),
                     "session " + std::to_string(session) + ": snd_wnd reads " +
                         std::to_string(window) + " after the reordered segment");
    env.check.expect(wl1 == newer_seq, "session " + std::to_string(session) + ": snd_wl1 reads " +
                                           std::to_string(wl1) + ", expected " +
                                           std::to_string(newer_seq));
    // the newer segment moves the right edge back
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kWindowBack), 0});
    frames_before[session] = state.data_frames;
  }

  // the peer checks every data frame against its real right edge
  constexpr int kTriggers = 30;
  for (int i = 0; i < kTriggers; i++) {
    test.send_pair(test.random_trigger(-1, 3), random_skew(env), {}, {}, true, true,
                   test.feeds_free() + 4);
  }
  test.min_orders = 8 + kTriggers;
  bool ok = test.finish();
  uint64_t checked = 0;
  for (int session : test.sessions) {
    checked += env.peers[env.config.sessions[session].port]->sessions[session].data_frames -
               frames_before[session];
  }
  env.check.expect(checked >= kTriggers, "only " + std::to_string(checked) +
                                             " order frames checked against the small window");
  return ok && env.check.failures.empty();
}

bool tc_withheld_ack(Env& env) {
  TopTest test(env);
  test.default_config(6);
  int victim = test.sessions[0];
  int port = env.config.sessions[victim].port;
  // a low cap makes the withheld session run out of blocks early, and the
  // smallest MSS lets the install take it
  constexpr int kTemplate = 3;
  constexpr int kCap = 16;
  env.config.sessions[victim].mss = 256;
  env.config.sessions[victim].block_cap = kCap;
  if (gsk::install_refused(env.config.sessions[victim])) {
    env.check.fail("the model refuses BLOCK_CAP " + std::to_string(kCap) + " with MSS 256");
    return false;
  }
  if (!test.bring_up()) return false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  ExchangePeer& peer = *env.peers[port];
  std::vector<int> others;
  for (int session : test.sessions) {
    if (session != victim && env.config.sessions[session].port == port) others.push_back(session);
  }

  uint32_t stored_before = env.read(reg::retx_counter(0));
  uint32_t freed_before = env.read(reg::retx_counter(1));
  peer.sessions[victim].withhold_acks = true;
  std::map<int, uint64_t> frames_before;
  for (int session : test.sessions) {
    frames_before[session] = env.peers[env.config.sessions[session].port]->sessions[session].data_frames;
  }

  // well under the retransmission timeout
  constexpr uint64_t kBudget = 30000;
  uint64_t end = env.cycle + kBudget;
  std::map<int, int> sent;
  int triggers = 0;
  while (test.feeds_free() + 2000 < end) {
    int session = triggers % 3 == 0 && sent[victim] < 10 ? victim : others[triggers % others.size()];
    test.send_pair(test.random_trigger(session, kTemplate), 0, {}, {}, true, true,
                   test.feeds_free() + 120);
    sent[session]++;
    triggers++;
  }
  env.run(end - env.cycle);

  int victim_frames = static_cast<int>(peer.sessions[victim].data_frames - frames_before[victim]);
  std::printf("withheld session %d sent %d of %d orders\n", victim, victim_frames, sent[victim]);
  env.check.expect(victim_frames < sent[victim], "the withheld session sent all " +
                                                     std::to_string(victim_frames) +
                                                     " orders, so its block cap was never reached");
  int length = static_cast<int>(env.config.templates[kTemplate].payload.size());
  int order_blocks = gsk::segment_blocks(length);
  int held = std::min(sent[victim], kCap / order_blocks);
  env.check.expect(victim_frames == held,
                   "the withheld session sent " + std::to_string(victim_frames) + " orders of " +
                       std::to_string(order_blocks) + " blocks under a cap of " +
                       std::to_string(kCap) + ", expected " + std::to_string(held));
  for (int session : others) {
    int frames = static_cast<int>(peer.sessions[session].data_frames - frames_before[session]);
    env.check.expect(frames == sent[session], "session " + std::to_string(session) + " sent " +
                                                  std::to_string(frames) + " of " +
                                                  std::to_string(sent[session]) +
                                                  " orders while another session was withheld");
  }
  env.check.expect(env.read(reg::sched_counter(11)) > 0, "SST_CAP_WAIT did not count");

  // acknowledge everything, then the session must send again
  peer.sessions[victim].withhold_acks = false;
  peer.send_ack(victim);
  env.drain(100000);
  for (int i = 0; i < 20; i++) {
    test.send_pair(test.random_trigger(victim, kTemplate), 0, {}, {}, true, true,
                   test.feeds_free() + 120);
    triggers++;
  }
  test.min_orders = triggers;
  bool ok = test.finish();
  uint32_t stored = env.read(reg::retx_counter(0)) - stored_before;
  uint32_t freed = env.read(reg::retx_counter(1)) - freed_before;
  env.check.expect(stored > 0 && stored == freed, "BST_SEGMENTS rose by " + std::to_string(stored) +
                                                      ", BST_FREED by " + std::to_string(freed));
  return ok && env.check.failures.empty();
}

std::map<std::string, TestFunction>& added_tests() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

// top-level tests of throttles, host features and statistics, in tests_host.cpp
bool tc_timestamps(Env& env);
bool tc_reset_access(Env& env);
bool tc_quantum_zero(Env& env);
bool tc_template_in_use(Env& env);
bool tc_token_rate(Env& env);
bool tc_stale(Env& env);
bool tc_cap_throttled_session(Env& env);
bool tc_host_report_line_rate(Env& env);
bool tc_pure_ack_count(Env& env);
bool tc_counters(Env& env);

const std::map<std::string, TestFunction>& test_table() {
  static std::map<std::string, TestFunction> table = {
      {"tc_basic_sf", tc_basic_sf},
      {"tc_bad_copy", tc_bad_copy},
      {"tc_skew", tc_skew},
      {"tc_patch", tc_patch},
      {"tc_seq_wrap", tc_seq_wrap},
      {"tc_ack_ahead", tc_ack_ahead},
      {"tc_peer_data", tc_peer_data},
      {"tc_unknown_session", tc_unknown_session},
      {"tc_reset_mid", tc_reset_mid},
      {"tc_axil_errors", tc_axil_errors},
      {"tc_host_segments", tc_host_segments},
      {"tc_data_ack_not_duplicate", tc_data_ack_not_duplicate},
      {"tc_window_reorder", tc_window_reorder},
      {"tc_withheld_ack", tc_withheld_ack},
      {"tm_feed_line_rate", tm_feed_line_rate},
      {"tm_bloom_fp", tm_bloom_fp},
      {"tm_throughput", tm_throughput},
      {"tm_latency", tm_latency},
      {"tc_timestamps", tc_timestamps},
      {"tc_reset_access", tc_reset_access},
      {"tc_quantum_zero", tc_quantum_zero},
      {"tc_template_in_use", tc_template_in_use},
      {"tc_token_rate", tc_token_rate},
      {"tc_stale", tc_stale},
      {"tc_cap_throttled_session", tc_cap_throttled_session},
      {"tc_host_report_line_rate", tc_host_report_line_rate},
      {"tc_pure_ack_count", tc_pure_ack_count},
      {"tc_counters", tc_counters},
  };
  static const bool merged = [] {
    for (const auto& entry : added_tests()) table.insert(entry);
    return true;
  }();
  (void)merged;
  return table;
}

}  // namespace tb
