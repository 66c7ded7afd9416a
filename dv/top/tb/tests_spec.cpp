#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "../model/gsk_records.h"
#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;

namespace {

constexpr int kSkewMax = 8;

// copy faults, all but the IPv4 checksum seen after the fixed fields
enum class Fault { kNone, kFcs, kIpChecksum, kUdpChecksum, kErrorChar, kNeverEnds, kRunt };
const Fault kLateFaults[] = {Fault::kFcs,       Fault::kIpChecksum, Fault::kUdpChecksum,
                             Fault::kErrorChar, Fault::kNeverEnds,  Fault::kRunt};

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kNone: return "none";
    case Fault::kFcs: return "FCS";
    case Fault::kIpChecksum: return "IPv4 checksum";
    case Fault::kUdpChecksum: return "UDP checksum";
    case Fault::kErrorChar: return "error character";
    case Fault::kNeverEnds: return "no terminate";
    case Fault::kRunt: return "runt";
  }
  return "?";
}

gsk::VerdictReason fault_reason(Fault fault) {
  switch (fault) {
    case Fault::kFcs: return gsk::VerdictReason::kFcs;
    case Fault::kUdpChecksum: return gsk::VerdictReason::kUdpChecksum;
    case Fault::kErrorChar: return gsk::VerdictReason::kErrorChar;
    case Fault::kNeverEnds: return gsk::VerdictReason::kLong;
    case Fault::kRunt: return gsk::VerdictReason::kTruncated;
    default: return gsk::VerdictReason::kGood;
  }
}

void refresh_fcs(Bytes& frame) {
  frame.resize(frame.size() - 4);
  uint32_t fcs = gsk::crc32(frame);
  for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
}

Bytes apply_fault(Bytes frame, Fault fault, LineFault& line) {
  gsk::ParsedFrame parsed = gsk::parse_frame(frame);
  size_t ip = parsed.l2_bytes;
  size_t udp = parsed.l4_offset;
  switch (fault) {
    case Fault::kNone:
      break;
    case Fault::kFcs:
      frame[frame.size() - 3] ^= 0x04;
      break;
    case Fault::kIpChecksum:
      frame[ip + 10] ^= 0x20;
      refresh_fcs(frame);
      break;
    case Fault::kUdpChecksum:
      frame[udp + 7] ^= 0x01;
      if (frame[udp + 6] == 0 && frame[udp + 7] == 0) frame[udp + 6] = 0x80;
      refresh_fcs(frame);
      break;
    case Fault::kErrorChar:
      line.error_char_at = static_cast<int>(frame.size() - 6);
      break;
    case Fault::kNeverEnds:
      line.never_ends_bytes = 2100;
      break;
    case Fault::kRunt:
      line.truncate_to = static_cast<int>(frame.size() - 6);
      break;
  }
  return frame;
}

// a trigger whose frame runs well past its fields, so its order can start
// before the verdict is known
gsk::Trigger late_trigger(TopTest& test, int session = -1) {
  gsk::Trigger trigger = test.random_trigger(session, 0);
  trigger.patch_count = 0;
  trigger.trail.assign(gsk::kMaxTrailBytes, 0);
  for (uint8_t& byte : trigger.trail) byte = static_cast<uint8_t>(test.env.random());
  return trigger;
}

// a trigger in a minimum frame, for runts that still carry the fixed fields
gsk::Trigger short_trigger(TopTest& test, int session = -1) {
  gsk::Trigger trigger = test.random_trigger(session, 0);
  trigger.patch_count = 0;
  trigger.trail.clear();
  return trigger;
}

// place two frames so that byte 11 of B's trigger trails A's by skew cycles
PairTiming send_frames(TopTest& test, const Bytes& frame_a, const Bytes& frame_b, int skew,
                       const LineFault& fault_a, const LineFault& fault_b, bool send_a,
                       bool send_b, uint64_t earliest) {
  Env& env = test.env;
  auto offset_of = [](const Bytes& frame) {
    return static_cast<int64_t>((kPreambleBytes + gsk::parse_frame(frame).l4_offset + 19) / 4);
  };
  int64_t free_a = std::max<int64_t>({static_cast<int64_t>(env.feeds[0]->next_free()),
                                      static_cast<int64_t>(env.cycle + 1),
                                      static_cast<int64_t>(earliest)});
  int64_t free_b = std::max<int64_t>({static_cast<int64_t>(env.feeds[1]->next_free()),
                                      static_cast<int64_t>(env.cycle + 1),
                                      static_cast<int64_t>(earliest)});
  int64_t offset = offset_of(frame_a) + skew - offset_of(frame_b);
  int64_t start_a = std::max(free_a, free_b - offset);
  PairTiming timing;
  if (send_a) timing.index_a = test.send_one(0, frame_a, static_cast<uint64_t>(start_a), fault_a);
  if (send_b) {
    uint64_t start_b = static_cast<uint64_t>(send_a ? start_a + offset : free_b);
    timing.index_b = test.send_one(1, frame_b, start_b, fault_b);
  }
  return timing;
}

PairTiming send_faulty_pair(TopTest& test, const gsk::Trigger& trigger, int skew, Fault fault_a,
                            Fault fault_b, bool send_a, bool send_b, uint64_t earliest) {
  LineFault line_a;
  LineFault line_b;
  Bytes frame_a = apply_fault(test.trigger_frame(0, trigger), fault_a, line_a);
  Bytes frame_b = apply_fault(test.trigger_frame(1, trigger), fault_b, line_b);
  return send_frames(test, frame_a, frame_b, skew, line_a, line_b, send_a, send_b, earliest);
}

void speculation_config(TopTest& test, int sessions) {
  test.default_config(sessions);
  test.env.config.speculation = true;
  test.allow_aborts = true;
  test.check_abort_frames = true;
  test.check_feed_pcaps = false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
}

// abort reports, sequence state by readback and transmit counters, after finish()
struct SpecCheck {
  size_t min_aborts = 0;
  std::map<int, Fault> meant;
  // halted sessions drop later ACKs, so their snd_una may stop short of snd_nxt
  std::set<int> halted;
  void note(const PairTiming& timing, Fault fault_a, Fault fault_b) {
    if (timing.index_a >= 0 && fault_a != Fault::kNone) meant[timing.index_a] = fault_a;
    if (timing.index_b >= 0 && fault_b != Fault::kNone) meant[timing.index_b] = fault_b;
  }
};

void check_speculation(TopTest& test, const SpecCheck& wanted) {
  Env& env = test.env;
  Checker& check = env.check;
  gsk::DedupModel& model = *test.dedup;
  Scoreboard& board = *test.scoreboard;

  // stimulus is bad for the reason meant
  for (const auto& [index, fault] : wanted.meant) {
    const gsk::CopyClass& cls = model.results()[index].copy_class;
    std::string where = "stimulus copy " + std::to_string(index) + " with a fault of " + fault_name(fault);
    if (fault == Fault::kIpChecksum) {
      check.expect(!cls.is_trigger, where + " is a trigger");
    } else {
      check.expect(cls.is_trigger && !cls.good && cls.reason == fault_reason(fault),
                   where + " has verdict reason " + std::to_string(static_cast<int>(cls.reason)));
    }
  }

  // bad copies by ID and feed, with their verdict reasons
  std::map<std::pair<uint64_t, int>, std::set<int>> bad_reasons;
  for (size_t i = 0; i < model.copies().size(); i++) {
    const gsk::CopyClass& cls = model.results()[i].copy_class;
    if (cls.is_trigger && !cls.good) {
      bad_reasons[{cls.trigger.id, model.copies()[i].feed}].insert(static_cast<int>(cls.reason));
    }
  }

  // abort reports against the aborted frames, by port and start time
  std::map<std::pair<int, uint64_t>, const AbortSeen*> frames;
  for (const AbortSeen& seen : board.aborts_seen) {
    frames[{seen.port, gsk::counter_ns(seen.start_cycle - test.cycle0())}] = &seen;
  }
  const auto& records = env.host_rx->records;
  size_t reports = 0;
  size_t unstarted = 0;
  std::string first_unstarted;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    if (record.type != static_cast<int>(gsk::RecordType::kAbort)) continue;
    reports++;
    std::string where = "abort report " + std::to_string(reports);
    gsk::AbortReport report;
    if (!gsk::parse_abort_report(record, report) || report.port >= gsk::kNumPorts) {
      check.fail(where + ": malformed " + gsk::hex(records[i].bytes));
      continue;
    }
    where += " for trigger " + std::to_string(report.id) + " session " +
             std::to_string(report.session) + " sequence " + std::to_string(report.seq);
    auto bad = bad_reasons.find({report.id, report.feed});
    if (bad == bad_reasons.end()) {
      check.fail(where + ": no bad copy of this ID on feed " + std::to_string(report.feed));
    } else {
      check.expect(bad->second.count(report.verdict_reason) != 0 || report.verdict_reason == 0,
                   where + ": verdict reason " + std::to_string(report.verdict_reason) +
                       ", model " + std::to_string(*bad->second.begin()));
      check.expect(report.reason == (report.verdict_reason == 0 ? 1 : 0),
                   where + ": abort reason " + std::to_string(report.reason) +
                       " with verdict reason " + std::to_string(report.verdict_reason));
    }
    auto found = frames.find({report.port, report.order_ns});
    if (found == frames.end()) {
      if (unstarted++ == 0) first_unstarted = where;
      continue;
    }
    const AbortSeen& seen = *found->second;
    frames.erase(found);
    if (seen.session >= 0) {
      check.expect(report.session == seen.session,
                   where + ": the frame belongs to session " + std::to_string(seen.session));
      check.expect(report.seq == seen.seq, where + ": the frame carried sequence " +
                                               std::to_string(seen.seq));
    }
  }
  check.expect(unstarted == 0, std::to_string(unstarted) +
                                   " abort reports name no aborted frame on the wire, the first is " +
                                   first_unstarted);
  for (const auto& [key, seen] : frames) {
    check.fail("aborted frame on port " + std::to_string(key.first) + " at cycle " +
               std::to_string(seen->start_cycle) + " has no abort report");
  }
  check.expect(reports == board.aborts_seen.size(),
               std::to_string(reports) + " abort reports for " +
                   std::to_string(board.aborts_seen.size()) + " aborted frames");

  // no sequence state left behind, and every acknowledgment sent whole
  for (int session : test.sessions) {
    const gsk::SessionConfig& config = env.config.sessions[session];
    uint32_t snd_nxt = config.snd_nxt;
    uint32_t rcv_nxt = config.rcv_nxt;
    auto found = board.tracks.find(session);
    if (found != board.tracks.end()) {
      snd_nxt = found->second.stream_end;
      rcv_nxt = found->second.model.rcv_nxt;
    }
    std::string where = "session " + std::to_string(session);
    uint32_t una = env.read(reg::session_word(session, 1));
    uint32_t nxt = env.read(reg::session_word(session, 2));
    uint32_t ack_sent = env.read(reg::session_word(session, 6));
    check.expect(nxt == snd_nxt, where + ": snd_nxt reads " + std::to_string(nxt) +
                                     ", committed stream ends at " + std::to_string(snd_nxt));
    if (wanted.halted.count(session)) {
      check.expect(gsk::seq_le(una, snd_nxt), where + ": snd_una reads " + std::to_string(una) +
                                                  " past snd_nxt " + std::to_string(snd_nxt));
    } else {
      check.expect(una == snd_nxt, where + ": snd_una reads " + std::to_string(una) +
                                       " after the peer acknowledged up to " +
                                       std::to_string(snd_nxt));
    }
    check.expect(ack_sent == rcv_nxt, where + ": ack_sent reads " + std::to_string(ack_sent) +
                                          ", rcv_nxt " + std::to_string(rcv_nxt));
  }

  // counters
  uint64_t counted = 0;
  for (int p = 0; p < gsk::kNumPorts; p++) counted += env.read(reg::port_tx_counter(p, 6));
  check.expect(counted == board.aborts_seen.size(),
               "TST_ABORTS sum to " + std::to_string(counted) + " for " +
                   std::to_string(board.aborts_seen.size()) + " aborted frames");

  std::printf("aborted frames %zu, abort reports %zu\n", board.aborts_seen.size(), reports);
  check.expect(board.aborts_seen.size() >= wanted.min_aborts,
               "only " + std::to_string(board.aborts_seen.size()) +
                   " speculative orders aborted on the wire, the test needs " +
                   std::to_string(wanted.min_aborts));
}

bool finish_speculation(TopTest& test, const SpecCheck& wanted) {
  bool ok = test.finish();
  check_speculation(test, wanted);
  return ok && test.env.check.failures.empty();
}

// each ID with a good copy gets exactly one trigger report from the block,
// and an ID without one gets none
void expect_one_order_each(TopTest& test, const std::vector<uint64_t>& ids) {
  std::map<uint64_t, size_t> reports;
  const auto& records = test.env.host_rx->records;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    gsk::TriggerReport report;
    bool trigger = record.type == static_cast<int>(gsk::RecordType::kTriggerFull) ||
                   record.type == static_cast<int>(gsk::RecordType::kTriggerCompact);
    if (trigger && gsk::parse_trigger_report(record, report)) reports[report.id]++;
  }
  for (uint64_t id : ids) {
    bool good = false;
    for (size_t i = 0; i < test.dedup->copies().size(); i++) {
      const gsk::CopyClass& cls = test.dedup->results()[i].copy_class;
      good |= cls.is_trigger && cls.good && cls.trigger.id == id;
    }
    test.env.check.expect(reports[id] == (good ? 1u : 0u),
                          "trigger " + std::to_string(id) + ": " + std::to_string(reports[id]) +
                              " trigger reports with " + (good ? "a" : "no") + " good copy");
  }
}

