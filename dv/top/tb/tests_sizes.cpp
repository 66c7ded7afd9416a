#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;

namespace {

constexpr uint64_t kTick = 1024;
constexpr uint64_t kRefillPeriod = 64;
// a resend waits for the frame on the wire and its header, a probe only for the frame
constexpr uint64_t kResendSlack = 400;
constexpr uint64_t kProbeSlack = 200;
// an order can wait behind one pure ACK on its port
constexpr uint64_t kStartSlack = 32;

const std::vector<std::string> kLossFlags = {
    "tcp.analysis.retransmission",
    "tcp.analysis.lost_segment",
    "tcp.analysis.ack_lost_segment",
    "tcp.analysis.window_update",
    "tcp.analysis.window_full",
    "tcp.analysis.zero_window",
    "tcp.analysis.zero_window_probe",
    "tcp.analysis.zero_window_probe_ack",
    "tcp.analysis.keep_alive",
    "tcp.analysis.keep_alive_ack",
    "tcp.analysis.duplicate_ack",
    "tcp.analysis.out_of_order",
};

std::string text(uint64_t value) { return std::to_string(value); }

std::string hex(uint32_t value) {
  char buffer[16];
  std::snprintf(buffer, sizeof buffer, "0x%08X", value);
  return buffer;
}

// value ranges for one message, such as "33 to 48, 65"
std::string ranges(const std::vector<uint32_t>& values) {
  std::string list;
  for (size_t i = 0; i < values.size();) {
    size_t j = i;
    while (j + 1 < values.size() && values[j + 1] == values[j] + 1) j++;
    if (!list.empty()) list += ", ";
    list += text(values[i]);
    if (j > i) list += " to " + text(values[j]);
    i = j + 1;
  }
  return list;
}

// these tests only mean something against a build at the layout sizes, whose
// CAPS the bring-up checks against the same constants
bool layout_build(Env& env) {
  if (!gsk::kLayoutSizes) {
    env.check.fail("harness built at the product's sizes, this test needs GSK_LAYOUT_SIZES");
    return false;
  }
  return true;
}

struct DataFrame {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t seq = 0;
  size_t length = 0;
  bool resent = false;
};

// data segments of every session as they leave the order ports
class SegmentLog {
 public:
  explicit SegmentLog(Env& env) : env_(env) {
    env.on_block_frame = [this](int port, const ReceivedFrame& frame) { record(port, frame); };
  }

  std::vector<DataFrame> originals(int session) const { return pick(session, false); }
  std::vector<DataFrame> resends(int session) const { return pick(session, true); }

 private:
  std::vector<DataFrame> pick(int session, bool resent) const {
    std::vector<DataFrame> list;
    auto found = frames_.find(session);
    if (found == frames_.end()) return list;
    for (const DataFrame& frame : found->second) {
      if (frame.resent == resent) list.push_back(frame);
    }
    return list;
  }

  void record(int port, const ReceivedFrame& frame) {
    if (frame.error_char) return;
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (!parsed.is_tcp || parsed.packet.payload.empty()) return;
    const gsk::Packet& packet = parsed.packet;
    for (int s = 0; s < gsk::kNumSessions; s++) {
      const gsk::SessionConfig& session = env_.config.sessions[s];
      if (!session.installed || session.port != port || packet.ip.destination != session.remote_ip ||
          packet.tcp.source_port != session.local_port ||
          packet.tcp.destination_port != session.remote_port) {
        continue;
      }
      uint32_t end = packet.tcp.seq + static_cast<uint32_t>(packet.payload.size());
      auto sent = sent_end_.find(s);
      bool resent = sent != sent_end_.end() && gsk::seq_lt(packet.tcp.seq, sent->second);
      if (!resent) sent_end_[s] = end;
      frames_[s].push_back({frame.start_cycle, frame.end_cycle, packet.tcp.seq,
                            packet.payload.size(), resent});
      return;
    }
  }

