#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../model/gsk_records.h"
#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;

namespace {

std::string text(uint64_t value) { return std::to_string(value); }

Bytes with_fcs(Bytes frame) {
  frame.resize(frame.size() - 4);
  uint32_t fcs = gsk::crc32(frame);
  for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  return frame;
}

void expect_counter(Env& env, const std::string& name, uint32_t address, uint64_t expected) {
  uint32_t value = env.read(address);
  env.check.expect(value == static_cast<uint32_t>(expected),
                   name + " reads " + text(value) + ", expected " + text(expected));
}

// a trigger in a minimum frame with no patch
gsk::Trigger bare_trigger(TopTest& test, int session) {
  gsk::Trigger trigger = test.random_trigger(session, 0);
  trigger.patch_count = 0;
  trigger.trail.clear();
  return trigger;
}

// the frames a session sent with payload, aborted ones left out
std::vector<const ReceivedFrame*> orders_on(Env& env, int session) {
  std::vector<const ReceivedFrame*> list;
  int port = env.config.sessions[session].port;
  for (const ReceivedFrame& frame : env.block_frames[port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (frame.error_char || !parsed.is_tcp || parsed.packet.payload.empty()) continue;
    if (parsed.packet.tcp.source_port != env.config.sessions[session].local_port) continue;
    list.push_back(&frame);
  }
  return list;
}

// generation closes seen by polling STATUS.GEN_TAG, each between the poll
// before the change and the poll that saw it
struct GenerationWatch {
  explicit GenerationWatch(TopTest& test) : test(test) {
    tag = read_tag();
    last_poll = test.env.cycle;
  }
  uint32_t read_tag() { return (test.env.read(reg::kStatus) >> 2) & 3; }
  void poll() {
    uint64_t before = last_poll;
    uint32_t now = read_tag();
    last_poll = test.env.cycle;
    if (now == tag) return;
    tag = now;
    earliest.push_back(before);
    latest.push_back(last_poll);
  }
  void until(uint64_t cycle) {
    while (test.env.cycle < cycle) poll();
  }
  bool next_close(uint64_t limit) {
    size_t count = earliest.size();
    uint64_t end = test.env.cycle + limit;
    while (earliest.size() == count && test.env.cycle < end) poll();
    return earliest.size() > count;
  }
  TopTest& test;
  uint32_t tag = 0;
  uint64_t last_poll = 0;
  std::vector<uint64_t> earliest;
  std::vector<uint64_t> latest;
};

// trigger reports of an ID with outcome sent
size_t sent_reports(TopTest& test, uint64_t id) {
  size_t count = 0;
  const auto& records = test.env.host_rx->records;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    gsk::TriggerReport report;
    bool trigger = record.type == static_cast<int>(gsk::RecordType::kTriggerFull) ||
                   record.type == static_cast<int>(gsk::RecordType::kTriggerCompact);
    if (trigger && gsk::parse_trigger_report(record, report) && report.id == id &&
        report.outcome == gsk::Outcome::kSent) {
      count++;
    }
  }
  return count;
}

// cycles from a frame's start character to the byte 11 of its trigger
uint64_t byte11_offset(const Bytes& frame) {
  return (kPreambleBytes + gsk::parse_frame(frame).l4_offset + 8 + 11) / 4;
}

int install(TopTest& test, int session, int port, uint32_t deadline) {
  Env& env = test.env;
  env.config.sessions[session] = test.session_defaults(session, port);
  env.config.sessions[session].deadline = deadline;
  test.sessions.push_back(session);
  if (!test.driver.install_session(session)) env.check.fail("install of session " + text(session));
  return session;
}

}  // namespace

// the offer is three cycles before the order's start character on an idle
// port, so each case measures start to start on a session without deadline
// and then sets deadlines that end the cycle before and the cycle after it
bool tc_deadline_start(Env& env) {
  TopTest test(env);
  test.default_config(2);
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;
  Checker& check = env.check;
  constexpr uint64_t kOfferToStart = 3;
  constexpr int kProbes = 3;

  struct Case {
    const char* name;
    int first_feed;
    bool takeover;
    bool behind_a;
  };
  const Case cases[] = {
      {"feed A", 0, false, false},
      {"feed B", 1, false, false},
      {"feed B behind feed A", 1, false, true},
      {"takeover by B", 0, true, false},
      {"takeover by A", 1, true, false},
  };

  // the deciding copy's index in the sent copies
  auto fire = [&](const Case& kind, int session) {
    gsk::Trigger trigger = bare_trigger(test, session);
    uint64_t earliest = test.feeds_free() + 400;
    if (!kind.takeover) {
      Bytes frame = test.trigger_frame(kind.first_feed, trigger);
      int index = test.send_one(kind.first_feed, frame, earliest);
      if (kind.behind_a) {
        // another ID on feed A, byte 11 in the same cycle, for a session of port 0
        gsk::Trigger other = bare_trigger(test, test.sessions[0]);
        Bytes companion = test.trigger_frame(0, other);
        uint64_t byte11 = env.sent_copies[index].frame.start_cycle + byte11_offset(frame);
        test.send_one(0, companion, byte11 - byte11_offset(companion));
      }
      return std::make_pair(trigger.id, index);
    }
    int other = 1 - kind.first_feed;
    Bytes bad = test.trigger_frame(kind.first_feed, trigger);
    bad[bad.size() - 3] ^= 0x04;
    test.send_one(kind.first_feed, bad, earliest);
    int index = test.send_one(other, test.trigger_frame(other, trigger), earliest + 2);
    return std::make_pair(trigger.id, index);
  };
  auto latency = [&](int session, int index) -> int64_t {
    std::vector<const ReceivedFrame*> orders = orders_on(env, session);
    if (orders.empty()) return -1;
    return static_cast<int64_t>(orders.back()->start_cycle) -
           static_cast<int64_t>(env.sent_copies[index].frame.start_cycle);
  };

  int next_session = 20;
  std::vector<uint64_t> stale_ids;
  std::vector<uint64_t> sent_ids;
  for (const Case& kind : cases) {
    int port = kind.first_feed;
    int calibration = install(test, next_session++, port, 0);

    // start character to start character, no deadline
    std::set<int64_t> measured;
    for (int i = 0; i < kProbes; i++) {
      auto fired = fire(kind, calibration);
      env.run(test.feeds_free() - env.cycle + 400);
      measured.insert(latency(calibration, fired.second));
    }
    if (measured.size() != 1 || *measured.begin() <= static_cast<int64_t>(kOfferToStart) + 1) {
      check.fail(std::string(kind.name) + ": start-to-start times differ or are missing");
      continue;
    }
    uint64_t offered_after = static_cast<uint64_t>(*measured.begin()) - kOfferToStart;
    std::printf("%s: order start %llu cycles after the copy's start, offer after %llu\n",
                kind.name, static_cast<unsigned long long>(*measured.begin()),
                static_cast<unsigned long long>(offered_after));

    // deadline ends the cycle before the offer
    int late = install(test, next_session++, port, static_cast<uint32_t>(offered_after - 1));
    auto stale = fire(kind, late);
    env.run(test.feeds_free() - env.cycle + 400);
    stale_ids.push_back(stale.first);
    test.outcome_override[stale.first] = gsk::Outcome::kStale;
    check.expect(orders_on(env, late).empty(),
                 std::string(kind.name) + ": order sent with a deadline ending the cycle before "
                                          "its offer");

    // deadline ends the cycle after the offer
    int in_time = install(test, next_session++, port, static_cast<uint32_t>(offered_after + 1));
    auto sent = fire(kind, in_time);
    env.run(test.feeds_free() - env.cycle + 400);
    sent_ids.push_back(sent.first);
    int64_t taken = latency(in_time, sent.second);
    check.expect(taken == *measured.begin(),
                 std::string(kind.name) + ": order with a deadline ending the cycle after its "
                                          "offer started " + std::to_string(taken) +
                     " cycles after its copy, expected " + std::to_string(*measured.begin()));
  }

  test.min_orders = sent_ids.size();
  bool ok = test.finish();
  expect_counter(env, "SST_STALE", reg::sched_counter(6), stale_ids.size());
  return ok && check.failures.empty();
}