// generation closes seen by polling STATUS.GEN_TAG, each bracketed by the
// poll before the change and the poll that saw it
struct TagWatch {
  explicit TagWatch(TopTest& test) : test(test) {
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
    test.generation_closes.push_back(last_poll);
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
};

// orders of an ID by its sent reports, which also count orders the model did not expect
size_t orders_of(TopTest& test, uint64_t id) {
  size_t count = 0;
  const auto& records = test.env.host_rx->records;
  for (size_t i = test.host_records_from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    gsk::TriggerReport report;
    if (record.type != static_cast<int>(gsk::RecordType::kTriggerFull) &&
        record.type != static_cast<int>(gsk::RecordType::kTriggerCompact)) {
      continue;
    }
    if (gsk::parse_trigger_report(record, report) && report.id == id &&
        report.outcome == gsk::Outcome::kSent) {
      count++;
    }
  }
  return count;
}

}  // namespace

// feed A fails its FCS after its order started, B is mid-frame and takes over
bool tc_spec_abort_fcs(Env& env) {
  TopTest test(env);
  speculation_config(test, 4);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  for (int round = 0; round < 24; round++) {
    gsk::Trigger trigger = late_trigger(test);
    ids.push_back(trigger.id);
    wanted.note(send_faulty_pair(test, trigger, 2 + round % 4, Fault::kFcs, Fault::kNone, true,
                                 true, test.feeds_free() + 300),
                Fault::kFcs, Fault::kNone);
  }
  test.min_orders = ids.size();
  wanted.min_aborts = ids.size() / 2;
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);
  return ok && env.check.failures.empty();
}

// every other late fault of the first copy, with B good, absent or bad
bool tc_spec_late_faults(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  uint64_t expected_orders = 0;
  size_t aborts_possible = 0;
  for (Fault fault : kLateFaults) {
    for (int partner = 0; partner < 3; partner++) {
      for (int repeat = 0; repeat < 3; repeat++) {
        gsk::Trigger trigger = fault == Fault::kRunt ? short_trigger(test) : late_trigger(test);
        ids.push_back(trigger.id);
        Fault fault_b = partner == 2 ? kLateFaults[(repeat + 1) % 6] : Fault::kNone;
        if (fault_b == fault) fault_b = Fault::kFcs == fault ? Fault::kUdpChecksum : Fault::kFcs;
        wanted.note(send_faulty_pair(test, trigger, 2 + repeat, fault, fault_b, true,
                                     partner != 1, test.feeds_free() + 300),
                    fault, partner == 1 ? Fault::kNone : fault_b);
        expected_orders += partner == 0;
        aborts_possible += fault != Fault::kIpChecksum && fault != Fault::kRunt;
      }
    }
  }
  test.min_orders = expected_orders;
  wanted.min_aborts = aborts_possible / 2;
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);

  // entries of bad copies alone are freed without an outcome
  env.check.expect(env.read(reg::dedup_counter(11)) == test.dedup->entries_without_outcome(),
                   "DST_DROP differs from the model's entries without outcome " +
                       std::to_string(test.dedup->entries_without_outcome()));
  return ok && env.check.failures.empty();
}


// both copies in one cycle and skews either way, with A bad, B bad or both good
bool tc_spec_skew(Env& env) {
  TopTest test(env);
  speculation_config(test, 8);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  size_t first_bad = 0;
  for (int repeat = 0; repeat < 2; repeat++) {
    for (int skew = -kSkewMax; skew <= kSkewMax; skew++) {
      for (int which = 0; which < 3; which++) {
        gsk::Trigger trigger = late_trigger(test);
        ids.push_back(trigger.id);
        Fault fault_a = which == 0 ? Fault::kFcs : Fault::kNone;
        Fault fault_b = which == 1 ? Fault::kFcs : Fault::kNone;
        wanted.note(send_faulty_pair(test, trigger, skew, fault_a, fault_b, true, true,
                                     test.feeds_free() + 300),
                    fault_a, fault_b);
        first_bad += (which == 0 && skew >= 0) || (which == 1 && skew < 0);
      }
    }
  }
  test.min_orders = ids.size();
  wanted.min_aborts = first_bad / 2;
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);

  // the earlier byte 11 wins, feed A on a tie, unless its copy is bad
  for (const gsk::Commit& commit : test.dedup->commits()) {
    const gsk::FeedCopy& winner = test.dedup->copies()[commit.copy_index];
    for (size_t i = 0; i < test.dedup->copies().size(); i++) {
      const gsk::FeedCopy& other = test.dedup->copies()[i];
      const gsk::CopyClass& cls = test.dedup->results()[i].copy_class;
      if (i == static_cast<size_t>(commit.copy_index) || cls.trigger.id != commit.id || !cls.good) {
        continue;
      }
      bool first = winner.header_cycle < other.header_cycle ||
                   (winner.header_cycle == other.header_cycle && winner.feed == 0);
      env.check.expect(first, "trigger " + std::to_string(commit.id) + " won by the later copy");
    }
  }
  return ok && env.check.failures.empty();
}

// B's copy names another session and fails, A's good copy takes over on its own session
bool tc_model_takeover_session(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  size_t on_wire = 0;
  for (int round = 0; round < 16; round++) {
    bool late = round % 2 == 1;
    gsk::Trigger trigger = late ? late_trigger(test) : short_trigger(test);
    gsk::Trigger wrong = trigger;
    int other = test.sessions[(round + 1) % test.sessions.size()];
    if (other == trigger.session_byte) other = test.sessions[(round + 2) % test.sessions.size()];
    wrong.session_byte = static_cast<uint8_t>(other);
    ids.push_back(trigger.id);
    LineFault line_a;
    LineFault line_b;
    Bytes frame_a = test.trigger_frame(0, trigger);
    Bytes frame_b = apply_fault(test.trigger_frame(1, wrong), Fault::kFcs, line_b);
    wanted.note(send_frames(test, frame_a, frame_b, -3, line_a, line_b, true, true,
                            test.feeds_free() + 400),
                Fault::kNone, Fault::kFcs);
    on_wire += late;
  }
  test.min_orders = ids.size();
  wanted.min_aborts = on_wire / 2;
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);
  for (const gsk::Commit& commit : test.dedup->commits()) {
    auto order = test.scoreboard->sent_orders.find(commit.id);
    env.check.expect(commit.feed == 0, "trigger " + std::to_string(commit.id) + " committed from feed B");
    if (order != test.scoreboard->sent_orders.end()) {
      env.check.expect(order->second.session == commit.session,
                       "trigger " + std::to_string(commit.id) + " left on session " +
                           std::to_string(order->second.session));
    }
  }
  return ok && env.check.failures.empty();
}

// B's copy reaches the dedup front 0 to 3 cycles after A's bad verdict
bool tc_model_drop_late_copy(Env& env) {
  TopTest test(env);
  speculation_config(test, 4);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  for (int repeat = 0; repeat < 3; repeat++) {
    for (int delay = 0; delay <= 3; delay++) {
      for (Fault fault : {Fault::kFcs, Fault::kErrorChar}) {
        gsk::Trigger trigger = late_trigger(test);
        ids.push_back(trigger.id);
        LineFault line_a;
        Bytes frame_a = apply_fault(test.trigger_frame(0, trigger), fault, line_a);
        Bytes frame_b = test.trigger_frame(1, trigger);
        uint64_t slot = test.feeds_free() + 400;
        int index_a = test.send_one(0, frame_a, slot, line_a);
        const ScheduledFrame& sent = env.sent_copies[index_a].frame;
        uint64_t verdict = line_a.error_char_at >= 0 ? sent.byte_cycle(line_a.error_char_at)
                                                     : sent.end_cycle;
        uint64_t header = (kPreambleBytes + gsk::parse_frame(frame_b).l4_offset + 19) / 4;
        uint64_t start_b = verdict + delay - header;
        int index_b = test.send_one(1, frame_b, std::max(start_b, env.feeds[1]->next_free()));
        wanted.note({index_a, index_b}, fault, Fault::kNone);
        env.check.expect(env.sent_copies[index_b].frame.start_cycle == start_b,
                         "stimulus: feed B busy at the planned start");
      }
    }
  }
  test.min_orders = ids.size();
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);
  for (const gsk::Commit& commit : test.dedup->commits()) {
    env.check.expect(commit.feed == 1, "trigger " + std::to_string(commit.id) + " committed from feed A");
  }
  return ok && env.check.failures.empty();
}

// both copies with byte 11 in one cycle or one and two cycles apart, each way
bool tc_model_same_cycle_copies(Env& env) {
  TopTest test(env);
  speculation_config(test, 8);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  for (int repeat = 0; repeat < 8; repeat++) {
    for (int skew : {0, 1, -1, 2, -2}) {
      gsk::Trigger trigger = test.random_trigger();
      ids.push_back(trigger.id);
      test.send_pair(trigger, skew, {}, {}, true, true, test.feeds_free() + 60);
    }
  }
  test.min_orders = ids.size();
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);
  uint32_t attached = env.read(reg::dedup_counter(3));
  env.check.expect(attached == ids.size(), "DST_ATTACH reads " + std::to_string(attached) +
                                               ", every second copy is a standby, " +
                                               std::to_string(ids.size()));
  return ok && env.check.failures.empty();
}

// peer data moves rcv_nxt as a speculative order with a failing copy is built,
// and an ACK follows the abort exactly when one is due
bool tc_model_abort_ack(Env& env) {
  TopTest test(env);
  speculation_config(test, 2);
  test.check_due_acks = true;
  if (!test.bring_up()) return false;
  test.allowed_flags.push_back("tcp.analysis.retransmission");
  test.allowed_flags.push_back("tcp.analysis.spurious_retransmission");

  SpecCheck wanted;
  size_t rounds = 0;
  for (int lead = 0; lead < 24; lead += 2) {
    int session = test.sessions[rounds % test.sessions.size()];
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    gsk::Trigger trigger = late_trigger(test, session);
    LineFault line_a;
    Bytes frame_a = apply_fault(test.trigger_frame(0, trigger), Fault::kFcs, line_a);
    int index = test.send_one(0, frame_a, test.feeds_free() + 600, line_a);
    wanted.note({index, -1}, Fault::kFcs, Fault::kNone);
    uint64_t fields = env.sent_copies[index].frame.byte_cycle(gsk::parse_frame(frame_a).l4_offset + 19);
    env.run(fields > env.cycle + lead + 30 ? fields - lead - 30 - env.cycle : 0);
    Bytes message(8 + lead);
    for (uint8_t& byte : message) byte = static_cast<uint8_t>(env.random());
    peer.send_data(session, message);
    rounds++;
  }
  wanted.min_aborts = rounds / 6;
  bool ok = finish_speculation(test, wanted);
  size_t due = 0;
  size_t not_due = 0;
  expect_acks_after_aborts(test, due, not_due);
  std::printf("aborts with an acknowledgment due %zu, without %zu\n", due, not_due);
  env.check.expect(due + not_due == test.scoreboard->aborted && due + not_due >= wanted.min_aborts,
                   std::to_string(due + not_due) + " aborts judged of " +
                       std::to_string(test.scoreboard->aborted) + " on the wire");
  for (int session : test.sessions) {
    ExchangePeer& peer = *env.peers[env.config.sessions[session].port];
    uint64_t resent = peer.sessions[session].peer_retransmits;
    env.check.expect(resent == 0, "session " + std::to_string(session) + ": the peer resent its data " +
                                      std::to_string(resent) + " times");
  }
  return ok && env.check.failures.empty();
}

namespace {

// Trigger X fails its FCS on feed A in the longest frame a trigger may have,
// naming session S1, and its short feed B copy takes over for S2. Trigger Y of
// S2 follows with its feed B byte 11 5 to 14 cycles after the end of X's feed
// A frame, and its feed A copy after that frame.
void send_overtake_pair(TopTest& test, SpecCheck& wanted) {
  Env& env = test.env;
  int session = test.sessions[env.random() % test.sessions.size()];
  int failed_session = session;
  while (failed_session == session) failed_session = test.sessions[env.random() % test.sessions.size()];
  uint64_t base = test.feeds_free();

  gsk::Trigger taken = test.random_trigger(session, 2);
  taken.patch_count = 0;
  taken.trail.clear();
  gsk::Trigger failed = taken;
  failed.session_byte = static_cast<uint8_t>(failed_session);
  failed.patch_count = gsk::kNumSlots;
  failed.trail.assign(gsk::kMaxTrailBytes, 0);
  for (uint8_t& byte : failed.trail) byte = static_cast<uint8_t>(env.random());
  LineFault line_a;
  Bytes frame_a = apply_fault(test.trigger_frame(0, failed), Fault::kFcs, line_a);
  int index_a = test.send_one(0, frame_a, base, line_a);
  int index_b = test.send_one(1, test.trigger_frame(1, taken), base + 1);
  wanted.note({index_a, index_b}, Fault::kFcs, Fault::kNone);
  gsk::FeedCopy copy_a;
  copy_a.frame = env.sent_copies[index_a].frame.bytes;
  copy_a.start_cycle = env.sent_copies[index_a].frame.start_cycle;
  copy_a.end_cycle = env.sent_copies[index_a].frame.end_cycle;
  uint64_t failed_end = gsk::frame_end_cycle(copy_a);

  const int templates[] = {0, 1, 4};
  gsk::Trigger later = test.random_trigger(session, templates[env.random() % 3]);
  Bytes frame_b = test.trigger_frame(1, later);
  uint64_t lead = (kPreambleBytes + gsk::parse_frame(frame_b).l4_offset + 8 + 11) / 4;
  test.send_one(1, frame_b, failed_end + pick(env.random, 5, 14) - lead);
  test.send_one(0, test.trigger_frame(0, later), failed_end + 1);
}

// pairs of a takeover for another session and a later trigger of its new
// session, both sent, with the trigger's byte 11 inside the takeover's window
size_t later_inside_windows(const gsk::DedupModel& model) {
  size_t inside = 0;
  for (const gsk::Commit& moved : model.commits()) {
    if (!moved.queue.moved || moved.outcome != gsk::Outcome::kSent) continue;
    for (const gsk::Commit& other : model.commits()) {
      if (other.queue.moved || other.session != moved.session || other.outcome != gsk::Outcome::kSent) {
        continue;
      }
      inside += gsk::may_overtake(other.queue, moved.queue) && gsk::may_overtake(moved.queue, other.queue);
    }
  }
  return inside;
}

}  // namespace

