#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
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

// host receive records after a given index, decoded
struct ReportSeen {
  gsk::TriggerReport report;
  uint64_t cycle = 0;
};

struct HostView {
  std::map<uint64_t, std::vector<ReportSeen>> reports;
  std::vector<gsk::AbortReport> aborts;
  std::vector<std::pair<int, gsk::HostRecord>> events;
  size_t full_reports = 0;
  size_t compact_reports = 0;
  size_t other = 0;
};

HostView collect_records(Env& env, size_t from) {
  HostView view;
  const auto& records = env.host_rx->records;
  for (size_t i = from; i < records.size(); i++) {
    gsk::HostRecord record = gsk::decode_record(records[i].bytes);
    std::string where = "host record " + text(i) + " at cycle " + text(records[i].last_cycle);
    if (!record.error.empty()) {
      env.check.fail(where + ": " + record.error);
      continue;
    }
    switch (static_cast<gsk::RecordType>(record.type)) {
      case gsk::RecordType::kTriggerFull:
      case gsk::RecordType::kTriggerCompact: {
        ReportSeen seen;
        if (!gsk::parse_trigger_report(record, seen.report)) {
          env.check.fail(where + ": malformed trigger report " + gsk::hex(records[i].bytes));
          break;
        }
        seen.cycle = records[i].last_cycle;
        view.reports[seen.report.id].push_back(seen);
        (seen.report.compact ? view.compact_reports : view.full_reports)++;
        break;
      }
      case gsk::RecordType::kAbort: {
        gsk::AbortReport abort;
        if (!gsk::parse_abort_report(record, abort)) {
          env.check.fail(where + ": malformed abort report");
        } else {
          view.aborts.push_back(abort);
        }
        break;
      }
      case gsk::RecordType::kSessionEvent:
        view.events.push_back({record.source, record});
        break;
      default:
        view.other++;
    }
  }
  return view;
}

// a frame the block sent on a session, found by its TCP source port
struct WireSegment {
  int port = 0;
  int session = -1;
  uint32_t seq = 0;
  uint32_t ack = 0;
  uint8_t flags = 0;
  size_t payload = 0;
  uint64_t start_cycle = 0;
  bool aborted = false;
};

std::vector<WireSegment> wire_segments(Env& env, int port, size_t from = 0) {
  std::vector<WireSegment> list;
  for (size_t i = from; i < env.block_frames[port].size(); i++) {
    const ReceivedFrame& frame = env.block_frames[port][i];
    gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
    if (!parsed.is_tcp) continue;
    WireSegment segment;
    segment.port = port;
    segment.session = parsed.packet.tcp.source_port - 40000;
    segment.seq = parsed.packet.tcp.seq;
    segment.ack = parsed.packet.tcp.ack;
    segment.flags = parsed.packet.tcp.flags;
    segment.payload = parsed.packet.payload.size();
    segment.start_cycle = frame.start_cycle;
    segment.aborted = frame.error_char;
    list.push_back(segment);
  }
  return list;
}

std::vector<WireSegment> session_orders(Env& env, int session, bool with_aborted) {
  std::vector<WireSegment> list;
  int port = env.config.sessions[session].port;
  for (const WireSegment& segment : wire_segments(env, port)) {
    if (segment.session != session || segment.payload == 0) continue;
    if (segment.aborted && !with_aborted) continue;
    list.push_back(segment);
  }
  return list;
}

// the nanosecond counter as the harness keeps it, one piece per load
class NsClock {
 public:
  explicit NsClock(uint64_t cycle0) { pieces_.push_back({cycle0, 0, 0x33333333u}); }

  void load(uint64_t first_cycle, uint64_t value, uint32_t increment) {
    pieces_.push_back({first_cycle, value, increment});
  }

  uint64_t at(uint64_t cycle) const {
    const Piece* piece = &pieces_.front();
    for (const Piece& candidate : pieces_) {
      if (candidate.from <= cycle) piece = &candidate;
    }
    uint64_t elapsed = cycle >= piece->from ? cycle - piece->from : 0;
    return piece->base + gsk::counter_ns(elapsed, piece->increment);
  }

 private:
  struct Piece {
    uint64_t from;
    uint64_t base;
    uint32_t increment;
  };
  std::vector<Piece> pieces_;
};

void check_counter(Env& env, uint32_t address, uint64_t expected, const std::string& name) {
  uint32_t value = env.read(address);
  env.check.expect(value == static_cast<uint32_t>(expected),
                   name + " reads " + text(value) + ", expected " + text(expected));
}

// every model commit has one report with the model's outcome, and its
// timestamps follow the harness clock
struct MissingReports {
  size_t sent = 0;
  size_t unsent = 0;
};

bool names_copy(const gsk::TriggerReport& report, const gsk::FeedCopy& copy,
                const NsClock& clock) {
  return report.feed == copy.feed &&
         (report.compact || report.arrival_ns == clock.at(copy.start_cycle));
}

bool overload_report(const ReportSeen& seen) {
  return !seen.report.compact && seen.report.outcome == gsk::Outcome::kOverload;
}

// the model's winner, then the later good copies of the same trigger that
// the model left without a commit of their own
std::vector<int> copies_of(TopTest& test, const gsk::Commit& commit) {
  const std::vector<gsk::FeedCopy>& copies = test.dedup->copies();
  const std::vector<gsk::CopyResult>& results = test.dedup->results();
  const gsk::FeedCopy& winner = copies[commit.copy_index];
  Bytes trigger = gsk::encode_trigger(results[commit.copy_index].copy_class.trigger);
  std::vector<int> list = {commit.copy_index};
  for (size_t i = 0; i < copies.size(); i++) {
    const gsk::CopyResult& result = results[i];
    const gsk::FeedCopy& copy = copies[i];
    if (result.fate == gsk::CopyFate::kWinner || !result.copy_class.is_trigger ||
        !result.copy_class.good || result.copy_class.trigger.id != commit.id) {
      continue;
    }
    bool later = copy.header_cycle > winner.header_cycle ||
                 (copy.header_cycle == winner.header_cycle && winner.feed == 0 && copy.feed == 1);
    if (later && gsk::encode_trigger(result.copy_class.trigger) == trigger) {
      list.push_back(static_cast<int>(i));
    }
  }
  return list;
}

void check_reports(TopTest& test, const HostView& view, const NsClock& clock,
                   const std::map<uint64_t, gsk::Outcome>& overrides = {},
                   MissingReports* missing = nullptr) {
  Env& env = test.env;
  const std::vector<gsk::FeedCopy>& copies = test.dedup->copies();
  size_t unreported_overloads = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    gsk::Outcome outcome = commit.outcome;
    auto forced = overrides.find(commit.id);
    if (forced != overrides.end()) outcome = forced->second;
    bool sent = outcome == gsk::Outcome::kSent;
    bool overload = outcome == gsk::Outcome::kOverload;
    std::string what = "trigger " + gsk::hex(reinterpret_cast<const uint8_t*>(&commit.id), 8);

    // An overloaded copy leaves its ID unknown, so a later copy is handled as
    // a first copy and decides with its own feed and arrival. Each overload
    // report names a copy of its own, and the model, which has no overloads,
    // names the first.
    std::vector<int> candidates = copies_of(test, commit);
    std::set<int> overloaded;
    std::vector<ReportSeen> decided;
    auto found = view.reports.find(commit.id);
    if (found != view.reports.end()) {
      for (const ReportSeen& seen : found->second) {
        if (overload_report(seen)) {
          int named = -1;
          for (int index : candidates) {
            if (!overloaded.count(index) && names_copy(seen.report, copies[index], clock)) {
              named = index;
              break;
            }
          }
          env.check.expect(named >= 0, what + ": overload report of feed " +
                                           text(seen.report.feed) + " at " +
                                           text(seen.report.arrival_ns) + " ns names no copy");
          if (named >= 0) overloaded.insert(named);
          if (!overload) continue;
        }
        decided.push_back(seen);
      }
    }
    if (!overload && !overloaded.empty()) {
      std::printf("%s: overload report of one copy, %s from the other\n", what.c_str(),
                  decided.empty() ? "nothing" : sent ? "order" : "report");
    }
    if (sent && !env.config.sent_reports) {
      env.check.expect(decided.empty(), what + ": report while sent reports are off");
      continue;
    }
    if (decided.empty()) {
      if (overload) continue;
      if (missing) {
        (sent ? missing->sent : missing->unsent)++;
      } else {
        env.check.fail(what + ": no report, expected " + gsk::outcome_name(outcome));
      }
      continue;
    }
    // each copy that finds no free entry is reported on its own
    size_t allowed = overload ? gsk::kNumFeeds : 1;
    env.check.expect(decided.size() <= allowed, what + ": " + text(decided.size()) + " reports");
    if (overload) {
      for (const ReportSeen& seen : decided) {
        env.check.expect(overload_report(seen), what + ": outcome " +
                                                    gsk::outcome_name(seen.report.outcome) +
                                                    " beside an overload report");
      }
    }
    const ReportSeen& seen = decided.front();
    const gsk::TriggerReport& report = seen.report;

    // a later copy decides only after the first copy's overload, whose report
    // may have been dropped
    int deciding = commit.copy_index;
    bool first_overloaded = overloaded.count(commit.copy_index) != 0;
    if (overload || first_overloaded || !names_copy(report, copies[deciding], clock)) {
      for (size_t k = 1; k < candidates.size(); k++) {
        bool free = overload || !overloaded.count(candidates[k]);
        if (free && names_copy(report, copies[candidates[k]], clock)) {
          deciding = candidates[k];
          break;
        }
      }
    }
    env.check.expect(overload || !overloaded.count(deciding),
                     what + ": decided by a copy with an overload report");
    if (deciding != commit.copy_index && !first_overloaded) unreported_overloads++;
    if (deciding != commit.copy_index) {
      std::printf("%s: decided by the copy on feed %d after the other copy's overload\n",
                  what.c_str(), copies[deciding].feed);
    }
    const gsk::FeedCopy& winner = copies[deciding];
    uint64_t arrival = clock.at(winner.start_cycle);
    env.check.expect(report.session == commit.session, what + ": session " + text(report.session));
    env.check.expect(report.feed == winner.feed, what + ": feed " + text(report.feed));
    if (report.compact) {
      env.check.expect(sent && env.config.compact_reports, what + ": compact report");
    } else {
      env.check.expect(report.outcome == outcome,
                       what + ": outcome " + gsk::outcome_name(report.outcome) + ", expected " +
                           gsk::outcome_name(outcome));
      env.check.expect(report.arrival_ns == arrival, what + ": arrival " + text(report.arrival_ns) +
                                                         " ns, harness clock " + text(arrival));
    }
    if (!sent) {
      env.check.expect(report.seq == 0, what + ": unsent report with a sequence number");
      if (!report.compact) {
        env.check.expect(report.order_ns >= arrival && report.order_ns <= clock.at(seen.cycle),
                         what + ": decision time " + text(report.order_ns) + " outside " +
                             text(arrival) + " to " + text(clock.at(seen.cycle)));
      }
      continue;
    }
    const WireSegment* order = nullptr;
    std::vector<WireSegment> orders = session_orders(env, commit.session, false);
    for (const WireSegment& segment : orders) {
      if (segment.seq == report.seq) order = &segment;
    }
    if (!order) {
      env.check.fail(what + ": no order on the wire with sequence " + text(report.seq));
      continue;
    }
    uint64_t start = clock.at(order->start_cycle);
    if (report.compact) {
      env.check.expect(report.latency_ns == static_cast<uint32_t>(start - arrival),
                       what + ": latency " + text(report.latency_ns) + ", expected " +
                           text(start - arrival));
    } else {
      env.check.expect(report.order_ns == start, what + ": order time " + text(report.order_ns) +
                                                     ", harness clock " + text(start));
    }
  }

  // every overload report missing ahead of a later copy's decision was dropped
  if (unreported_overloads > 0) {
    uint32_t drops = env.read(reg::dedup_counter(reg::kDedupOverloadDrop));
    env.check.expect(unreported_overloads <= drops,
                     text(unreported_overloads) + " triggers decided by a later copy with no " +
                         "overload report of the first, DST_OVL_DROP " + text(drops));
  }
}

bool settle(TopTest& test, uint64_t extra = 200000) {
  Env& env = test.env;
  uint64_t busy = std::max(env.feeds[0]->next_free(), env.feeds[1]->next_free());
  return env.drain(busy - std::min(busy, env.cycle) + extra);
}


// the design's outcome stands in for the model's OUT_SENT where the test
// allows it, and the test checks those outcomes itself
struct Outcomes {
  HostView view;
  std::map<uint64_t, gsk::Outcome> outcome;
  std::map<gsk::Outcome, size_t> count;
  MissingReports missing;
};