// one fault per frame, in counts that differ per feed, and sequence ordered
// sets in the gaps
bool tc_counters_feed_faults(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;
  Checker& check = env.check;

  struct Tally {
    uint64_t frames = 0;
    uint64_t preamble = 0;
    uint64_t too_long = 0;
    uint64_t too_short = 0;
    uint64_t ip_header = 0;
    uint64_t udp_length = 0;
    uint64_t mac = 0;
    uint64_t ordered_sets = 0;
  };
  Tally tally[gsk::kNumFeeds];
  auto slot = [&] { return test.feeds_free() + 40; };
  auto put = [&](int feed, const Bytes& frame, const LineFault& fault = {}) {
    test.send_one(feed, frame, slot(), fault);
    tally[feed].frames++;
  };
  auto plain = [&](int feed) {
    return test.trigger_frame(feed, bare_trigger(test, -1), -1, true);
  };

  // good pairs so that orders leave
  for (int i = 0; i < 6; i++) {
    test.send_pair(test.random_trigger(), 1, {}, {}, true, true, slot());
    tally[0].frames++;
    tally[1].frames++;
  }

  for (int f = 0; f < gsk::kNumFeeds; f++) {
    int extra = f;
    gsk::ParsedFrame layout = gsk::parse_frame(plain(f));
    size_t ip = layout.l2_bytes;
    size_t udp = layout.l4_offset;

    for (int i = 0; i < 2 + extra; i++) {
      LineFault fault;
      fault.bad_preamble = true;
      put(f, plain(f), fault);
      tally[f].preamble++;
    }

    // eight bytes past the IPv4 total length, with a good FCS
    for (int i = 0; i < 3 + extra; i++) {
      Bytes frame = plain(f);
      frame.insert(frame.end() - 4, 8, 0xA5);
      put(f, with_fcs(frame));
      tally[f].too_long++;
    }

    // eight bytes short of the total length, and a frame left unpadded
    for (int i = 0; i < 2 + extra; i++) {
      gsk::Trigger trigger = bare_trigger(test, -1);
      trigger.trail.assign(24, 0x3C);
      Bytes frame = test.trigger_frame(f, trigger, -1, true);
      frame.erase(frame.end() - 12, frame.end() - 4);
      put(f, with_fcs(frame));
      tally[f].too_short++;
      Bytes runt = plain(f);
      size_t end = layout.l2_bytes + 40;
      runt.erase(runt.begin() + static_cast<long>(end), runt.end() - 4);
      put(f, with_fcs(runt));
      tally[f].too_short++;
    }

    // more fragments, a fragment offset, protocol TCP
    for (int i = 0; i < 3 + extra; i++) {
      Bytes frame = plain(f);
      if (i % 3 == 0) frame[ip + 6] |= 0x20;
      if (i % 3 == 1) frame[ip + 7] |= 0x08;
      if (i % 3 == 2) frame[ip + 9] = gsk::kProtocolTcp;
      frame[ip + 10] = 0;
      frame[ip + 11] = 0;
      uint16_t sum = gsk::internet_checksum(frame.data() + ip, 20);
      frame[ip + 10] = static_cast<uint8_t>(sum >> 8);
      frame[ip + 11] = static_cast<uint8_t>(sum);
      put(f, with_fcs(frame));
      tally[f].ip_header++;
    }

    // UDP length off by two, and below 20
    for (int i = 0; i < 2 + extra; i++) {
      Bytes frame = plain(f);
      uint16_t length = gsk::get16(frame.data() + udp + 4);
      uint16_t wrong = i % 2 ? static_cast<uint16_t>(16) : static_cast<uint16_t>(length + 2);
      frame[udp + 4] = static_cast<uint8_t>(wrong >> 8);
      frame[udp + 5] = static_cast<uint8_t>(wrong);
      put(f, with_fcs(frame));
      tally[f].udp_length++;
    }

    for (int i = 0; i < 1 + extra; i++) {
      Bytes frame = plain(f);
      frame[5] ^= 0x01;
      put(f, with_fcs(frame));
      tally[f].mac++;
    }

    for (int i = 0; i < 4 + 3 * extra; i++) {
      env.feeds[f]->ordered_set(slot() - 20);
      tally[f].ordered_sets++;
    }
  }

  test.min_orders = 6;
  bool ok = test.finish();
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    std::string feed = f ? " B" : " A";
    const Tally& count = tally[f];
    expect_counter(env, "FST_FRAMES" + feed, reg::feed_counter(f, 0), count.frames);
    expect_counter(env, "FST_PREAMBLE_ERR" + feed, reg::feed_counter(f, 5), count.preamble);
    expect_counter(env, "FST_LONG" + feed, reg::feed_counter(f, 6), count.too_long);
    expect_counter(env, "FST_SHORT" + feed, reg::feed_counter(f, 7), count.too_short);
    expect_counter(env, "FST_IP_HDR_ERR" + feed, reg::feed_counter(f, 9), count.ip_header);
    expect_counter(env, "FST_UDP_LEN_ERR" + feed, reg::feed_counter(f, 11), count.udp_length);
    expect_counter(env, "FST_MAC_MISMATCH" + feed, reg::feed_counter(f, 13), count.mac);
    expect_counter(env, "FST_SEQ_OS" + feed, reg::feed_counter(f, 17), count.ordered_sets);
  }
  return ok && check.failures.empty();
}

// speculative orders whose first copy fails its FCS after the order started,
// one at a time on an idle port
bool tc_counters_aborts(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.speculation = true;
  test.allow_aborts = true;
  test.check_abort_frames = true;
  test.check_feed_pcaps = false;
  test.allowed_flags = {"tcp.analysis.duplicate_ack"};
  if (!test.bring_up()) return false;
  Checker& check = env.check;

  uint64_t meant[gsk::kNumPorts] = {0, 0};
  uint64_t good = 0;
  for (int round = 0; round < 10; round++) {
    int session = test.sessions[round % test.sessions.size()];
    gsk::Trigger trigger = test.random_trigger(session, 0);
    trigger.patch_count = 0;
    trigger.trail.assign(gsk::kMaxTrailBytes, static_cast<uint8_t>(round));
    bool faulty = round % 5 != 4;
    Bytes frame_a = test.trigger_frame(0, trigger);
    if (faulty) frame_a[frame_a.size() - 3] ^= 0x04;
    uint64_t start = test.feeds_free() + 400;
    test.send_one(0, frame_a, start);
    test.send_one(1, test.trigger_frame(1, trigger), start + 2);
    if (faulty) meant[env.config.sessions[session].port]++;
    good++;
  }

  test.min_orders = good;
  bool ok = test.finish();
  uint64_t wire[gsk::kNumPorts] = {0, 0};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (const ReceivedFrame& frame : env.block_frames[p]) wire[p] += frame.error_char;
    check.expect(wire[p] == meant[p], "port " + text(p) + ": " + text(wire[p]) +
                                          " aborted frames on the wire, " + text(meant[p]) +
                                          " first copies failed after their order started");
  }
  uint64_t total = meant[0] + meant[1];
  expect_counter(env, "TST_ABORTS 0", reg::port_tx_counter(0, 6), meant[0]);
  expect_counter(env, "TST_ABORTS 1", reg::port_tx_counter(1, 6), meant[1]);
  expect_counter(env, "SST_ROLLBACK", reg::sched_counter(4), total);
  expect_counter(env, "BST_ROLLBACK", reg::retx_counter(2), total);
  expect_counter(env, "SST_ISSUE", reg::sched_counter(1), good + total);
  return ok && check.failures.empty();
}

// window updates, trimmed segments and acknowledgments ahead on sessions
// that send nothing. Every window taken differs from the one before, so the
// count does not depend on whether an unchanged window counts as an update.
bool tc_counters_window(Env& env) {
  TopTest test(env);
  test.default_config(4);
  int session = test.sessions[0];
  int other = test.sessions[1];
  env.config.sessions[session].snd_wnd_raw = 0x1000;
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;
  test.allowed_flags = {"tcp.analysis.window_update", "tcp.analysis.out_of_order",
                        "tcp.analysis.retransmission", "tcp.analysis.ack_lost_segment",
                        "tcp.analysis.duplicate_ack"};
  Checker& check = env.check;
  int port = env.config.sessions[session].port;
  ExchangePeer& peer = *env.peers[port];
  PeerSession& state = peer.sessions[session];
  uint32_t una = env.config.sessions[session].snd_una;
  uint64_t updates = 0;
  uint64_t moved_back = 0;
  uint64_t trimmed = 0;

  auto segment = [&](uint32_t seq, uint16_t window, const Bytes& payload) {
    gsk::TcpFields tcp;
    tcp.seq = seq;
    tcp.ack = una;
    tcp.flags = gsk::kTcpAck;
    tcp.window = window;
    uint32_t end = seq + static_cast<uint32_t>(payload.size());
    if (gsk::seq_lt(state.snd_nxt, end)) state.snd_nxt = end;
    peer.send_segment(session, tcp, payload);
    env.run(600);
  };
  auto data = [&](size_t length, uint8_t fill) { return Bytes(length, fill); };

  // pure updates that open the window further
  for (uint16_t window : {0x1100, 0x1200, 0x1300}) {
    segment(state.snd_nxt, window, {});
    updates++;
  }

  // data in order, then data that overlaps what was taken
  uint32_t seq = state.snd_nxt;
  segment(seq, 0x1400, data(100, 0x41));
  segment(seq + 100, 0x1500, data(100, 0x42));
  updates += 2;
  uint32_t end = seq + 200;
  for (uint16_t window : {0x1600, 0x1700}) {
    segment(end - 40, window, data(80, static_cast<uint8_t>(window >> 8)));
    end += 40;
    updates++;
    trimmed++;
  }

  // newer segments whose window moves the right edge back
  for (uint16_t window : {0x1000, 0x0F00}) {
    segment(end, window, data(20, 0x5A));
    end += 20;
    updates++;
    moved_back++;
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kWindowBack), 0});
  }

  // acknowledgments beyond snd_nxt, dropped whole
  uint64_t ahead[gsk::kNumPorts] = {0, 0};
  for (int i = 0; i < 3; i++) {
    peer.send_ack_ahead(session, 500 + 100 * i);
    ahead[port]++;
    env.run(600);
  }
  int other_port = env.config.sessions[other].port;
  for (int i = 0; i < 2; i++) {
    env.peers[other_port]->send_ack_ahead(other, 1 + 7 * i);
    ahead[other_port]++;
    env.run(600);
  }

  bool ok = test.finish();
  expect_counter(env, "CST_WND_UPD", reg::tcp_tx_counter(4), updates);
  expect_counter(env, "CST_WND_BACK", reg::tcp_tx_counter(5), moved_back);
  expect_counter(env, "CST_ACK_AHEAD", reg::tcp_tx_counter(2), ahead[0] + ahead[1]);
  for (int p = 0; p < gsk::kNumPorts; p++) {
    expect_counter(env, "RST_TRIMMED " + text(p), reg::port_rx_counter(p, 8), p == port ? trimmed : 0);
    expect_counter(env, "RST_ACK_AHEAD " + text(p), reg::port_rx_counter(p, 16), ahead[p]);
  }
  uint32_t window = env.read(reg::session_word(session, 3));
  check.expect(window == (0x0F00u << env.config.sessions[session].snd_wscale),
               "snd_wnd reads " + text(window) + " after the last update");
  return ok && check.failures.empty();
}