// Both feeds at line rate with random skews, faults, repeats and generation
// closes. A share of overtake_percent of the slots carries a takeover for
// another session followed by a later trigger of the new session whose byte
// 11 falls near the takeover's window, and with need_overtakes the run fails
// when no such trigger lands inside a window.
bool spec_random(Env& env, uint64_t overtake_percent, bool need_overtakes) {
  TopTest test(env);
  speculation_config(test, 12);
  if (!test.bring_up()) return false;
  test.allowed_flags.push_back("tcp.analysis.retransmission");

  // a short generation period, with closes sampled from GEN_TAG
  constexpr uint32_t kPeriod = 16000;
  constexpr uint64_t kMargin = 2500;
  env.write(reg::kGenPeriod, kPeriod);
  uint32_t tag = (env.read(reg::kStatus) >> 2) & 3;
  auto follow_tag = [&](uint64_t until) {
    while (env.cycle < until) {
      uint32_t now = (env.read(reg::kStatus) >> 2) & 3;
      if (now != tag) {
        test.generation_closes.push_back(env.cycle);
        tag = now;
      }
    }
  };

  // closes seen so far, then the period, decide whether a repeat is clearly
  // inside or clearly outside its window
  auto closes_in = [&](uint64_t from, uint64_t to) {
    size_t count = 0;
    uint64_t last = test.generation_closes.empty() ? env.cycle : test.generation_closes.back();
    for (uint64_t close : test.generation_closes) count += close > from && close <= to;
    for (uint64_t close = last + kPeriod; close <= to; close += kPeriod) count += close > from;
    return count;
  };
  // placement keeps twice the model's margin, because the copies start after
  // their slot and a close can trail its predicted cycle
  auto clear_of_window_end = [&](uint64_t first, uint64_t repeat) {
    return (closes_in(first + 2 * kMargin, repeat - 2 * kMargin) >= 2) ==
           (closes_in(first, repeat + 2 * kMargin) >= 2);
  };

  // every send of an ID, because a repeat past its window is new and can
  // commit again, which starts a window of its own
  SpecCheck wanted;
  std::vector<std::pair<uint64_t, gsk::Trigger>> history;
  std::map<uint64_t, std::vector<uint64_t>> sends;
  auto clear_of_every_window = [&](uint64_t id, uint64_t repeat) {
    for (uint64_t earlier : sends[id]) {
      if (repeat <= earlier + 4 * kMargin || !clear_of_window_end(earlier, repeat)) return false;
    }
    return true;
  };
  const Fault faults[] = {Fault::kFcs, Fault::kUdpChecksum, Fault::kIpChecksum, Fault::kRunt,
                          Fault::kErrorChar, Fault::kNeverEnds};
  const uint64_t triggers = env.plusarg_count("triggers", 2400);
  env.watchdog_cycles = 200000 + 150 * triggers;
  size_t repeats = 0;
  size_t overtake_pairs = 0;
  for (uint64_t i = 0; i < triggers; i++) {
    if (overtake_percent > 0 && env.random() % 100 < overtake_percent) {
      send_overtake_pair(test, wanted);
      overtake_pairs++;
      if (i % 8 == 7) follow_tag(test.feeds_free() > 300 ? test.feeds_free() - 300 : 0);
      continue;
    }
    uint64_t slot = test.feeds_free();
    gsk::Trigger trigger;
    bool repeat = false;
    if (env.random() % 100 < 10 && !history.empty()) {
      const gsk::Trigger& earlier = history[env.random() % history.size()].second;
      if (clear_of_every_window(earlier.id, slot)) {
        trigger = earlier;
        repeat = true;
        repeats++;
      }
    }
    if (!repeat) {
      trigger = test.random_trigger(-1, static_cast<int>(std::vector<int>{0, 1, 4}[env.random() % 3]));
      if (env.random() % 3 == 0) trigger.trail.assign(gsk::kMaxTrailBytes, 0x5A);
      history.push_back({slot, trigger});
    }
    sends[trigger.id].push_back(slot);

    Fault fault_a = Fault::kNone;
    Fault fault_b = Fault::kNone;
    uint64_t pick = env.random() % 100;
    if (pick < 15) {
      fault_a = faults[env.random() % 6];
    } else if (pick < 27) {
      fault_b = faults[env.random() % 6];
    } else if (pick < 32) {
      fault_a = faults[env.random() % 6];
      fault_b = faults[env.random() % 6];
    }
    if ((fault_a == Fault::kRunt || fault_b == Fault::kRunt) && !repeat) {
      trigger.trail.clear();
      trigger.patch_count = 0;
      history.back().second = trigger;
    }
    if ((fault_a == Fault::kRunt || fault_b == Fault::kRunt) && repeat) {
      fault_a = fault_a == Fault::kRunt ? Fault::kFcs : fault_a;
      fault_b = fault_b == Fault::kRunt ? Fault::kFcs : fault_b;
    }
    LineFault line_a;
    LineFault line_b;
    Bytes frame_a = apply_fault(test.trigger_frame(0, trigger), fault_a, line_a);
    Bytes frame_b = apply_fault(test.trigger_frame(1, trigger), fault_b, line_b);

    // bit errors in the ID, session, template or patch bytes of a copy, caught by its FCS
    if (fault_a == Fault::kNone && env.random() % 100 < 6) {
      size_t payload = gsk::parse_frame(frame_a).l4_offset + 8;
      size_t at = payload + env.random() % (10 + 8 * trigger.patch_count);
      if (at >= payload + 10) at += 2;
      frame_a[at] ^= static_cast<uint8_t>(1u << (env.random() % 6));
      fault_a = Fault::kFcs;
    }
    bool send_a = env.random() % 20 != 0;
    int skew = static_cast<int>(env.random() % (2 * kSkewMax + 1)) - kSkewMax;
    wanted.note(send_frames(test, frame_a, frame_b, skew, line_a, line_b, send_a, true, slot),
                send_a ? fault_a : Fault::kNone, fault_b);

    // follow the generation tag while the feeds run ahead
    if (i % 8 == 7) follow_tag(test.feeds_free() > 300 ? test.feeds_free() - 300 : 0);
  }
  follow_tag(test.feeds_free());
  test.close_margin = kMargin;
  test.min_orders = triggers / 2;
  wanted.min_aborts = 1;
  bool ok = finish_speculation(test, wanted);

  // closes follow the programmed period
  for (size_t i = 1; i < test.generation_closes.size(); i++) {
    uint64_t gap = test.generation_closes[i] - test.generation_closes[i - 1];
    env.check.expect(gap + 64 >= kPeriod && gap <= kPeriod + 2100,
                     "generation closes " + std::to_string(gap) + " cycles apart, period " +
                         std::to_string(kPeriod));
  }
  env.check.expect(test.generation_closes.size() >= 2, "fewer than two generation closes seen");
  std::printf("generation closes %zu, repeated IDs %zu\n", test.generation_closes.size(), repeats);

  // at most one order per ID and window, and one for every first good copy
  std::map<uint64_t, size_t> orders;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    if (commit.outcome == gsk::Outcome::kSent) orders[commit.id]++;
  }
  size_t sent = 0;
  for (const auto& [id, order] : test.scoreboard->sent_orders) {
    (void)order;
    sent++;
    env.check.expect(orders.count(id) != 0, "trigger " + std::to_string(id) + " sent without a commit");
  }
  size_t moved = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) moved += commit.queue.moved;
  std::printf("ids sent %zu, takeovers for another session %zu, overtakes in their windows %llu\n", sent,
              moved, static_cast<unsigned long long>(test.scoreboard->overtakes));

  // later triggers of a takeover's new session with byte 11 inside its window
  size_t inside = later_inside_windows(*test.dedup);
  std::printf("takeover pairs placed %zu, later triggers inside a takeover's window %zu\n", overtake_pairs,
              inside);
  if (need_overtakes) {
    env.check.expect(inside > 0, "no later trigger of a takeover's session arrived inside its window");
  }
  return ok && env.check.failures.empty();
}

bool tc_spec_random(Env& env) { return spec_random(env, 0, false); }

bool tc_spec_random_overtake(Env& env) {
  return spec_random(env, env.plusarg_count("overtake_percent", 10), true);
}

// an ID repeated inside its dedup window gives no order, after the window it is new
bool tc_spec_window(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;
  constexpr uint32_t kPeriod = 8000;
  env.write(reg::kGenPeriod, kPeriod);
  TagWatch watch(test);
  if (!watch.next_close(3 * kPeriod)) {
    env.check.fail("no generation close");
    return false;
  }

  // first copies, then repeats on the same feed and on the other feed
  constexpr int kIds = 8;
  std::vector<gsk::Trigger> triggers;
  for (int i = 0; i < kIds; i++) triggers.push_back(test.random_trigger());
  uint64_t first = watch.last_poll + 1500;
  auto send_round = [&](uint64_t at, bool swap_feed) {
    for (int i = 0; i < kIds; i++) {
      int feed = (i % 2 == 0) != swap_feed ? 0 : 1;
      if (i >= kIds / 2 && !swap_feed) {
        test.send_pair(triggers[i], static_cast<int>(i) - 6, {}, {}, true, true, at);
      } else {
        test.send_one(feed, test.trigger_frame(feed, triggers[i]), std::max(at, test.feeds_free()));
      }
    }
  };
  send_round(first, false);
  send_round(first + 2500, false);
  send_round(first + 5000, true);

  // past the second close after the first commits, in the middle of a generation
  watch.until(first + 5600);
  size_t closes = watch.earliest.size();
  while (watch.earliest.size() < closes + 2) {
    if (!watch.next_close(3 * kPeriod)) {
      env.check.fail("generation closes stopped");
      return false;
    }
  }
  uint64_t later = watch.last_poll + 2000;
  send_round(later, true);
  send_round(later + 2500, false);
  watch.until(test.feeds_free());

  test.close_margin = 600;
  test.min_orders = 2 * kIds;
  SpecCheck wanted;
  bool ok = finish_speculation(test, wanted);
  for (const gsk::Trigger& trigger : triggers) {
    size_t orders = orders_of(test, trigger.id);
    env.check.expect(orders == 2, "trigger " + std::to_string(trigger.id) + ": " +
                                      std::to_string(orders) + " orders, one per window expected");
  }
  return ok && env.check.failures.empty();
}

// late copies of IDs from the generation before, with headers just before the
// close that ends their window, so their exact lookups span the swap
bool tc_model_swap_exact_lookup(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;
  constexpr uint32_t kPeriod = 6000;
  constexpr int kRounds = 10;
  constexpr int kBatch = 4;
  env.write(reg::kGenPeriod, kPeriod);
  TagWatch watch(test);
  if (!watch.next_close(3 * kPeriod)) {
    env.check.fail("no generation close");
    return false;
  }

  std::vector<std::vector<gsk::Trigger>> batches;
  std::vector<uint64_t> late_ids;
  std::vector<uint64_t> late_headers;
  for (int round = 0; round < kRounds; round++) {
    uint64_t close = watch.earliest.back();
    std::vector<gsk::Trigger> batch;
    for (int i = 0; i < kBatch; i++) {
      gsk::Trigger trigger = short_trigger(test);
      batch.push_back(trigger);
      test.send_pair(trigger, 0, {}, {}, true, true, std::max(close + 1500, test.feeds_free()));
    }
    batches.push_back(batch);

    // the previous batch is in the previous generation until the next close
    if (round > 0) {
      uint64_t next = close + kPeriod;
      // longest lead first, since a feed sends its frames in the order given.
      // A lead under 6 cycles is avoided because byte 11 needs a few cycles to
      // reach the dedup front, and the copy may then sample the new roles.
      for (int i = kBatch - 1; i >= 0; i--) {
        int feed = i % 2;
        int lead = 6 + round % 6 + 24 * (i / 2) + 3 * feed;
        const gsk::Trigger& trigger = batches[round - 1][i];
        Bytes frame = test.trigger_frame(feed, trigger);
        uint64_t header = (kPreambleBytes + gsk::parse_frame(frame).l4_offset + 19) / 4;
        int index = test.send_one(feed, frame, next - lead - header);
        late_ids.push_back(trigger.id);
        late_headers.push_back(env.sent_copies[index].frame.start_cycle + header);
      }
    }
    if (!watch.next_close(3 * kPeriod)) {
      env.check.fail("generation closes stopped");
      return false;
    }
  }
  watch.until(test.feeds_free());

  test.close_margin = 0;
  test.min_orders = kRounds * kBatch;
  SpecCheck wanted;
  bool ok = finish_speculation(test, wanted);
  for (size_t i = 0; i < late_ids.size(); i++) {
    size_t orders = orders_of(test, late_ids[i]);
    if (orders == 1) continue;
    size_t next = 0;
    while (next < watch.earliest.size() && watch.earliest[next] < late_headers[i]) next++;
    std::string close = next < watch.earliest.size()
                            ? " before the close seen between cycles " +
                                  std::to_string(watch.earliest[next]) + " and " +
                                  std::to_string(test.generation_closes[next])
                            : "";
    env.check.fail("trigger " + std::to_string(late_ids[i]) + ": " + std::to_string(orders) +
                   " orders with a late copy whose byte 11 arrived in cycle " +
                   std::to_string(late_headers[i]) + close);
  }
  for (size_t i = 1; i < watch.earliest.size(); i++) {
    uint64_t gap = test.generation_closes[i] - watch.earliest[i - 1];
    env.check.expect(gap + 64 >= kPeriod && gap <= kPeriod + 64,
                     "generation closes about " + std::to_string(gap) + " cycles apart, period " +
                         std::to_string(kPeriod));
  }
  uint32_t swaps = env.read(reg::dedup_counter(12));
  uint32_t scrubs = env.read(reg::exact_counter(4));
  env.check.expect(scrubs + 1 >= swaps && scrubs <= swaps,
                   "XST_SCRUB reads " + std::to_string(scrubs) + " after " + std::to_string(swaps) +
                       " generation closes");
  return ok && env.check.failures.empty();
}