Outcomes finish_with(TopTest& test, const std::vector<gsk::Outcome>& allowed,
                     const NsClock* clock = nullptr, bool reports_may_drop = false,
                     const std::function<bool(const gsk::Commit&)>& overloaded = nullptr) {
  Env& env = test.env;
  Outcomes result;
  settle(test);
  test.model();
  for (const std::string& problem : test.dedup->stimulus_errors()) {
    env.check.fail("stimulus: " + problem);
  }
  result.view = collect_records(env, test.host_records_from);
  std::vector<gsk::Commit> sent;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    gsk::Outcome outcome = commit.outcome;
    auto found = result.view.reports.find(commit.id);
    if (found != result.view.reports.end()) {
      for (const ReportSeen& seen : found->second) {
        if (overload_report(seen)) continue;
        bool may = !seen.report.compact && std::find(allowed.begin(), allowed.end(),
                                                     seen.report.outcome) != allowed.end();
        if (outcome == gsk::Outcome::kSent && may) outcome = seen.report.outcome;
        break;
      }
    }
    if (overloaded && overloaded(commit)) outcome = gsk::Outcome::kOverload;
    result.outcome[commit.id] = outcome;
    result.count[outcome]++;
    if (outcome == gsk::Outcome::kSent) sent.push_back(commit);
  }
  test.scoreboard = std::make_unique<Scoreboard>(env.config, env.check);
  test.scoreboard->allow_aborts = test.allow_aborts;
  test.scoreboard->expect_commits(sent);
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::vector<ReceivedFrame> block(env.block_frames[p].begin() + test.frames_from_index[p],
                                     env.block_frames[p].end());
    std::vector<ScheduledFrame> peer;
    for (const ScheduledFrame& frame : env.peer_frames[p]) {
      if (frame.start_cycle >= test.copies_from_cycle) peer.push_back(frame);
    }
    test.scoreboard->check_port(p, block, peer);
  }
  test.scoreboard->finish();
  NsClock fallback(test.cycle0());
  check_reports(test, result.view, clock ? *clock : fallback, result.outcome,
                reports_may_drop ? &result.missing : nullptr);
  if (test.allow_aborts) {
    env.check.expect(result.view.aborts.size() == test.scoreboard->aborted,
                     text(result.view.aborts.size()) + " abort reports for " +
                         text(test.scoreboard->aborted) + " aborted frames");
  } else {
    env.check.expect(result.view.aborts.empty(), "abort reports with no abort expected");
  }
  env.collect_agent_errors();
  std::printf("model commits %zu, orders compared %llu, aborted %llu, reports %zu\n",
              test.dedup->commits().size(),
              static_cast<unsigned long long>(test.scoreboard->orders_compared),
              static_cast<unsigned long long>(test.scoreboard->aborted),
              result.view.full_reports + result.view.compact_reports);
  return result;
}
}  // namespace

bool tc_quantum_zero(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  Checker& check = env.check;

  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (uint32_t offset : {reg::kQuantum0, reg::kQuantum1}) {
      uint32_t address = reg::port_base(p) + offset;
      uint32_t before = env.read(address);
      check.expect(before == 0x06000600u, "quantum register " + text(address) + " resets to " +
                                              text(before));
      for (uint32_t zero_mask : {0x00000FFFu, 0x0FFF0000u, 0x0FFF0FFFu}) {
        uint8_t response = env.write(address, before & ~zero_mask);
        check.expect(response == reg::kSlaveError, "quantum 0 written to " + text(address) +
                                                       " with mask " + text(zero_mask) +
                                                       " answered " + text(response));
        check.expect(env.read(address) == before, "refused quantum write changed " + text(address));
      }
      // a strobed write that clears only the low byte leaves 0x600, not zero
      check.expect(env.write(address, 0, 0x1) == reg::kOkay, "byte write of a quantum refused");
      check.expect(env.read(address) == before, "byte write of 0 changed a quantum");
      uint8_t response = env.write(address, 0, 0x3);
      check.expect(response == reg::kSlaveError, "strobed write leaving quantum 0 answered " +
                                                     text(response));
      check.expect(env.read(address) == before, "strobed quantum 0 write changed " + text(address));
      check.expect(env.write(address, 0x00400040u) == reg::kOkay, "small quantum refused");
      check.expect(env.read(address) == 0x00400040u, "small quantum not written");
      check.expect(env.write(address, before) == reg::kOkay, "quantum restore refused");
    }
  }

  // every class of both ports still gets served
  for (int i = 0; i < 60; i++) {
    test.send_pair(test.random_trigger(), 0, {}, {}, true, true, test.feeds_free() + 20);
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    Bytes raw(60, static_cast<uint8_t>(0x30 + p));
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, p, raw));
    Bytes wire = raw;
    uint32_t crc = gsk::crc32(wire);
    for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
    test.raw_from_host[p].push_back(wire);
  }
  test.min_orders = 60;
  test.check_pcaps = false;
  return test.finish();
}

bool tc_template_in_use(Env& env) {
  TopTest test(env);
  test.default_config(4);
  int held = 1;
  int other = 2;
  int session = test.sessions[0];
  env.config.sessions[session].snd_wnd_raw = 0;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  int port = env.config.sessions[session].port;

  // orders that wait behind a closed window
  std::vector<uint64_t> waiting;
  for (int i = 0; i < 3; i++) {
    gsk::Trigger trigger = test.random_trigger(session, held);
    waiting.push_back(trigger.id);
    test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 30);
  }
  gsk::Trigger kept = test.random_trigger(session, other);
  test.send_pair(kept, 0, {}, {}, true, true, test.feeds_free() + 30);
  env.run(test.feeds_free() - env.cycle + 400);
  check.expect(session_orders(env, session, true).empty(), "an order left through a zero window");

  // disable at once, then try to rewrite the template
  uint32_t descriptor = reg::template_descriptor(held);
  check.expect(env.write(descriptor + reg::kTemplateControl, 0) == reg::kOkay,
               "disable of a template with queued orders refused");
  check.expect((env.read(descriptor + reg::kTemplateControl) & 1) == 0, "template still enabled");
  uint32_t address = reg::template_byte_word(held, 0);
  uint32_t old_word = env.read(address);
  uint8_t response = env.write(address, ~old_word);
  uint32_t new_word = env.read(address);
  if (response == reg::kOkay) {
    check.expect(new_word == ~old_word, "template write answered OKAY but bytes did not change");
  } else {
    check.expect(response == reg::kSlaveError && new_word == old_word,
                 "template write answered " + text(response) + " and left " + text(new_word));
  }

  // a trigger that arrives after the disable meets it at the head as well
  gsk::Trigger late = test.random_trigger(session, held);
  waiting.push_back(late.id);
  test.send_pair(late, 0, {}, {}, true, true, test.feeds_free() + 30);
  env.run(test.feeds_free() - env.cycle + 200);
  env.config.templates[held].enabled = false;

  env.peers[port]->set_window(session, 0xFFFF);
  env.config.sessions[session].snd_wnd_raw = 0xFFFF;
  test.min_orders = 1;
  test.check_pcaps = false;
  bool ok = test.finish();
  for (uint64_t id : waiting) {
    bool found = false;
    for (const gsk::Commit& commit : test.dedup->commits()) {
      if (commit.id != id) continue;
      found = true;
      check.expect(commit.outcome == gsk::Outcome::kTemplateDisabled,
                   "model outcome of a waiting order is " +
                       std::string(gsk::outcome_name(commit.outcome)));
    }
    check.expect(found, "waiting trigger missing from the model");
  }
  check_counter(env, reg::sched_counter(9), waiting.size(), "SST_TPL_DISABLED");
  return ok && check.failures.empty();
}

namespace {

// the view of every interface from the first rising edge in reset
struct ResetWatch {
  bool saw_ready = false;
  bool saw_stream = false;
  bool saw_irq = false;
  void sample(Env& env) {
    Vgsk_toe& top = *env.top;
    saw_ready |= top.o_axil_awready || top.o_axil_wready || top.o_axil_arready;
    saw_stream |= top.o_htx_tready || top.o_hrx_tvalid;
    saw_irq |= top.o_irq;
  }
};

// accesses posted for cycle 0, then watched until INIT_DONE
void check_sweep(TopTest& test, const std::string& when) {
  Env& env = test.env;
  Checker& check = env.check;
  AxilMaster& axil = *env.axil;
  axil.max_delay = 0;
  double ready = axil.ready_probability;
  axil.ready_probability = 1.0;
  int status_read = axil.post_read(reg::kStatus);
  int ctrl_read = axil.post_read(reg::kCtrl);
  int mask_read = axil.post_read(reg::kIrqMask);
  int ttl_write = axil.post_write(reg::kIpTtl, 0x2A);

  // staging and descriptor writes valid enough that only the sweep can
  // refuse the commands
  int session = test.sessions[0];
  test.driver.post_stage_session(env.config.sessions[session]);
  int install = axil.post_write(reg::kSessionCommand, static_cast<uint32_t>(session));
  axil.post_write(reg::template_descriptor(0) + reg::kTemplateLength, 1);
  axil.post_write(reg::template_descriptor(0) + reg::kTemplateSlot01, 0);
  axil.post_write(reg::template_descriptor(0) + reg::kTemplateSlot23, 0);
  int enable = axil.post_write(reg::template_descriptor(0) + reg::kTemplateControl, 1);
  Bytes raw(50, 0x5A);
  env.host_tx->valid_probability = 1.0;
  env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, 0, raw));
  env.host_rx->ready_probability = 1.0;

  env.end_reset();
  uint64_t cycle0 = env.cycle;
  uint64_t first_tready = 0;
  uint64_t first_tvalid = 0;
  uint64_t init_seen = 0;
  uint64_t last_clear = 0;
  uint64_t limit = cycle0 + 2048 + 400;
  int status_poll = -1;
  while (env.cycle < limit && init_seen == 0) {
    if (axil.done(enable) && (status_poll < 0 || axil.done(status_poll))) {
      if (status_poll >= 0) {
        const AxilResult& result = axil.result(status_poll);
        if (result.data & reg::kStatusInitDone) {
          init_seen = result.cycle;
          break;
        }
        last_clear = result.cycle;
      }
      status_poll = axil.post_read(reg::kStatus);
    }
    env.step();
    if (env.top->o_htx_tready && first_tready == 0) first_tready = env.cycle;
    if (env.top->o_hrx_tvalid && first_tvalid == 0) first_tvalid = env.cycle;
  }
  check.expect(init_seen != 0 && init_seen <= cycle0 + 2048 + 4 + 40,
               when + ": INIT_DONE read " + text(init_seen - cycle0) + " cycles after cycle 0");
  auto accepted_in_cycle0 = [&](int id) {
    return axil.address_cycles.count(id) && axil.address_cycles.at(id) == cycle0;
  };
  check.expect(accepted_in_cycle0(status_read), when + ": read address not accepted in cycle 0");
  check.expect(accepted_in_cycle0(ttl_write), when + ": write address not accepted in cycle 0");
  check.expect(axil.done(status_read) && axil.result(status_read).response == reg::kOkay &&
                   (axil.result(status_read).data & reg::kStatusInitDone) == 0,
               when + ": STATUS in cycle 0 must read OKAY with INIT_DONE clear");
  check.expect(axil.done(ctrl_read) && axil.result(ctrl_read).data == 0x30,
               when + ": CTRL in cycle 0 reads " +
                   text(axil.done(ctrl_read) ? axil.result(ctrl_read).data : 0));
  check.expect(axil.done(mask_read) && axil.result(mask_read).data == 0xFF,
               when + ": IRQ_MASK in cycle 0 is not its reset value");
  check.expect(axil.done(ttl_write) && axil.result(ttl_write).response == reg::kOkay,
               when + ": plain write in cycle 0 not answered OKAY");
  check.expect(axil.done(install) && axil.result(install).response == reg::kSlaveError,
               when + ": SESS_CMD during the sweep not answered SLVERR");
  check.expect(axil.done(enable) && axil.result(enable).response == reg::kSlaveError,
               when + ": TPL_CTRL during the sweep not answered SLVERR");
  // the stream may open when the sweep ends, up to 4 cycles before STATUS shows it
  check.expect(first_tready == 0 || first_tready + 4 > last_clear,
               when + ": host transmit stream ready at cycle " + text(first_tready - cycle0) +
                   " while STATUS read INIT_DONE clear at " + text(last_clear - cycle0));
  check.expect(first_tvalid == 0 || first_tvalid + 4 > last_clear,
               when + ": host receive record offered during the sweep at cycle " +
                   text(first_tvalid - cycle0));
  axil.max_delay = 3;
  axil.ready_probability = ready;
  if (init_seen == 0) return;

  check.expect(env.read(reg::kIpTtl) == 0x2A, when + ": IP_TTL written in cycle 0 was lost");
  check.expect((env.read(reg::kIrqStatus) & 1) == 1, when + ": IRQ_STATUS.INIT_DONE clear");
  check.expect((env.read(reg::session_word(test.sessions[0], 0)) & 1) == 0,
               when + ": session installed by a command during the sweep");
  for (int session : test.sessions) {
    check.expect((env.read(reg::session_word(session, 0)) & 1) == 0,
                 when + ": session " + text(session) + " installed after reset");
  }
  for (int tpl : test.templates) {
    check.expect((env.read(reg::template_descriptor(tpl) + reg::kTemplateControl) & 1) == 0,
                 when + ": template " + text(tpl) + " enabled after reset");
  }

  // counters read zero, as no frame arrives during this sweep
  std::vector<std::pair<uint32_t, int>> blocks = {
      {reg::feed_counter(0, 0), reg::kFeedCounters},
      {reg::feed_counter(1, 0), reg::kFeedCounters},
      {reg::dedup_counter(0), reg::kDedupCounters},    {reg::exact_counter(0), reg::kExactCounters},
      {reg::sched_counter(0), reg::kSchedCounters},    {reg::build_counter(0), reg::kBuildCounters},
      {reg::tcp_tx_counter(0), reg::kTcpTxCounters},   {reg::retx_counter(0), reg::kRetxCounters},
      {reg::port_rx_counter(0, 0), reg::kPortRxCounters},
      {reg::port_rx_counter(1, 0), reg::kPortRxCounters},
      {reg::port_tx_counter(0, 0), reg::kPortTxCounters},
      {reg::port_tx_counter(1, 0), reg::kPortTxCounters}};
  for (const auto& [base, count] : blocks) {
    for (int i = 0; i < count; i++) {
      // XST_SCRUB may count the sweep's own scrub, and the raw record offered
      // in cycle 0 is counted by the host stream and port 0 transmit
      if (base == reg::exact_counter(0) && i == 4) continue;
      if (base == reg::port_tx_counter(0, 0)) continue;
      uint32_t value = env.read(base + 4 * i);
      check.expect(value == 0, when + ": counter " + text(base + 4 * i) + " reads " + text(value) +
                                   " after reset");
    }
  }
  uint32_t ns = env.read(reg::kNsLo);
  check.expect(ns < gsk::counter_ns(env.cycle - cycle0 + 1),
               when + ": NS_LO reads " + text(ns) + ", the counter was not cleared");

  // the record offered in cycle 0 leaves once the stream is ready
  env.run_until([&] { return env.host_tx->idle(); }, 5000, when + ": record offered in cycle 0");
  env.run(400);
}

}  // namespace