// lost first transmissions, each resent once by the timer while nothing else
// of its session is outstanding
bool tc_counters_retx(Env& env) {
  TopTest test(env);
  test.default_config(2);
  for (int session : test.sessions) {
    env.config.sessions[session].rto_init = 3;
    env.config.sessions[session].rto_max = 48;
  }
  if (!test.bring_up()) return false;
  test.allowed_flags = {"tcp.analysis.retransmission"};
  Checker& check = env.check;

  std::set<std::pair<int, uint64_t>> lose;
  uint64_t lost[gsk::kNumPorts] = {0, 0};
  for (int session : test.sessions) {
    int port = env.config.sessions[session].port;
    for (uint64_t index : {0u, 2u, 3u}) {
      if (port == 1 && index == 3) continue;
      lose.insert({session, index});
      lost[port]++;
    }
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    env.peers[p]->drop_segment_if = [&lose](const SegmentSeen& seen) {
      return !seen.resent && lose.count({seen.session, seen.index}) != 0;
    };
  }

  // one order of each session at a time, spaced past the longest timeout
  uint64_t orders = 0;
  for (int round = 0; round < 5; round++) {
    for (int session : test.sessions) {
      test.send_pair(test.random_trigger(session, 1), 1, {}, {}, true, true,
                     test.feeds_free() + 100);
      orders++;
    }
    env.run(test.feeds_free() - env.cycle + 9000);
  }

  test.min_orders = orders;
  bool ok = test.finish();
  for (int p = 0; p < gsk::kNumPorts; p++) {
    uint64_t resends = 0;
    for (const auto& [session, state] : env.peers[p]->sessions) resends += state.resends.size();
    check.expect(resends == lost[p], "port " + text(p) + ": " + text(resends) +
                                         " resends seen for " + text(lost[p]) + " lost segments");
    expect_counter(env, "TST_RETX " + text(p), reg::port_tx_counter(p, 3), lost[p]);
  }
  return ok && check.failures.empty();
}

// SST_WND_BLOCK of two waits on closed windows differs by the difference of
// the waits. Then, with no entry kept in reserve, a closed window holds all
// 64 in-flight entries and later copies find none.
bool overload_case(Env& env, bool both_ports) {
  TopTest test(env);
  test.default_config(2);
  constexpr int kClosed[3] = {30, 31, 32};
  for (int session : kClosed) {
    env.config.sessions[session] = test.session_defaults(session, 0);
    env.config.sessions[session].snd_wnd_raw = 0;
    test.sessions.push_back(session);
  }
  test.allowed_flags = {"tcp.analysis.zero_window_probe", "tcp.analysis.zero_window_probe_ack",
                        "tcp.analysis.window_full", "tcp.analysis.zero_window"};
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  ExchangePeer& peer = *env.peers[0];

  auto open = [&](int session) {
    env.config.sessions[session].snd_wnd_raw = 0xFFFF;
    peer.set_window(session, 0xFFFF);
  };
  auto opened_at = [&](int session) {
    uint64_t cycle = 0;
    for (const ScheduledFrame& frame : env.peer_frames[0]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (parsed.is_tcp && parsed.packet.tcp.destination_port ==
                               env.config.sessions[session].local_port &&
          parsed.packet.tcp.window == 0xFFFF) {
        cycle = cycle ? cycle : frame.end_cycle;
      }
    }
    return cycle;
  };

  // two waits on closed windows, one after the other
  const uint64_t waits[2] = {3000, 7000};
  uint32_t blocked[2] = {0, 0};
  uint64_t span[2] = {0, 0};
  uint32_t before = env.read(reg::sched_counter(10));
  for (int i = 0; i < 2; i++) {
    int session = kClosed[i];
    int index = test.send_one(0, test.trigger_frame(0, bare_trigger(test, session)),
                              test.feeds_free() + 200);
    uint64_t start = env.sent_copies[index].frame.start_cycle;
    env.run(start + waits[i] - env.cycle);
    open(session);
    env.run(2000);
    span[i] = opened_at(session) - start;
    uint32_t now = env.read(reg::sched_counter(10));
    blocked[i] = now - before;
    before = now;
  }
  std::printf("SST_WND_BLOCK grew by %u and %u for window updates %llu and %llu cycles after "
              "the copies' start\n",
              blocked[0], blocked[1], static_cast<unsigned long long>(span[0]),
              static_cast<unsigned long long>(span[1]));
  check.expect(blocked[0] > 0 && blocked[0] <= span[0],
               "SST_WND_BLOCK grew by " + text(blocked[0]) + " for a wait of at most " +
                   text(span[0]) + " cycles");
  check.expect(static_cast<int64_t>(blocked[1]) - blocked[0] ==
                   static_cast<int64_t>(span[1]) - static_cast<int64_t>(span[0]),
               "SST_WND_BLOCK grew by " + text(blocked[0]) + " and " + text(blocked[1]) +
                   " for waits that differ by " + text(span[1] - span[0]) + " cycles");

  // every entry queued behind a closed window, then copies that find none
  env.write(reg::kEntryReserve, 0);
  int session = kClosed[2];
  for (int i = 0; i < gsk::kNumEntries; i++) {
    test.send_one(0, test.trigger_frame(0, bare_trigger(test, session)), test.feeds_free() + 4);
  }
  env.run(test.feeds_free() - env.cycle + 300);
  constexpr int kOverloads = 5;
  for (int i = 0; i < kOverloads; i++) {
    gsk::Trigger trigger = bare_trigger(test, test.sessions[both_ports ? i % 2 : 0]);
    test.send_one(1, test.trigger_frame(1, trigger), test.feeds_free() + 300);
    test.outcome_override[trigger.id] = gsk::Outcome::kOverload;
  }
  env.run(test.feeds_free() - env.cycle + 1000);
  expect_counter(env, "DST_OVERLOAD", reg::dedup_counter(7), kOverloads);
  expect_counter(env, "DST_OVL_DROP", reg::dedup_counter(15), 0);
  open(session);

  test.min_orders = 2 + gsk::kNumEntries;
  bool ok = test.finish();
  expect_counter(env, "DST_OVERLOAD", reg::dedup_counter(7), kOverloads);
  uint32_t irq = env.read(reg::kIrqStatus);
  check.expect((irq >> 5) & 1, "IRQ_STATUS.OVERLOAD clear after overloads");
  return ok && check.failures.empty();
}

bool tc_counters_overload(Env& env) { return overload_case(env, false); }

// overload reports for sessions of both ports
bool tc_overload_both_ports(Env& env) { return overload_case(env, true); }