  Env& env_;
  std::map<int, std::vector<DataFrame>> frames_;
  std::map<int, uint32_t> sent_end_;
};

// the timing tests run with the ports capped at the entry count, so that
// they stand apart from the reset value that tl_sizes_entry_cap checks
void cap_ports(TopTest& test) {
  for (int p = 0; p < gsk::kNumPorts; p++) {
    test.driver.expect_ok(test.env.write(reg::port_base(p) + reg::kPortEntryCap, gsk::kNumEntries),
                          "PORT_ENTRY_CAP write");
  }
}

void expect_between(Env& env, const std::string& what, uint64_t value, uint64_t low, uint64_t high) {
  env.check.expect(value >= low && value <= high, what + " after " + text(value) +
                                                      " cycles, expected " + text(low) + " to " +
                                                      text(high));
}

}  // namespace

bool tl_sizes_registers(Env& env) {
  if (!layout_build(env)) return false;
  TopTest test(env);
  test.default_config(3);
  if (!test.bring_up()) return false;
  Checker& check = env.check;

  // reject counters, one per built session, then the rest of the block
  std::vector<uint32_t> wrong_read;
  std::vector<uint32_t> wrong_write;
  for (int s = 0; s < gsk::kNumSessions; s++) {
    uint32_t address = reg::session_rejects(s);
    bool built = s < gsk::kBuiltSessions;
    uint8_t want = built ? reg::kOkay : reg::kDecodeError;
    uint8_t response = 0;
    uint32_t value = env.read(address, &response);
    if (response != want || value != 0) wrong_read.push_back(address);
    uint8_t written = env.write(address, 0xFFFFFFFFu);
    if (written != (built ? reg::kSlaveError : reg::kDecodeError)) wrong_write.push_back(address);
    if (built && env.read(address) != 0) wrong_write.push_back(address);
  }
  auto addresses = [](const std::vector<uint32_t>& list) {
    std::string names;
    for (uint32_t address : list) names += (names.empty() ? "" : " ") + hex(address);
    return names;
  };
  check.expect(wrong_read.empty(),
               "reject counter reads with a wrong response or nonzero data at " + addresses(wrong_read) +
                   ", sessions 0 to " + text(gsk::kBuiltSessions - 1) +
                   " read zero with OKAY and the rest of the block DECERR");
  check.expect(wrong_write.empty(),
               "reject counter writes answered wrongly or took effect at " + addresses(wrong_write));

  // session readback: built sessions hold their install, the words above
  // them answer OKAY and their data is not defined at these sizes
  std::vector<uint32_t> refused;
  for (int s = 0; s < gsk::kNumSessions; s++) {
    for (int word = 0; word < 8; word++) {
      uint8_t response = 0;
      uint32_t value = env.read(reg::session_word(s, word), &response);
      if (response != reg::kOkay) {
        refused.push_back(reg::session_word(s, word));
        continue;
      }
      if (s >= gsk::kBuiltSessions) continue;
      const gsk::SessionConfig& session = env.config.sessions[s];
      std::string where = "session " + text(s) + " readback word " + text(word);
      if (word == 0) check.expect((value & 1) == (session.installed ? 1u : 0u), where + ": INSTALLED");
      if (!session.installed) continue;
      if (word == 1) check.expect(value == session.snd_una, where + ": R_SND_UNA " + hex(value));
      if (word == 2) check.expect(value == session.snd_nxt, where + ": R_SND_NXT " + hex(value));
      if (word == 7) check.expect(value == session.rcv_nxt, where + ": R_RCV_NXT " + hex(value));
    }
  }
  check.expect(refused.empty(), "session readback not answered OKAY at " + addresses(refused));

  return check.failures.empty() && check.checks > 0;
}