// unique triggers as single copies on alternate feeds, each committing once
void send_single_copies(TopTest& test, TagWatch& watch, uint64_t count) {
  Env& env = test.env;
  uint64_t sent = 0;
  while (sent < count) {
    for (int i = 0; i < 256 && sent < count; i++, sent++) {
      int feed = static_cast<int>(sent % 2);
      gsk::Trigger trigger = short_trigger(test);
      test.send_one(feed, test.trigger_frame(feed, trigger),
                    std::max(env.feeds[feed]->next_free(), env.cycle) + 6);
    }
    env.run(test.feeds_free() - env.cycle);
    watch.poll();
  }
  watch.until(env.cycle + 400);
}

// the commit that closes the generation, probed once for its timing, with
// late copies of the early IDs on feed B just before and well after the close
bool late_copies_at_count_close(TopTest& test, TagWatch& watch,
                                const std::vector<gsk::Trigger>& early, size_t closes,
                                uint64_t min_orders) {
  Env& env = test.env;

  // one more commit measures the time from byte 11 to the end of the order
  int session = test.sessions[0];
  int port = env.config.sessions[session].port;
  gsk::Trigger probe = short_trigger(test, session);
  Bytes probe_frame = test.trigger_frame(0, probe);
  uint64_t header = (kPreambleBytes + gsk::parse_frame(probe_frame).l4_offset + 19) / 4;
  size_t before = env.block_frames[port].size();
  int probe_index = test.send_one(0, probe_frame, test.feeds_free() + 50);
  watch.until(test.feeds_free() + 300);
  if (env.block_frames[port].size() <= before) {
    env.check.fail("the probe order did not leave");
    return false;
  }
  uint64_t delay = env.block_frames[port][before].end_cycle -
                   (env.sent_copies[probe_index].frame.start_cycle + header);

  // the last commit closes the generation
  gsk::Trigger last = short_trigger(test, session);
  int last_index = test.send_one(0, test.trigger_frame(0, last), test.feeds_free() + 100);
  uint64_t close = env.sent_copies[last_index].frame.start_cycle + header + delay;
  std::vector<uint64_t> inside;
  std::vector<uint64_t> outside;
  size_t half = early.size() / 2;
  for (size_t i = 0; i < early.size(); i++) {
    Bytes frame = test.trigger_frame(1, early[i]);
    uint64_t offset = (kPreambleBytes + gsk::parse_frame(frame).l4_offset + 19) / 4;
    if (i < half) {
      uint64_t lead = 6 + 24 * static_cast<uint64_t>(half - 1 - i);
      test.send_one(1, frame, close - lead - offset);
      inside.push_back(early[i].id);
    } else {
      test.send_one(1, frame, close + 300 + 40 * static_cast<uint64_t>(i));
      outside.push_back(early[i].id);
    }
  }
  watch.until(test.feeds_free() + 300);
  env.check.expect(watch.earliest.size() == closes,
                   std::to_string(watch.earliest.size()) + " generation closes seen, " +
                       std::to_string(closes) + " expected with the last commit");

  test.close_margin = 0;
  test.min_orders = min_orders;
  SpecCheck wanted;
  bool ok = finish_speculation(test, wanted);
  for (uint64_t id : inside) {
    size_t orders = orders_of(test, id);
    env.check.expect(orders == 1, "trigger " + std::to_string(id) + ": " + std::to_string(orders) +
                                      " orders with a late copy just before the close");
  }
  for (uint64_t id : outside) {
    size_t orders = orders_of(test, id);
    env.check.expect(orders == 2, "trigger " + std::to_string(id) + ": " + std::to_string(orders) +
                                      " orders with a copy after its window");
  }
  uint32_t swaps = env.read(reg::dedup_counter(12));
  env.check.expect(swaps == closes, "DST_SWAP reads " + std::to_string(swaps));
  std::printf("DST_COMMIT %u, XST_INSERT %u, XST_INSERT_FULL %u, DST_SWAP %u, closes seen at",
              env.read(reg::dedup_counter(9)), env.read(reg::exact_counter(2)),
              env.read(reg::exact_counter(3)), swaps);
  for (uint64_t cycle : test.generation_closes) {
    std::printf(" %llu", static_cast<unsigned long long>(cycle));
  }
  std::printf("\n");
  return ok && env.check.failures.empty();
}

// the first close comes from a short period, the second from the 4,096th
// commit after it, and late copies of IDs from before the first close arrive
// just before and well after the second
bool tc_spec_swap_insert_count(Env& env) {
  TopTest test(env);
  speculation_config(test, 8);
  if (!test.bring_up()) return false;
  constexpr uint32_t kPeriod = 3000;
  constexpr uint64_t kCloseAt = 4096;
  constexpr int kEarly = 8;
  env.write(reg::kGenPeriod, kPeriod);
  TagWatch watch(test);
  if (!watch.next_close(3 * kPeriod)) {
    env.check.fail("no generation close");
    return false;
  }

  std::vector<gsk::Trigger> early;
  for (int i = 0; i < kEarly; i++) {
    early.push_back(short_trigger(test));
    test.send_pair(early.back(), 1, {}, {}, true, true, test.feeds_free() + 30);
  }
  if (!watch.next_close(2 * kPeriod)) {
    env.check.fail("no second generation close");
    return false;
  }
  env.write(reg::kGenPeriod, 0);
  uint32_t base = env.read(reg::dedup_counter(9));

  // two commits short of the next close
  uint64_t commits = kCloseAt - 2;
  send_single_copies(test, watch, commits);
  uint32_t counted = env.read(reg::dedup_counter(9)) - base;
  env.check.expect(counted == commits, "DST_COMMIT grew by " + std::to_string(counted) + ", " +
                                           std::to_string(commits) + " triggers sent");
  env.check.expect(watch.earliest.size() == 2, std::to_string(watch.earliest.size()) +
                                                   " generation closes before the 4,096th commit");

  return late_copies_at_count_close(test, watch, early, 3, commits + 2 + kEarly);
}

// the generation closes at the 4,096th commit, twice, and late copies of IDs
// from before the first close arrive just before and well after the second
bool tc_spec_swap_two_counts(Env& env) {
  TopTest test(env);
  speculation_config(test, 8);
  if (!test.bring_up()) return false;
  env.write(reg::kGenPeriod, 0);
  TagWatch watch(test);
  constexpr uint64_t kCloseAt = 4096;
  constexpr int kEarly = 8;

  std::vector<gsk::Trigger> early;
  for (int i = 0; i < kEarly; i++) {
    early.push_back(short_trigger(test));
    test.send_pair(early.back(), 1, {}, {}, true, true, test.feeds_free() + 30);
  }

  // two commits short of the second close
  uint64_t commits = 2 * kCloseAt - 2;
  send_single_copies(test, watch, commits - kEarly);
  uint32_t counted = env.read(reg::dedup_counter(9));
  env.check.expect(counted == commits, "DST_COMMIT reads " + std::to_string(counted) + ", " +
                                           std::to_string(commits) + " triggers sent");
  env.check.expect(watch.earliest.size() == 1, std::to_string(watch.earliest.size()) +
                                                   " generation closes before the 4,096th commit");

  return late_copies_at_count_close(test, watch, early, 2, commits + 2);
}

// padded minimum triggers and 0 to 32 trailing bytes: every speculative order
// finds its verdict in time and commits
bool tc_latency_patch_tail(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.speculation = true;
  if (!test.bring_up()) return false;

  for (int count = 0; count <= gsk::kNumSlots; count++) {
    for (int tail : {0, 1, 4, 9, 16, 31, 32}) {
      for (int session : test.sessions) {
        gsk::Trigger trigger = test.random_trigger(session, count == 0 ? 0 : 2);
        trigger.patch_count = static_cast<uint8_t>(count);
        trigger.trail.assign(tail, 0x3C);
        test.send_pair(trigger, static_cast<int>(env.random() % 5) - 2, {}, {}, true, true,
                       test.feeds_free() + 400);
      }
    }
  }
  test.min_orders = 5 * 7 * test.sessions.size();
  test.allow_aborts = false;
  bool ok = test.finish();

  // the padded frames are the ones that reach 64 bytes only with padding
  size_t padded = 0;
  uint64_t worst = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    const gsk::FeedCopy& copy = test.dedup->copies()[commit.copy_index];
    gsk::ParsedFrame parsed = gsk::parse_frame(copy.frame);
    padded += parsed.l4_offset + parsed.packet.udp.length + 4 < gsk::kMinFrameBytes;
    auto order = test.scoreboard->sent_orders.find(commit.id);
    if (order != test.scoreboard->sent_orders.end()) {
      worst = std::max(worst, order->second.start_cycle - commit.fields_cycle);
    }
  }
  env.check.expect(padded > 0, "no padded trigger in the stimulus");
  uint32_t aborts = env.read(reg::port_tx_counter(0, 6)) + env.read(reg::port_tx_counter(1, 6));
  env.check.expect(aborts == 0, "TST_ABORTS reads " + std::to_string(aborts) + " with every copy good");
  test.figure("trigger_to_order_latency_tail", static_cast<double>(worst), "cycles", "<=12");
  return ok && env.check.failures.empty();
}

enum class Close { kFin, kRst, kRemove };

// FIN, RST or remove while a speculative order of the session is on the wire,
// with the first copy failing and the other copy ready to take over
bool close_during_speculation(Env& env, const std::vector<Close>& kinds) {
  TopTest test(env);
  speculation_config(test, 12);
  if (!test.bring_up()) return false;

  struct Race {
    int session = 0;
    Close kind = Close::kFin;
    gsk::Trigger trigger;
    uint64_t event_cycle = 0;
    uint32_t una_before = 0;
  };
  SpecCheck wanted;
  std::vector<Race> races;
  std::vector<uint64_t> ids;
  for (size_t i = 0; i < test.sessions.size(); i++) {
    Race race;
    race.session = test.sessions[i];
    race.kind = kinds[i % kinds.size()];
    int port = env.config.sessions[race.session].port;
    ExchangePeer& peer = *env.peers[port];

    gsk::Trigger before = test.random_trigger(race.session, 1);
    test.send_pair(before, 1, {}, {}, true, true, test.feeds_free() + 200);
    ids.push_back(before.id);

    race.trigger = test.random_trigger(race.session, 1);
    race.trigger.patch_count = 2;
    race.trigger.trail.assign(gsk::kMaxTrailBytes, 0x11);
    PairTiming timing = send_faulty_pair(test, race.trigger, 2, Fault::kFcs, Fault::kNone, true,
                                         true, test.feeds_free() + 600);
    wanted.note(timing, Fault::kFcs, Fault::kNone);
    ids.push_back(race.trigger.id);
    const ScheduledFrame& copy = env.sent_copies[timing.index_a].frame;
    size_t fields = gsk::parse_frame(copy.bytes).l4_offset + 8 + 12 + 16;
    // a remove completes a few cycles after its write, so every other one is
    // placed earlier to land inside the aborted frame
    uint64_t lead = 16 + 3 * (i / kinds.size());
    if (race.kind == Close::kRemove && i % 2 == 0) lead = 4 + 2 * (i / 2 % 5);
    uint64_t at = copy.byte_cycle(fields) + lead;

    // the event reaches the pins around the start of A's speculative order
    env.run(copy.start_cycle > env.cycle + 100 ? copy.start_cycle - 100 - env.cycle : 0);
    race.una_before = env.read(reg::session_word(race.session, 1));
    if (race.kind == Close::kRemove) {
      // A register write is answered about 12 cycles after it is posted, so
      // the remove is posted that much earlier to take hold around the start.
      uint64_t post = at - 12;
      env.run(post > env.cycle ? post - env.cycle : 0);
      uint8_t response = test.driver.session_command(race.session, 1);
      env.check.expect(response == reg::kOkay, "remove of session " + std::to_string(race.session) +
                                                   " answered " + std::to_string(response));
      race.event_cycle = env.cycle;
      test.expected_events[race.session].push_back({4, 0});
    } else {
      PeerSession& state = peer.sessions[race.session];
      gsk::TcpFields tcp;
      tcp.seq = state.snd_nxt;
      tcp.ack = state.rcv_nxt;
      tcp.window = state.window_raw;
      tcp.flags = race.kind == Close::kFin ? gsk::kTcpFin | gsk::kTcpAck : gsk::kTcpRst | gsk::kTcpAck;
      peer.send_segment(race.session, tcp, {}, at - 18);
      if (race.kind == Close::kFin) state.snd_nxt++;
      if (race.kind == Close::kRst) wanted.halted.insert(race.session);
      race.event_cycle = env.port_rx[port]->next_free();
      test.expected_events[race.session].push_back({race.kind == Close::kFin ? 1 : 2, 0});

      // a trigger well after the event finds the session closing
      gsk::Trigger after = test.random_trigger(race.session, 1);
      test.send_pair(after, 0, {}, {}, true, true, test.feeds_free() + 2000);
      test.outcome_override[after.id] = gsk::Outcome::kClosing;
      ids.push_back(after.id);
    }
    races.push_back(race);
  }
  env.drain(test.feeds_free() - std::min(test.feeds_free(), env.cycle) + 60000);

  // the takeover copy is sent only when its order left before the close took hold
  size_t straddled = 0;
  for (const Race& race : races) {
    const gsk::SessionConfig& config = env.config.sessions[race.session];
    Bytes payload = gsk::apply_template(env.config.templates[1], race.trigger);
    bool sent = false;
    bool aborted_over_event = false;
    std::string abort_span = "none";
    for (const ReceivedFrame& frame : env.block_frames[config.port]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      bool ours = frame.start_cycle + 200 > race.event_cycle && frame.start_cycle < race.event_cycle + 400;
      if (!ours) continue;
      if (frame.error_char) {
        aborted_over_event |= frame.start_cycle <= race.event_cycle && frame.end_cycle >= race.event_cycle;
        abort_span = std::to_string(frame.start_cycle) + " to " + std::to_string(frame.end_cycle);
      } else if (parsed.is_tcp && parsed.packet.tcp.source_port == config.local_port &&
                 parsed.packet.payload == payload) {
        sent = true;
      }
    }
    straddled += aborted_over_event;
    if (!sent) {
      test.outcome_override[race.trigger.id] =
          race.kind == Close::kRemove ? gsk::Outcome::kRemoved : gsk::Outcome::kClosing;
    }
    std::printf("session %d close kind %d at cycle %llu: aborted frame %s, takeover %s\n",
                race.session, static_cast<int>(race.kind),
                static_cast<unsigned long long>(race.event_cycle), abort_span.c_str(),
                sent ? "sent" : "retired");
  }

  test.min_orders = test.sessions.size();
  bool ok = finish_speculation(test, wanted);
  for (const Race& race : races) {
    uint32_t una = env.read(reg::session_word(race.session, 1));
    env.check.expect(gsk::seq_le(race.una_before, una),
                     "session " + std::to_string(race.session) + ": snd_una read " +
                         std::to_string(race.una_before) + " before the close and " +
                         std::to_string(una) + " after it");
  }
  expect_one_order_each(test, ids);
  env.check.expect(straddled > 0, "no aborted order was on the wire when its session closed");
  return ok && env.check.failures.empty();
}