// the host stops reading. Unsent-trigger reports fill the priority FIFO and
// the report input ahead of it. A sent report never waits behind them, so the
// entries of orders sent meanwhile are released once their inserts land.
// Session events of TCP receive that cannot leave hold up its session
// decisions, so the receive buffer of port 1 fills.
bool host_stall_case(Env& env, uint8_t close_flags, bool late_copies) {
  TopTest test(env);
  test.default_config(4);
  env.config.raw_forward[0] = true;

  // two events wait in the host interface, the third holds the decisions
  constexpr int kHeldEvents = gsk::kEventsAheadOfPriority + 1;
  int halted[kHeldEvents];
  for (int i = 0; i < kHeldEvents; i++) {
    halted[i] = 44 + i;
    env.config.sessions[halted[i]] = test.session_defaults(halted[i], 1);
    test.sessions.push_back(halted[i]);
  }
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  auto slot = [&] { return test.feeds_free() + 30; };
  env.host_rx->stalled = true;
  size_t records_before = env.host_rx->records.size();

  // unsent reports that cannot leave
  constexpr int kMalformed = 16;
  std::vector<gsk::Trigger> malformed;
  for (int i = 0; i < kMalformed; i++) {
    gsk::Trigger trigger = bare_trigger(test, test.sessions[i % 4]);
    trigger.reserved = 1;
    malformed.push_back(trigger);
    test.send_one(0, test.trigger_frame(0, trigger), slot());
  }
  env.run(test.feeds_free() - env.cycle + 500);

  // orders sent meanwhile, then a late copy of each
  constexpr int kLate = 4;
  std::vector<gsk::Trigger> held;
  for (int i = 0; i < kLate; i++) {
    held.push_back(bare_trigger(test, test.sessions[i]));
    test.send_one(0, test.trigger_frame(0, held.back()), slot() + 200);
  }
  env.run(test.feeds_free() - env.cycle + 600);
  for (const gsk::Trigger& trigger : held) {
    check.expect(orders_on(env, trigger.session_byte).size() == 1,
                 "session " + text(trigger.session_byte) +
                     ": no order left while unsent reports waited");
  }

  // The specification gives no cycle by which a sent order's inserts land,
  // so the late copies come thousands of cycles after the orders ended, with
  // the host still stalled, and must all meet the exact table.
  constexpr uint64_t kLateGap = 6000;
  if (late_copies) {
    env.run(kLateGap);
    for (const gsk::Trigger& trigger : held) test.send_one(1, test.trigger_frame(1, trigger), slot());
  }
  env.run(test.feeds_free() - env.cycle + 500);

  // raw frames of feed A, more than the host side can hold
  constexpr int kRaw = 48;
  std::vector<size_t> raw_lengths;
  for (int i = 0; i < kRaw; i++) {
    gsk::Packet packet;
    uint32_t group = 0xEF0200F0u + static_cast<uint32_t>(i % 3);
    packet.eth.destination = gsk::multicast_mac(group);
    packet.eth.source = gsk::mac_from_u64(0x0A0000F00000ull);
    packet.ip.source = 0x0A090901u;
    packet.ip.destination = group;
    packet.ip.protocol = gsk::kProtocolUdp;
    packet.ip.flags_fragment = 0;
    packet.udp.source_port = 5000;
    packet.udp.destination_port = 31000;
    packet.payload = Bytes(30 + i % 20, static_cast<uint8_t>(i));
    Bytes frame = gsk::build_frame(packet);
    raw_lengths.push_back(frame.size() - gsk::kFcsBytes);
    test.send_one(0, frame, slot());
  }
  size_t raw_kept = gsk::raw_store_kept(raw_lengths);
  env.run(test.feeds_free() - env.cycle + 500);

  // in-order payload on one session of each port until there is no room
  constexpr int kSegments = 12;
  constexpr size_t kLength = 100;
  constexpr int kResends = 2;
  int data_session[gsk::kNumPorts] = {test.sessions[0], test.sessions[1]};
  uint32_t first_seq[gsk::kNumPorts] = {0, 0};
  uint32_t acknowledged[gsk::kNumPorts] = {0, 0};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    PeerSession& state = env.peers[p]->sessions[data_session[p]];
    first_seq[p] = state.snd_nxt;
    state.snd_nxt += static_cast<uint32_t>(kLength * kSegments);
    acknowledged[p] = env.read(reg::session_word(data_session[p], 1));
  }
  auto data_at = [&](int p, uint32_t seq) {
    gsk::TcpFields tcp;
    PeerSession& state = env.peers[p]->sessions[data_session[p]];
    tcp.seq = seq;
    tcp.ack = acknowledged[p];
    tcp.flags = gsk::kTcpAck | gsk::kTcpPsh;
    tcp.window = state.window_raw;
    Bytes payload(kLength);
    for (size_t b = 0; b < kLength; b++) {
      payload[b] = static_cast<uint8_t>((seq - first_seq[p] + b) * 7 + p);
    }
    env.peers[p]->send_segment(data_session[p], tcp, payload);
  };
  for (int i = 0; i < kSegments; i++) {
    for (int p = 0; p < gsk::kNumPorts; p++) data_at(p, first_seq[p] + kLength * i);
    env.run(200);
  }
  env.run(1000);
  uint32_t stuck[gsk::kNumPorts];
  uint64_t taken[gsk::kNumPorts];
  for (int p = 0; p < gsk::kNumPorts; p++) {
    stuck[p] = env.read(reg::session_word(data_session[p], 7));
    taken[p] = (stuck[p] - first_seq[p]) / kLength;
    check.expect((stuck[p] - first_seq[p]) % kLength == 0 && taken[p] < kSegments,
                 "port " + text(p) + ": rcv_nxt reads " + text(stuck[p]) + " after " +
                     text(kSegments) + " segments from " + text(first_seq[p]) +
                     " with the host stalled");
    for (int i = 0; i < kResends; i++) {
      data_at(p, stuck[p]);
      env.run(300);
    }
  }

  // session events that cannot leave, then raw frames on port 1
  size_t held_words = 0;
  for (int session : halted) {
    PeerSession& state = env.peers[1]->sessions[session];
    gsk::Packet close = env.peers[1]->packet_for(session);
    close.tcp.seq = state.snd_nxt;
    close.tcp.ack = env.config.sessions[session].snd_nxt;
    close.tcp.flags = close_flags;
    close.tcp.window = state.window_raw;
    Bytes frame = gsk::build_frame(close);
    held_words = (frame.size() + 3) / 4;
    env.peers[1]->send_frame(frame);
    if (close_flags & gsk::kTcpFin) state.snd_nxt++;
    env.run(300);
  }
  constexpr int kFlood = static_cast<int>(gsk::kRxWaitFrames) + 14;
  gsk::Packet unknown = env.peers[1]->packet_for(halted[0]);
  unknown.tcp.destination_port = 7777;
  unknown.tcp.flags = gsk::kTcpAck;
  std::vector<size_t> flood_lengths;
  for (int i = 0; i < kFlood; i++) {
    unknown.tcp.seq = static_cast<uint32_t>(i);
    unknown.payload = Bytes(6 + i % 5, static_cast<uint8_t>(i));
    Bytes frame = gsk::build_frame(unknown);
    flood_lengths.push_back(frame.size());
    env.peers[1]->send_frame(frame);
  }
  env.run(3000);

  // The last close segment is held in its decision and the buffer takes the
  // first frames of the flood. These reach the raw store of port 1 once the
  // host reads again, and the store has room for all of them.
  size_t flood_taken = gsk::rx_buffer_taken(flood_lengths, held_words);
  std::vector<size_t> taken_lengths;
  for (size_t i = 0; i < flood_taken; i++) {
    taken_lengths.push_back(flood_lengths[i] - gsk::kFcsBytes);
  }
  check.expect(flood_taken < static_cast<size_t>(kFlood) &&
                   gsk::raw_store_kept(taken_lengths) == flood_taken,
               "the flood of " + text(kFlood) + " frames has " + text(flood_taken) +
                   " taken by the receive buffer, which must be fewer and fit the raw store");

  // the host reads again and the refused payload arrives
  env.host_rx->stalled = false;
  env.run(20000);
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (uint32_t seq = stuck[p]; seq != first_seq[p] + kLength * kSegments; seq += kLength) {
      data_at(p, seq);
      env.run(300);
    }
  }
  env.drain(100000);

  // what reached the host
  uint64_t raw_feed = 0;
  uint64_t raw_port1 = 0;
  std::map<uint64_t, std::vector<gsk::Outcome>> reports;
  std::map<int, Bytes> payload;
  std::vector<std::pair<int, int>> events;
  for (size_t i = records_before; i < env.host_rx->records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(env.host_rx->records[i].bytes);
    if (!record.error.empty()) {
      check.fail("host record " + text(i) + ": " + record.error);
      continue;
    }
    switch (static_cast<gsk::RecordType>(record.type)) {
      case gsk::RecordType::kRawFeed:
        raw_feed += record.source == 0;
        break;
      case gsk::RecordType::kRawPort:
        raw_port1 += record.source == 1;
        break;
      case gsk::RecordType::kPayload:
        payload[record.source].insert(payload[record.source].end(), record.body.begin() + 4,
                                      record.body.end());
        break;
      case gsk::RecordType::kTriggerFull:
      case gsk::RecordType::kTriggerCompact: {
        gsk::TriggerReport report;
        if (gsk::parse_trigger_report(record, report)) reports[report.id].push_back(report.outcome);
        break;
      }
      case gsk::RecordType::kSessionEvent:
        events.push_back({record.source, static_cast<int>(record.word(0))});
        break;
      default:
        break;
    }
  }
  for (const gsk::Trigger& trigger : malformed) {
    const auto& list = reports[trigger.id];
    check.expect(list.size() == 1 && list.front() == gsk::Outcome::kMalformed,
                 "trigger " + text(trigger.id) + ": " + text(list.size()) +
                     " reports, one OUT_MALFORMED expected");
  }
  for (const gsk::Trigger& trigger : held) {
    const auto& list = reports[trigger.id];
    check.expect(list.size() == 1 && list.front() == gsk::Outcome::kSent,
                 "trigger " + text(trigger.id) + ": " + text(list.size()) +
                     " reports, one OUT_SENT expected");
    check.expect(orders_on(env, trigger.session_byte).size() == 1,
                 "session " + text(trigger.session_byte) + ": a late copy was sent");
  }
  int event = static_cast<int>(close_flags & gsk::kTcpSyn ? gsk::SessionEvent::kSyn
                                                         : gsk::SessionEvent::kFin);
  std::vector<std::pair<int, int>> expected_events;
  for (int session : halted) expected_events.push_back({session, event});
  check.expect(events == expected_events,
               text(events.size()) + " session events, one of kind " + text(event) +
                   " for each of sessions " + text(halted[0]) + " to " +
                   text(halted[kHeldEvents - 1]) + " in that order expected");
  for (int p = 0; p < gsk::kNumPorts; p++) {
    Bytes stream;
    for (uint32_t offset = 0; offset < kLength * kSegments; offset++) {
      stream.push_back(static_cast<uint8_t>(offset * 7 + p));
    }
    check.expect(payload[data_session[p]] == stream,
                 "session " + text(data_session[p]) + ": " +
                     text(payload[data_session[p]].size()) + " payload bytes, " +
                     text(stream.size()) + " sent");
  }
  std::printf("raw feed records %llu of %d, raw port records %llu of %d, payload taken before "
              "the stall ended %llu and %llu segments\n",
              static_cast<unsigned long long>(raw_feed), kRaw,
              static_cast<unsigned long long>(raw_port1), kFlood,
              static_cast<unsigned long long>(taken[0]), static_cast<unsigned long long>(taken[1]));

  check.expect(raw_feed == raw_kept, text(raw_feed) + " raw feed records, " + text(raw_kept) +
                                         " kept by the store expected");
  check.expect(raw_port1 == flood_taken, text(raw_port1) + " raw port records, " +
                                             text(flood_taken) + " of the flood expected");
  expect_counter(env, "HST_RX_DROP_RAW", reg::host_counter(3), kRaw - raw_kept);
  expect_counter(env, "RST_BUF_FULL 1", reg::port_rx_counter(1, 15), kFlood - flood_taken);
  expect_counter(env, "RST_BUF_FULL 0", reg::port_rx_counter(0, 15), 0);
  if (late_copies) {
    expect_counter(env, "DST_DUP_EXACT", reg::dedup_counter(6), held.size());
    expect_counter(env, "DST_DUP_COMPARE", reg::dedup_counter(5), 0);
    expect_counter(env, "DST_ATTACH", reg::dedup_counter(3), 0);
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    expect_counter(env, "RST_NO_ROOM " + text(p), reg::port_rx_counter(p, 9), 1 + kResends);
    expect_counter(env, "RST_OUT_OF_ORDER " + text(p), reg::port_rx_counter(p, 7),
                   kSegments - taken[p] - 1);
  }
  env.collect_agent_errors();
  return check.failures.empty() && check.checks > 0;
}

bool tc_counters_host_stall(Env& env) {
  return host_stall_case(env, gsk::kTcpFin | gsk::kTcpAck, false);
}

// the same with a SYN as the event that cannot leave
bool tc_host_stall_syn(Env& env) { return host_stall_case(env, gsk::kTcpSyn, false); }