bool tl_sizes_entry_cap(Env& env) {
  if (!layout_build(env)) return false;
  TopTest test(env);
  test.default_config(1);
  if (!test.bring_up()) return false;
  Checker& check = env.check;

  for (int p = 0; p < gsk::kNumPorts; p++) {
    uint32_t cap = env.read(reg::port_base(p) + reg::kPortEntryCap);
    check.expect(cap == 0x40, "port " + text(p) + " PORT_ENTRY_CAP reads " + hex(cap) +
                                  " after reset, expected 0x00000040");
  }

  // one good trigger on an idle block with the reset caps
  test.send_pair(test.random_trigger(test.sessions[0], 1), 0, {}, {}, true, true,
                 test.feeds_free() + 40);
  test.min_orders = 1;
  bool ok = test.finish();

  // install limits, tried on a spare session one field value at a time
  int spare = 6;
  gsk::SessionConfig good = test.session_defaults(spare, 0);
  std::vector<uint32_t> accepted;
  std::vector<uint32_t> refused;
  // the model's install rule, with the caps of the build
  auto allowed_caps = [&](uint32_t entry_cap, uint32_t block_cap) {
    gsk::SessionConfig staged = good;
    staged.entry_cap = static_cast<uint8_t>(entry_cap);
    staged.block_cap = static_cast<uint16_t>(block_cap);
    return !gsk::install_refused(staged);
  };
  auto try_install = [&](uint32_t entry_cap, uint32_t block_cap) {
    gsk::SessionConfig staged = good;
    staged.entry_cap = static_cast<uint8_t>(entry_cap);
    staged.block_cap = static_cast<uint16_t>(block_cap);
    test.driver.stage_session(staged);
    uint8_t response = test.driver.session_command(spare, 0);
    if (response != reg::kOkay) return false;
    // undo it, so that the next value meets an idle session
    env.run(8);
    test.driver.expect_ok(test.driver.session_command(spare, 1), "remove of session " + text(spare));
    env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                  "removal of session " + text(spare));
    return true;
  };

  for (uint32_t cap = 0; cap < 128; cap++) {
    bool allowed = allowed_caps(cap, gsk::kNumBlocks);
    bool taken = try_install(cap, gsk::kNumBlocks);
    if (taken && !allowed) accepted.push_back(cap);
    if (!taken && allowed) refused.push_back(cap);
  }
  check.expect(accepted.empty(), "installs with ENTRY_CAP " + ranges(accepted) +
                                     " accepted, the build allows 1 to " + text(gsk::kNumEntries));
  check.expect(refused.empty(), "installs with ENTRY_CAP " + ranges(refused) + " refused");

  accepted.clear();
  refused.clear();
  // the lowest cap holds a segment of MSS bytes
  uint32_t lowest = static_cast<uint32_t>(gsk::segment_blocks(good.mss));
  std::vector<uint32_t> block_caps = {0, 1, 2, lowest - 1, lowest, lowest + 1, 255, 256, 257, 511};
  for (uint32_t cap = gsk::kNumBlocks; cap < 4096; cap += cap < gsk::kNumBlocks + 64 ? 1 : 61) {
    block_caps.push_back(cap);
  }
  for (uint32_t cap : {1024u, 1536u, 2047u, 2048u, 2049u, 3072u, 4095u}) block_caps.push_back(cap);
  std::sort(block_caps.begin(), block_caps.end());
  block_caps.erase(std::unique(block_caps.begin(), block_caps.end()), block_caps.end());
  for (uint32_t cap : block_caps) {
    bool allowed = allowed_caps(gsk::kNumEntries, cap);
    bool taken = try_install(gsk::kNumEntries, cap);
    if (taken && !allowed) accepted.push_back(cap);
    if (!taken && allowed) refused.push_back(cap);
  }
  check.expect(accepted.empty(), "installs with BLOCK_CAP " + ranges(accepted) + " and MSS " +
                                     text(good.mss) + " accepted, the build allows " +
                                     text(lowest) + " to " + text(gsk::kNumBlocks));
  check.expect(refused.empty(), "installs with BLOCK_CAP " + ranges(refused) + " refused");
  return ok && check.failures.empty();
}