bool tc_reset_access(Env& env) {
  TopTest test(env);
  test.default_config(4);
  Checker& check = env.check;
  ResetWatch watch;

  // power-on reset, then the initial sweep
  env.begin_reset();
  for (int i = 0; i < 4; i++) {
    env.step();
    if (i > 0) watch.sample(env);
  }
  check_sweep(test, "initial sweep");
  check.expect(!watch.saw_ready && !watch.saw_stream && !watch.saw_irq,
               "initial reset: a ready, a stream or the interrupt was high");
  check.expect(env.block_frames[0].size() == 1,
               "initial sweep: " + text(env.block_frames[0].size()) +
                   " frames on port 0, the cycle-0 raw record expected");
  if (!test.program_after_reset()) return false;
  test.copies_from_cycle = env.cycle;

  // traffic on every interface
  env.write(reg::kIrqMask, 0);
  for (int i = 0; i < 60; i++) {
    test.send_pair(test.random_trigger(-1, 3), 0, {}, {}, true, true, test.feeds_free() + 5);
  }
  for (int session : test.sessions) {
    env.peers[env.config.sessions[session].port]->send_data(session, Bytes(1200, 0x11));
  }
  for (int session : test.sessions) {
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, Bytes(900, 0x44)));
  }
  env.host_rx->ready_probability = 0.3;
  bool busy = env.run_until(
      [&] {
        return env.port_tx[0]->in_frame() && env.port_tx[1]->in_frame() && env.top->o_hrx_tvalid &&
               !env.host_tx->idle() && env.feeds[0]->next_free() > env.cycle;
      },
      30000, "every interface busy");
  check.expect(busy && env.top->o_irq, "interrupt not raised before the reset");

  // reset in mid-traffic, long enough for every line to finish its frame
  env.begin_reset();
  env.cancel_pending(env.cycle + 1);
  env.host_tx->reset();
  uint64_t end = env.cycle + 40;
  for (const auto& line : env.feeds) end = std::max(end, line->next_free() + 4);
  for (const auto& line : env.port_rx) end = std::max(end, line->next_free() + 4);
  ResetWatch mid;
  env.step();
  while (env.cycle < end) {
    mid.sample(env);
    env.step();
  }
  check.expect(!mid.saw_ready && !mid.saw_stream && !mid.saw_irq,
               "reset in traffic: a ready, a stream or the interrupt was high");
  for (int p = 0; p < gsk::kNumPorts; p++) test.frames_from_index[p] = env.block_frames[p].size();
  size_t port0_before = env.block_frames[0].size();
  check_sweep(test, "reset in traffic");
  check.expect(env.block_frames[0].size() == port0_before + 1,
               "reset in traffic: cycle-0 raw record not sent once on port 0");

  // checked traffic in the second life
  for (int p = 0; p < gsk::kNumPorts; p++) test.frames_from_index[p] = env.block_frames[p].size();
  test.host_records_from = env.host_rx->records.size();
  env.host_rx->ready_probability = 0.8;
  env.config.ip_ttl = 0x2A;
  if (!test.program_after_reset()) return false;
  test.copies_from_cycle = env.cycle;
  for (int i = 0; i < 30; i++) {
    test.send_pair(test.random_trigger(), 0, {}, {}, true, true, test.feeds_free() + 30);
  }
  test.min_orders = 30;
  test.check_pcaps = false;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

bool tc_timestamps(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.sent_reports = true;
  env.config.compact_reports = false;
  env.axil->ready_probability = 1.0;
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  NsClock clock(test.cycle0());
  auto traffic = [&](int count, int spacing) {
    for (int i = 0; i < count; i++) {
      gsk::Trigger trigger = test.random_trigger();
      if (i % 7 == 3) trigger.session_byte = 62;
      test.send_pair(trigger, static_cast<int>(env.random() % 5) - 2, {}, {}, true, true,
                     test.feeds_free() + spacing);
    }
  };

  // default counter from cycle 0
  traffic(20, 200);
  env.run(test.feeds_free() - env.cycle + 500);

  // a load just below the rollover of the low word, with another increment
  auto load = [&](uint64_t value, uint32_t increment) {
    check.expect(env.write(reg::kNsInc, increment) == reg::kOkay, "NS_INC write");
    check.expect(env.write(reg::kNsLo, static_cast<uint32_t>(value)) == reg::kOkay, "NS_LO write");
    int id = env.axil->post_write(reg::kNsHi, static_cast<uint32_t>(value >> 32));
    env.run_until([&] { return env.axil->done(id); }, 1000, "NS_HI write");
    clock.load(env.axil->result(id).cycle + 1, value, increment);
  };
  uint32_t increment = 0x40000001u;
  load(0x00000001FFFFE000ull, increment);
  uint64_t loaded_at = env.cycle;

  // NS_LO holds NS_HI for the next read
  uint64_t before = env.cycle;
  uint32_t low = env.read(reg::kNsLo);
  uint64_t after = env.cycle;
  uint32_t high = env.read(reg::kNsHi);
  uint64_t value = (static_cast<uint64_t>(high) << 32) | low;
  check.expect(value >= clock.at(before) && value <= clock.at(after),
               "NS_HI:NS_LO read " + text(value) + " outside " + text(clock.at(before)) + " to " +
                   text(clock.at(after)));

  // triggers that span the rollover, about 2,000 cycles from the load
  traffic(120, 20);
  env.run(test.feeds_free() - env.cycle + 500);
  check.expect(clock.at(env.cycle) > 0x200000000ull, "traffic did not reach the low-word rollover");
  uint64_t rollover_cycle = loaded_at;
  while (clock.at(rollover_cycle) < 0x200000000ull) rollover_cycle++;

  // compact reports carry the latency from the same two timestamps
  env.config.compact_reports = true;
  check.expect(env.write(reg::kCtrl, test.driver.ctrl_value()) == reg::kOkay, "CTRL write");
  traffic(20, 60);

  bool ok = settle(test);
  test.model();
  HostView view = collect_records(env, 0);
  check_reports(test, view, clock);

  size_t before_roll = 0;
  size_t after_roll = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    uint64_t start = test.dedup->copies()[commit.copy_index].start_cycle;
    if (start < loaded_at) continue;
    (start < rollover_cycle ? before_roll : after_roll)++;
  }
  std::printf("reports %zu, after the load %zu before and %zu after the rollover\n",
              view.full_reports, before_roll, after_roll);
  check.expect(before_roll > 5 && after_roll > 5, "triggers do not straddle the rollover");
  check.expect(view.full_reports + view.compact_reports == test.dedup->commits().size(),
               "reports " + text(view.full_reports + view.compact_reports) + " for " +
                   text(test.dedup->commits().size()) + " commits");
  check.expect(view.compact_reports > 10, "too few compact reports");
  return ok && check.failures.empty();
}


namespace {

// single good copies on alternate feeds, or pairs whose feed A copy turns
// bad at its last bytes after its order may have been issued
uint64_t offer_trigger(TopTest& test, int session, int tpl, bool bad_first, int& feed) {
  gsk::Trigger trigger = test.random_trigger(session, tpl);
  trigger.trail.clear();
  if (bad_first) {
    LineFault fault;
    fault.error_char_at = static_cast<int>(test.trigger_frame(0, trigger).size() - 7);
    test.send_pair(trigger, 2, fault, {}, true, true, test.env.cycle + 1);
  } else {
    test.send_one(feed, test.trigger_frame(feed, trigger), test.env.cycle + 1);
    feed ^= 1;
  }
  return trigger.id;
}

// triggers of one session reach the cap before any is retired as backlog,
// with the queue rebuilt from allocation cycles and order starts
void check_cap_rule(TopTest& test, const Outcomes& result, int session, int cap) {
  Env& env = test.env;
  struct Entry {
    uint64_t allocated;
    uint64_t left;
    gsk::Outcome outcome;
  };
  std::vector<Entry> entries;
  std::vector<WireSegment> orders = session_orders(env, session, false);
  for (const gsk::Commit& commit : test.dedup->commits()) {
    if (commit.session != session) continue;
    uint64_t allocated = UINT64_MAX;
    for (size_t i = 0; i < test.dedup->copies().size(); i++) {
      const gsk::CopyResult& copy = test.dedup->results()[i];
      if (copy.copy_class.trigger.id == commit.id && copy.copy_class.is_trigger) {
        allocated = std::min(allocated, test.dedup->copies()[i].header_cycle);
      }
    }
    gsk::Outcome outcome = result.outcome.at(commit.id);
    uint64_t left = allocated;
    auto report = result.view.reports.find(commit.id);
    if (report != result.view.reports.end()) left = report->second.front().cycle;
    if (outcome == gsk::Outcome::kSent && report != result.view.reports.end()) {
      for (const WireSegment& order : orders) {
        if (order.seq == report->second.front().report.seq) left = order.start_cycle;
      }
    }
    entries.push_back({allocated, left, outcome});
  }
  size_t backlog = 0;
  for (const Entry& entry : entries) {
    int queued = 0;
    for (const Entry& other : entries) {
      if (&other == &entry || other.outcome == gsk::Outcome::kBacklog) continue;
      if (other.allocated < entry.allocated && other.left > entry.allocated) queued++;
    }
    if (entry.outcome == gsk::Outcome::kBacklog) {
      backlog++;
      env.check.expect(queued >= cap - 1, "session " + text(session) + ": backlog at cycle " +
                                              text(entry.allocated) + " with " + text(queued) +
                                              " entries queued, cap " + text(cap));
    } else {
      env.check.expect(queued <= cap + 1, "session " + text(session) + ": queued at cycle " +
                                              text(entry.allocated) + " over the cap with " +
                                              text(queued) + " entries queued, cap " + text(cap));
    }
  }
  std::printf("session %d: %zu triggers, %zu retired as backlog, cap %d\n", session, entries.size(),
              backlog, cap);
}

size_t trigger_reports(Env& env) {
  size_t count = 0;
  for (const StreamRecord& record : env.host_rx->records) {
    int type = record.bytes.size() >= 4 ? record.bytes[3] >> 4 : 0;
    count += type == 4 || type == 5;
  }
  return count;
}

}  // namespace

bool tc_token_rate(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.watchdog_cycles = 3000000;
  struct Phase {
    int session;
    uint8_t rate;
    uint8_t burst;
    uint64_t cycles;
    uint64_t gap;
    bool bad_first;
    int tpl;
  };
  const Phase phases[] = {
      {test.sessions[0], 1, 1, 131072, 900, false, 0},
      {test.sessions[1], 255, 2, 20480, 12, false, 0},
      {test.sessions[2], 16, 1, 40960, 300, true, 3},
  };
  constexpr int kCap = 4;
  for (const Phase& phase : phases) {
    gsk::SessionConfig& session = env.config.sessions[phase.session];
    session.token_rate = phase.rate;
    session.token_burst = phase.burst;
    session.entry_cap = kCap;
  }
  if (!test.bring_up()) return false;
  test.allow_aborts = true;
  test.check_pcaps = false;
  Checker& check = env.check;

  size_t offered = 0;
  for (const Phase& phase : phases) {
    if (phase.bad_first) {
      env.config.speculation = true;
      env.write(reg::kCtrl, test.driver.ctrl_value());
    }
    uint32_t issues_before = env.read(reg::sched_counter(1));
    uint32_t rollbacks_before = env.read(reg::sched_counter(4));
    uint64_t start = env.cycle;
    uint64_t next = start;
    int feed = 0;
    while (env.cycle < start + phase.cycles) {
      if (env.cycle >= next && test.feeds_free() <= env.cycle + 4) {
        offer_trigger(test, phase.session, phase.tpl, phase.bad_first, feed);
        offered++;
        next += phase.gap;
      }
      env.step();
    }
    uint32_t issues = env.read(reg::sched_counter(1)) - issues_before;
    uint32_t rollbacks = env.read(reg::sched_counter(4)) - rollbacks_before;

    // a bucket emptied every period gains the rate in sixty-fourths of a
    // token or refills to the burst, whichever is less
    double periods = static_cast<double>(phase.cycles) / 64.0;
    double gain = std::min(phase.rate / 64.0, static_cast<double>(phase.burst));
    double low = phase.burst + (periods - 2) * gain - 1;
    double high = phase.burst + (periods + 1) * gain + 1;
    std::printf("session %d rate %u burst %u: %u issues in %llu cycles, %u rolled back, "
                "bucket allows "
                "%.1f to %.1f\n",
                phase.session, phase.rate, phase.burst, issues,
                static_cast<unsigned long long>(phase.cycles), rollbacks, low, high);
    check.expect(issues <= high, "session " + text(phase.session) + " at rate " + text(phase.rate) +
                                     " issued " + text(issues) + " orders, above the bucket");
    if (!phase.bad_first) {
      check.expect(issues >= low, "session " + text(phase.session) + " at rate " +
                                      text(phase.rate) + " issued " + text(issues) +
                                      " orders, below the bucket");
    }
    if (phase.bad_first) {
      check.expect(rollbacks > 0, "no speculative order was undone");
      env.config.speculation = false;
      env.write(reg::kCtrl, test.driver.ctrl_value());
    }
    // the session's queue empties at its own rate before the next phase
    env.run_until([&] { return trigger_reports(env) >= offered; }, 60000, "queue drained");
  }

  Outcomes result = finish_with(test, {gsk::Outcome::kBacklog});
  for (const Phase& phase : phases) check_cap_rule(test, result, phase.session, kCap);
  check_counter(env, reg::sched_counter(5), result.count[gsk::Outcome::kBacklog], "SST_BACKLOG");
  check.expect(test.scoreboard->orders_compared > 100, "too few orders compared");
  return check.failures.empty();
}