// the same with a late copy of each order sent during the stall
bool tc_dup_compare_held(Env& env) {
  return host_stall_case(env, gsk::kTcpFin | gsk::kTcpAck, true);
}

// The host stops reading and triggers for a session that is not installed
// are retired one after another until their reports wait. A retired ID has
// committed, and its entry stays in flight until its report finds room. The
// specification gives no depth for the reports taken ahead of the priority
// FIFO, so the late copies go only to IDs not yet recorded, whose entries
// cannot have been released. Each unsent report carries its decision time,
// which tells whether the late copy met a committed ID or a standby slot.
bool tc_dup_compare_unsent(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  auto slot = [&] { return test.feeds_free() + 30; };
  constexpr int kAbsent = 50;
  check.expect(!env.config.sessions[kAbsent].installed,
               "session " + text(kAbsent) + " must not be installed");
  env.host_rx->stalled = true;
  size_t records_before = env.host_rx->records.size();

  // counters before the stall
  uint32_t commits_before = env.read(reg::dedup_counter(9));
  uint32_t compare_before = env.read(reg::dedup_counter(5));
  uint32_t exact_before = env.read(reg::dedup_counter(6));
  uint32_t attach_before = env.read(reg::dedup_counter(3));
  uint32_t same_feed_before = env.read(reg::dedup_counter(4));

  // unsent triggers whose reports cannot leave
  constexpr int kUnsent = 40;
  std::vector<gsk::Trigger> unsent;
  for (int i = 0; i < kUnsent; i++) {
    unsent.push_back(bare_trigger(test, kAbsent));
    test.send_one(0, test.trigger_frame(0, unsent.back()), slot());
  }
  env.run(test.feeds_free() - env.cycle + 3000);

  // IDs recorded during the stall, read twice to see them settle
  uint32_t recorded = env.read(reg::dedup_counter(9)) - commits_before;
  env.run(2000);
  uint32_t recorded_later = env.read(reg::dedup_counter(9)) - commits_before;
  check.expect(recorded == recorded_later, "DST_COMMIT grew from " + text(recorded) + " to " +
                                               text(recorded_later) + " with the host stalled");
  check.expect(recorded < kUnsent, "all " + text(kUnsent) +
                                       " unsent triggers recorded with the host stalled");

  // late copies of the IDs not yet recorded
  uint64_t late_begin = env.cycle;
  for (int i = static_cast<int>(recorded); i < kUnsent; i++) {
    test.send_one(1, test.trigger_frame(1, unsent[i]), slot());
  }
  uint64_t late_end = test.feeds_free();
  env.run(late_end - env.cycle + 1000);
  check.expect(env.host_rx->records.size() == records_before,
               "the host took records while stalled");
  uint32_t compare_stalled = env.read(reg::dedup_counter(5)) - compare_before;
  uint32_t attach_stalled = env.read(reg::dedup_counter(3)) - attach_before;

  // the host reads again, and the model checks every report
  // No order frame is expected, so the packet checks would have no input.
  env.host_rx->stalled = false;
  test.check_pcaps = false;
  bool ok = test.finish();
  std::map<uint64_t, std::vector<gsk::TriggerReport>> reports;
  for (size_t i = records_before; i < env.host_rx->records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(env.host_rx->records[i].bytes);
    gsk::TriggerReport report;
    if (record.error.empty() && gsk::parse_trigger_report(record, report)) {
      reports[report.id].push_back(report);
    }
  }

  // A late copy whose ID was decided before the first late copy started met a
  // committed entry. One decided after the last late copy ended was standby.
  uint64_t begin_ns = gsk::counter_ns(late_begin - test.cycle0());
  uint64_t end_ns = gsk::counter_ns(late_end - test.cycle0());
  uint64_t held = 0;
  uint64_t standby = 0;
  for (int i = 0; i < kUnsent; i++) {
    const auto& list = reports[unsent[i].id];
    std::string what = "trigger " + text(unsent[i].id);
    if (list.size() != 1) {
      check.fail(what + ": " + text(list.size()) + " reports, one expected");
      continue;
    }
    const gsk::TriggerReport& report = list.front();
    check.expect(report.outcome == gsk::Outcome::kNoSession && report.feed == 0,
                 what + ": outcome " + gsk::outcome_name(report.outcome) + " from feed " +
                     text(report.feed) + ", OUT_NO_SESSION from feed A expected");
    if (i < static_cast<int>(recorded)) continue;
    if (report.order_ns < begin_ns) {
      held++;
    } else if (report.order_ns > end_ns) {
      standby++;
    } else {
      check.fail(what + ": decided at " + text(report.order_ns) +
                 " ns, while the late copies ran from " + text(begin_ns) + " to " +
                 text(end_ns) + " ns");
    }
  }
  std::printf("unsent triggers %d, recorded during the stall %u, late copies on committed IDs "
              "%llu, standby %llu\n",
              kUnsent, recorded, static_cast<unsigned long long>(held),
              static_cast<unsigned long long>(standby));
  check.expect(held > 0, "no late copy met a committed ID");
  check.expect(compare_stalled == held, "DST_DUP_COMPARE grew by " + text(compare_stalled) +
                                            " with the host stalled, " + text(held) + " expected");
  check.expect(attach_stalled == standby, "DST_ATTACH grew by " + text(attach_stalled) +
                                              " with the host stalled, " + text(standby) +
                                              " expected");
  expect_counter(env, "DST_DUP_COMPARE", reg::dedup_counter(5), compare_before + held);
  expect_counter(env, "DST_ATTACH", reg::dedup_counter(3), attach_before + standby);
  expect_counter(env, "DST_DUP_EXACT", reg::dedup_counter(6), exact_before);
  expect_counter(env, "DST_SAME_FEED", reg::dedup_counter(4), same_feed_before);
  expect_counter(env, "DST_COMMIT", reg::dedup_counter(9), commits_before + kUnsent);
  for (int p = 0; p < gsk::kNumPorts; p++) {
    size_t orders = 0;
    for (const ReceivedFrame& frame : env.block_frames[p]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      orders += parsed.is_tcp && !parsed.packet.payload.empty();
    }
    check.expect(orders == 0, "port " + text(p) + ": " + text(orders) + " orders, none expected");
  }
  return ok && check.failures.empty() && check.checks > 0;
}

namespace {

// rows that keep both exact-table bucket indices, and one Bloom index when
// partition is not negative
std::vector<uint64_t> pair_rows(int partition) {
  std::vector<uint64_t> rows;
  for (int b = 0; b < gsk::kExactBanks; b++) {
    for (int j = 0; j < gsk::kExactHashBits; j++) rows.push_back(gsk::kExactRows[b][j]);
  }
  if (partition >= 0) {
    for (int j = 0; j < gsk::kBloomHashBits; j++) rows.push_back(gsk::kBloomRows[partition][j]);
  }
  return rows;
}

uint64_t any_of(Env& env, const std::vector<uint64_t>& basis) {
  uint64_t offset = 0;
  while (offset == 0) {
    for (uint64_t vector : basis) {
      if (env.random() & 1) offset ^= vector;
    }
  }
  return offset;
}

std::string hex_id(uint64_t id) {
  char buffer[20];
  std::snprintf(buffer, sizeof buffer, "%016llx", static_cast<unsigned long long>(id));
  return buffer;
}

}  // namespace

// eight IDs fill one bucket pair and set the Bloom bits of two probes of the
// pair. After a close an ID of the pair that misses the Bloom filter commits
// into the full pair and marks it, so the probes and a late copy of the
// marking ID find the pair both full and marked.
bool full_marked_case(Env& env, bool both_ports) {
  TopTest test(env);
  test.default_config(4);
  test.check_feed_pcaps = false;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  env.write(reg::kGenPeriod, 0);
  GenerationWatch watch(test);
  gsk::DedupTables tables;

  // IDs of one bucket pair
  std::vector<uint64_t> pair_basis = gsk::gf2_null_space(pair_rows(-1));
  uint64_t probes[2];
  probes[0] = (static_cast<uint64_t>(env.random()) << 32) ^ env.random();
  probes[1] = probes[0] ^ any_of(env, pair_basis);
  std::set<uint64_t> used = {probes[0], probes[1]};
  std::vector<uint64_t> fillers;
  for (uint64_t probe : probes) {
    for (int partition = 0; partition < gsk::kBloomHashes; partition++) {
      uint64_t id = probe;
      while (used.count(id)) id = probe ^ any_of(env, gsk::gf2_null_space(pair_rows(partition)));
      used.insert(id);
      fillers.push_back(id);
    }
  }
  gsk::DedupTables filled;
  for (uint64_t id : fillers) filled.insert(id);
  uint64_t marking = probes[0];
  while (used.count(marking) || filled.bloom_hit(marking)) marking = probes[0] ^ any_of(env, pair_basis);

  // sessions 0 and 2 of the list are on port 0, 1 and 3 on port 1
  int reports_on = 0;
  auto single = [&](int feed, uint64_t id, uint64_t gap) {
    int pick = both_ports ? reports_on++ % 2 : 0;
    gsk::Trigger trigger = bare_trigger(test, test.sessions[pick]);
    trigger.id = id;
    return test.send_one(feed, test.trigger_frame(feed, trigger), test.feeds_free() + gap);
  };

  // fillers commit one at a time
  uint64_t bloom_hits = 0;
  for (size_t i = 0; i < fillers.size(); i++) {
    bloom_hits += tables.bloom_hit(fillers[i]);
    check.expect(tables.lookup(fillers[i]) == gsk::ExactResult::kNew,
                 "model: filler " + hex_id(fillers[i]) + " is not new");
    tables.insert(fillers[i]);
    single(static_cast<int>(i % 2), fillers[i], 400);
  }
  watch.until(test.feeds_free() + 1000);

  // a close, then the commit into the full pair
  env.write(reg::kGenPeriod, 2000);
  bool closed = watch.next_close(20000);
  env.write(reg::kGenPeriod, 0);
  watch.until(env.cycle + 200);
  if (!closed) {
    check.fail("no generation close with a period of 2,000 cycles");
    return false;
  }
  tables.close();
  check.expect(!tables.bloom_hit(marking), "model: the marking ID hits the Bloom filter");
  check.expect(!tables.insert(marking), "model: the marking ID found room in its pair");
  single(0, marking, 100);
  watch.until(test.feeds_free() + 1000);
  expect_counter(env, "XST_INSERT_FULL", reg::exact_counter(3), 1);

  // every later copy of the pair finds it full and marked
  const std::pair<int, uint64_t> late[] = {{0, probes[0]}, {1, probes[1]}, {1, marking}};
  for (const auto& [feed, id] : late) {
    check.expect(tables.bloom_hit(id), "model: " + hex_id(id) + " misses the Bloom filter");
    gsk::ExactResult result = tables.lookup(id);
    check.expect(result == gsk::ExactResult::kPossibleDuplicate,
                 "model: " + hex_id(id) + " is not a possible duplicate");
    if (id == marking) {
      test.duplicate_report[id] = gsk::Outcome::kPossibleDuplicate;
    } else {
      test.outcome_override[id] = gsk::Outcome::kPossibleDuplicate;
    }
    single(feed, id, 400);
  }
  watch.until(test.feeds_free() + 1000);

  test.close_margin = 0;
  test.generation_closes = watch.latest;
  test.min_orders = fillers.size() + 1;
  bool ok = test.finish();
  for (uint64_t id : {probes[0], probes[1]}) {
    check.expect(sent_reports(test, id) == 0, "probe " + hex_id(id) + " was sent");
  }
  check.expect(sent_reports(test, marking) == 1,
               text(sent_reports(test, marking)) + " orders of the marking ID");
  bloom_hits += 3;
  expect_counter(env, "DST_POSSIBLE_DUP", reg::dedup_counter(14), 3);
  expect_counter(env, "DST_EXACT_FULL", reg::dedup_counter(13), 0);
  expect_counter(env, "DST_BLOOM_HIT", reg::dedup_counter(2), bloom_hits);
  expect_counter(env, "XST_LOOKUP", reg::exact_counter(0), bloom_hits);
  expect_counter(env, "XST_FOUND", reg::exact_counter(1), 0);
  expect_counter(env, "XST_INSERT", reg::exact_counter(2), fillers.size() + 1);
  expect_counter(env, "XST_INSERT_FULL", reg::exact_counter(3), 1);
  return ok && check.failures.empty();
}