bool tc_close_during_speculation(Env& env) {
  return close_during_speculation(env, {Close::kFin, Close::kRst});
}

bool tc_remove_during_speculation(Env& env) { return close_during_speculation(env, {Close::kRemove}); }

std::string id_text(uint64_t id) {
  char text[20];
  std::snprintf(text, sizeof text, "%016llx", static_cast<unsigned long long>(id));
  return text;
}

// one generation's Bloom set
struct BloomSet {
  std::set<std::pair<int, uint32_t>> bits;
  bool present(uint64_t id) const {
    for (int k = 0; k < gsk::kBloomHashes; k++) {
      if (!bits.count({k, gsk::bloom_hash(k, id)})) return false;
    }
    return true;
  }
  void insert(uint64_t id) {
    for (int k = 0; k < gsk::kBloomHashes; k++) bits.insert({k, gsk::bloom_hash(k, id)});
  }
};

// rows that keep both bucket indices, and one Bloom index when partition is set
std::vector<uint64_t> bucket_rows(int partition) {
  std::vector<uint64_t> rows;
  for (int b = 0; b < gsk::kExactBanks; b++) {
    for (int j = 0; j < gsk::kExactHashBits; j++) rows.push_back(gsk::kExactRows[b][j]);
  }
  if (partition >= 0) {
    for (int j = 0; j < gsk::kBloomHashBits; j++) rows.push_back(gsk::kBloomRows[partition][j]);
  }
  return rows;
}

uint64_t random_offset(Env& env, const std::vector<uint64_t>& basis) {
  uint64_t offset = 0;
  while (offset == 0) {
    for (uint64_t vector : basis) {
      if (env.random() & 1) offset ^= vector;
    }
  }
  return offset;
}

// a short period closes the generation, then no close until the next call
bool force_close(TopTest& test, TagWatch& watch) {
  Env& env = test.env;
  env.write(reg::kGenPeriod, 2000);
  bool closed = watch.next_close(20000);
  env.write(reg::kGenPeriod, 0);
  watch.until(env.cycle + 200);
  if (!closed) env.check.fail("no generation close with a period of 2,000 cycles");
  return closed;
}

// eight IDs fill the bucket pair of a probe ID and set its four Bloom bits.
// The probe then finds the pair full. In the next generation an ID of the
// same pair that misses the Bloom filter commits into the full pair, and its
// late copy comes after the fillers have left the window, when only the
// overflow mark is live.
bool tc_exact_full(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  env.write(reg::kGenPeriod, 0);
  TagWatch watch(test);

  // IDs of one bucket pair
  uint64_t probe = (static_cast<uint64_t>(env.random()) << 32) ^ env.random();
  std::set<uint64_t> used = {probe};
  std::vector<uint64_t> fillers;
  while (fillers.size() < 8) {
    int partition = fillers.size() < 4 ? static_cast<int>(fillers.size()) : -1;
    uint64_t id = probe ^ random_offset(env, gsk::gf2_null_space(bucket_rows(partition)));
    if (used.insert(id).second) fillers.push_back(id);
  }
  BloomSet first;
  uint32_t filler_hits = 0;
  for (uint64_t id : fillers) {
    filler_hits += first.present(id);
    first.insert(id);
  }
  std::vector<uint64_t> pair_basis = gsk::gf2_null_space(bucket_rows(-1));
  uint64_t overflow = probe;
  while (used.count(overflow) || first.present(overflow)) {
    overflow = probe ^ random_offset(env, pair_basis);
  }
  for (uint64_t id : fillers) {
    env.check.expect(gsk::exact_hash(0, id) == gsk::exact_hash(0, probe) &&
                         gsk::exact_hash(1, id) == gsk::exact_hash(1, probe),
                     "filler " + id_text(id) + " shares the bucket pair");
  }
  env.check.expect(first.present(probe), "the probe hits the fillers' Bloom bits");
  std::printf("bucket pair %u/%u, probe %s, overflow %s, fillers that hit the Bloom set %u\n",
              gsk::exact_hash(0, probe), gsk::exact_hash(1, probe), id_text(probe).c_str(),
              id_text(overflow).c_str(), filler_hits);

  // fillers commit one at a time
  for (uint64_t id : fillers) {
    gsk::Trigger trigger = short_trigger(test);
    trigger.id = id;
    test.send_one(0, test.trigger_frame(0, trigger), test.feeds_free() + 400);
  }

  // the probe finds both buckets full
  gsk::Trigger probe_trigger = short_trigger(test);
  probe_trigger.id = probe;
  test.send_one(1, test.trigger_frame(1, probe_trigger), test.feeds_free() + 400);
  test.outcome_override[probe] = gsk::Outcome::kExactFull;
  watch.until(test.feeds_free() + 1000);
  uint32_t irq = env.read(reg::kIrqStatus);
  env.check.expect(!(irq & 0x40), "EXACT_OVERFLOW set before any insert found the pair full");
  env.check.expect(env.read(reg::exact_counter(3)) == 0, "XST_INSERT_FULL before the overflow");
  if (!force_close(test, watch)) return false;

  // a commit into the full pair, with the fillers in the previous generation
  gsk::Trigger overflow_trigger = short_trigger(test);
  overflow_trigger.id = overflow;
  test.send_one(0, test.trigger_frame(0, overflow_trigger), test.feeds_free() + 100);
  watch.until(test.feeds_free() + 1000);
  irq = env.read(reg::kIrqStatus);
  env.check.expect((irq & 0x40) != 0, "EXACT_OVERFLOW clear after an insert into a full pair");
  uint32_t insert_full = env.read(reg::exact_counter(3));
  env.check.expect(insert_full == 1, "XST_INSERT_FULL reads " + std::to_string(insert_full) +
                                         " after the overflow commit");

  // the fillers leave the window, the overflow mark stays live
  if (!force_close(test, watch)) return false;
  test.send_one(1, test.trigger_frame(1, overflow_trigger), test.feeds_free() + 400);
  test.duplicate_report[overflow] = gsk::Outcome::kPossibleDuplicate;
  watch.until(test.feeds_free() + 1000);

  test.close_margin = 0;
  test.min_orders = fillers.size() + 1;
  bool ok = test.finish();
  env.check.expect(orders_of(test, probe) == 0, "the probe was sent");
  env.check.expect(orders_of(test, overflow) == 1,
                   std::to_string(orders_of(test, overflow)) + " orders of the overflow ID");

  // counters
  uint32_t lookups = filler_hits + 2;
  struct Expected {
    const char* name;
    uint32_t address;
    uint32_t value;
  };
  const Expected expected[] = {
      {"DST_NEW", reg::dedup_counter(1), 11},
      {"DST_BLOOM_HIT", reg::dedup_counter(2), lookups},
      {"DST_DUP_EXACT", reg::dedup_counter(6), 0},
      {"DST_COMMIT", reg::dedup_counter(9), 9},
      {"DST_RETIRE", reg::dedup_counter(10), 0},
      {"DST_SWAP", reg::dedup_counter(12), 2},
      {"DST_EXACT_FULL", reg::dedup_counter(13), 1},
      {"DST_POSSIBLE_DUP", reg::dedup_counter(14), 1},
      {"XST_LOOKUP", reg::exact_counter(0), lookups},
      {"XST_FOUND", reg::exact_counter(1), 0},
      {"XST_INSERT", reg::exact_counter(2), 9},
      {"XST_INSERT_FULL", reg::exact_counter(3), 1},
      {"XST_SCRUB", reg::exact_counter(4), 2},
  };
  for (const Expected& counter : expected) {
    uint32_t value = env.read(counter.address);
    env.check.expect(value == counter.value, std::string(counter.name) + " reads " +
                                                 std::to_string(value) + ", expected " +
                                                 std::to_string(counter.value));
  }
  uint32_t orders = env.read(reg::port_tx_counter(0, 2)) + env.read(reg::port_tx_counter(1, 2));
  env.check.expect(orders == 9, "TST_ORDERS of both ports read " + std::to_string(orders));
  return ok && env.check.failures.empty();
}

namespace {

uint64_t byte11_cycle(const ScheduledFrame& frame) {
  return frame.byte_cycle(gsk::parse_frame(frame.bytes).l4_offset + 8 + 11);
}

// one round of a takeover and a later trigger of the takeover's session, as
// placed on the pins
struct TakeoverRound {
  uint64_t taken = 0;
  uint64_t later = 0;
  uint64_t busy = 0;
  int session = 0;
  uint64_t failed_end = 0;
  uint64_t later_byte11 = 0;
};

// Trigger X fails its FCS on feed A in the longest frame a trigger may have,
// and its short feed B copy takes over for session S, which the feed A copy
// names as well or not. In round r a later trigger Y of S follows on feed B
// with its byte 11 offsets[r] cycles after the end of X's feed A frame, on
// an idle port or while an order of 256 bytes of another session holds S's
// port. Byte 11 of Y comes at the earliest 5 cycles after that end.
bool takeover_order(Env& env, bool same_session, const std::vector<uint64_t>& offsets, bool busy) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  std::vector<TakeoverRound> rounds;
  for (size_t round = 0; round < offsets.size(); round++) {
    TakeoverRound placed;
    placed.session = test.sessions[round % 4];
    int port = env.config.sessions[placed.session].port;
    int failed_session = same_session ? placed.session : test.sessions[round % 4 + 1 + (round / 2) % 2];
    uint64_t base = test.feeds_free() + 600;

    // a long order of another session on S's port, started ahead of X
    if (busy) {
      int other = -1;
      for (int session : test.sessions) {
        if (other < 0 && session != placed.session && session != failed_session &&
            env.config.sessions[session].port == port) {
          other = session;
        }
      }
      gsk::Trigger holder = test.random_trigger(other, 3);
      holder.patch_count = 0;
      holder.trail.clear();
      placed.busy = holder.id;
      ids.push_back(holder.id);
      test.send_one(0, test.trigger_frame(0, holder), base);
      base = env.feeds[0]->next_free();
    }

    gsk::Trigger taken = test.random_trigger(placed.session, 2);
    taken.patch_count = 0;
    taken.trail.clear();
    gsk::Trigger failed = taken;
    failed.session_byte = static_cast<uint8_t>(failed_session);
    failed.patch_count = gsk::kNumSlots;
    failed.trail.assign(gsk::kMaxTrailBytes, 0);
    for (uint8_t& byte : failed.trail) byte = static_cast<uint8_t>(env.random());
    placed.taken = taken.id;
    ids.push_back(taken.id);
    LineFault line_a;
    Bytes frame_a = apply_fault(test.trigger_frame(0, failed), Fault::kFcs, line_a);
    int index_a = test.send_one(0, frame_a, base, line_a);
    int index_b = test.send_one(1, test.trigger_frame(1, taken), base + (offsets[round] == 6));
    wanted.note({index_a, index_b}, Fault::kFcs, Fault::kNone);

    ScheduledFrame sent_a = env.sent_copies[index_a].frame;
    ScheduledFrame sent_b = env.sent_copies[index_b].frame;
    gsk::FeedCopy copy_a;
    copy_a.frame = sent_a.bytes;
    copy_a.start_cycle = sent_a.start_cycle;
    copy_a.end_cycle = sent_a.end_cycle;
    placed.failed_end = gsk::frame_end_cycle(copy_a);
    env.check.expect(byte11_cycle(sent_b) > byte11_cycle(sent_a) &&
                         byte11_cycle(sent_b) + 3 <= placed.failed_end,
                     "stimulus: the feed B copy of round " + std::to_string(round) +
                         " is not a standby behind the feed A copy");

    // Y behind X's feed B copy, at the offset from the failed frame's end
    gsk::Trigger later = test.random_trigger(placed.session, 1);
    later.patch_count = 0;
    later.trail.clear();
    placed.later = later.id;
    ids.push_back(later.id);
    Bytes frame_y = test.trigger_frame(1, later);
    uint64_t lead = (kPreambleBytes + gsk::parse_frame(frame_y).l4_offset + 8 + 11) / 4;
    int index_y = test.send_one(1, frame_y, placed.failed_end + offsets[round] - lead);
    placed.later_byte11 = byte11_cycle(env.sent_copies[index_y].frame);
    env.check.expect(placed.later_byte11 == placed.failed_end + offsets[round],
                     "stimulus: byte 11 of Y in round " + std::to_string(round) + " at cycle " +
                         std::to_string(placed.later_byte11) + ", the failed frame ends at " +
                         std::to_string(placed.failed_end));
    rounds.push_back(placed);
  }