namespace {

uint64_t arrival_cycle(TopTest& test, const gsk::Commit& commit) {
  return test.dedup->copies()[commit.copy_index].start_cycle;
}

const gsk::Commit* find_commit(TopTest& test, uint64_t id) {
  for (const gsk::Commit& commit : test.dedup->commits()) {
    if (commit.id == id) return &commit;
  }
  return nullptr;
}

}  // namespace

bool tc_stale(Env& env) {
  TopTest test(env);
  test.default_config(6);
  int window_session = test.sessions[0];
  int token_session = test.sessions[1];
  int busy_session = test.sessions[2];
  int spec_session = test.sessions[3];
  int flood_session = test.sessions[4];
  env.config.sessions[window_session].snd_wnd_raw = 0;
  env.config.sessions[window_session].deadline = 3000;
  // a rate of 0 never refills, so the bucket holds its install burst only
  env.config.sessions[token_session].token_rate = 0;
  env.config.sessions[token_session].token_burst = 1;
  env.config.sessions[token_session].deadline = 2000;
  if (!test.bring_up()) return false;
  test.check_pcaps = false;
  test.allow_aborts = true;
  Checker& check = env.check;
  int window_port = env.config.sessions[window_session].port;

  auto single = [&](int session, int tpl, uint64_t earliest) {
    gsk::Trigger trigger = test.random_trigger(session, tpl);
    trigger.trail.clear();
    test.send_one(0, test.trigger_frame(0, trigger), earliest);
    return trigger.id;
  };

  // closed window and an empty bucket
  std::vector<uint64_t> window_ids;
  std::vector<uint64_t> token_ids;
  for (int i = 0; i < 4; i++) {
    window_ids.push_back(single(window_session, 1, test.feeds_free() + 150));
    token_ids.push_back(single(token_session, 1, test.feeds_free() + 150));
  }
  env.run(8000);
  env.peers[window_port]->set_window(window_session, 0xFFFF);
  env.config.sessions[window_session].snd_wnd_raw = 0xFFFF;
  env.run(400);
  std::vector<uint64_t> reopened = {single(window_session, 1, test.feeds_free() + 50),
                                    single(window_session, 2, test.feeds_free() + 50)};
  env.run(test.feeds_free() - env.cycle + 600);

  // time from a copy's start character to its order start on an idle port
  single(spec_session, 0, test.feeds_free() + 50);
  env.run(test.feeds_free() - env.cycle + 600);
  std::vector<WireSegment> probe_orders = session_orders(env, spec_session, false);
  if (probe_orders.empty()) {
    check.fail("no order for the latency probe");
    return false;
  }
  uint64_t idle_latency =
      probe_orders.back().start_cycle - env.sent_copies.back().frame.start_cycle;

  // a takeover copy after a speculative order was undone, calibrated on a
  // session without deadline
  env.config.speculation = true;
  env.write(reg::kCtrl, test.driver.ctrl_value());
  auto bad_first = [&](int session) {
    gsk::Trigger trigger = test.random_trigger(session, 0);
    trigger.trail.clear();
    LineFault fault;
    fault.error_char_at = static_cast<int>(test.trigger_frame(0, trigger).size() - 7);
    PairTiming pair = test.send_pair(trigger, 2, fault, {}, true, true, test.feeds_free() + 300);
    return std::make_pair(trigger.id, pair);
  };
  auto calibration = bad_first(spec_session);
  env.run(test.feeds_free() - env.cycle + 800);
  std::vector<WireSegment> calibrated = session_orders(env, spec_session, false);
  uint64_t takeover_latency = 0;
  if (!calibrated.empty()) {
    uint64_t arrival = std::min(env.sent_copies[calibration.second.index_a].frame.start_cycle,
                                env.sent_copies[calibration.second.index_b].frame.start_cycle);
    takeover_latency = calibrated.back().start_cycle - arrival;
  }
  // the first copy issues before its start-to-order latency has passed
  uint32_t deadline = static_cast<uint32_t>(idle_latency - 1);
  std::printf("order start after arrival: idle %llu cycles, takeover %llu cycles, deadline %u\n",
              static_cast<unsigned long long>(idle_latency),
              static_cast<unsigned long long>(takeover_latency), deadline);
  check.expect(takeover_latency > idle_latency + 4, "takeover not slower than a first copy");
  int late_session = 43;
  env.config.sessions[late_session] = test.session_defaults(late_session, 1);
  env.config.sessions[late_session].deadline = deadline;
  test.sessions.push_back(late_session);
  if (!test.driver.install_session(late_session)) return false;
  uint32_t rollbacks_before = env.read(reg::sched_counter(4));
  std::vector<uint64_t> takeover_ids;
  for (int i = 0; i < 6; i++) takeover_ids.push_back(bad_first(late_session).first);
  env.run(test.feeds_free() - env.cycle + 800);
  uint32_t rollbacks = env.read(reg::sched_counter(4)) - rollbacks_before;
  check.expect(rollbacks >= takeover_ids.size(),
               "only " + text(rollbacks) + " speculative issues undone for " +
                   text(takeover_ids.size()) + " bad first copies");
  env.config.speculation = false;
  env.write(reg::kCtrl, test.driver.ctrl_value());

  // a busy port: long orders of another session, short deadline on the victim
  env.config.sessions[busy_session].deadline = 0;
  int busy_port = env.config.sessions[busy_session].port;
  check.expect(env.config.sessions[flood_session].port == busy_port, "flood on the wrong port");
  int victim = 50;
  env.config.sessions[victim] = test.session_defaults(victim, busy_port);
  env.config.sessions[victim].deadline = static_cast<uint32_t>(idle_latency + 12);
  test.sessions.push_back(victim);
  if (!test.driver.install_session(victim)) return false;
  std::vector<uint64_t> victim_ids;
  for (int i = 0; i < 40; i++) {
    gsk::Trigger flood = test.random_trigger(flood_session, 3);
    test.send_one(1, test.trigger_frame(1, flood), test.feeds_free());
    if (i % 2 == 1) victim_ids.push_back(single(victim, 0, env.feeds[1]->next_free() - 10));
  }

  Outcomes result = finish_with(test, {gsk::Outcome::kStale});

  // every trigger of a session with a deadline is sent in time or retired late
  size_t stale = 0;
  uint64_t worst_margin = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    const gsk::SessionConfig& session = env.config.sessions[commit.session];
    gsk::Outcome outcome = result.outcome[commit.id];
    stale += outcome == gsk::Outcome::kStale;
    if (session.deadline == 0) {
      check.expect(outcome != gsk::Outcome::kStale, "stale outcome on a session without deadline");
      continue;
    }
    uint64_t arrival = arrival_cycle(test, commit);
    auto report = result.view.reports.find(commit.id);
    if (report == result.view.reports.end()) continue;
    const ReportSeen& seen = report->second.front();
    if (outcome == gsk::Outcome::kSent) {
      for (const WireSegment& order : session_orders(env, commit.session, false)) {
        if (order.seq != seen.report.seq) continue;
        uint64_t waited = order.start_cycle - arrival;
        if (waited > session.deadline) {
          worst_margin = std::max(worst_margin, waited - session.deadline);
        }
        check.expect(waited <= session.deadline + idle_latency,
                     "session " + text(commit.session) + ": order started " + text(waited) +
                         " cycles after its trigger, deadline " + text(session.deadline));
      }
    } else if (outcome == gsk::Outcome::kStale) {
      check.expect(seen.cycle >= arrival + session.deadline,
                   "session " + text(commit.session) + ": stale report " +
                       text(seen.cycle - arrival) + " cycles after arrival, deadline " +
                       text(session.deadline));
      check.expect(seen.report.order_ns >=
                       gsk::counter_ns(arrival - test.cycle0() + session.deadline),
                   "session " + text(commit.session) + ": stale decision time before the deadline");
    }
  }
  auto expect_outcome = [&](uint64_t id, gsk::Outcome wanted, const std::string& what) {
    auto found = result.outcome.find(id);
    check.expect(found != result.outcome.end() && found->second == wanted,
                 what + ": outcome " +
                     std::string(found == result.outcome.end() ? "none"
                                                               : gsk::outcome_name(found->second)) +
                     ", expected " + gsk::outcome_name(wanted));
  };
  for (uint64_t id : window_ids) expect_outcome(id, gsk::Outcome::kStale, "behind a closed window");
  for (uint64_t id : reopened) expect_outcome(id, gsk::Outcome::kSent, "after the window opened");
  expect_outcome(token_ids[0], gsk::Outcome::kSent, "first trigger of a full bucket");
  for (size_t i = 1; i < token_ids.size(); i++) {
    expect_outcome(token_ids[i], gsk::Outcome::kStale, "trigger behind an empty bucket");
  }
  for (uint64_t id : takeover_ids) {
    expect_outcome(id, gsk::Outcome::kStale, "takeover past its deadline");
  }
  size_t victims_stale = 0;
  size_t victims_sent = 0;
  for (uint64_t id : victim_ids) {
    victims_stale += result.outcome[id] == gsk::Outcome::kStale;
    victims_sent += result.outcome[id] == gsk::Outcome::kSent;
  }
  std::printf("busy port: %zu victims sent, %zu stale, worst lateness past a deadline %llu "
              "cycles\n",
              victims_sent, victims_stale, static_cast<unsigned long long>(worst_margin));
  check.expect(victims_stale > 0, "no trigger went stale behind a busy port");
  check_counter(env, reg::sched_counter(6), stale, "SST_STALE");
  return check.failures.empty();
}


bool tc_cap_throttled_session(Env& env) {
  TopTest test(env);
  test.default_config(6);
  env.watchdog_cycles = 3000000;
  constexpr int kCap = 4;
  int closed[gsk::kNumPorts] = {test.sessions[0], test.sessions[1]};
  int throttled = test.sessions[2];
  int healthy[gsk::kNumPorts] = {test.sessions[4], test.sessions[5]};
  for (int session : closed) {
    env.config.sessions[session].snd_wnd_raw = 0;
    env.config.sessions[session].entry_cap = kCap;
  }
  env.config.sessions[throttled].token_rate = 1;
  env.config.sessions[throttled].token_burst = 1;
  env.config.sessions[throttled].entry_cap = kCap;
  if (!test.bring_up()) return false;
  test.check_pcaps = false;
  Checker& check = env.check;
  env.write(reg::kIrqStatus, 0xFF);

  // pairs at line rate, five of every six for the stuck sessions
  std::map<int, std::vector<uint64_t>> ids;
  const int pattern[] = {throttled, closed[0], throttled, closed[1], throttled, healthy[0],
                         throttled, closed[1], throttled, closed[0], throttled, healthy[1]};
  for (int i = 0; i < 900; i++) {
    int session = pattern[i % 12];
    gsk::Trigger trigger = test.random_trigger(session, 0);
    trigger.trail.clear();
    test.send_pair(trigger, static_cast<int>(env.random() % 3));
    ids[session].push_back(trigger.id);
  }
  env.run(test.feeds_free() - env.cycle + 2000);
  uint32_t overload_irq = env.read(reg::kIrqStatus) & (1u << 5);

  // later copies of backlogged IDs are known to the block
  std::vector<uint64_t> repeated(ids[closed[0]].begin() + kCap, ids[closed[0]].begin() + kCap + 5);
  size_t copies_before = env.sent_copies.size();
  for (uint64_t id : repeated) {
    gsk::Trigger trigger = test.random_trigger(closed[0], 0);
    trigger.id = id;
    trigger.trail.clear();
    trigger.patch_count = 0;
    test.send_one(0, test.trigger_frame(0, trigger), test.feeds_free() + 100);
  }
  size_t queued_on_closed = 2 * kCap;
  env.run_until([&] { return trigger_reports(env) + queued_on_closed >= 900; }, 40000,
                "every trigger but the closed sessions' queues reported");
  env.run(1000);
  size_t reports_before_remove = trigger_reports(env);

  // the closed sessions give their queued entries back on removal
  for (int session : closed) {
    check.expect(test.driver.session_command(session, 1) == reg::kOkay, "remove refused");
    env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                  "remove completing");
  }
  Outcomes result = finish_with(test, {gsk::Outcome::kBacklog, gsk::Outcome::kRemoved});

  for (int session : closed) {
    const std::vector<uint64_t>& list = ids[session];
    for (size_t i = 0; i < list.size(); i++) {
      gsk::Outcome wanted = i < kCap ? gsk::Outcome::kRemoved : gsk::Outcome::kBacklog;
      gsk::Outcome seen = result.outcome[list[i]];
      check.expect(seen == wanted, "closed session " + text(session) + " trigger " + text(i) +
                                       ": " + gsk::outcome_name(seen) + ", expected " +
                                       gsk::outcome_name(wanted));
    }
    size_t removed_events = 0;
    for (const auto& [source, record] : result.view.events) {
      removed_events += source == session &&
                        (record.word(0) & 7) == static_cast<uint32_t>(gsk::SessionEvent::kRemoved);
    }
    check.expect(removed_events == 1, "session " + text(session) + ": " + text(removed_events) +
                                          " SEV_REMOVED events");
  }
  check_cap_rule(test, result, throttled, kCap);
  for (int session : healthy) {
    uint64_t worst = 0;
    for (uint64_t id : ids[session]) {
      check.expect(result.outcome[id] == gsk::Outcome::kSent,
                   "healthy session " + text(session) + ": outcome " +
                       gsk::outcome_name(result.outcome[id]));
      const gsk::Commit* commit = find_commit(test, id);
      auto report = result.view.reports.find(id);
      if (!commit || report == result.view.reports.end()) continue;
      for (const WireSegment& order : session_orders(env, session, false)) {
        if (order.seq == report->second.front().report.seq) {
          worst = std::max(worst, order.start_cycle - arrival_cycle(test, *commit));
        }
      }
    }
    std::printf("healthy session %d: %zu orders, worst start %llu cycles after arrival\n", session,
                ids[session].size(), static_cast<unsigned long long>(worst));
    check.expect(worst < 400, "healthy session " + text(session) + " waited " + text(worst) +
                                  " cycles for an order");
  }
  for (uint64_t id : repeated) {
    check.expect(result.view.reports[id].size() == 1, "backlogged ID repeated gave " +
                                                          text(result.view.reports[id].size()) +
                                                          " reports");
  }
  check.expect(env.sent_copies.size() > copies_before, "no repeated copies sent");
  check.expect(trigger_reports(env) > reports_before_remove, "removal retired nothing");
  check.expect(result.count[gsk::Outcome::kOverload] == 0, "overload reports under caps");
  check_counter(env, reg::dedup_counter(reg::kDedupOverload), 0, "DST_OVERLOAD");
  check.expect(overload_irq == 0, "IRQ_STATUS.OVERLOAD set under caps");
  check_counter(env, reg::sched_counter(5), result.count[gsk::Outcome::kBacklog], "SST_BACKLOG");
  check_counter(env, reg::dedup_counter(10),
                result.count[gsk::Outcome::kBacklog] + result.count[gsk::Outcome::kRemoved],
                "DST_RETIRE");
  return check.failures.empty();
}