bool tl_sizes_rto(Env& env) {
  if (!layout_build(env)) return false;
  TopTest test(env);
  test.default_config(2);
  int lost = test.sessions[0];
  int probed = test.sessions[1];
  for (int s : test.sessions) {
    gsk::SessionConfig& session = env.config.sessions[s];
    session.rto_init = 1;
    session.rto_max = 1;
    session.retry_limit = 8;
  }
  // an unscaled window of two 32-byte orders, held closed by the peer
  env.config.sessions[probed].snd_wscale = 0;
  env.config.sessions[probed].snd_wnd_raw = 64;
  if (!test.bring_up()) return false;
  cap_ports(test);
  test.allowed_flags = kLossFlags;
  SegmentLog log(env);
  Checker& check = env.check;

  // the first segment of one session is lost once
  ExchangePeer& lost_peer = *env.peers[env.config.sessions[lost].port];
  lost_peer.drop_segment_if = [&](const SegmentSeen& segment) {
    return segment.session == lost && !segment.resent && segment.index == 0;
  };
  test.send_pair(test.random_trigger(lost, 1), 0, {}, {}, true, true, test.feeds_free() + 40);
  env.run_until([&] { return !log.resends(lost).empty(); }, 4 * kTick, "resend of the lost segment");
  std::vector<DataFrame> first = log.originals(lost);
  std::vector<DataFrame> again = log.resends(lost);
  if (first.size() == 1 && again.size() == 1) {
    expect_between(env, "resend with RTO_INIT = RTO_MAX = 1", again[0].start - first[0].end, kTick,
                   2 * kTick + kResendSlack);
  } else {
    check.fail(text(first.size()) + " segments and " + text(again.size()) +
               " resends of one order lost once");
  }

  // persist probes behind a closed window
  ExchangePeer& probe_peer = *env.peers[env.config.sessions[probed].port];
  PeerSession& state = probe_peer.sessions[probed];
  state.hold_edge = true;
  for (int i = 0; i < 3; i++) {
    test.send_pair(test.random_trigger(probed, 1), 0, {}, {}, true, true, test.feeds_free() + 4);
  }
  env.run_until([&] { return log.originals(probed).size() >= 2; }, 20000, "two orders in the window");
  env.run_until([&] { return state.wire_una == state.wire_nxt; }, 20000, "ACK of the window");
  uint64_t closed = 0;
  for (const ScheduledFrame& frame : env.peer_frames[env.config.sessions[probed].port]) {
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (parsed.is_tcp && parsed.packet.tcp.ack == state.wire_nxt && closed == 0) closed = frame.end_cycle;
  }
  constexpr size_t kProbes = 3;
  env.run_until([&] { return state.probes.size() >= kProbes; }, 12 * kTick, "persist probes");
  check.expect(log.originals(probed).size() == 2, "the head order left before the window opened");
  uint64_t previous = closed;
  for (size_t k = 0; k < state.probes.size() && k < kProbes; k++) {
    uint64_t low = kTick - (k == 0 ? 0 : kProbeSlack);
    expect_between(env, "probe " + text(k) + " with RTO_INIT = RTO_MAX = 1",
                   state.probes[k].start_cycle - previous, low, 2 * kTick + kProbeSlack);
    previous = state.probes[k].start_cycle;
  }
  probe_peer.open_window(probed, 1000);
  env.run_until([&] { return log.originals(probed).size() >= 3; }, 3 * kTick, "order after the window opened");

  test.min_orders = 4;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

bool tl_sizes_token_rate(Env& env) {
  if (!layout_build(env)) return false;
  TopTest test(env);
  test.default_config(1);
  int session = test.sessions[0];
  constexpr uint8_t kRate = 4;
  env.config.sessions[session].token_rate = kRate;
  env.config.sessions[session].token_burst = 1;
  if (!test.bring_up()) return false;
  cap_ports(test);
  SegmentLog log(env);
  Checker& check = env.check;

  // a full bucket of one token, then one token per 64 / kRate refills
  constexpr int kOrders = 6;
  for (int i = 0; i < kOrders; i++) {
    test.send_pair(test.random_trigger(session, 0), 0, {}, {}, true, true, test.feeds_free() + 20);
  }
  const uint64_t per_token = kRefillPeriod * 64 / kRate;
  env.run_until([&] { return log.originals(session).size() >= kOrders; },
                (kOrders + 2) * per_token, "orders at the token rate");
  std::vector<DataFrame> orders = log.originals(session);
  check.expect(orders.size() == kOrders, text(orders.size()) + " orders sent, expected " + text(kOrders));
  for (size_t i = 1; i < orders.size(); i++) {
    expect_between(env, "order " + text(i) + " at TOKEN_RATE " + text(kRate),
                   orders[i].start - orders[i - 1].start, per_token - kRefillPeriod - kStartSlack,
                   per_token + kRefillPeriod + kStartSlack);
  }

  test.min_orders = kOrders;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

// At the layout sizes a session byte past the last built session is
// malformed, as bits 7:6 are at the product's sizes. Bytes 31 and 63 match the
// last session in their low four bits, and that session is on port 1 so that a
// report naming it would show.
bool tl_sizes_session_range(Env& env) {
  if (!layout_build(env)) return false;
  TopTest test(env);
  test.default_config(3);
  constexpr int kLast = gsk::kBuiltSessions - 1;
  constexpr int kTemplate = 1;
  env.config.sessions[kLast] = test.session_defaults(kLast, 1);
  if (std::find(test.sessions.begin(), test.sessions.end(), kLast) == test.sessions.end()) {
    test.sessions.push_back(kLast);
  }
  if (!test.bring_up()) return false;
  cap_ports(test);
  Checker& check = env.check;

  struct Case {
    uint64_t id = 0;
    int byte = 0;
    bool installed = false;
    gsk::Outcome wanted = gsk::Outcome::kSent;
  };
  std::vector<Case> cases;
  const int bytes[] = {kLast, 16, 31, 32, 63, 64};
  uint64_t malformed_cases = 0;
  uint64_t absent_cases = 0;

  // one trigger at a time, with the counters it moves
  auto send_case = [&](int byte, bool installed) {
    Case one;
    one.byte = byte;
    one.installed = installed;
    if (byte >= gsk::kBuiltSessions) {
      one.wanted = gsk::Outcome::kMalformed;
    } else if (!installed) {
      one.wanted = gsk::Outcome::kNoSession;
    }
    gsk::Trigger trigger = test.random_trigger(kLast, kTemplate);
    trigger.session_byte = static_cast<uint8_t>(byte);
    one.id = trigger.id;

    bool malformed = one.wanted == gsk::Outcome::kMalformed;
    bool absent = one.wanted == gsk::Outcome::kNoSession;
    uint32_t feed_before[gsk::kNumFeeds];
    for (int f = 0; f < gsk::kNumFeeds; f++) feed_before[f] = env.read(reg::feed_counter(f, 15));
    uint32_t malformed_before = env.read(reg::sched_counter(7));
    uint32_t absent_before = env.read(reg::sched_counter(8));
    test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 40);
    env.run(test.feeds_free() - env.cycle + 1500);

    std::string what = "session byte " + text(byte) + (installed ? "" : " after the removal");
    for (int f = 0; f < gsk::kNumFeeds; f++) {
      uint32_t counted = env.read(reg::feed_counter(f, 15)) - feed_before[f];
      check.expect(counted == (malformed ? 1u : 0u),
                   what + ": FST_MALFORMED of feed " + std::string(f ? "B" : "A") + " rose by " +
                       text(counted) + ", expected " + text(malformed ? 1 : 0));
    }
    uint32_t counted = env.read(reg::sched_counter(7)) - malformed_before;
    check.expect(counted == (malformed ? 1u : 0u), what + ": SST_MALFORMED rose by " +
                                                       text(counted) + ", expected " +
                                                       text(malformed ? 1 : 0));
    counted = env.read(reg::sched_counter(8)) - absent_before;
    check.expect(counted == (absent ? 1u : 0u), what + ": SST_NO_SESSION rose by " +
                                                    text(counted) + ", expected " +
                                                    text(absent ? 1 : 0));
    malformed_cases += malformed;
    absent_cases += absent;
    cases.push_back(one);
  };

  for (int byte : bytes) send_case(byte, true);

  // the same bytes with the last session removed
  check.expect(test.driver.session_command(kLast, 1) == reg::kOkay,
               "remove of session " + text(kLast) + " refused");
  uint64_t remove_response = env.cycle;
  test.expected_events[kLast].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
  env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 50000,
                "removal of session " + text(kLast));
  uint64_t removed = 0;
  env.run_until(
      [&] {
        for (const StreamRecord& record : env.host_rx->records) {
          gsk::HostRecord decoded = gsk::decode_record(record.bytes);
          if (decoded.error.empty() &&
              decoded.type == static_cast<int>(gsk::RecordType::kSessionEvent) &&
              decoded.source == kLast && decoded.length == 12 &&
              (decoded.word(0) & 7) == static_cast<uint32_t>(gsk::SessionEvent::kRemoved)) {
            removed = record.first_cycle;
          }
        }
        return removed != 0;
      },
      20000, "SEV_REMOVED record of session " + text(kLast));
  test.removals[kLast] = {remove_response, removed};
  test.removed_at[kLast] = removed;
  env.run(200);
  for (int byte : bytes) send_case(byte, false);

  test.min_orders = 1;
  bool ok = test.finish();

  // the model against the rule, then the block's reports
  std::map<uint64_t, gsk::Outcome> model;
  for (const gsk::Commit& commit : test.dedup->commits()) model[commit.id] = commit.outcome;
  std::map<uint64_t, gsk::Outcome> reported;
  const auto& records = env.host_rx->records;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::TriggerReport report;
    if (gsk::parse_trigger_report(gsk::decode_record(records[i].bytes), report) && !report.compact) {
      reported[report.id] = report.outcome;
    }
  }
  for (const Case& one : cases) {
    std::string what = "session byte " + text(one.byte) + (one.installed ? "" : " after the removal");
    auto found = model.find(one.id);
    if (found == model.end()) {
      check.fail(what + ": no outcome in the model");
    } else {
      check.expect(found->second == one.wanted, what + ": model outcome " +
                                                    gsk::outcome_name(found->second) + ", rule " +
                                                    gsk::outcome_name(one.wanted));
    }
    auto seen = reported.find(one.id);
    std::printf("%s: %s expected, block reported %s\n", what.c_str(), gsk::outcome_name(one.wanted),
                seen == reported.end() ? "nothing" : gsk::outcome_name(seen->second));
  }
  std::printf("%zu cases, %llu malformed, %llu for the removed session\n", cases.size(),
              static_cast<unsigned long long>(malformed_cases),
              static_cast<unsigned long long>(absent_cases));
  return ok && check.failures.empty();
}

namespace {

const bool registered = [] {
  auto& tests = added_tests();
  tests["tl_sizes_registers"] = tl_sizes_registers;
  tests["tl_sizes_entry_cap"] = tl_sizes_entry_cap;
  tests["tl_sizes_rto"] = tl_sizes_rto;
  tests["tl_sizes_token_rate"] = tl_sizes_token_rate;
  tests["tl_sizes_session_range"] = tl_sizes_session_range;
  return true;
}();

}  // namespace

}  // namespace tb