bool tc_exact_full_marked(Env& env) { return full_marked_case(env, false); }

// the same with reports for sessions of both ports
bool tc_exact_marked_both_ports(Env& env) { return full_marked_case(env, true); }

// late copies with byte 11 in every cycle from five before to one after the
// first cycle of the generation that ends their window. The phase of the
// closes, exactly one period apart, is found first with feed A copies.
bool tc_gen_sample_window(Env& env) {
  TopTest test(env);
  test.default_config(4);
  test.check_feed_pcaps = false;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  // the scrub after a close takes about 4,100 cycles, and a shorter period
  // would make every close wait for it
  constexpr uint64_t kPeriod = 6000;
  constexpr uint64_t kSample = 2;
  constexpr int kBatch = 4;
  // a poll reads STATUS some cycles before it returns
  constexpr uint64_t kPollSlack = 40;
  GenerationWatch watch(test);
  env.write(reg::kGenPeriod, kPeriod);
  if (!watch.next_close(3 * kPeriod)) {
    check.fail("no generation close");
    return false;
  }

  // the first cycle of the first seen generation lies near the poll that saw it
  uint64_t low = watch.earliest[0] - std::min(watch.earliest[0], kPollSlack);
  uint64_t high = watch.latest[0] + 8;
  auto start_of = [&](size_t close, uint64_t phase) { return phase + close * kPeriod; };

  // IDs committed in each period, sent well away from both closes
  std::vector<std::vector<gsk::Trigger>> batches;
  auto commit_batch = [&](size_t close) {
    std::vector<gsk::Trigger> batch;
    uint64_t at = start_of(close, high) + 300;
    for (int i = 0; i < kBatch; i++) {
      gsk::Trigger trigger = bare_trigger(test, -1);
      batch.push_back(trigger);
      int feed = i % 2;
      test.send_one(feed, test.trigger_frame(feed, trigger), std::max(at, test.feeds_free()));
    }
    batches.push_back(batch);
  };
  auto late_copy = [&](int feed, const gsk::Trigger& trigger, uint64_t byte11) {
    Bytes frame = test.trigger_frame(feed, trigger);
    uint64_t start = byte11 - byte11_offset(frame);
    check.expect(start >= env.feeds[feed]->next_free(), "late copy placed behind another frame");
    int index = test.send_one(feed, frame, start);
    check.expect(env.sent_copies[index].frame.start_cycle == start, "late copy moved");
  };

  // batch k is committed after close k and leaves the window at close k + 2
  commit_batch(0);
  watch.until(start_of(1, high));
  commit_batch(1);

  // phase search with feed A copies, one per close
  size_t close = 2;
  while (high - low > 1) {
    uint64_t guess = (low + high) / 2;
    const gsk::Trigger& trigger = batches[close - 2][0];
    late_copy(0, trigger, start_of(close, guess) - kSample);
    watch.until(start_of(close, high) + 100);
    commit_batch(close);
    watch.until(start_of(close, high) + 900);
    if (sent_reports(test, trigger.id) > 1) {
      high = guess;
    } else {
      low = guess;
    }
    close++;
  }
  uint64_t phase = high;
  std::printf("first new generation current from cycle %llu, polls saw the close between %llu "
              "and %llu\n",
              static_cast<unsigned long long>(phase),
              static_cast<unsigned long long>(watch.earliest[0]),
              static_cast<unsigned long long>(watch.latest[0]));

  // every offset from the first cycle of the new generation, both sides
  struct Late {
    uint64_t id;
    int feed;
    int offset;
    bool behind_a;
    uint64_t byte11;
  };
  std::vector<Late> placed;
  constexpr int kFirst = -5;
  constexpr int kLast = 1;
  constexpr int kSpan = kLast - kFirst + 1;
  for (int round = 0; round < 2 * kSpan; round++) {
    bool pair = round >= kSpan;
    int offset = kFirst + round % kSpan;
    uint64_t first = start_of(close, phase);
    const std::vector<gsk::Trigger>& batch = batches[close - 2];
    // alone, feed B takes another offset of the range than feed A
    int offset_b = pair ? offset : kFirst + (round + 3) % kSpan;
    late_copy(0, batch[0], first + offset);
    late_copy(1, batch[1], first + offset_b);
    placed.push_back({batch[0].id, 0, offset, false, first + offset});
    placed.push_back({batch[1].id, 1, offset_b, pair, first + offset_b});
    watch.until(first + 100);
    commit_batch(close);
    watch.until(start_of(close, phase) + 900);
    close++;
  }

  // closes as the model takes them, the first cycle of each new generation
  test.generation_closes.clear();
  for (size_t i = 0; i < close + 2; i++) test.generation_closes.push_back(start_of(i, phase));
  test.close_margin = 0;
  check.expect(watch.latest.size() == close, text(watch.latest.size()) + " closes seen by polls, " +
                                                 text(close) + " expected");
  for (size_t i = 0; i < watch.latest.size(); i++) {
    uint64_t predicted = start_of(i, phase);
    check.expect(watch.earliest[i] < predicted + kPollSlack && predicted <= watch.latest[i],
                 "close " + text(i) + " seen between polls at " + text(watch.earliest[i]) +
                     " and " + text(watch.latest[i]) + ", expected from cycle " +
                     text(predicted));
  }
  test.min_orders = kBatch * batches.size();
  bool ok = test.finish();

  // each placed copy by the rule, and as the model took it
  for (const Late& copy : placed) {
    int64_t sample = copy.offset + static_cast<int64_t>(kSample) + (copy.behind_a ? 1 : 0);
    bool fresh = sample >= 0;
    size_t orders = sent_reports(test, copy.id);
    check.expect(orders == (fresh ? 2u : 1u),
                 std::string("feed ") + (copy.feed ? "B" : "A") +
                     (copy.behind_a ? " copy behind feed A" : " copy alone") +
                     " with byte 11 at offset " + std::to_string(copy.offset) +
                     " from the new generation: " + text(orders) + " orders, expected " +
                     (fresh ? "2" : "1"));
  }
  for (const Late& copy : placed) {
    int64_t sample = copy.offset + static_cast<int64_t>(kSample) + (copy.behind_a ? 1 : 0);
    for (size_t i = 0; i < test.dedup->copies().size(); i++) {
      const gsk::FeedCopy& seen = test.dedup->copies()[i];
      if (seen.header_cycle != copy.byte11 || seen.feed != copy.feed) continue;
      bool taken = test.dedup->results()[i].fate == gsk::CopyFate::kWinner;
      check.expect(taken == (sample >= 0), "model takes the copy at offset " +
                                               std::to_string(copy.offset) + " otherwise");
    }
  }
  return ok && check.failures.empty();
}