bool tc_host_report_line_rate(Env& env) {
  TopTest test(env);
  test.default_config(8);
  env.config.sent_reports = true;
  env.config.compact_reports = true;
  env.watchdog_cycles = 3000000;
  if (!test.bring_up()) return false;
  test.check_pcaps = false;
  Checker& check = env.check;
  constexpr int kUnknownSession = 62;
  std::vector<int> live(test.sessions.begin(), test.sessions.begin() + 6);
  int removed[2] = {test.sessions[6], test.sessions[7]};

  // both feeds at line rate, one trigger in ten for no session, and a patch
  // that makes every order payload unique
  auto schedule = [&](int count, int extra_session) {
    for (int i = 0; i < count; i++) {
      int session = live[env.random() % live.size()];
      if (extra_session >= 0 && i % 7 == 3) session = extra_session;
      gsk::Trigger trigger = test.random_trigger(session, 1);
      trigger.trail.clear();
      trigger.patch_count = 1;
      if (i % 10 == 9) trigger.session_byte = kUnknownSession;
      test.send_pair(trigger, 0);
    }
  };
  auto run_to_feeds_end = [&](uint64_t margin) {
    uint64_t end = test.feeds_free() + margin;
    env.run(end > env.cycle ? end - env.cycle : 0);
  };
  auto remove = [&](int session) {
    check.expect(test.driver.session_command(session, 1) == reg::kOkay, "remove refused");
  };

  // a slow host
  env.host_rx->ready_probability = 0.1;
  schedule(600, removed[0]);
  run_to_feeds_end(0);
  schedule(900, -1);
  env.run(2000);
  remove(removed[0]);
  run_to_feeds_end(3000);
  // abort reports can be dropped like sent reports, but only for frames aborted on the wire
  auto wire_aborts = [&] {
    return env.read(reg::port_tx_counter(0, 6)) + env.read(reg::port_tx_counter(1, 6));
  };
  uint32_t drop_sent_slow = env.read(reg::host_counter(1));
  uint32_t drop_abort_slow = env.read(reg::host_counter(2));
  uint32_t aborts_slow = wire_aborts();
  uint32_t irq_slow = env.read(reg::kIrqStatus);
  uint32_t overload_slow = env.read(reg::dedup_counter(reg::kDedupOverload));
  uint64_t stop_cycle = env.cycle;
  std::printf("slow host: sent-report drops %u, abort-report drops %u of %u aborts, overloads %u, "
              "IRQ_STATUS 0x%x\n",
              drop_sent_slow, drop_abort_slow, aborts_slow, overload_slow, irq_slow);
  check.expect(drop_abort_slow <= aborts_slow, "HST_RX_DROP_ABORT " + text(drop_abort_slow) +
                                                   " for " + text(aborts_slow) + " aborted frames");
  check.expect(overload_slow == 0, "DST_OVERLOAD " + text(overload_slow) +
                                       " while the host drains slowly");
  check.expect(drop_sent_slow > 0, "a host at one beat in ten dropped no sent report");
  check.expect(((irq_slow >> 3) & 1) == (drop_sent_slow + drop_abort_slow > 0 ? 1u : 0u),
               "IRQ_STATUS.HRX_DROP does not follow the drops");

  // the host stops for good while the feeds go on
  env.host_rx->stalled = true;
  schedule(600, removed[1]);
  run_to_feeds_end(0);
  schedule(900, -1);
  env.run(2000);
  remove(removed[1]);
  run_to_feeds_end(3000);
  uint32_t overload = env.read(reg::dedup_counter(reg::kDedupOverload));
  uint32_t irq_stopped = env.read(reg::kIrqStatus);
  std::printf("stopped host: %u overloads, IRQ_STATUS 0x%x\n", overload, irq_stopped);
  check.expect(((irq_stopped >> 5) & 1) == (overload > 0 ? 1u : 0u),
               "IRQ_STATUS.OVERLOAD does not follow DST_OVERLOAD");

  // then it drains what the block kept, and every trigger is accounted for
  env.host_rx->stalled = false;
  env.host_rx->ready_probability = 1.0;
  settle(test);
  test.model();
  std::map<int, std::set<Bytes>> on_wire;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (const ReceivedFrame& frame : env.block_frames[p]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (frame.error_char || !parsed.is_tcp || parsed.packet.payload.empty()) continue;
      on_wire[parsed.packet.tcp.source_port - 40000].insert(parsed.packet.payload);
    }
  }
  HostView early = collect_records(env, 0);
  // An overloaded copy leaves its ID unknown, so the other feed's copy can
  // still be sent when an entry has come free by then.
  auto overloaded = [&](const gsk::Commit& commit) {
    auto report = early.reports.find(commit.id);
    if (report != early.reports.end()) {
      bool overloads_only =
          std::all_of(report->second.begin(), report->second.end(), overload_report);
      if (overloads_only && commit.outcome == gsk::Outcome::kSent &&
          on_wire[commit.session].count(commit.payload) != 0) {
        return false;
      }
      return overloads_only;
    }
    if (commit.outcome == gsk::Outcome::kSent) {
      return on_wire[commit.session].count(commit.payload) == 0;
    }
    return arrival_cycle(test, commit) >= stop_cycle && overload > 0;
  };
  Outcomes result =
      finish_with(test, {gsk::Outcome::kRemoved, gsk::Outcome::kBacklog}, nullptr, true, overloaded);

  // While the host is stopped, unsent retires keep their entries and the live
  // sessions go on sending, so the entry reserve can retire a later trigger
  // as backlog. Its report stands only for a trigger that arrived after the
  // stop.
  size_t backlog = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    if (result.outcome[commit.id] != gsk::Outcome::kBacklog) continue;
    backlog++;
    uint64_t arrival = arrival_cycle(test, commit);
    check.expect(arrival >= stop_cycle, "backlog report for a trigger that arrived at cycle " +
                                            text(arrival) + ", before the host stopped at " +
                                            text(stop_cycle));
  }
  std::printf("backlog retirements after the host stopped: %zu\n", backlog);

  size_t unsent = 0;
  size_t sent = 0;
  size_t without_trace = 0;
  for (const auto& [id, outcome] : result.outcome) {
    if (outcome == gsk::Outcome::kOverload) {
      without_trace += !result.view.reports.count(id);
      continue;
    }
    (outcome == gsk::Outcome::kSent ? sent : unsent)++;
  }
  size_t events = 0;
  for (const auto& [source, record] : result.view.events) {
    events += (record.word(0) & 7) == static_cast<uint32_t>(gsk::SessionEvent::kRemoved);
    check.expect(source == removed[0] || source == removed[1],
                 "session event for session " + text(source));
  }
  size_t overload_reports = 0;
  for (const auto& [id, list] : result.view.reports) {
    for (const ReportSeen& seen : list) {
      overload_reports += !seen.report.compact && seen.report.outcome == gsk::Outcome::kOverload;
    }
  }
  uint32_t drop_sent = env.read(reg::host_counter(1));
  uint32_t drop_abort = env.read(reg::host_counter(2));
  uint32_t aborts = wire_aborts();
  uint32_t records = env.read(reg::host_counter(0));
  std::printf("unsent %zu (missing %zu), sent %zu (reports %zu, missing %zu), events %zu, overload "
              "reports %zu of %u, IDs without trace %zu, drops sent %u abort %u of %u\n",
              unsent, result.missing.unsent, sent, result.view.compact_reports, result.missing.sent,
              events, overload_reports, overload, without_trace, drop_sent, drop_abort, aborts);
  check.expect(result.missing.unsent == 0 && events == 2,
               text(result.missing.unsent) + " unsent reports and " + text(2 - events) +
                   " session events lost");
  check.expect(drop_abort <= aborts, "HST_RX_DROP_ABORT " + text(drop_abort) + " for " +
                                         text(aborts) + " aborted frames");
  check.expect(result.view.compact_reports + drop_sent == sent,
               "sent reports " + text(result.view.compact_reports) + " and HST_RX_DROP_SENT " +
                   text(drop_sent) + " for " + text(sent) + " orders");
  check.expect(overload_reports <= overload && without_trace <= overload - overload_reports,
               text(without_trace) + " IDs left no order and no report, with " +
                   text(overload - overload_reports) + " overload reports undelivered");
  check.expect(records == env.host_rx->records.size(),
               "HST_RX_RECORDS " + text(records) + ", host got " +
                   text(env.host_rx->records.size()));
  return check.failures.empty();
}


bool tc_pure_ack_count(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  Checker& check = env.check;

  // peer data lands around the moment an order of the same session issues,
  // in every other round while a long order of another session holds the port
  for (int round = 0; round < 240; round++) {
    int index = round % static_cast<int>(test.sessions.size());
    int session = test.sessions[index];
    int other = test.sessions[(index + 2) % test.sessions.size()];
    int port = env.config.sessions[session].port;
    gsk::Trigger trigger = test.random_trigger(session, static_cast<int>(env.random() % 2));
    Bytes data(16 + env.random() % 40, static_cast<uint8_t>(round));
    if (round % 2 == 1) {
      // the pure ACK is offered first, then the order, both behind the long frame
      uint64_t start = test.feeds_free() + 10;
      test.send_one(0, test.trigger_frame(0, test.random_trigger(other, 3)), start);
      env.run(start + 30 + env.random() % 16 - env.cycle);
      env.peers[port]->send_data(session, data);
      test.send_pair(trigger, 0, {}, {}, true, true, env.cycle + env.random() % 24);
    } else {
      test.send_pair(trigger, 0, {}, {}, true, true, env.cycle + 1);
      env.run(env.random() % 64);
      env.peers[port]->send_data(session, data);
    }
    env.run(200 + env.random() % 100);
  }
  test.min_orders = 360;
  bool ok = test.finish();

  // a pure ACK repeats an acknowledgment when a data segment of its session
  // carried the same value before it
  size_t repeats = 0;
  size_t pure_acks[gsk::kNumPorts] = {0, 0};
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::map<int, uint32_t> carried;
    std::map<std::pair<int, uint32_t>, int> seen;
    for (const WireSegment& segment : wire_segments(env, p)) {
      if (segment.aborted || segment.session < 0) continue;
      if (segment.payload > 0) {
        carried[segment.session] = segment.ack;
        continue;
      }
      if (segment.flags != gsk::kTcpAck) continue;
      pure_acks[p]++;
      auto last = carried.find(segment.session);
      if (last == carried.end() || last->second != segment.ack) continue;
      repeats++;
      int& count = seen[{segment.session, segment.ack}];
      count++;
      check.expect(count <= 1, "session " + text(segment.session) + ": acknowledgment " +
                                   text(segment.ack) + " repeated by " + text(count) +
                                   " pure ACKs after a data segment carried it");
    }
    check_counter(env, reg::port_tx_counter(p, 4), pure_acks[p], "TST_ACKS of port " + text(p));
  }
  std::printf("pure ACKs %zu and %zu, %zu repeat an acknowledgment a data segment carried\n",
              pure_acks[0], pure_acks[1], repeats);
  check.expect(pure_acks[0] + pure_acks[1] > 20, "too few pure ACKs to judge");
  check_counter(env, reg::tcp_tx_counter(6), pure_acks[0] + pure_acks[1], "CST_PURE_ACK");
  return ok && check.failures.empty();
}


namespace {

Bytes refresh_fcs(Bytes frame) {
  frame.resize(frame.size() - 4);
  uint32_t fcs = gsk::crc32(frame);
  for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(fcs >> (8 * i)));
  return frame;
}

Bytes padded_wire(Bytes frame) {
  if (frame.size() < 60) frame.resize(60, 0);
  uint32_t crc = gsk::crc32(frame);
  for (int i = 0; i < 4; i++) frame.push_back(static_cast<uint8_t>(crc >> (8 * i)));
  return frame;
}

struct Expected {
  std::string name;
  uint32_t address;
  uint64_t value;
};

}  // namespace

