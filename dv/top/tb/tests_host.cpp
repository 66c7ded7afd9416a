#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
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
void check_reports(TopTest& test, const HostView& view, const NsClock& clock,
                   const std::map<uint64_t, gsk::Outcome>& overrides = {}) {
  Env& env = test.env;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    gsk::Outcome outcome = commit.outcome;
    auto forced = overrides.find(commit.id);
    if (forced != overrides.end()) outcome = forced->second;
    bool sent = outcome == gsk::Outcome::kSent;
    std::string what = "trigger " + gsk::hex(reinterpret_cast<const uint8_t*>(&commit.id), 8);
    auto found = view.reports.find(commit.id);
    if (sent && !env.config.sent_reports) {
      env.check.expect(found == view.reports.end(), what + ": report while sent reports are off");
      continue;
    }
    if (found == view.reports.end()) {
      env.check.fail(what + ": no report, expected " + gsk::outcome_name(outcome));
      continue;
    }
    env.check.expect(found->second.size() == 1, what + ": " + text(found->second.size()) + " reports");
    const ReportSeen& seen = found->second.front();
    const gsk::TriggerReport& report = seen.report;
    const gsk::FeedCopy& winner = test.dedup->copies()[commit.copy_index];
    uint64_t arrival = clock.at(winner.start_cycle);
    env.check.expect(report.session == commit.session, what + ": session " + text(report.session));
    env.check.expect(report.feed == commit.feed, what + ": feed " + text(report.feed));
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
}

bool settle(TopTest& test, uint64_t extra = 200000) {
  Env& env = test.env;
  uint64_t busy = std::max(env.feeds[0]->next_free(), env.feeds[1]->next_free());
  return env.drain(busy - std::min(busy, env.cycle) + extra);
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

  // staging and descriptor writes valid enough that only the sweep refuses the commands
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

  // counters are zero after reset; no frame arrives during this sweep
  std::vector<std::pair<uint32_t, int>> blocks = {
      {reg::feed_counter(0, 0), reg::kFeedCounters},   {reg::feed_counter(1, 0), reg::kFeedCounters},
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
  check.expect(env.block_frames[0].size() == 1, "initial sweep: " + text(env.block_frames[0].size()) +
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

  env.config.sessions[62] = gsk::SessionConfig{};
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
  check.expect(view.full_reports == test.dedup->commits().size(),
               "full reports " + text(view.full_reports) + " for " +
                   text(test.dedup->commits().size()) + " commits");
  return ok && check.failures.empty();
}

}  // namespace tb