  test.min_orders = ids.size();
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);

  Scoreboard& board = *test.scoreboard;
  for (size_t round = 0; round < rounds.size(); round++) {
    const TakeoverRound& placed = rounds[round];
    std::string where = "round " + std::to_string(round) + ": ";
    auto taken = board.sent_orders.find(placed.taken);
    auto later = board.sent_orders.find(placed.later);
    if (taken == board.sent_orders.end() || later == board.sent_orders.end()) {
      env.check.fail(where + "the takeover or the later trigger has no order on the wire");
      continue;
    }

    // the model puts the takeover where the pins say
    for (const gsk::Commit& commit : test.dedup->commits()) {
      if (commit.id != placed.taken) continue;
      env.check.expect(commit.queue.moved == !same_session &&
                           (same_session || commit.queue.anchor == placed.failed_end),
                       where + "the model placed the takeover at cycle " +
                           std::to_string(commit.queue.earliest));
    }

    // order on the wire, decided from the pins alone
    uint64_t offset = placed.later_byte11 - placed.failed_end;
    bool taken_first = taken->second.start_cycle < later->second.start_cycle;
    bool either = !same_session && offset > gsk::kTakeoverAhead && offset < gsk::kTakeoverBehind;
    bool want_taken_first = same_session || offset >= gsk::kTakeoverBehind;
    env.check.expect(taken->second.session == placed.session && later->second.session == placed.session,
                     where + "an order left on another session");
    if (either) {
      std::printf("%sbyte 11 of the later trigger %llu cycles after the failed frame ended, %s first\n",
                  where.c_str(), static_cast<unsigned long long>(offset),
                  taken_first ? "takeover" : "later trigger");
      continue;
    }
    env.check.expect(taken_first == want_taken_first,
                     where + "the takeover's order started at cycle " +
                         std::to_string(taken->second.start_cycle) + " and the later trigger's at " +
                         std::to_string(later->second.start_cycle) + ", its byte 11 " +
                         std::to_string(offset) + " cycles after the failed frame ended, so the " +
                         (want_taken_first ? "takeover" : "later trigger") + " must lead");

    // the port held by the long order, or idle but for the failed frame
    int port = env.config.sessions[placed.session].port;
    uint64_t joined = std::max(placed.later_byte11, placed.failed_end + gsk::kTakeoverBehind);
    if (busy) {
      auto holder = board.sent_orders.find(placed.busy);
      bool held = false;
      if (holder != board.sent_orders.end()) {
        for (const ReceivedFrame& frame : env.block_frames[port]) {
          held |= frame.start_cycle == holder->second.start_cycle &&
                  frame.start_cycle < placed.failed_end + gsk::kTakeoverAhead && frame.end_cycle > joined + 16;
        }
      }
      env.check.expect(held, where + "stimulus: the long order does not hold the port from the failed "
                                     "frame's end to the later trigger's arrival");
    } else {
      for (const ReceivedFrame& frame : env.block_frames[port]) {
        bool own = frame.error_char || frame.start_cycle == taken->second.start_cycle ||
                   frame.start_cycle == later->second.start_cycle;
        bool inside = frame.end_cycle >= placed.failed_end && frame.start_cycle <= joined;
        env.check.expect(!inside || own,
                         where + "stimulus: port " + std::to_string(port) + " sends a frame at cycle " +
                             std::to_string(frame.start_cycle) + " around the takeover");
      }
    }
  }
  std::printf("segments that overtook within a takeover window %llu\n",
              static_cast<unsigned long long>(board.overtakes));
  return ok && env.check.failures.empty();
}

}  // namespace

const std::vector<uint64_t> kBeforeOffsets = {5, 6, 5, 6};
const std::vector<uint64_t> kAfterOffsets = {13, 14, 16, 20};

bool tc_takeover_other_before_idle(Env& env) { return takeover_order(env, false, kBeforeOffsets, false); }
bool tc_takeover_other_before_busy(Env& env) { return takeover_order(env, false, kBeforeOffsets, true); }
bool tc_takeover_other_after_idle(Env& env) { return takeover_order(env, false, kAfterOffsets, false); }
bool tc_takeover_other_after_busy(Env& env) { return takeover_order(env, false, kAfterOffsets, true); }
bool tc_takeover_same_before_idle(Env& env) { return takeover_order(env, true, kBeforeOffsets, false); }
bool tc_takeover_same_before_busy(Env& env) { return takeover_order(env, true, kBeforeOffsets, true); }
bool tc_takeover_same_after_idle(Env& env) { return takeover_order(env, true, kAfterOffsets, false); }
bool tc_takeover_same_after_busy(Env& env) { return takeover_order(env, true, kAfterOffsets, true); }

// every offset from the earliest byte 11 through the window of either order
// to past it, on an idle port
bool tc_takeover_other_window(Env& env) {
  std::vector<uint64_t> offsets;
  for (uint64_t offset = 5; offset <= 20; offset++) offsets.push_back(offset);
  return takeover_order(env, false, offsets, false);
}

namespace {

// one round of a takeover out of a queue that a failed frame returns to
struct ReturnRound {
  int offset = 0;
  int session = 0;
  int taken_to = 0;
  uint64_t holder = 0;
  uint64_t returned = 0;
  uint64_t taken = 0;
  uint64_t later = 0;
  uint64_t failed_end = 0;
  uint64_t holder_end = 0;
};

// bytes of an order frame of the given template length on a port
size_t order_frame_bytes(const gsk::BlockConfig& config, int port, int length) {
  size_t header = config.ports[port].vlan_enable ? 18 : 14;
  return std::max<size_t>(header + 40 + length, 60) + 4;
}

}  // namespace

// Trigger H of session T sends a 256-byte order on port P. Trigger W of
// session S on P fails its FCS on feed A while its order waits behind H, and
// W's feed B copy takes over on S, so W's frame comes back to S's queue.
// Trigger X of S is queued behind W, fails its FCS on feed A as well, and its
// feed B copy names S2, so X leaves S's queue. Round r places the end of X's
// failed frame r cycles from the expected end of H on the pins, which moves
// the takeover across the return of W's frame, and later across W's abort on
// the wire. A good trigger Z of S follows X on feed A.
bool tc_takeover_return_sweep(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;

  const int first = static_cast<int>(env.plusarg_count("first_offset", 8));
  const int last = static_cast<int>(env.plusarg_count("last_offset", 40));
  SpecCheck wanted;
  std::vector<uint64_t> ids;
  std::vector<ReturnRound> rounds;
  for (int offset = -first; offset <= last; offset++) {
    ReturnRound placed;
    placed.offset = offset;
    size_t index = rounds.size();
    int port = static_cast<int>(index % 2);
    std::vector<int> on_port;
    std::vector<int> off_port;
    for (int session : test.sessions) {
      (env.config.sessions[session].port == port ? on_port : off_port).push_back(session);
    }
    placed.session = on_port[0];
    int holder_session = on_port[1];
    placed.taken_to = (index / 2) % 2 == 0 ? on_port[2] : off_port[index / 4 % off_port.size()];
    env.run(test.feeds_free() + 800 - env.cycle);

    // H on its own, then its start on the port pins
    gsk::Trigger holder = test.random_trigger(holder_session, 3);
    holder.patch_count = 0;
    holder.trail.clear();
    placed.holder = holder.id;
    ids.push_back(holder.id);
    test.send_one(1, test.trigger_frame(1, holder), env.cycle + 1);
    if (!env.run_until([&] { return env.port_tx[port]->in_frame(); }, 4000,
                       "the 256-byte order of round " + std::to_string(index))) {
      break;
    }
    size_t holder_bytes = kPreambleBytes + order_frame_bytes(env.config, port, 256);
    placed.holder_end = env.cycle + holder_bytes / 4;

    // X's copies, with its failed frame ending at the swept cycle
    gsk::Trigger taken = late_trigger(test, placed.session);
    gsk::Trigger moved = taken;
    moved.session_byte = static_cast<uint8_t>(placed.taken_to);
    moved.template_byte = 1;
    moved.patch_count = 2;
    moved.trail.clear();
    placed.taken = taken.id;
    ids.push_back(taken.id);
    LineFault line_x;
    Bytes frame_x = apply_fault(test.trigger_frame(0, taken), Fault::kFcs, line_x);
    Bytes frame_moved = test.trigger_frame(1, moved);
    uint64_t failed_end = placed.holder_end + offset;
    uint64_t start_x = failed_end - (kPreambleBytes + frame_x.size()) / 4;

    // W's copies end well ahead of X's on each feed
    gsk::Trigger returned = late_trigger(test, placed.session);
    returned.template_byte = static_cast<uint8_t>(index % 3 == 2 ? 1 : 0);
    placed.returned = returned.id;
    ids.push_back(returned.id);
    LineFault line_w;
    Bytes frame_w = apply_fault(test.trigger_frame(0, returned), Fault::kFcs, line_w);
    gsk::Trigger retry = returned;
    retry.trail.clear();
    Bytes frame_retry = test.trigger_frame(1, retry);
    uint64_t start_w = start_x - 32;
    uint64_t byte11_w = start_w + (kPreambleBytes + gsk::parse_frame(frame_w).l4_offset + 19) / 4;
    uint64_t lead_b = (kPreambleBytes + gsk::parse_frame(frame_retry).l4_offset + 19) / 4;
    if (start_w <= env.cycle + 1) {
      env.check.fail("stimulus: round " + std::to_string(index) + " starts too early");
      break;
    }
    int index_w = test.send_one(0, frame_w, start_w, line_w);
    int index_retry = test.send_one(1, frame_retry, byte11_w + 2 - lead_b);
    int index_x = test.send_one(0, frame_x, start_x, line_x);
    uint64_t byte11_x = byte11_cycle(env.sent_copies[index_x].frame);
    int index_moved = test.send_one(1, frame_moved, byte11_x + 2 - lead_b);
    wanted.note({index_w, index_retry}, Fault::kFcs, Fault::kNone);
    wanted.note({index_x, index_moved}, Fault::kFcs, Fault::kNone);

    // Z of S right behind X on feed A
    gsk::Trigger later = test.random_trigger(placed.session, 4);
    placed.later = later.id;
    ids.push_back(later.id);
    test.send_one(0, test.trigger_frame(0, later), env.cycle + 1);

    // the copies sit where they were planned
    gsk::FeedCopy copy_x;
    copy_x.frame = env.sent_copies[index_x].frame.bytes;
    copy_x.start_cycle = env.sent_copies[index_x].frame.start_cycle;
    copy_x.end_cycle = env.sent_copies[index_x].frame.end_cycle;
    placed.failed_end = gsk::frame_end_cycle(copy_x);
    gsk::FeedCopy copy_w;
    copy_w.frame = env.sent_copies[index_w].frame.bytes;
    copy_w.start_cycle = env.sent_copies[index_w].frame.start_cycle;
    copy_w.end_cycle = env.sent_copies[index_w].frame.end_cycle;
    uint64_t returned_end = gsk::frame_end_cycle(copy_w);
    uint64_t byte11_retry = byte11_cycle(env.sent_copies[index_retry].frame);
    uint64_t byte11_moved = byte11_cycle(env.sent_copies[index_moved].frame);
    std::string where = "stimulus: round " + std::to_string(index) + " ";
    env.check.expect(placed.failed_end == failed_end,
                     where + "X's feed A frame ends at cycle " + std::to_string(placed.failed_end) +
                         ", planned " + std::to_string(failed_end));
    env.check.expect(byte11_retry > byte11_cycle(env.sent_copies[index_w].frame) &&
                         byte11_retry + 3 <= returned_end,
                     where + "W's feed B copy is not a standby");
    env.check.expect(byte11_moved > byte11_x && byte11_moved + 3 <= placed.failed_end,
                     where + "X's feed B copy is not a standby");
    env.check.expect(byte11_cycle(env.sent_copies[index_w].frame) < byte11_x,
                     where + "X is not queued behind W");
    rounds.push_back(placed);
  }

  test.min_orders = ids.size();
  wanted.min_aborts = 1;
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);

  // every order on the session its copies name, W ahead of Z on S
  Scoreboard& board = *test.scoreboard;
  int cancelled = 0;
  int aborted = 0;
  for (const ReturnRound& placed : rounds) {
    std::string where = "round at offset " + std::to_string(placed.offset) + ": ";
    auto returned = board.sent_orders.find(placed.returned);
    auto taken = board.sent_orders.find(placed.taken);
    auto later = board.sent_orders.find(placed.later);
    auto holder = board.sent_orders.find(placed.holder);
    if (returned == board.sent_orders.end() || taken == board.sent_orders.end() ||
        later == board.sent_orders.end() || holder == board.sent_orders.end()) {
      env.check.fail(where + "an order of the round is missing on the wire");
      continue;
    }
    env.check.expect(returned->second.session == placed.session && later->second.session == placed.session,
                     where + "W or Z left on another session than " + std::to_string(placed.session));
    env.check.expect(taken->second.session == placed.taken_to,
                     where + "X left on session " + std::to_string(taken->second.session) +
                         ", its takeover copy names " + std::to_string(placed.taken_to));
    env.check.expect(returned->second.start_cycle < later->second.start_cycle,
                     where + "Z of session " + std::to_string(placed.session) + " started at cycle " +
                         std::to_string(later->second.start_cycle) + " ahead of W at " +
                         std::to_string(returned->second.start_cycle));

    // W's first order aborted on the wire, or cancelled behind H. An abort
    // early in the header names no session.
    int port = env.config.sessions[placed.session].port;
    bool on_wire = false;
    for (const AbortSeen& seen : board.aborts_seen) {
      on_wire |= seen.port == port && (seen.session == placed.session || seen.session < 0) &&
                 seen.start_cycle > holder->second.start_cycle && seen.end_cycle < returned->second.start_cycle;
    }
    (on_wire ? aborted : cancelled)++;
    std::printf("offset %d: H ends at %llu, X's failed frame at %llu, W %s, X on session %d at %llu\n",
                placed.offset, static_cast<unsigned long long>(placed.holder_end),
                static_cast<unsigned long long>(placed.failed_end), on_wire ? "aborted" : "cancelled",
                placed.taken_to, static_cast<unsigned long long>(taken->second.start_cycle));
  }
  std::printf("rounds %zu, W cancelled %d, W aborted on the wire %d\n", rounds.size(), cancelled, aborted);
  env.check.expect(rounds.size() == static_cast<size_t>(first + last + 1), "only " +
                   std::to_string(rounds.size()) + " rounds placed");
  env.check.expect(cancelled > 0 && aborted > 0,
                   "the sweep did not cross from a cancelled W to one aborted on the wire");
  return ok && env.check.failures.empty();
}