bool tc_counters(Env& env) {
  TopTest test(env);
  test.default_config(4);
  env.config.raw_forward[0] = true;
  constexpr int kDisabledTemplate = 4;
  constexpr int kUnknownSession = 62;
  env.config.templates[kDisabledTemplate].enabled = false;
  if (!test.bring_up()) return false;
  test.check_pcaps = false;
  Checker& check = env.check;

  // refused template accesses
  int enabled = test.templates[1];
  uint32_t descriptor = reg::template_descriptor(enabled);
  check.expect(env.write(reg::template_byte_word(enabled, 0), 0) == reg::kSlaveError,
               "template write");
  check.expect(env.write(descriptor + reg::kTemplateLength, 9) == reg::kSlaveError,
               "TPL_LEN write");
  check.expect(env.write(descriptor + reg::kTemplateControl, 1) == reg::kSlaveError,
               "second enable");
  constexpr int kRefused = 3;

  // trigger pairs of every outcome, bad copies, late copies
  auto slot = [&] { return test.feeds_free() + 60; };
  int pairs = 0;
  for (int i = 0; i < 40; i++, pairs++) {
    test.send_pair(test.random_trigger(-1, i % 4), static_cast<int>(env.random() % 3), {}, {}, true,
                   true, slot());
  }
  for (int i = 0; i < 5; i++, pairs++) {
    gsk::Trigger trigger = test.random_trigger();
    trigger.session_byte = kUnknownSession;
    test.send_pair(trigger, 1, {}, {}, true, true, slot());
  }
  for (int i = 0; i < 4; i++, pairs++) {
    test.send_pair(test.random_trigger(-1, kDisabledTemplate), 1, {}, {}, true, true, slot());
  }
  for (int i = 0; i < 4; i++, pairs++) {
    gsk::Trigger trigger = test.random_trigger(-1, 0);
    trigger.reserved = 1;
    test.send_pair(trigger, 1, {}, {}, true, true, slot());
  }
  int takeovers = 0;
  for (int i = 0; i < 4; i++, pairs++, takeovers++) {
    gsk::Trigger trigger = test.random_trigger(-1, 1);
    Bytes frame_a = test.trigger_frame(0, trigger);
    frame_a[frame_a.size() - 2] ^= 0x10;
    uint64_t start = slot();
    test.send_one(0, frame_a, start);
    test.send_one(1, test.trigger_frame(1, trigger), start + 2);
  }
  // the standby copy takes over here too, and fails in turn
  for (int i = 0; i < 3; i++, pairs++, takeovers++) {
    gsk::Trigger trigger = test.random_trigger(-1, 1);
    Bytes frame_a = test.trigger_frame(0, trigger);
    frame_a[frame_a.size() - 2] ^= 0x10;
    LineFault fault;
    Bytes frame_b = test.trigger_frame(1, trigger);
    fault.error_char_at = static_cast<int>(frame_b.size() - 7);
    uint64_t start = slot();
    test.send_one(0, frame_a, start);
    test.send_one(1, frame_b, start + 2, fault);
  }
  for (int i = 0; i < 2; i++) {
    gsk::Trigger trigger = test.random_trigger(-1, 2);
    Bytes frame_a = test.trigger_frame(0, trigger);
    size_t udp = gsk::parse_frame(frame_a).l4_offset;
    frame_a[udp + 6] ^= 0x01;
    if (frame_a[udp + 6] == 0 && frame_a[udp + 7] == 0) frame_a[udp + 7] = 1;
    test.send_one(0, refresh_fcs(frame_a), slot());
    test.send_one(1, test.trigger_frame(1, trigger), env.feeds[0]->next_free() + 700);
  }
  constexpr int kSameFeed = 3;
  for (int i = 0; i < kSameFeed; i++, pairs++) {
    gsk::Trigger trigger = test.random_trigger(-1, 2);
    uint64_t start = slot();
    test.send_one(0, test.trigger_frame(0, trigger), start);
    test.send_one(0, test.trigger_frame(0, trigger), start + 2);
    test.send_one(1, test.trigger_frame(1, trigger), start + 3);
  }
  constexpr int kLate = 5;
  for (int i = 0; i < kLate; i++) {
    gsk::Trigger trigger = test.random_trigger(-1, 0);
    test.send_one(0, test.trigger_frame(0, trigger), slot());
    test.send_one(1, test.trigger_frame(1, trigger), env.feeds[0]->next_free() + 1500);
  }

  // frames that are not triggers: no group on both feeds, an untagged frame
  // on feed B, a wrong IPv4 header checksum on feed B
  std::map<size_t, std::string> kinds;
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    for (int i = 0; i < 3 - f; i++) {
      gsk::Packet packet;
      uint32_t group = 0xEF0100F0u + static_cast<uint32_t>(i);
      packet.eth.destination = gsk::multicast_mac(group);
      packet.eth.source = gsk::mac_from_u64(0x0A0000F00000ull + f);
      packet.eth.vlan = env.config.feed_vlan[f].tag_required;
      packet.eth.tci = env.config.feed_vlan[f].vlan_id;
      packet.ip.source = 0x0A090901u + f;
      packet.ip.destination = group;
      packet.ip.protocol = gsk::kProtocolUdp;
      packet.ip.flags_fragment = 0;
      packet.udp.source_port = 5000;
      packet.udp.destination_port = 31000;
      packet.payload = Bytes(40 + i, 0x61);
      kinds[static_cast<size_t>(test.send_one(f, gsk::build_frame(packet), slot()))] = "no group";
    }
  }
  for (int i = 0; i < 2; i++) {
    Bytes untagged = test.trigger_frame(0, test.random_trigger());
    kinds[static_cast<size_t>(test.send_one(1, untagged, slot()))] = "vlan";
    Bytes frame = test.trigger_frame(1, test.random_trigger());
    size_t ip = gsk::parse_frame(frame).l4_offset - 20;
    frame[ip + 10] ^= 0x5A;
    kinds[static_cast<size_t>(test.send_one(1, refresh_fcs(frame), slot()))] = "ip checksum";
  }
  env.run(test.feeds_free() - env.cycle + 2000);

  // order ports: peer data, then frames to drop or forward
  size_t data_segments[gsk::kNumPorts] = {0, 0};
  for (int session : test.sessions) {
    int port = env.config.sessions[session].port;
    for (int i = 0; i < 2; i++) {
      env.peers[port]->send_data(session, Bytes(100 + 10 * i, static_cast<uint8_t>(session)));
      data_segments[port]++;
      env.run(300);
    }
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    ExchangePeer& peer = *env.peers[p];
    int session = -1;
    for (int s : test.sessions) {
      if (env.config.sessions[s].port == p && session < 0) session = s;
    }
    gsk::Packet base = peer.packet_for(session);
    base.tcp.flags = gsk::kTcpAck;
    base.tcp.ack = env.config.sessions[session].snd_nxt;
    base.tcp.seq = env.config.sessions[session].rcv_nxt;
    base.payload = Bytes(11, 0x3C);
    gsk::Packet unknown = base;
    unknown.tcp.destination_port ^= 0x0100;
    peer.send_frame(gsk::build_frame(unknown));
    gsk::Packet udp = base;
    udp.ip.protocol = gsk::kProtocolUdp;
    udp.udp.source_port = 1111;
    udp.udp.destination_port = 2222;
    peer.send_frame(gsk::build_frame(udp));
    gsk::Packet foreign = base;
    foreign.eth.destination[5] ^= 0x40;
    peer.send_frame(gsk::build_frame(foreign));
    Bytes bad_fcs = gsk::build_frame(unknown);
    bad_fcs.back() ^= 0xFF;
    peer.send_frame(bad_fcs);
    Bytes bad_tcp = gsk::build_frame(unknown);
    bad_tcp[gsk::parse_frame(bad_tcp).l4_offset + 16] ^= 0x01;
    peer.send_frame(refresh_fcs(bad_tcp));
    Bytes bad_ip = gsk::build_frame(unknown);
    bad_ip[gsk::parse_frame(bad_ip).l4_offset - 10] ^= 0x01;
    peer.send_frame(refresh_fcs(bad_ip));
    env.run(2000);

    // an acknowledgment below snd_una, and data beyond rcv_nxt
    const PeerSession& state = peer.sessions[session];
    gsk::TcpFields old_ack;
    old_ack.seq = state.snd_nxt;
    old_ack.ack = env.read(reg::session_word(session, 1)) - 100;
    old_ack.window = state.window_raw;
    peer.send_segment(session, old_ack, {});
    gsk::TcpFields ahead = old_ack;
    ahead.seq = state.snd_nxt + 1000;
    ahead.ack = env.read(reg::session_word(session, 1));
    peer.send_segment(session, ahead, Bytes(20, 0x2D));
    env.run(2000);
  }

  // SYN, FIN and RST, each on a session of its own without triggers
  const int closing[3] = {40, 41, 42};
  const uint8_t closing_flags[3] = {gsk::kTcpSyn, gsk::kTcpAck | gsk::kTcpFin, gsk::kTcpRst};
  const gsk::SessionEvent closing_events[3] = {gsk::SessionEvent::kSyn, gsk::SessionEvent::kFin,
                                               gsk::SessionEvent::kRst};
  uint64_t closing_on[gsk::kNumPorts][3] = {};
  for (int i = 0; i < 3; i++) {
    int session = closing[i];
    int port = i % gsk::kNumPorts;
    env.config.sessions[session] = test.session_defaults(session, port);
    if (!test.driver.install_session(session)) return false;
    PeerSession& state = env.peers[port]->sessions[session];
    gsk::TcpFields tcp;
    tcp.seq = state.snd_nxt;
    tcp.ack = env.config.sessions[session].snd_nxt;
    tcp.flags = closing_flags[i];
    tcp.window = state.window_raw;
    env.peers[port]->send_segment(session, tcp, {});
    if (closing_flags[i] & gsk::kTcpFin) state.snd_nxt++;
    test.expected_events[session].push_back({static_cast<int>(closing_events[i]), 0});
    closing_on[port][i]++;
    env.run(1500);
  }

  // host transmit: good records and one refusal of each kind
  for (int p = 0; p < gsk::kNumPorts; p++) {
    Bytes raw(70 + p, static_cast<uint8_t>(0x70 + p));
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, p, raw));
    test.raw_from_host[p].push_back(padded_wire(raw));
    env.run_until([&] { return env.host_tx->idle(); }, 5000, "raw record");
  }
  for (int i = 0; i < 3; i++) {
    int session = test.sessions[i];
    Bytes payload(30 + i, static_cast<uint8_t>(i));
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, payload));
    env.run_until([&] { return env.host_tx->idle(); }, 5000, "payload record");
    test.host_segments.push_back({session, payload, env.host_tx->accept_cycles.back()});
    env.run(600);
  }
  Bytes body(20, 0x33);
  Bytes bad_type = gsk::encode_record(gsk::RecordType::kAbort, 0, body);
  Bytes bad_length = gsk::encode_record(gsk::RecordType::kRawPort, 0, body);
  bad_length[0] = static_cast<uint8_t>(bad_length[0] + 4);
  Bytes bad_keep = gsk::encode_record(gsk::RecordType::kRawPort, 1, body);
  Bytes bad_session = gsk::encode_record(gsk::RecordType::kPayload, kUnknownSession, body);
  env.host_tx->send(bad_type);
  env.host_tx->send(bad_length);
  env.host_tx->send_with_keep(bad_keep, 2, 0x7);
  env.host_tx->send(bad_session);
  env.run_until([&] { return env.host_tx->idle(); }, 5000, "refused records");

  test.min_orders = 40;
  bool ok = test.finish();
  gsk::DedupModel& model = *test.dedup;
  Scoreboard& board = *test.scoreboard;

  // feed counters from the model's view of every copy
  uint64_t feed[gsk::kNumFeeds][reg::kFeedCounters] = {};
  uint64_t headers = 0;
  for (size_t i = 0; i < model.copies().size(); i++) {
    const gsk::FeedCopy& copy = model.copies()[i];
    const gsk::CopyClass& cls = model.results()[i].copy_class;
    uint64_t* count = feed[copy.feed];
    count[0]++;
    if (cls.is_trigger) {
      headers++;
      count[1]++;
      if (cls.malformed) count[15]++;
      if (!cls.good) count[19]++;
      if (cls.reason == gsk::VerdictReason::kFcs) count[3]++;
      if (cls.reason == gsk::VerdictReason::kErrorChar) count[4]++;
      if (cls.reason == gsk::VerdictReason::kUdpChecksum) count[12]++;
      continue;
    }
    const std::string& kind = kinds[i];
    if (kind == "no group") count[14]++;
    if (kind == "vlan") count[8]++;
    if (kind == "ip checksum") count[10]++;
    count[2]++;
    if (kind == "no group" && env.config.raw_forward[copy.feed]) count[16]++;
  }

  size_t unsent = 0;
  size_t sent = 0;
  std::map<gsk::Outcome, size_t> outcomes;
  for (const gsk::Commit& commit : model.commits()) {
    outcomes[commit.outcome]++;
    (commit.outcome == gsk::Outcome::kSent ? sent : unsent)++;
  }
  size_t entries = model.commits().size() + model.entries_without_outcome();
  size_t hsegs = test.host_segments.size();

  // frames on the order ports and from the peer
  uint64_t tx[gsk::kNumPorts][reg::kPortTxCounters] = {};
  uint64_t rx_frames[gsk::kNumPorts] = {0, 0};
  uint64_t ack_events = 0;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (const ReceivedFrame& frame : env.block_frames[p]) {
      tx[p][0]++;
      tx[p][1] += frame.bytes.size();
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      int session = parsed.is_tcp ? parsed.packet.tcp.source_port - 40000 : -1;
      bool ours =
          session >= 0 && session < gsk::kNumSessions && env.config.sessions[session].installed;
      if (!ours) {
        tx[p][5]++;
      } else if (!parsed.packet.payload.empty()) {
        tx[p][2]++;
      } else {
        tx[p][4]++;
      }
    }
    for (const ScheduledFrame& frame : env.peer_frames[p]) {
      rx_frames[p]++;
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      const gsk::PortConfig& port = env.config.ports[p];
      bool ours = parsed.packet.eth.destination == port.local_mac;
      if (parsed.fcs_ok && parsed.ip_checksum_ok && parsed.is_tcp && parsed.l4_checksum_ok &&
          ours && (parsed.packet.tcp.flags & gsk::kTcpAck) &&
          gsk::find_session(env.config, p, parsed.packet) >= 0) {
        ack_events++;
      }
    }
  }
  uint64_t duplicate_acks = 0;
  for (const auto& [session, track] : board.tracks) duplicate_acks += track.model.duplicate_acks;

  std::vector<Expected> expected = {
      {"DST_HEADERS", reg::dedup_counter(0), headers},
      {"DST_NEW", reg::dedup_counter(1), entries + kLate},
      {"DST_BLOOM_HIT", reg::dedup_counter(2), kLate},
      {"DST_ATTACH", reg::dedup_counter(3), static_cast<uint64_t>(pairs)},
      {"DST_SAME_FEED", reg::dedup_counter(4), kSameFeed},
      {"DST_DUP_COMPARE", reg::dedup_counter(5), 0},
      {"DST_DUP_EXACT", reg::dedup_counter(6), kLate},
      {"DST_OVERLOAD", reg::dedup_counter(7), 0},
      {"DST_TAKEOVER", reg::dedup_counter(8), static_cast<uint64_t>(takeovers)},
      {"DST_COMMIT", reg::dedup_counter(9), model.commits().size()},
      {"DST_RETIRE", reg::dedup_counter(10), unsent},
      {"DST_DROP", reg::dedup_counter(11), model.entries_without_outcome()},
      {"DST_SWAP", reg::dedup_counter(12), 0},
      {"DST_EXACT_FULL", reg::dedup_counter(13), 0},
      {"DST_POSSIBLE_DUP", reg::dedup_counter(14), 0},
      {"XST_LOOKUP", reg::exact_counter(0), kLate},
      {"XST_FOUND", reg::exact_counter(1), kLate},
      {"XST_INSERT", reg::exact_counter(2), model.commits().size()},
      {"XST_INSERT_FULL", reg::exact_counter(3), 0},
      {"XST_SCRUB", reg::exact_counter(4), 0},
      {"SST_ENQ", reg::sched_counter(0), entries + kLate},
      {"SST_ISSUE", reg::sched_counter(1), sent},
      {"SST_HSEG_ISSUE", reg::sched_counter(2), hsegs},
      {"SST_COMMIT", reg::sched_counter(3), sent + hsegs},
      {"SST_ROLLBACK", reg::sched_counter(4), 0},
      {"SST_BACKLOG", reg::sched_counter(5), 0},
      {"SST_STALE", reg::sched_counter(6), 0},
      {"SST_MALFORMED", reg::sched_counter(7), outcomes[gsk::Outcome::kMalformed]},
      {"SST_NO_SESSION", reg::sched_counter(8), outcomes[gsk::Outcome::kNoSession]},
      {"SST_TPL_DISABLED", reg::sched_counter(9), outcomes[gsk::Outcome::kTemplateDisabled]},
      {"SST_WND_BLOCK", reg::sched_counter(10), 0},
      {"OST_ORDERS", reg::build_counter(0), sent},
      {"OST_HSEGS", reg::build_counter(1), hsegs},
      {"OST_TPL_REFUSED", reg::build_counter(2), kRefused},
      {"CST_ACK_EVT", reg::tcp_tx_counter(0), ack_events},
      {"CST_ACK_OLD", reg::tcp_tx_counter(1), gsk::kNumPorts},
      {"CST_ACK_AHEAD", reg::tcp_tx_counter(2), 0},
      {"CST_DUP_ACK", reg::tcp_tx_counter(3), duplicate_acks},
      {"CST_WND_BACK", reg::tcp_tx_counter(5), 0},
      {"CST_PURE_ACK", reg::tcp_tx_counter(6), tx[0][4] + tx[1][4]},
      {"BST_SEGMENTS", reg::retx_counter(0), sent + hsegs},
      {"BST_FREED", reg::retx_counter(1), sent + hsegs},
      {"BST_ROLLBACK", reg::retx_counter(2), 0},
      {"BST_CAP_HIT", reg::retx_counter(3), 0},
      {"HST_RX_RECORDS", reg::host_counter(0), env.host_rx->records.size()},
      {"HST_RX_DROP_SENT", reg::host_counter(1), 0},
      {"HST_RX_DROP_ABORT", reg::host_counter(2), 0},
      {"HST_RX_DROP_RAW", reg::host_counter(3), 0},
      {"HST_TX_RECORDS", reg::host_counter(4), hsegs + gsk::kNumPorts},
      {"HST_TX_BAD_TYPE", reg::host_counter(5), 1},
      {"HST_TX_BAD_LENGTH", reg::host_counter(6), 1},
      {"HST_TX_BAD_KEEP", reg::host_counter(7), 1},
      {"HST_TX_BAD_SESSION", reg::host_counter(8), 1},
  };
  const char* feed_names[reg::kFeedCounters] = {
      "FST_FRAMES", "FST_TRIGGERS", "FST_NOT_TRIGGER", "FST_FCS_ERR", "FST_ERR_CHAR",
      "FST_PREAMBLE_ERR", "FST_LONG", "FST_SHORT", "FST_VLAN_DROP", "FST_IP_HDR_ERR",
      "FST_IP_CSUM_ERR", "FST_UDP_LEN_ERR", "FST_UDP_CSUM_ERR", "FST_MAC_MISMATCH", "FST_NO_GROUP",
      "FST_MALFORMED", "FST_RAW_FWD", "FST_SEQ_OS", "FST_INIT_DROP", "FST_BAD_VERDICT"};
  for (int f = 0; f < gsk::kNumFeeds; f++) {
    for (int i = 0; i < reg::kFeedCounters; i++) {
      expected.push_back({std::string(feed_names[i]) + (f ? " B" : " A"), reg::feed_counter(f, i),
                          feed[f][i]});
    }
  }
  for (int p = 0; p < gsk::kNumPorts; p++) {
    std::string port = p ? " 1" : " 0";
    const char* tx_names[reg::kPortTxCounters] = {"TST_FRAMES", "TST_BYTES", "TST_ORDERS",
                                                  "TST_RETX",   "TST_ACKS",  "TST_RAW",
                                                  "TST_ABORTS"};
    for (int i = 0; i < reg::kPortTxCounters; i++) {
      expected.push_back({std::string(tx_names[i]) + port, reg::port_tx_counter(p, i), tx[p][i]});
    }
    const uint64_t rx[reg::kPortRxCounters] = {
        rx_frames[p], 1, 1, 1, 1, 1, data_segments[p], 1, 0, 0, closing_on[p][0], closing_on[p][1],
        closing_on[p][2], 0, 1, 0, 0};
    const char* rx_names[reg::kPortRxCounters] = {
        "RST_FRAMES",   "RST_FCS_ERR",  "RST_IP_CSUM_ERR", "RST_TCP_CSUM_ERR", "RST_UNKNOWN",
        "RST_NOT_TCP",  "RST_IN_ORDER", "RST_OUT_OF_ORDER", "RST_TRIMMED",     "RST_NO_ROOM",
        "RST_SYN",      "RST_FIN",      "RST_RST",          "RST_INIT_DROP",   "RST_NOT_OURS",
        "RST_BUF_FULL", "RST_ACK_AHEAD"};
    for (int i = 0; i < reg::kPortRxCounters; i++) {
      expected.push_back({std::string(rx_names[i]) + port, reg::port_rx_counter(p, i), rx[i]});
    }
  }
  size_t wrong = 0;
  for (const Expected& counter : expected) {
    uint32_t value = env.read(counter.address);
    if (value != static_cast<uint32_t>(counter.value)) wrong++;
    check.expect(value == static_cast<uint32_t>(counter.value),
                 counter.name + " reads " + text(value) + ", expected " + text(counter.value));
  }
  std::printf("%zu counters checked, %zu differ\n", expected.size(), wrong);
  uint32_t irq = env.read(reg::kIrqStatus);
  check.expect(((irq >> 4) & 1) == 1, "IRQ_STATUS.HTX_BAD clear");
  check.expect(((irq >> 2) & 1) == 1, "IRQ_STATUS.SESSION_EVENT clear");
  return ok && check.failures.empty();
}