// one-byte orders take one block each, so with ACKs withheld the fifth grant
// brings the session to a cap of five and the next three wait at it. Five is
// the lowest cap an install takes, the blocks of a segment of the smallest MSS.
bool tc_block_cap_hit(Env& env) {
  TopTest test(env);
  test.default_config(2);
  int victim = test.sessions[0];
  int port = env.config.sessions[victim].port;
  constexpr int kMss = 256;
  constexpr int kCap = 5;
  constexpr int kOrders = kCap + 3;
  static_assert(kCap == (kMss + 16 + 63) / 64, "the cap is the blocks of a segment of MSS bytes");
  env.config.sessions[victim].mss = kMss;
  env.config.sessions[victim].block_cap = kCap;
  if (gsk::install_refused(env.config.sessions[victim])) {
    env.check.fail("the model refuses BLOCK_CAP " + text(kCap) + " with MSS " + text(kMss));
    return false;
  }
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  ExchangePeer& peer = *env.peers[port];
  uint64_t frames_before = peer.sessions[victim].data_frames;
  uint32_t hits_before = env.read(reg::retx_counter(3));
  uint32_t waits_before = env.read(reg::sched_counter(11));

  // orders with ACKs withheld, far inside the retransmission timeout
  peer.sessions[victim].withhold_acks = true;
  for (int i = 0; i < kOrders; i++) {
    test.send_one(i % 2, test.trigger_frame(i % 2, bare_trigger(test, victim)), test.feeds_free() + 100);
  }
  env.run(test.feeds_free() - env.cycle + 3000);
  uint64_t held = peer.sessions[victim].data_frames - frames_before;
  check.expect(held == kCap, "session " + text(victim) + " sent " + text(held) +
                                 " one-block orders with a block cap of " + text(kCap));
  expect_counter(env, "BST_CAP_HIT", reg::retx_counter(3), hits_before + 1);
  uint32_t waits = env.read(reg::sched_counter(11));
  check.expect(waits > waits_before, "SST_CAP_WAIT did not count at the cap");

  // the acknowledgment frees every block and the rest leave below the cap
  peer.sessions[victim].withhold_acks = false;
  peer.send_ack(victim);
  env.drain(100000);
  uint64_t sent = peer.sessions[victim].data_frames - frames_before;
  check.expect(sent == kOrders, "session " + text(victim) + " sent " + text(sent) + " of " +
                                    text(kOrders) + " orders after the acknowledgment");
  expect_counter(env, "BST_CAP_HIT after the acknowledgment", reg::retx_counter(3), hits_before + 1);
  test.min_orders = kOrders;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

// with the host stalled, sent reports fill the FIFO that sent and abort
// reports share, so every abort report made after that is dropped
bool tc_abort_report_drop(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.speculation = true;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  env.host_rx->stalled = true;
  size_t records_before = env.host_rx->records.size();

  // sent reports until one is dropped
  constexpr int kMaxOrders = 400;
  int orders = 0;
  while (orders < kMaxOrders && env.read(reg::host_counter(1)) == 0) {
    for (int i = 0; i < 10; i++, orders++) {
      gsk::Trigger trigger = bare_trigger(test, test.sessions[orders % test.sessions.size()]);
      test.send_one(orders % 2, test.trigger_frame(orders % 2, trigger), test.feeds_free() + 40);
    }
    env.run(test.feeds_free() - env.cycle + 300);
  }
  uint32_t sent_drops = env.read(reg::host_counter(1));
  if (sent_drops == 0) {
    check.fail("no sent report was dropped after " + text(orders) + " orders with the host stalled");
    return false;
  }
  expect_counter(env, "HST_RX_DROP_ABORT before the aborts", reg::host_counter(2), 0);
  uint32_t aborts_before[gsk::kNumPorts];
  for (int p = 0; p < gsk::kNumPorts; p++) aborts_before[p] = env.read(reg::port_tx_counter(p, 6));

  // first copies that fail their FCS after the order started, as in
  // tc_counters_aborts, each taken over by feed B
  constexpr int kAborts = 4;
  for (int round = 0; round < kAborts; round++) {
    gsk::Trigger trigger = test.random_trigger(test.sessions[round], 0);
    trigger.patch_count = 0;
    trigger.trail.assign(gsk::kMaxTrailBytes, static_cast<uint8_t>(round));
    Bytes frame_a = test.trigger_frame(0, trigger);
    frame_a[frame_a.size() - 3] ^= 0x04;
    uint64_t start = test.feeds_free() + 400;
    test.send_one(0, frame_a, start);
    test.send_one(1, test.trigger_frame(1, trigger), start + 2);
  }
  env.run(test.feeds_free() - env.cycle + 2000);

  uint64_t wire = 0;
  for (int p = 0; p < gsk::kNumPorts; p++) wire += env.read(reg::port_tx_counter(p, 6)) - aborts_before[p];
  check.expect(wire == kAborts, text(wire) + " aborted frames counted in TST_ABORTS, " +
                                    text(kAborts) + " first copies failed after their order started");
  expect_counter(env, "HST_RX_DROP_ABORT", reg::host_counter(2), kAborts);
  check.expect(env.read(reg::host_counter(1)) > sent_drops,
               "the sent reports of the takeover orders were not dropped");
  check.expect((env.read(reg::kIrqStatus) >> 3) & 1, "IRQ_STATUS.HRX_DROP is clear after the drops");

  // no abort report reaches the host once it reads again
  env.host_rx->stalled = false;
  env.drain(100000);
  size_t abort_records = 0;
  for (size_t i = records_before; i < env.host_rx->records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(env.host_rx->records[i].bytes);
    if (!record.error.empty()) {
      check.fail("host record " + text(i) + ": " + record.error);
      continue;
    }
    abort_records += static_cast<gsk::RecordType>(record.type) == gsk::RecordType::kAbort;
  }
  check.expect(abort_records == 0, text(abort_records) + " abort reports reached the host, all " +
                                       text(wire) + " were dropped");
  env.collect_agent_errors();
  return check.failures.empty() && check.checks > 0;
}

namespace {

// first cycle of a session event record of a session, zero if none
uint64_t session_event_cycle(Env& env, int session, gsk::SessionEvent event) {
  for (const StreamRecord& record : env.host_rx->records) {
    gsk::HostRecord decoded = gsk::decode_record(record.bytes);
    if (decoded.error.empty() &&
        decoded.type == static_cast<int>(gsk::RecordType::kSessionEvent) &&
        decoded.source == session && decoded.length == 12 &&
        (decoded.word(0) & 7) == static_cast<uint32_t>(event)) {
      return record.first_cycle;
    }
  }
  return 0;
}

enum class PayloadFault { kNone, kReserved, kCountSix, kLong, kOverSlots, kSessionBits, kTemplateBit };

const char* fault_name(PayloadFault fault) {
  switch (fault) {
    case PayloadFault::kNone: return "good";
    case PayloadFault::kReserved: return "byte 11 set";
    case PayloadFault::kCountSix: return "c = 6";
    case PayloadFault::kLong: return "40 bytes too long";
    case PayloadFault::kOverSlots: return "c above the enabled slots";
    case PayloadFault::kSessionBits: return "session bits 7:6 set";
    case PayloadFault::kTemplateBit: return "template bit 7 set";
  }
  return "unknown";
}

struct OrderCase {
  uint64_t id = 0;
  int session = 0;
  int tpl = 0;
  PayloadFault fault = PayloadFault::kNone;
  gsk::Outcome wanted = gsk::Outcome::kSent;
};

}  // namespace

// A trigger that qualifies for several outcomes gets the first of
// OUT_MALFORMED, OUT_REMOVED, OUT_NO_SESSION, OUT_CLOSING, OUT_TPL_DISABLED,
// OUT_RISK and OUT_STALE. Every trigger is sent on a session that is absent,
// being removed, closed by a FIN, or past its deadline, names a template that
// is disabled or rejected by the risk check, and carries a payload fault.
bool tc_outcome_order(Env& env) {
  TopTest test(env);
  test.default_config(4);
  constexpr int kAbsent = 63;
  constexpr int kRemoving = 40;
  constexpr int kClosing = 41;
  constexpr int kStale = 42;
  constexpr int kWindow = 43;
  constexpr int kPlainTemplate = 1;
  constexpr int kRiskTemplate = 20;
  constexpr int kDisabledTemplate = 21;
  constexpr int kLateTemplate = 22;
  int plain = test.sessions[0];
  const std::pair<int, int> added[] = {{kRemoving, 0}, {kClosing, 1}, {kStale, 0}, {kWindow, 1}};
  for (auto [session, port] : added) {
    env.config.sessions[session] = test.session_defaults(session, port);
    test.sessions.push_back(session);
  }
  // no order of these sessions can be offered within one cycle of its start
  for (int session : {kRemoving, kClosing, kStale}) env.config.sessions[session].deadline = 1;
  env.config.sessions[kWindow].snd_wnd_raw = 0;
  test.set_template(kRiskTemplate, 24, {{0, 4}, {8, 4}});
  test.set_template(kDisabledTemplate, 40, {{0, 4}, {8, 4}, {20, 2}});
  env.config.templates[kDisabledTemplate].enabled = false;
  test.set_template(kLateTemplate, 16, {{0, 8}});
  // CTRL.RISK_KILL rejects every order of a buy template
  env.config.risk_enable = true;
  env.config.risk_kill = true;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  test.check_pcaps = false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  env.host_rx->ready_probability = 1.0;

  gsk::RiskDescriptor buy;
  buy.risk_class = gsk::RiskClass::kBuy;
  buy.quantity_slot = 0;
  buy.price_slot = 1;
  buy.price_max = 0xFFFFFFFFu;
  test.driver.stage_descriptor(buy);
  for (int tpl : {kRiskTemplate, kDisabledTemplate}) {
    test.driver.expect_ok(test.driver.risk_command(gsk::RiskOp::kCommitDescriptor, tpl),
                          "descriptor commit of template " + text(tpl));
  }

  // orders that reached the head behind a closed window before their template
  // was disabled, ahead of the removal because TPL_CTRL is refused while
  // CMD_BUSY is set
  std::vector<OrderCase> cases;
  for (int i = 0; i < 3; i++) {
    gsk::Trigger trigger = test.random_trigger(kWindow, kLateTemplate);
    test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 30);
    cases.push_back({trigger.id, kWindow, kLateTemplate, PayloadFault::kNone,
                     gsk::Outcome::kTemplateDisabled});
  }
  env.run(test.feeds_free() - env.cycle + 400);
  check.expect(env.write(reg::template_descriptor(kLateTemplate) + reg::kTemplateControl, 0) ==
                   reg::kOkay,
               "disable of a template with queued orders refused");
  env.config.templates[kLateTemplate].enabled = false;

  // a removal held open by an unacknowledged host segment
  int removing_port = env.config.sessions[kRemoving].port;
  PeerSession& removing_peer = env.peers[removing_port]->sessions[kRemoving];
  removing_peer.withhold_acks = true;
  Bytes data(200);
  for (uint8_t& byte : data) byte = static_cast<uint8_t>(env.random());
  env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, kRemoving, data));
  env.run_until([&] { return env.host_tx->idle(); }, 20000, "payload record accepted");
  test.host_segments.push_back({kRemoving, data, env.host_tx->accept_cycles.back()});
  env.run(2000);
  check.expect(env.read(reg::session_word(kRemoving, 1)) != env.read(reg::session_word(kRemoving, 2)),
               "the host segment of session " + text(kRemoving) + " was acknowledged while withheld");
  check.expect(test.driver.session_command(kRemoving, 1) == reg::kOkay, "remove refused");
  uint64_t remove_response = env.cycle;
  test.expected_events[kRemoving].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});

  // a FIN closes the other session
  ExchangePeer& closing_peer = *env.peers[env.config.sessions[kClosing].port];
  PeerSession& closing_state = closing_peer.sessions[kClosing];
  gsk::TcpFields fin;
  fin.seq = closing_state.snd_nxt;
  fin.ack = closing_state.rcv_nxt;
  fin.window = closing_state.window_raw;
  fin.flags = gsk::kTcpFin | gsk::kTcpAck;
  closing_peer.send_segment(kClosing, fin, {});
  closing_state.snd_nxt++;
  test.expected_events[kClosing].push_back({static_cast<int>(gsk::SessionEvent::kFin), 0});
  env.run_until([&] { return session_event_cycle(env, kClosing, gsk::SessionEvent::kFin) != 0; },
                5000, "SEV_FIN record");
  env.run(200);

  // every session state, template state and payload fault
  const PayloadFault faults[] = {PayloadFault::kNone,      PayloadFault::kReserved,
                                 PayloadFault::kCountSix,  PayloadFault::kLong,
                                 PayloadFault::kOverSlots, PayloadFault::kSessionBits,
                                 PayloadFault::kTemplateBit};
  for (int session : {plain, kAbsent, kRemoving, kClosing, kStale}) {
    for (int tpl : {kPlainTemplate, kRiskTemplate, kDisabledTemplate}) {
      for (PayloadFault fault : faults) {
        // whether a trigger past its deadline is checked at all is open
        if (session == kStale && tpl == kRiskTemplate && fault == PayloadFault::kNone) continue;
        gsk::Trigger trigger = test.random_trigger(session, tpl);
        int slots = env.config.templates[tpl].slot_count;
        trigger.patch_count = static_cast<uint8_t>(env.random() % (slots + 1));
        trigger.trail.clear();
        switch (fault) {
          case PayloadFault::kNone: break;
          case PayloadFault::kReserved: trigger.reserved = 0x5A; break;
          case PayloadFault::kCountSix: trigger.patch_count = 6; break;
          case PayloadFault::kLong: trigger.trail.assign(gsk::kMaxTrailBytes + 40, 0x3C); break;
          case PayloadFault::kOverSlots: trigger.patch_count = static_cast<uint8_t>(slots + 1); break;
          case PayloadFault::kSessionBits: trigger.session_byte |= 0x40; break;
          case PayloadFault::kTemplateBit: trigger.template_byte |= 0x80; break;
        }

        // the conditions at the head besides the model's own, first one given
        gsk::Outcome head = gsk::Outcome::kSent;
        if (session == kClosing) head = gsk::first_outcome(head, gsk::Outcome::kClosing);
        if (tpl != kPlainTemplate) head = gsk::first_outcome(head, gsk::Outcome::kRisk);
        if (env.config.sessions[session].deadline == 1) {
          head = gsk::first_outcome(head, gsk::Outcome::kStale);
        }
        if (head != gsk::Outcome::kSent) test.outcome_override[trigger.id] = head;

        // the outcome the amended rule gives, written out case by case
        gsk::Outcome wanted = gsk::Outcome::kSent;
        if (fault != PayloadFault::kNone) {
          wanted = gsk::Outcome::kMalformed;
        } else if (session == kRemoving) {
          wanted = gsk::Outcome::kRemoved;
        } else if (session == kAbsent) {
          wanted = gsk::Outcome::kNoSession;
        } else if (session == kClosing) {
          wanted = gsk::Outcome::kClosing;
        } else if (tpl == kDisabledTemplate) {
          wanted = gsk::Outcome::kTemplateDisabled;
        } else if (tpl == kRiskTemplate) {
          wanted = gsk::Outcome::kRisk;
        } else if (session == kStale) {
          wanted = gsk::Outcome::kStale;
        }
        test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 30);
        cases.push_back({trigger.id, session, tpl, fault, wanted});
      }
    }
  }
  env.run(test.feeds_free() - env.cycle + 1000);

  // open the window, then let the removal complete
  env.peers[env.config.sessions[kWindow].port]->set_window(kWindow, 0xFFFF);
  env.config.sessions[kWindow].snd_wnd_raw = 0xFFFF;
  check.expect((env.read(reg::kStatus) & reg::kStatusCommandBusy) != 0,
               "removal of session " + text(kRemoving) + " completed with data outstanding");
  removing_peer.withhold_acks = false;
  env.peers[removing_port]->send_ack(kRemoving);
  env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 50000,
                "removal completing");
  env.run_until([&] { return session_event_cycle(env, kRemoving, gsk::SessionEvent::kRemoved) != 0; },
                20000, "SEV_REMOVED record");
  uint64_t released = session_event_cycle(env, kRemoving, gsk::SessionEvent::kRemoved);
  test.removals[kRemoving] = {remove_response, released};
  test.removed_at[kRemoving] = released;

  size_t sent = 0;
  for (const OrderCase& order : cases) sent += order.wanted == gsk::Outcome::kSent;
  test.min_orders = sent;
  // risk rejects of the model carry the kill reason, the first of all
  gsk::RiskLimits limits;
  gsk::RiskExposure exposure;
  gsk::RiskValues values;
  gsk::RiskReason kill = gsk::risk_reason(buy, values, limits, exposure, true);
  for (const OrderCase& order : cases) {
    if (order.tpl != kPlainTemplate) test.risk_reasons[order.id] = kill;
  }
  bool ok = test.finish();

  // the model gives the outcome of every case as the rule has it
  std::map<uint64_t, gsk::Outcome> model;
  std::map<gsk::Outcome, uint64_t> counts;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    model[commit.id] = commit.outcome;
    counts[commit.outcome]++;
  }
  for (const OrderCase& order : cases) {
    auto found = model.find(order.id);
    std::string what = "session " + text(order.session) + ", template " + text(order.tpl) + ", " +
                       fault_name(order.fault);
    if (found == model.end()) {
      check.fail(what + ": no outcome in the model");
      continue;
    }
    check.expect(found->second == order.wanted,
                 what + ": model outcome " + gsk::outcome_name(found->second) + ", rule " +
                     gsk::outcome_name(order.wanted));
  }
  std::map<uint64_t, gsk::Outcome> reported;
  const auto& records = env.host_rx->records;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::TriggerReport report;
    if (gsk::parse_trigger_report(gsk::decode_record(records[i].bytes), report) && !report.compact) {
      reported[report.id] = report.outcome;
    }
  }
  for (const OrderCase& order : cases) {
    auto found = reported.find(order.id);
    if (found != reported.end() && found->second == order.wanted) continue;
    std::printf("session %d, template %d, %s: %s expected, block reported %s\n", order.session,
                order.tpl, fault_name(order.fault), gsk::outcome_name(order.wanted),
                found == reported.end() ? "nothing" : gsk::outcome_name(found->second));
  }
  expect_counter(env, "SST_STALE", reg::sched_counter(6), counts[gsk::Outcome::kStale]);
  expect_counter(env, "SST_MALFORMED", reg::sched_counter(7), counts[gsk::Outcome::kMalformed]);
  expect_counter(env, "SST_NO_SESSION", reg::sched_counter(8), counts[gsk::Outcome::kNoSession]);
  expect_counter(env, "SST_TPL_DISABLED", reg::sched_counter(9),
                 counts[gsk::Outcome::kTemplateDisabled]);
  std::printf("%zu cases, %zu sent, removal from cycle %llu to %llu\n", cases.size(), sent,
              static_cast<unsigned long long>(remove_response),
              static_cast<unsigned long long>(released));
  return ok && check.failures.empty();
}

namespace {

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_deadline_start"] = tc_deadline_start;
  tests["tc_counters_feed_faults"] = tc_counters_feed_faults;
  tests["tc_counters_aborts"] = tc_counters_aborts;
  tests["tc_counters_window"] = tc_counters_window;
  tests["tc_counters_retx"] = tc_counters_retx;
  tests["tc_counters_overload"] = tc_counters_overload;
  tests["tc_overload_both_ports"] = tc_overload_both_ports;
  tests["tc_counters_host_stall"] = tc_counters_host_stall;
  tests["tc_host_stall_syn"] = tc_host_stall_syn;
  tests["tc_dup_compare_held"] = tc_dup_compare_held;
  tests["tc_dup_compare_unsent"] = tc_dup_compare_unsent;
  tests["tc_exact_full_marked"] = tc_exact_full_marked;
  tests["tc_exact_marked_both_ports"] = tc_exact_marked_both_ports;
  tests["tc_gen_sample_window"] = tc_gen_sample_window;
  tests["tc_block_cap_hit"] = tc_block_cap_hit;
  tests["tc_abort_report_drop"] = tc_abort_report_drop;
  tests["tc_outcome_order"] = tc_outcome_order;
  return true;
}();

}  // namespace

}  // namespace tb