namespace {

// one round of a takeover beside a payload record of its new session
struct HostRound {
  int offset = 0;
  int session = 0;
  int failed_session = 0;
  uint64_t taken = 0;
  uint64_t failed_end = 0;
  uint64_t accepted = 0;
  Bytes payload;
};

// start cycle of the frame of a session that carries the payload, zero when none does
uint64_t payload_start(const Env& env, int session, const Bytes& payload) {
  const gsk::SessionConfig& config = env.config.sessions[session];
  for (const ReceivedFrame& frame : env.block_frames[config.port]) {
    if (frame.error_char) continue;
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (parsed.is_tcp && parsed.packet.tcp.source_port == config.local_port &&
        parsed.packet.payload == payload) {
      return frame.start_cycle;
    }
  }
  return 0;
}

}  // namespace

// Trigger X fails its FCS on feed A in the longest frame a trigger may have,
// naming session S1, and its short feed B copy takes over for S2. The host
// sends a payload record of S2 whose last word is accepted d cycles after
// the end of X's feed A frame, d swept over the window of a trigger's byte 11
// and a few cycles to either side. S1 is on S2's port in every other pair of
// rounds.
bool tc_takeover_hseg_sweep(Env& env) {
  TopTest test(env);
  speculation_config(test, 6);
  if (!test.bring_up()) return false;
  env.host_tx->valid_probability = 1.0;

  const int first = static_cast<int>(env.plusarg_count("first_offset", 6));
  const int last = static_cast<int>(env.plusarg_count("last_offset", 20));
  constexpr size_t kPayloadBytes = 20;
  auto host_payload = [&] {
    Bytes payload(kPayloadBytes);
    for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
    return payload;
  };

  // cycles from the send of a record to the acceptance of its last word
  env.run(200);
  Bytes probe = host_payload();
  uint64_t sent_at = env.cycle;
  env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, test.sessions[5], probe));
  if (!env.run_until([&] { return env.host_tx->idle(); }, 2000, "the first payload record")) return false;
  uint64_t lag = env.host_tx->accept_cycles.back() - sent_at;
  test.host_segments.push_back({test.sessions[5], probe, env.host_tx->accept_cycles.back()});

  SpecCheck wanted;
  std::vector<uint64_t> ids;
  std::vector<HostRound> rounds;
  for (int offset = -first; offset <= last; offset++) {
    HostRound placed;
    placed.offset = offset;
    size_t index = rounds.size();
    placed.session = test.sessions[index % 4];
    placed.failed_session = test.sessions[index % 4 + 1 + (index / 2) % 2];
    uint64_t base = test.feeds_free() + 600;

    // X's copies, feed B a standby behind feed A
    gsk::Trigger taken = test.random_trigger(placed.session, 2);
    taken.patch_count = 0;
    taken.trail.clear();
    gsk::Trigger failed = taken;
    failed.session_byte = static_cast<uint8_t>(placed.failed_session);
    failed.patch_count = gsk::kNumSlots;
    failed.trail.assign(gsk::kMaxTrailBytes, 0);
    for (uint8_t& byte : failed.trail) byte = static_cast<uint8_t>(env.random());
    placed.taken = taken.id;
    ids.push_back(taken.id);
    LineFault line_a;
    Bytes frame_a = apply_fault(test.trigger_frame(0, failed), Fault::kFcs, line_a);
    int index_a = test.send_one(0, frame_a, base, line_a);
    int index_b = test.send_one(1, test.trigger_frame(1, taken), base + 1);
    wanted.note({index_a, index_b}, Fault::kFcs, Fault::kNone);
    ScheduledFrame sent_a = env.sent_copies[index_a].frame;
    ScheduledFrame sent_b = env.sent_copies[index_b].frame;
    gsk::FeedCopy copy_a;
    copy_a.frame = sent_a.bytes;
    copy_a.start_cycle = sent_a.start_cycle;
    copy_a.end_cycle = sent_a.end_cycle;
    placed.failed_end = gsk::frame_end_cycle(copy_a);
    env.check.expect(byte11_cycle(sent_b) > byte11_cycle(sent_a) &&
                         byte11_cycle(sent_b) + 3 <= placed.failed_end,
                     "stimulus: the feed B copy of round " + std::to_string(index) +
                         " is not a standby behind the feed A copy");

    // the record's last word at the offset from the failed frame's end
    uint64_t target = placed.failed_end + offset;
    if (target < env.cycle + lag + 1) {
      env.check.fail("stimulus: round " + std::to_string(index) + " places its record too early");
      break;
    }
    env.run(target - lag - env.cycle);
    placed.payload = host_payload();
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, placed.session, placed.payload));
    if (!env.run_until([&] { return env.host_tx->idle(); }, 2000,
                       "the payload record of round " + std::to_string(index))) {
      break;
    }
    placed.accepted = env.host_tx->accept_cycles.back();
    test.host_segments.push_back({placed.session, placed.payload, placed.accepted});
    env.check.expect(placed.accepted == target, "stimulus: the last word of round " + std::to_string(index) +
                                                    " accepted at cycle " + std::to_string(placed.accepted) +
                                                    ", planned " + std::to_string(target));
    rounds.push_back(placed);
  }

  test.min_orders = ids.size();
  bool ok = finish_speculation(test, wanted);
  expect_one_order_each(test, ids);

  // order on S2's port, decided from the pins alone
  Scoreboard& board = *test.scoreboard;
  std::set<int> reached;
  int aborted = 0;
  for (const HostRound& placed : rounds) {
    std::string where = "round at offset " + std::to_string(placed.offset) + ": ";
    for (const gsk::Commit& commit : test.dedup->commits()) {
      if (commit.id != placed.taken) continue;
      env.check.expect(commit.queue.moved && commit.queue.anchor == placed.failed_end,
                       where + "the model placed the takeover at cycle " +
                           std::to_string(commit.queue.earliest));
    }
    auto taken = board.sent_orders.find(placed.taken);
    uint64_t segment = payload_start(env, placed.session, placed.payload);
    if (taken == board.sent_orders.end() || segment == 0) {
      env.check.fail(where + "the takeover or the host segment has no frame on the wire");
      continue;
    }
    env.check.expect(taken->second.session == placed.session,
                     where + "the takeover left on session " + std::to_string(taken->second.session));
    reached.insert(static_cast<int>(static_cast<int64_t>(placed.accepted) -
                                    static_cast<int64_t>(placed.failed_end)));
    bool segment_first = segment < taken->second.start_cycle;
    bool ahead = placed.accepted <= placed.failed_end + gsk::kTakeoverAhead;
    bool behind = placed.accepted >= placed.failed_end + gsk::kTakeoverBehind;

    // the failed order aborted on the wire, or cancelled before its start
    int failed_port = env.config.sessions[placed.failed_session].port;
    bool on_wire = false;
    for (const AbortSeen& seen : board.aborts_seen) {
      on_wire |= seen.port == failed_port && (seen.session == placed.failed_session || seen.session < 0) &&
                 seen.start_cycle + 200 > placed.failed_end && seen.start_cycle < placed.failed_end;
    }
    aborted += on_wire;
    std::printf("offset %d: failed frame ends at %llu, record's last word at %llu, host segment at %llu, "
                "takeover at %llu, %s first, failed order %s\n",
                placed.offset, static_cast<unsigned long long>(placed.failed_end),
                static_cast<unsigned long long>(placed.accepted), static_cast<unsigned long long>(segment),
                static_cast<unsigned long long>(taken->second.start_cycle),
                segment_first ? "host segment" : "takeover", on_wire ? "aborted" : "cancelled");
    if (!ahead && !behind) continue;
    env.check.expect(segment_first == ahead,
                     where + "the host segment started at cycle " + std::to_string(segment) +
                         " and the takeover at " + std::to_string(taken->second.start_cycle) +
                         ", the record's last word was accepted " + std::to_string(placed.offset) +
                         " cycles from the failed frame's end at " + std::to_string(placed.failed_end) +
                         ", so the " + (ahead ? "host segment" : "takeover") + " must lead");
  }

  // every offset reached, and some failed orders on the wire
  for (int offset = -first; offset <= last; offset++) {
    env.check.expect(reached.count(offset) != 0,
                     "no round with the record's last word " + std::to_string(offset) +
                         " cycles from the failed frame's end");
  }
  std::printf("rounds %zu, failed orders aborted on the wire %d\n", rounds.size(), aborted);
  env.check.expect(aborted > 0, "no failed order of the sweep was aborted on the wire");
  return ok && env.check.failures.empty();
}

namespace {

enum class Blocker { kRaw, kHostSegment, kOrder };

const char* blocker_name(Blocker blocker) {
  return blocker == Blocker::kRaw ? "raw host frame" : blocker == Blocker::kHostSegment ? "host segment" : "order";
}

// a good order that waits for its port behind one long frame
struct PortWaitCase {
  Blocker blocker = Blocker::kRaw;
  bool speculation = false;
  size_t frame_bytes = 0;
  int victim = 0;
  uint32_t deadline = 0;
  uint64_t id = 0;
  uint64_t copy_start = 0;
  uint64_t blocker_start = 0;
  uint64_t blocker_end = 0;
  bool sent = false;
  uint64_t order_start = 0;
  std::string name;
};

Bytes raw_port_frame(const gsk::PortConfig& port, size_t length) {
  Bytes raw;
  for (int i = 5; i >= 0; i--) raw.push_back(static_cast<uint8_t>(gsk::mac_to_u64(port.next_hop_mac) >> (8 * i)));
  for (int i = 5; i >= 0; i--) raw.push_back(static_cast<uint8_t>(gsk::mac_to_u64(port.local_mac) >> (8 * i)));
  raw.push_back(0x88);
  raw.push_back(0xB5);
  while (raw.size() < length) raw.push_back(static_cast<uint8_t>(raw.size()));
  return raw;
}

Bytes fcs_appended(const Bytes& frame) {
  Bytes wire = frame;
  uint32_t crc = gsk::crc32(wire);
  for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
  return wire;
}

}  // namespace