namespace {

std::string word_text(uint32_t value) {
  char buffer[16];
  std::snprintf(buffer, sizeof buffer, "0x%08X", value);
  return buffer;
}

// descriptor words as the driver writes them from a template's settings
struct DescriptorWords {
  uint32_t length = 0;
  uint32_t slot01 = 0;
  uint32_t slot23 = 0;
};

DescriptorWords descriptor_words(const gsk::TemplateConfig& config) {
  DescriptorWords words;
  words.length = static_cast<uint32_t>(config.payload.size());
  uint32_t slots[2] = {0, 0};
  for (int k = 0; k < gsk::kNumSlots; k++) {
    const gsk::SlotConfig& slot = config.slots[k];
    uint32_t field = (slot.offset & 0xFFu) | ((slot.width & 0xFu) << 8) |
                     (k < config.slot_count ? 1u << 15 : 0);
    slots[k / 2] |= field << (16 * (k % 2));
  }
  words.slot01 = slots[0];
  words.slot23 = slots[1];
  return words;
}

uint32_t payload_word(const gsk::Bytes& payload, size_t at) {
  uint32_t word = 0;
  for (size_t i = 0; i < 4 && at + i < payload.size(); i++) {
    word |= static_cast<uint32_t>(payload[at + i]) << (8 * i);
  }
  return word;
}

// template bytes and descriptors read as written, every template disabled
void expect_templates_kept(TopTest& test, const std::string& when) {
  Env& env = test.env;
  for (int tpl : test.templates) {
    const gsk::TemplateConfig& config = env.config.templates[tpl];
    DescriptorWords words = descriptor_words(config);
    uint32_t base = reg::template_descriptor(tpl);
    std::string what = when + ": template " + text(tpl);
    uint32_t length = env.read(base + reg::kTemplateLength);
    uint32_t slot01 = env.read(base + reg::kTemplateSlot01);
    uint32_t slot23 = env.read(base + reg::kTemplateSlot23);
    uint32_t control = env.read(base + reg::kTemplateControl);
    env.check.expect(length == words.length, what + ": TPL_LEN reads " + text(length) + ", " +
                                                 text(words.length) + " written");
    env.check.expect(slot01 == words.slot01, what + ": TPL_SLOT01 reads " + word_text(slot01) +
                                                 ", " + word_text(words.slot01) + " written");
    env.check.expect(slot23 == words.slot23, what + ": TPL_SLOT23 reads " + word_text(slot23) +
                                                 ", " + word_text(words.slot23) + " written");
    env.check.expect((control & 3) == 0, what + ": TPL_CTRL reads " + word_text(control) +
                                             ", neither enabled nor in use expected");
    size_t differ = 0;
    for (size_t at = 0; at < config.payload.size(); at += 4) {
      uint32_t word = env.read(reg::template_byte_word(tpl, static_cast<int>(at)));
      differ += word != payload_word(config.payload, at);
    }
    env.check.expect(differ == 0, what + ": " + text(differ) + " words of template bytes changed");
  }
}

// readback words 1 to 7 of installed sessions
using Readback = std::map<int, std::vector<uint32_t>>;

Readback read_sessions(Env& env, const std::vector<int>& sessions) {
  Readback words;
  for (int session : sessions) {
    for (int w = 1; w < 8; w++) words[session].push_back(env.read(reg::session_word(session, w)));
  }
  return words;
}

void expect_sessions_kept(Env& env, const Readback& before, const std::string& when) {
  const char* names[] = {"R_SND_UNA", "R_SND_NXT", "R_SND_WND", "R_SND_WL1",
                         "R_SND_WL2", "R_ACK_SENT", "R_RCV_NXT"};
  for (const auto& [session, words] : before) {
    std::string what = when + ": session " + text(session);
    uint32_t state = env.read(reg::session_word(session, 0));
    env.check.expect((state & 1) == 0, what + ": INSTALLED set after the reset");
    for (int w = 1; w < 8; w++) {
      uint32_t value = env.read(reg::session_word(session, w));
      env.check.expect(value == words[w - 1], what + ": " + names[w - 1] + " reads " +
                                                  word_text(value) + ", " +
                                                  word_text(words[w - 1]) + " before the reset");
    }
  }
}

// enable again after the reset, with nothing rewritten. A refused enable is
// retried with TPL_LEN written again, and then with the whole template, so
// that the orders after it still show what the block kept.
void enable_kept_templates(TopTest& test, const std::string& when) {
  Env& env = test.env;
  for (int tpl : test.templates) {
    const gsk::TemplateConfig& config = env.config.templates[tpl];
    if (!config.enabled) continue;
    uint32_t base = reg::template_descriptor(tpl);
    std::string what = when + ": template " + text(tpl);
    uint8_t response = env.write(base + reg::kTemplateControl, 0);
    env.check.expect(response == reg::kOkay, what + ": disable answered " + text(response));
    response = env.write(base + reg::kTemplateControl, 1);
    env.check.expect(response == reg::kOkay,
                     what + ": enable of the kept descriptor answered " + text(response));
    if (response == reg::kOkay) continue;
    env.write(base + reg::kTemplateLength, static_cast<uint32_t>(config.payload.size()));
    response = env.write(base + reg::kTemplateControl, 1);
    std::printf("%s: enable after TPL_LEN alone was written again answered %d\n", what.c_str(),
                response);
    if (response != reg::kOkay) test.driver.write_template(tpl, true);
  }
}

// every template with every patch count, on every session in turn
int send_template_cases(TopTest& test, const std::vector<int>& sessions, int rounds) {
  Env& env = test.env;
  int sent = 0;
  for (int round = 0; round < rounds; round++) {
    for (int tpl : test.templates) {
      for (int count = 0; count <= env.config.templates[tpl].slot_count; count++) {
        int session = sessions[sent % sessions.size()];
        gsk::Trigger trigger = test.random_trigger(session, tpl);
        trigger.patch_count = static_cast<uint8_t>(count);
        test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 20);
        sent++;
      }
    }
  }
  return sent;
}