// A good order offered in time waits on port 0 behind a raw host frame, a
// host payload segment or another session's order, whose length moves the
// end of the wait across DEADLINE + 16 a byte at a time, with SPEC_EN clear
// and set. Each order is sent whole or retired as OUT_STALE with nothing on
// the wire, and never aborted.
bool tc_port_wait_end(Env& env) {
  TopTest test(env);
  test.default_config(2);
  Checker& check = env.check;
  constexpr int kPort = 0;
  constexpr int kLongVictim = 2;
  constexpr int kShortVictim = 3;
  constexpr uint32_t kLongDeadline = 60;
  constexpr uint32_t kShortDeadline = 48;
  constexpr int kVictimTemplate = 1;
  constexpr int kFirstBlockerTemplate = 5;
  constexpr int kBlockerTemplates = 27;
  // headers and FCS of an untagged order frame
  constexpr size_t kOrderOverhead = 58;
  // The rule names the port wait, which the pins show up to three cycles
  // late. A whole order may therefore start until S + DEADLINE + 19, and a
  // retired one must not have been able to start by S + DEADLINE + 16, as a
  // frame starts no earlier than three cycles after the terminate before it.
  constexpr uint64_t kOfferToStart = 3;
  constexpr uint64_t kTerminateToStart = 3;
  constexpr uint64_t kWaitAfterDeadline = 16;
  int other = test.sessions[0];
  check.expect(env.config.sessions[other].port == kPort, "stimulus: blocking session not on port 0");
  for (int victim : {kLongVictim, kShortVictim}) {
    env.config.sessions[victim] = test.session_defaults(victim, kPort);
    env.config.sessions[victim].deadline = victim == kLongVictim ? kLongDeadline : kShortDeadline;
    test.sessions.push_back(victim);
  }

  // frame lengths whose terminate falls from a few words before the end of the wait to a few after
  auto first_length = [](uint32_t deadline, int words_before) {
    return static_cast<size_t>(4 * (deadline + kWaitAfterDeadline - words_before));
  };
  size_t order_first = first_length(kShortDeadline, 4);
  for (int k = 0; k < kBlockerTemplates; k++) {
    test.set_template(kFirstBlockerTemplate + k, static_cast<int>(order_first + k - kOrderOverhead), {{0, 4}});
  }
  if (!test.bring_up()) return false;
  test.check_feed_pcaps = false;
  env.host_rx->ready_probability = 1.0;
  env.host_tx->valid_probability = 1.0;
  uint64_t starts = 0;
  uint64_t last_start = 0;
  env.port_tx[kPort]->on_start = [&](uint64_t cycle) {
    starts++;
    last_start = cycle;
  };

  std::vector<PortWaitCase> cases;
  for (bool speculation : {false, true}) {
    for (Blocker blocker : {Blocker::kRaw, Blocker::kHostSegment, Blocker::kOrder}) {
      bool order = blocker == Blocker::kOrder;
      uint32_t deadline = order ? kShortDeadline : kLongDeadline;
      size_t first = order ? order_first : first_length(deadline, 8);
      size_t count = order ? kBlockerTemplates : 48;
      for (size_t k = 0; k < count; k++) {
        PortWaitCase item;
        item.blocker = blocker;
        item.speculation = speculation;
        item.frame_bytes = first + k;
        item.victim = order ? kShortVictim : kLongVictim;
        item.deadline = deadline;
        cases.push_back(item);
      }
    }
  }

  size_t records_from = env.host_rx->records.size();
  for (PortWaitCase& item : cases) {
    item.name = std::string(blocker_name(item.blocker)) + " of " + std::to_string(item.frame_bytes) +
                " bytes, SPEC_EN " + (item.speculation ? "set" : "clear");
    if (env.config.speculation != item.speculation) {
      env.config.speculation = item.speculation;
      env.write(reg::kCtrl, test.driver.ctrl_value());
    }
    env.run(test.feeds_free() - std::min(test.feeds_free(), env.cycle) + 300);
    size_t frames_from = env.block_frames[kPort].size();
    uint64_t starts_before = starts;

    // the blocking frame, and its start character on the pins
    switch (item.blocker) {
      case Blocker::kRaw: {
        Bytes raw = raw_port_frame(env.config.ports[kPort], item.frame_bytes - gsk::kFcsBytes);
        env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, kPort, raw));
        test.raw_from_host[kPort].push_back(fcs_appended(raw));
        break;
      }
      case Blocker::kHostSegment: {
        Bytes payload(item.frame_bytes - kOrderOverhead);
        for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
        size_t accepted = env.host_tx->accept_cycles.size();
        env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, other, payload));
        env.run_until([&] { return env.host_tx->accept_cycles.size() > accepted; }, 4000,
                      "host segment of " + item.name);
        if (env.host_tx->accept_cycles.size() > accepted) {
          test.host_segments.push_back({other, payload, env.host_tx->accept_cycles.back()});
        }
        break;
      }
      case Blocker::kOrder: {
        int tpl = kFirstBlockerTemplate + static_cast<int>(item.frame_bytes - order_first);
        gsk::Trigger trigger = test.random_trigger(other, tpl);
        trigger.trail.clear();
        test.send_one(1, test.trigger_frame(1, trigger), test.feeds_free());
        break;
      }
    }
    if (!env.run_until([&] { return starts > starts_before; }, 6000, "start of the " + item.name)) break;
    item.blocker_start = last_start;

    // the victim's copy on feed A two cycles after the blocker's start character
    gsk::Trigger trigger = test.random_trigger(item.victim, kVictimTemplate);
    trigger.trail.clear();
    int index = test.send_one(0, test.trigger_frame(0, trigger), item.blocker_start + 2);
    item.id = trigger.id;
    item.copy_start = env.sent_copies[index].frame.start_cycle;
    auto reported = [&] {
      for (size_t i = records_from; i < env.host_rx->records.size(); i++) {
        gsk::HostRecord record = gsk::decode_record(env.host_rx->records[i].bytes);
        gsk::TriggerReport report;
        if (record.type == static_cast<int>(gsk::RecordType::kTriggerFull) &&
            gsk::parse_trigger_report(record, report) && report.id == item.id) {
          return true;
        }
      }
      return false;
    };
    env.run_until(reported, 4000, "report of the order behind the " + item.name);
    env.run(300);

    // what the wire and the host stream show
    const ReceivedFrame* blocking = nullptr;
    std::vector<const ReceivedFrame*> errored;
    std::vector<const ReceivedFrame*> orders;
    uint16_t victim_port = env.config.sessions[item.victim].local_port;
    for (size_t i = frames_from; i < env.block_frames[kPort].size(); i++) {
      const ReceivedFrame& frame = env.block_frames[kPort][i];
      if (frame.start_cycle == item.blocker_start) blocking = &frame;
      if (frame.error_char) {
        errored.push_back(&frame);
        continue;
      }
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (parsed.is_tcp && parsed.packet.tcp.source_port == victim_port && !parsed.packet.payload.empty()) {
        orders.push_back(&frame);
      }
    }
    bool have_report = false;
    gsk::TriggerReport report;
    for (size_t i = records_from; i < env.host_rx->records.size(); i++) {
      gsk::HostRecord record = gsk::decode_record(env.host_rx->records[i].bytes);
      gsk::TriggerReport parsed_report;
      gsk::AbortReport abort;
      if (record.type == static_cast<int>(gsk::RecordType::kTriggerFull) &&
          gsk::parse_trigger_report(record, parsed_report) && parsed_report.id == item.id) {
        have_report = true;
        report = parsed_report;
      }
      if (record.type == static_cast<int>(gsk::RecordType::kAbort) && gsk::parse_abort_report(record, abort)) {
        check.fail(item.name + ": REC_ABORT of trigger " + std::to_string(abort.id) + " with reason " +
                   std::to_string(abort.reason) + " and verdict reason " + std::to_string(abort.verdict_reason) +
                   " for a good trigger");
      }
    }
    records_from = env.host_rx->records.size();

    int64_t from_copy = static_cast<int64_t>(item.copy_start);
    auto relative = [&](uint64_t cycle) {
      int64_t value = static_cast<int64_t>(cycle) - from_copy;
      return std::string("S") + (value < 0 ? "" : "+") + std::to_string(value);
    };
    if (!blocking || blocking->bytes.size() != item.frame_bytes || blocking->error_char) {
      check.fail("stimulus: " + item.name + ": the blocking frame is not on port 0 whole from cycle " +
                 std::to_string(item.blocker_start));
      continue;
    }
    item.blocker_end = blocking->end_cycle;
    for (const ReceivedFrame* frame : errored) {
      check.fail(item.name + ": errored frame on port 0 from " + relative(frame->start_cycle) + " to " +
                 relative(frame->end_cycle) + " after " + std::to_string(frame->bytes.size()) +
                 " bytes, the blocker ending at " + relative(item.blocker_end) + ", DEADLINE " +
                 std::to_string(item.deadline));
    }
    if (!have_report) {
      check.fail(item.name + ": no report of the order");
      continue;
    }
    item.sent = report.outcome == gsk::Outcome::kSent;
    if (!item.sent && report.outcome != gsk::Outcome::kStale) {
      check.fail(item.name + ": order reported " + gsk::outcome_name(report.outcome));
      continue;
    }
    check.expect(orders.size() == (item.sent ? 1u : 0u),
                 item.name + ": " + std::to_string(orders.size()) + " whole frames of an order reported " +
                     gsk::outcome_name(report.outcome));
    uint64_t wait_end = item.copy_start + item.deadline + kWaitAfterDeadline;
    if (item.sent && !orders.empty()) {
      item.order_start = orders.front()->start_cycle;
      check.expect(item.order_start <= wait_end + kOfferToStart,
                   item.name + ": order sent whole from " + relative(item.order_start) +
                       ", still waiting for its port at S + DEADLINE + 16 = " + relative(wait_end));
    }
    if (!item.sent) {
      bool free_in_time = item.blocker_end + kTerminateToStart <= wait_end;
      check.expect(!free_in_time, item.name + ": retired OUT_STALE though port 0 could start it from " +
                                      relative(item.blocker_end + kTerminateToStart) +
                                      ", before S + DEADLINE + 16 = " + relative(wait_end));
      test.outcome_override[item.id] = gsk::Outcome::kStale;
    }
    std::printf("%s: copy start S=%llu, blocker %s to %s, order %s%s\n", item.name.c_str(),
                static_cast<unsigned long long>(item.copy_start), relative(item.blocker_start).c_str(),
                relative(item.blocker_end).c_str(), gsk::outcome_name(report.outcome),
                item.sent && item.order_start ? (" from " + relative(item.order_start)).c_str() : "");
  }
  env.port_tx[kPort]->on_start = nullptr;

  // the cycles seen on each side of the end of the wait
  for (bool speculation : {false, true}) {
    for (Blocker blocker : {Blocker::kRaw, Blocker::kHostSegment, Blocker::kOrder}) {
      const PortWaitCase* last_sent = nullptr;
      const PortWaitCase* first_stale = nullptr;
      for (const PortWaitCase& item : cases) {
        if (item.speculation != speculation || item.blocker != blocker || !item.blocker_end) continue;
        auto start = [](const PortWaitCase* other) { return other->order_start - other->copy_start; };
        auto end = [](const PortWaitCase* other) { return other->blocker_end - other->copy_start; };
        if (item.sent && (!last_sent || start(&item) > start(last_sent))) last_sent = &item;
        if (!item.sent && (!first_stale || end(&item) < end(first_stale))) first_stale = &item;
      }
      std::string sweep = std::string(blocker_name(blocker)) + ", SPEC_EN " + (speculation ? "set" : "clear");
      if (!last_sent || !first_stale) {
        check.fail("stimulus: the sweep behind the " + sweep + " did not cross the end of the port wait");
        continue;
      }
      std::printf("sweep behind the %s: latest order sent whole starts at S+%lld behind %zu bytes, earliest "
                  "retired behind %zu bytes ending at S+%lld, S + DEADLINE + 16 = S+%u\n",
                  sweep.c_str(), static_cast<long long>(last_sent->order_start - last_sent->copy_start),
                  last_sent->frame_bytes, first_stale->frame_bytes,
                  static_cast<long long>(first_stale->blocker_end - first_stale->copy_start),
                  first_stale->deadline + static_cast<uint32_t>(kWaitAfterDeadline));
    }
  }
  return test.finish();
}

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_spec_abort_fcs"] = tc_spec_abort_fcs;
  tests["tc_spec_late_faults"] = tc_spec_late_faults;
  tests["tc_spec_skew"] = tc_spec_skew;
  tests["tc_model_takeover_session"] = tc_model_takeover_session;
  tests["tc_model_drop_late_copy"] = tc_model_drop_late_copy;
  tests["tc_model_same_cycle_copies"] = tc_model_same_cycle_copies;
  tests["tc_model_abort_ack"] = tc_model_abort_ack;
  tests["tc_spec_random"] = tc_spec_random;
  tests["tc_spec_random_overtake"] = tc_spec_random_overtake;
  tests["tc_spec_window"] = tc_spec_window;
  tests["tc_model_swap_exact_lookup"] = tc_model_swap_exact_lookup;
  tests["tc_spec_swap_insert_count"] = tc_spec_swap_insert_count;
  tests["tc_spec_swap_two_counts"] = tc_spec_swap_two_counts;
  tests["tc_latency_patch_tail"] = tc_latency_patch_tail;
  tests["tc_close_during_speculation"] = tc_close_during_speculation;
  tests["tc_remove_during_speculation"] = tc_remove_during_speculation;
  tests["tc_exact_full"] = tc_exact_full;
  tests["tc_takeover_other_before_idle"] = tc_takeover_other_before_idle;
  tests["tc_takeover_other_before_busy"] = tc_takeover_other_before_busy;
  tests["tc_takeover_other_after_idle"] = tc_takeover_other_after_idle;
  tests["tc_takeover_other_after_busy"] = tc_takeover_other_after_busy;
  tests["tc_takeover_same_before_idle"] = tc_takeover_same_before_idle;
  tests["tc_takeover_same_before_busy"] = tc_takeover_same_before_busy;
  tests["tc_takeover_same_after_idle"] = tc_takeover_same_after_idle;
  tests["tc_takeover_same_after_busy"] = tc_takeover_same_after_busy;
  tests["tc_takeover_other_window"] = tc_takeover_other_window;
  tests["tc_takeover_return_sweep"] = tc_takeover_return_sweep;
  tests["tc_takeover_hseg_sweep"] = tc_takeover_hseg_sweep;
  tests["tc_port_wait_end"] = tc_port_wait_end;
  return true;
}();

}  // namespace tb