void start_life(TopTest& test) {
  Env& env = test.env;
  for (int p = 0; p < gsk::kNumPorts; p++) test.frames_from_index[p] = env.block_frames[p].size();
  test.host_records_from = env.host_rx->records.size();
  test.copies_from_cycle = env.cycle;
}

// the second half of a bring-up, without the template writes
bool restart_kept(TopTest& test, const Readback& sessions, const std::string& when) {
  Env& env = test.env;
  if (!test.driver.wait_init()) return false;
  test.driver.program_globals();
  expect_templates_kept(test, when);
  expect_sessions_kept(env, sessions, when);
  enable_kept_templates(test, when);
  bool ok = true;
  for (int session : test.sessions) ok &= test.driver.install_session(session);
  start_life(test);
  return ok;
}

}  // namespace

// A reset disables the templates but keeps their bytes and descriptors, so
// enabling them again without a rewrite must give the same orders. Template
// 0 is TPL_LEN 181 with TPL_SLOT01 0x84088800 and TPL_SLOT23 0x0110820C.
bool tc_reset_keeps_templates(Env& env) {
  TopTest test(env);
  test.default_config(4);
  test.set_template(0, 181, {{0, 8}, {8, 4}, {12, 2}});
  env.config.templates[0].slots[3] = {16, 1};
  test.set_template(9, 64, {{60, 4}, {0, 1}});
  test.set_template(127, 200, {{192, 8}, {100, 8}, {7, 3}, {150, 2}});
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  test.check_pcaps = false;

  DescriptorWords words = descriptor_words(env.config.templates[0]);
  check.expect(words.slot01 == 0x84088800u && words.slot23 == 0x0110820Cu,
               "template 0 slot words " + word_text(words.slot01) + " and " +
                   word_text(words.slot23));

  // first life
  int orders = send_template_cases(test, test.sessions, 2);
  test.min_orders = orders;
  bool ok = test.finish();

  // reset on an idle block
  Readback idle = read_sessions(env, test.sessions);
  env.apply_reset(4);
  if (!restart_kept(test, idle, "idle reset")) return false;
  orders = send_template_cases(test, test.sessions, 2);
  test.min_orders = orders;
  ok &= test.finish();

  // reset in the middle of traffic on two sessions, the other two idle
  std::vector<int> busy(test.sessions.begin(), test.sessions.begin() + 2);
  std::vector<int> quiet(test.sessions.begin() + 2, test.sessions.end());
  Readback kept = read_sessions(env, quiet);
  send_template_cases(test, busy, 1);
  env.run_until([&] { return env.port_tx[0]->in_frame() || env.port_tx[1]->in_frame(); }, 20000,
                "an order on the wire");
  env.begin_reset();
  env.cancel_pending(env.cycle + 1);
  env.host_tx->reset();
  uint64_t end = env.cycle + 40;
  for (const auto& line : env.feeds) end = std::max(end, line->next_free() + 4);
  for (const auto& line : env.port_rx) end = std::max(end, line->next_free() + 4);
  env.run(end - env.cycle);
  env.end_reset();
  if (!restart_kept(test, kept, "reset in traffic")) return false;
  orders = send_template_cases(test, test.sessions, 2);
  test.min_orders = orders;
  ok &= test.finish();
  return ok && check.failures.empty();
}

// An install whose BLOCK_CAP cannot hold a segment of MSS bytes is refused,
// and one at exactly that cap carries MSS-byte host segments and 256-byte
// orders.
bool tc_install_block_cap(Env& env) {
  TopTest test(env);
  test.default_config(4);
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  test.check_pcaps = false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};

  // one block short, MSS from 256 to 1,460, and caps 1 to 4 for a template of
  // 256 bytes
  struct Refused {
    int mss;
    int cap;
  };
  std::vector<Refused> refused;
  for (int mss : {256, 257, 300, 496, 497, 700, 1000, 1420, 1421, 1460}) {
    refused.push_back({mss, gsk::segment_blocks(mss) - 1});
  }
  for (int cap = 1; cap <= 3; cap++) refused.push_back({256, cap});
  int spare = 30;
  for (const Refused& trial : refused) {
    int session = spare++;
    gsk::SessionConfig staged = test.session_defaults(session, session % 2);
    staged.mss = static_cast<uint16_t>(trial.mss);
    staged.block_cap = static_cast<uint16_t>(trial.cap);
    std::string what = "install of session " + text(session) + " with MSS " + text(trial.mss) +
                       " and BLOCK_CAP " + text(trial.cap);
    if (!gsk::install_refused(staged)) {
      check.fail(what + ": the model accepts it");
      continue;
    }
    test.driver.stage_session(staged);
    uint8_t response = test.driver.session_command(session, 0);
    env.run(8);
    bool installed = env.read(reg::session_word(session, 0)) & 1;
    check.expect(response == reg::kSlaveError, what + " answered " + text(response) +
                                                   ", SLVERR expected");
    check.expect(!installed, what + ": the session reads as installed");
    if (!installed) continue;

    // take the session out again so that it does not disturb the rest
    if (test.driver.session_command(session, 1) == reg::kOkay) {
      test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
    }
    env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                  "removal of a session installed below its cap");
  }

  // installs at exactly the cap
  std::vector<int> capped;
  for (int mss : {1460, 256, 700, 300}) {
    int session = spare++;
    gsk::SessionConfig config = test.session_defaults(session, session % 2);
    config.mss = static_cast<uint16_t>(mss);
    config.block_cap = static_cast<uint16_t>(gsk::segment_blocks(mss));
    check.expect(!gsk::install_refused(config), "the model refuses MSS " + text(mss) +
                                                    " with BLOCK_CAP " + text(config.block_cap));
    env.config.sessions[session] = config;
    if (!test.driver.install_session(session)) return false;
    test.sessions.push_back(session);
    capped.push_back(session);
  }

  // the staging time of a record is not specified, so records and triggers
  // of one session are kept far apart
  constexpr uint64_t kGap = 400;
  auto send_record = [&](int session, size_t size) {
    Bytes payload(size);
    for (uint8_t& byte : payload) byte = static_cast<uint8_t>(env.random());
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kPayload, session, payload));
    bool accepted = env.run_until([&] { return env.host_tx->idle(); }, 20000,
                                  "payload record of session " + text(session) + " accepted");
    if (accepted) test.host_segments.push_back({session, payload, env.host_tx->accept_cycles.back()});
    env.run(kGap);
    return accepted;
  };
  int triggers = 0;
  bool ok = true;
  for (int round = 0; round < 3; round++) {
    for (int session : capped) {
      ok &= send_record(session, env.config.sessions[session].mss);
      for (int i = 0; i < 3; i++) {
        test.send_pair(test.random_trigger(session, i == 2 ? 2 : 3), 0, {}, {}, true, true,
                       test.feeds_free() + 20);
        triggers++;
      }
      env.run(test.feeds_free() - env.cycle + kGap);
    }
    // host transmit keeps flowing for the other sessions
    for (int i = 0; i < 4; i++) ok &= send_record(test.sessions[i], 1 + env.random() % 1460);
  }
  check.expect(ok, "a host payload record was not accepted");
  test.min_orders = triggers;
  ok &= test.finish();
  std::printf("%zu installs below the cap, %zu host segments, %d triggers\n", refused.size(),
              test.host_segments.size(), triggers);
  return ok && check.failures.empty();
}

// A template disable written just after a remove's write response meets the
// removal at its end. While CMD_BUSY is set it is refused with no side
// effect, and once it is clear it disables the template. The specification
// gives no cycle for the end of a removal, so either answer is taken and the
// orders that follow must match it. A refusal after the SEV_REMOVED record
// has started, or of a disable written once CMD_BUSY reads clear, is wrong.
bool tc_remove_then_refused_command(Env& env) {
  TopTest test(env);
  test.default_config(2);
  constexpr int kFirstTemplate = 10;
  constexpr int kDelays = 6;
  // the last trial of each sweep waits for CMD_BUSY to read clear
  constexpr int kTrials = kDelays + 1;
  for (int i = 0; i < 2 * kTrials; i++) {
    test.set_template(kFirstTemplate + i, 24 + 4 * i, {{0, 4}, {8, 2}});
  }
  if (!test.bring_up()) return false;
  Checker& check = env.check;
  test.check_pcaps = false;
  AxilMaster& axil = *env.axil;
  int refused = 0;
  int accepted = 0;
  int accepted_after_clear = 0;

  auto removed_event = [&](int session) -> const StreamRecord* {
    for (const StreamRecord& record : env.host_rx->records) {
      gsk::HostRecord decoded = gsk::decode_record(record.bytes);
      if (decoded.error.empty() &&
          decoded.type == static_cast<int>(gsk::RecordType::kSessionEvent) &&
          decoded.source == session && decoded.length == 12 &&
          (decoded.word(0) & 7) == static_cast<uint32_t>(gsk::SessionEvent::kRemoved)) {
        return &record;
      }
    }
    return nullptr;
  };

  for (int i = 0; i < 2 * kTrials; i++) {
    int delay = i % kTrials;
    bool after_clear = delay == kDelays;
    int session = 50 + i;
    int tpl = kFirstTemplate + i;
    env.config.sessions[session] = test.session_defaults(session, i % 2);
    if (!test.driver.install_session(session)) return false;
    // the second sweep removes a session that carried an acknowledged order
    if (i >= kTrials) {
      test.send_pair(test.random_trigger(session, 1), 0, {}, {}, true, true,
                     test.feeds_free() + 20);
    }
    env.run(test.feeds_free() - env.cycle + 2000);

    axil.max_delay = 0;
    double ready = axil.ready_probability;
    axil.ready_probability = 1.0;
    int remove = axil.post_write(reg::kSessionCommand, static_cast<uint32_t>(session) | (1u << 8));
    env.run_until([&] { return axil.done(remove); }, 5000, "remove answered");
    if (!axil.done(remove)) return false;
    uint64_t response = axil.result(remove).cycle;
    check.expect(axil.result(remove).response == reg::kOkay,
                 "remove of idle session " + text(session) + " answered " +
                     text(axil.result(remove).response));
    if (after_clear) {
      env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; },
                    20000, "removal completing");
    } else {
      while (env.cycle < response + delay) env.step();
    }
    int disable = axil.post_write(reg::template_descriptor(tpl) + reg::kTemplateControl, 0);
    env.run_until([&] { return axil.done(disable); }, 5000, "template disable answered");
    axil.max_delay = 3;
    axil.ready_probability = ready;
    if (!axil.done(disable)) return false;
    uint8_t answer = axil.result(disable).response;
    uint64_t complete = axil.complete_cycles.count(disable) ? axil.complete_cycles.at(disable) : 0;
    check.expect(axil.result(disable).cycle <= complete + 256,
                 "template disable answered " + text(axil.result(disable).cycle - complete) +
                     " cycles after it was complete");
    std::printf("session %d removed, response at %llu, disable of template %d complete %lld "
                "cycles later, answered %d\n",
                session, static_cast<unsigned long long>(response), tpl,
                static_cast<long long>(complete - response), answer);

    env.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusCommandBusy) == 0; }, 20000,
                  "removal completing");
    std::printf("session %d: CMD_BUSY read clear at cycle %llu\n", session,
                static_cast<unsigned long long>(env.cycle));
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
    check.expect((env.read(reg::session_word(session, 0)) & 1) == 0,
                 "session " + text(session) + " still installed after its removal");
    env.run_until([&] { return removed_event(session) != nullptr; }, 20000,
                  "SEV_REMOVED record of session " + text(session));
    const StreamRecord* event = removed_event(session);
    uint64_t event_cycle = event ? event->first_cycle : 0;

    bool enabled = env.read(reg::template_descriptor(tpl) + reg::kTemplateControl) & 1;
    std::string what = "disable of template " + text(tpl) + " " +
                       (after_clear ? std::string("once CMD_BUSY read clear")
                                    : text(delay) + " cycles after the remove's response");
    if (answer == reg::kSlaveError) {
      refused++;
      check.expect(enabled, what + " answered SLVERR but disabled the template");
      check.expect(!after_clear, what + " answered SLVERR");
      // the removal completes no later than its record's header word
      check.expect(event_cycle == 0 || event_cycle >= complete,
                   what + " answered SLVERR, but the SEV_REMOVED record started at cycle " +
                       text(event_cycle) + ", before the write was complete at " +
                       text(complete));
    } else if (answer == reg::kOkay) {
      accepted++;
      accepted_after_clear += after_clear;
      check.expect(!enabled, what + " answered OKAY but the template is still enabled");
      env.config.templates[tpl].enabled = false;
    } else {
      check.fail(what + " answered " + text(answer));
    }
    if (i >= kTrials) test.removed_at[session] = env.cycle;

    // orders naming the template on the sessions that stay
    for (int k = 0; k < 3; k++) {
      gsk::Trigger trigger = test.random_trigger(test.sessions[k % 2], tpl);
      test.send_pair(trigger, 0, {}, {}, true, true, test.feeds_free() + 20);
    }
  }
  std::printf("disables refused %d, accepted %d (%d once CMD_BUSY read clear)\n", refused,
              accepted, accepted_after_clear);
  check.expect(accepted_after_clear == 2, text(accepted_after_clear) +
                                              " of 2 disables written once CMD_BUSY read clear "
                                              "were accepted");
  test.min_orders = 1;
  bool ok = test.finish();
  return ok && check.failures.empty();
}

namespace {

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_reset_keeps_templates"] = tc_reset_keeps_templates;
  tests["tc_install_block_cap"] = tc_install_block_cap;
  tests["tc_remove_then_refused_command"] = tc_remove_then_refused_command;
  return true;
}();

}  // namespace

}  // namespace tb
