#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../model/gsk_records.h"
#include "../model/gsk_risk.h"
#include "regs.h"
#include "tests.h"
#include "toptest.h"

namespace tb {

using gsk::Bytes;
using gsk::RiskClass;
using gsk::RiskCounter;
using gsk::RiskExposure;
using gsk::RiskLimits;
using gsk::RiskOp;
using gsk::RiskReason;

namespace {

// templates of the risk tests
constexpr int kBuy = 10;
constexpr int kSell = 11;
constexpr int kSameSlot = 12;
constexpr int kCancel = 13;
constexpr int kShortFirst = 20;
constexpr int kShortCount = 9;

constexpr uint64_t kRoundLimit = 40000;

// Check cycles are those of the request to the risk unit, the cycle after the
// pick. The verdict follows the request by kVerdict cycles.
constexpr uint64_t kVerdict = gsk::kRiskVerdictCycles;
// a session is picked again no earlier than the verdict of its last check
constexpr uint64_t kRequestSpacing = kVerdict + 1;
// start character on an idle port after the request, offered at once with
// speculation and in the cycle after a passing verdict without
constexpr uint64_t kStartSpeculative = 3;
constexpr uint64_t kStartPlain = kVerdict + 1 + 3;
// a shrink is offered after the verdict and applied after its transfer
constexpr uint64_t kShrinkAfter = kVerdict + 2;
// the risk window answers three cycles after the unit's done, the change cycle
constexpr uint64_t kDoneBeforeResponse = 3;

std::string cycle_text(uint64_t cycle) { return std::to_string(cycle); }

struct Window {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool exact() const { return lo == hi; }
  std::string text() const {
    return exact() ? cycle_text(lo) : cycle_text(lo) + " to " + cycle_text(hi);
  }
};

// a copy the bench placed on a feed
struct RiskCopy {
  uint64_t id = 0;
  int feed = 0;
  int index = -1;
  gsk::Trigger trigger;
  bool good = true;
  // an error word on the line over its patch fields leaves the checked values unknown
  bool fields_damaged = false;
  int round = 0;
};

// a host change whose cycle at the unit is known only to lie in a window
struct RiskChange {
  int event = -1;
  uint64_t posted = 0;
  Window window;
  int round = 0;
  std::string what;
};

// a check the pins show, or one the outcome implies
struct RiskCheck {
  int check = -1;
  int rollback = -1;
  uint64_t rollback_cycle = 0;
  uint64_t id = 0;
  int feed = 0;
  int session = 0;
  Window pick;
  bool observed = false;
  bool pass = true;
  RiskReason reason = RiskReason::kNone;
  int round = 0;
  std::string what;
};

// change cycles of a write, from the cycles in which it completes and is answered
using ChangeWindow = std::function<Window(uint64_t complete, uint64_t response)>;

Window at_done(uint64_t, uint64_t response) {
  uint64_t done = response >= kDoneBeforeResponse ? response - kDoneBeforeResponse : 0;
  return {done, done};
}

// register write posted by the bench, turned into a model event once answered
struct PendingWrite {
  int request = -1;
  uint64_t posted = 0;
  std::function<int(const Window&)> event;
  ChangeWindow window;
  bool expect_ok = true;
  std::string what;
};

// a trigger as a test sends it
struct RiskOrder {
  gsk::Trigger a;
  gsk::Trigger b;
  bool send_a = true;
  bool send_b = true;
  LineFault fault_a;
  LineFault fault_b;
  bool corrupt_a = false;
  bool corrupt_b = false;
  int skew = 2;
  uint64_t earliest = 0;
};

// what a round saw of one trigger
struct RoundReport {
  bool reported = false;
  gsk::TriggerReport report;
  uint64_t cycle = 0;
};

class RiskBench {
 public:
  explicit RiskBench(TopTest& test) : test(test), env(test.env) {}

  void configure();
  bool prepare();

  // host changes, blocking
  void commit_limits(int session, const RiskLimits& limits);
  void commit_descriptor(int tpl, const gsk::RiskDescriptor& descriptor);
  void write_exposure(int session, const RiskExposure& exposure);
  void adjust(int session, RiskCounter counter, uint64_t amount);
  void set_kill(int session, bool kill);
  void set_kill_all(bool kill);
  void set_enable(bool enable);
  void set_speculation(bool speculation);

  // the same posted in a given cycle while a round runs
  void post_adjust(uint64_t cycle, int session, RiskCounter counter, uint64_t amount,
                   bool stage = true);
  void post_limits(uint64_t cycle, int session, const RiskLimits& limits);
  void post_speculation(uint64_t cycle, bool speculation);
  void post_enable(uint64_t cycle, bool enable);
  void at(uint64_t cycle, const std::function<void()>& action) { actions_.push_back({cycle, action}); }

  // stimulus
  gsk::Trigger order(int session, int tpl, uint64_t quantity, uint64_t price);
  uint64_t send(RiskOrder& order);
  uint64_t send(const gsk::Trigger& trigger, uint64_t earliest = 0);
  bool round(const std::string& name);
  uint64_t idle_from() const { return std::max(test.feeds_free(), env.cycle + 1) + gap; }

  // results
  const RiskExposure& exposure(int session) { return timeline.state().exposure[session]; }
  const RiskLimits& limits(int session) const { return limits_[session]; }
  gsk::RiskVerdict last_verdict(uint64_t id) const;
  const RoundReport& report(uint64_t id) const;
  std::vector<const RiskCheck*> checks_of(uint64_t id) const;
  void check_statistics();
  bool finish();

  TopTest& test;
  Env& env;
  gsk::RiskTimeline timeline;
  std::vector<RiskCopy> copies;
  std::vector<RiskChange> changes;
  std::vector<RiskCheck> checks;
  std::map<uint64_t, RoundReport> reports;
  std::map<uint64_t, std::vector<gsk::AbortReport>> aborts;
  // sessions whose exposure is read after every round
  std::set<int> watched;
  // rounds whose outcome matched only with a change placed inside its window
  uint64_t placed_rounds = 0;
  uint64_t rounds = 0;
  uint64_t gap = 400;
  bool read_exposure_each_round = true;
  // outcomes allowed besides the model's, for triggers of closing sessions
  std::map<uint64_t, std::set<gsk::Outcome>> other_outcomes;

  // a check the pins cannot show, such as that of an order cancelled before it started
  void imply(uint64_t id, int feed, const Window& pick, uint64_t rollback_cycle);
  // a reject that may have happened unseen, counted in the statistics only
  void allow_unseen(int session, RiskReason reason);
  // a check of unknown values, which may pass or reject for any reason
  void allow_any(int session);

 private:
  struct Action {
    uint64_t cycle = 0;
    std::function<void()> run;
  };
  void post(uint32_t address, uint32_t value, const std::function<int(const Window&)>& event,
            const ChangeWindow& window, bool expect_ok, const std::string& what);
  void command(RiskOp op, int index, int counter, const std::function<int(const Window&)>& event,
               const std::string& what);
  void settle_writes();
  void collect_records();
  Window pick_window(const RiskCopy& copy, int port, uint64_t start, bool speculative);
  bool speculation_at(uint64_t cycle, bool& sure) const;
  bool enabled_at(const Window& pick, bool& sure) const;
  const RiskCopy* copy_of(uint64_t id, int feed) const;
  void infer_checks(const std::set<uint64_t>& ids);
  bool resolve(const std::map<int, RiskExposure>& read);
  uint64_t fields_cycle(const RiskCopy& copy) const;

  std::vector<Action> actions_;
  std::vector<PendingWrite> writes_;
  size_t records_from_ = 0;
  size_t frames_seen_[gsk::kNumPorts] = {0, 0};
  int round_ = 0;
  RiskLimits limits_[gsk::kNumSessions];
  uint64_t kill_bits_ = 0;
  gsk::RiskDescriptor staged_;
  std::vector<std::pair<Window, bool>> speculation_;
  std::vector<std::pair<Window, bool>> enable_;
  uint32_t optional_stats_[gsk::kRiskStats] = {};
  uint32_t optional_rejects_[gsk::kNumSessions] = {};
  struct Implied {
    int feed = 0;
    Window pick;
    uint64_t rollback_cycle = 0;
  };
  std::multimap<uint64_t, Implied> implied_;
};

void RiskBench::imply(uint64_t id, int feed, const Window& pick, uint64_t rollback_cycle) {
  implied_.insert({id, {feed, pick, rollback_cycle}});
}

void RiskBench::allow_any(int session) {
  optional_stats_[gsk::kRiskStatChecks]++;
  for (int index = 1; index < gsk::kRiskStats; index++) optional_stats_[index]++;
  optional_rejects_[session]++;
}

void RiskBench::allow_unseen(int session, RiskReason reason) {
  optional_stats_[gsk::kRiskStatChecks]++;
  optional_stats_[static_cast<int>(reason)]++;
  optional_rejects_[session]++;
}

uint64_t RiskBench::fields_cycle(const RiskCopy& copy) const {
  const ScheduledFrame& frame = env.sent_copies[copy.index].frame;
  gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
  size_t header = parsed.l4_offset + 8 + 11;
  size_t fields = header + 8 * std::min<size_t>(copy.trigger.patch_count, gsk::kNumSlots);
  return frame.byte_cycle(fields);
}

void RiskBench::configure() {
  test.set_template(kBuy, 24, {{0, 4}, {4, 4}, {8, 8}});
  test.set_template(kSell, 40, {{2, 8}, {12, 3}});
  test.set_template(kSameSlot, 32, {{5, 3}, {20, 8}});
  test.set_template(kCancel, 16, {{0, 4}});
  for (int k = 0; k < kShortCount; k++) {
    int length = k + 1;
    test.set_template(kShortFirst + k, length, {{0, static_cast<uint8_t>(std::min(length, 4))}});
  }
  test.check_feed_pcaps = false;
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack"};
  if (env.config.speculation) {
    test.allow_aborts = true;
    test.check_abort_frames = true;
  }
  env.axil->max_delay = 0;
  env.axil->ready_probability = 1.0;
}

gsk::RiskDescriptor descriptor(RiskClass risk_class, int quantity_slot, int price_slot,
                               uint32_t price_min, uint32_t price_max) {
  gsk::RiskDescriptor value;
  value.risk_class = risk_class;
  value.quantity_slot = quantity_slot;
  value.price_slot = price_slot;
  value.price_min = price_min;
  value.price_max = price_max;
  return value;
}

RiskLimits wide_limits() {
  RiskLimits limits;
  limits.order_quantity = 1000000;
  limits.order_notional = 1000000000000ull;
  limits.open_buy = 100000000;
  limits.open_sell = 100000000;
  limits.open_notional = 1000000000000000ull;
  return limits;
}

bool RiskBench::prepare() {
  speculation_.push_back({{0, env.cycle}, env.config.speculation});
  enable_.push_back({{0, env.cycle}, false});
  set_enable(true);
  commit_descriptor(kBuy, descriptor(RiskClass::kBuy, 0, 1, 1, 1000000));
  commit_descriptor(kSell, descriptor(RiskClass::kSell, 0, 1, 1, 1000000));
  commit_descriptor(kSameSlot, descriptor(RiskClass::kBuy, 0, 0, 0, 0xFFFFFF));
  for (int k = 0; k < kShortCount; k++) {
    commit_descriptor(kShortFirst + k, descriptor(RiskClass::kBuy, 0, 0, 0, 0xFFFFFFFFu));
  }
  for (int session : test.sessions) {
    commit_limits(session, wide_limits());
    watched.insert(session);
  }
  records_from_ = env.host_rx->records.size();
  for (int p = 0; p < gsk::kNumPorts; p++) frames_seen_[p] = env.block_frames[p].size();
  return env.check.failures.empty();
}

void RiskBench::post(uint32_t address, uint32_t value, const std::function<int(const Window&)>& event,
                     const ChangeWindow& window, bool expect_ok, const std::string& what) {
  PendingWrite write;
  write.request = env.axil->post_write(address, value);
  write.posted = env.cycle;
  write.event = event;
  write.window = window;
  write.expect_ok = expect_ok;
  write.what = what;
  writes_.push_back(write);
}

// A command takes effect in the cycle of the unit's done.
void RiskBench::command(RiskOp op, int index, int counter,
                        const std::function<int(const Window&)>& event, const std::string& what) {
  uint32_t word = gsk::risk_command_word(op, index, counter);
  bool held = index < gsk::kNumSessions && env.config.sessions[index].installed;
  bool accepted = gsk::risk_command_accepted(word, staged_.risk_class, held);
  post(reg::kRiskCommand, word, event, at_done, accepted, what);
}

void RiskBench::settle_writes() {
  std::vector<PendingWrite> waiting;
  for (PendingWrite& write : writes_) {
    if (!env.axil->done(write.request)) {
      waiting.push_back(write);
      continue;
    }
    const AxilResult& result = env.axil->result(write.request);
    bool ok = result.response == reg::kOkay;
    env.check.expect(ok == write.expect_ok, write.what + " answered " +
                                                std::to_string(result.response) + ", expected " +
                                                (write.expect_ok ? "OKAY" : "SLVERR"));
    if (!ok || !write.event) continue;
    RiskChange change;
    change.window = write.window(env.axil->complete_cycles[write.request], result.cycle);
    change.event = write.event(change.window);
    change.round = round_;
    change.posted = write.posted;
    change.what = write.what;
    if (change.event >= 0) changes.push_back(change);
  }
  writes_ = waiting;
}

void RiskBench::commit_limits(int session, const RiskLimits& limits) {
  test.driver.stage_limits(limits);
  post_limits(env.cycle, session, limits);
  env.run_until([&] { return env.axil->idle(); }, 5000, "limit commit");
  settle_writes();
}

void RiskBench::post_limits(uint64_t cycle, int session, const RiskLimits& limits) {
  auto action = [this, session, limits] {
    command(RiskOp::kCommitLimits, session, 0,
            [this, session, limits](const Window& window) {
              limits_[session] = limits;
              return timeline.commit_limits(window.hi, session, limits);
            },
            "limit commit of session " + std::to_string(session));
  };
  if (cycle <= env.cycle) {
    action();
  } else {
    at(cycle, action);
  }
}

void RiskBench::commit_descriptor(int tpl, const gsk::RiskDescriptor& value) {
  test.driver.stage_descriptor(value);
  staged_ = value;
  command(RiskOp::kCommitDescriptor, tpl, 0,
          [this, tpl, value](const Window& window) { return timeline.commit_descriptor(window.hi, tpl, value); },
          "descriptor commit of template " + std::to_string(tpl));
  env.run_until([&] { return env.axil->idle(); }, 5000, "descriptor commit");
  settle_writes();
}

void RiskBench::write_exposure(int session, const RiskExposure& exposure) {
  test.driver.stage_exposure(exposure);
  command(RiskOp::kWriteExposure, session, 0,
          [this, session, exposure](const Window& window) {
            return timeline.write_exposure(window.hi, session, exposure);
          },
          "exposure write of session " + std::to_string(session));
  env.run_until([&] { return env.axil->idle(); }, 5000, "exposure write");
  settle_writes();
}

void RiskBench::adjust(int session, RiskCounter counter, uint64_t amount) {
  post_adjust(env.cycle, session, counter, amount);
  env.run_until([&] { return env.axil->idle(); }, 5000, "adjust");
  settle_writes();
}

// the amount is staged at once, so the command alone lands at the cycle given
void RiskBench::post_adjust(uint64_t cycle, int session, RiskCounter counter, uint64_t amount,
                            bool stage) {
  if (stage) test.driver.stage_adjust(amount);
  auto action = [this, session, counter, amount] {
    command(RiskOp::kAdjust, session, static_cast<int>(counter),
            [this, session, counter, amount](const Window& window) {
              return timeline.adjust(window.hi, session, counter, amount);
            },
            "adjust of session " + std::to_string(session) + " counter " +
                std::to_string(static_cast<int>(counter)) + " by " + std::to_string(amount));
  };
  if (cycle <= env.cycle) {
    action();
  } else {
    at(cycle, action);
  }
}

void RiskBench::set_kill(int session, bool kill) {
  uint64_t bit = 1ull << session;
  kill_bits_ = kill ? kill_bits_ | bit : kill_bits_ & ~bit;
  bool high = session >= 32;
  uint32_t word = static_cast<uint32_t>(kill_bits_ >> (high ? 32 : 0));
  post(high ? reg::kRiskKillHi : reg::kRiskKillLo, word,
       [this, session, kill](const Window& window) { return timeline.set_kill(window.hi, session, kill); },
       at_done, true, "kill bit of session " + std::to_string(session));
  env.run_until([&] { return env.axil->idle(); }, 5000, "kill write");
  settle_writes();
}

// CTRL takes the write in the cycle before the response and drives the
// unit's input straight from there, which the unit sees no later than the
// response.
void RiskBench::set_kill_all(bool kill) {
  env.config.risk_kill = kill;
  post(reg::kCtrl, test.driver.ctrl_value(),
       [this, kill](const Window& window) { return timeline.set_kill_all(window.hi, kill); },
       [](uint64_t, uint64_t response) { return Window{response - 1, response}; }, true,
       "CTRL.RISK_KILL");
  env.run_until([&] { return env.axil->idle(); }, 5000, "CTRL write");
  settle_writes();
}

// The scheduler samples the enables at the pick. No cycle is given for a
// CTRL write, so the window runs from the write to one cycle after its response.
void RiskBench::post_enable(uint64_t cycle, bool enable) {
  auto action = [this, enable] {
    env.config.risk_enable = enable;
    post(reg::kCtrl, test.driver.ctrl_value(),
         [this, enable](const Window& window) {
           enable_.push_back({window, enable});
           return -1;
         },
         [](uint64_t complete, uint64_t response) { return Window{complete, response + 1}; }, true, "CTRL.RISK_EN");
  };
  if (cycle <= env.cycle) {
    action();
  } else {
    at(cycle, action);
  }
}

void RiskBench::set_enable(bool enable) {
  post_enable(env.cycle, enable);
  env.run_until([&] { return env.axil->idle(); }, 5000, "CTRL write");
  settle_writes();
}

void RiskBench::post_speculation(uint64_t cycle, bool speculation) {
  auto action = [this, speculation] {
    env.config.speculation = speculation;
    if (speculation) {
      test.allow_aborts = true;
      test.check_abort_frames = true;
    }
    post(reg::kCtrl, test.driver.ctrl_value(),
         [this, speculation](const Window& window) {
           speculation_.push_back({window, speculation});
           return -1;
         },
         [](uint64_t complete, uint64_t response) { return Window{complete, response + 1}; }, true, "CTRL.SPEC_EN");
  };
  if (cycle <= env.cycle) {
    action();
  } else {
    at(cycle, action);
  }
}

void RiskBench::set_speculation(bool speculation) {
  post_speculation(env.cycle, speculation);
  env.run_until([&] { return env.axil->idle(); }, 5000, "CTRL write");
  settle_writes();
}

// a setting is sure for a pick that no switch window overlaps
bool RiskBench::speculation_at(uint64_t cycle, bool& sure) const {
  bool value = false;
  sure = true;
  for (const auto& [window, setting] : speculation_) {
    if (window.hi <= cycle) value = setting;
    if (window.lo <= cycle + kVerdict + 1 && window.hi > cycle) sure = false;
  }
  return value;
}

bool RiskBench::enabled_at(const Window& pick, bool& sure) const {
  bool value = false;
  sure = true;
  for (const auto& [window, setting] : enable_) {
    if (window.hi <= pick.lo) value = setting;
    if (window.lo <= pick.hi && window.hi > pick.lo) sure = false;
  }
  return value;
}

gsk::Trigger RiskBench::order(int session, int tpl, uint64_t quantity, uint64_t price) {
  gsk::Trigger trigger = test.random_trigger(session, tpl);
  const gsk::TemplateConfig& config = env.config.templates[tpl];
  trigger.patch_count = static_cast<uint8_t>(config.slot_count);
  trigger.trail.assign(gsk::kMaxTrailBytes, 0);
  for (uint8_t& byte : trigger.trail) byte = static_cast<uint8_t>(env.random());
  int quantity_slot = 0;
  int price_slot = tpl == kBuy || tpl == kSell ? 1 : 0;
  auto place = [&](int slot, uint64_t value) {
    int width = config.slots[slot].width;
    uint64_t high = width < 8 ? env.random() << (8 * width) : 0;
    trigger.patches[slot] = value | high;
  };
  place(quantity_slot, quantity);
  if (price_slot != quantity_slot) place(price_slot, price);
  return trigger;
}

uint64_t RiskBench::send(const gsk::Trigger& trigger, uint64_t earliest) {
  RiskOrder order;
  order.a = trigger;
  order.b = trigger;
  order.earliest = earliest;
  return send(order);
}

uint64_t RiskBench::send(RiskOrder& order) {
  Bytes frame_a = test.trigger_frame(0, order.a);
  Bytes frame_b = test.trigger_frame(1, order.b);
  auto corrupt = [](Bytes& frame) {
    frame[frame.size() - 2] ^= 0x20;
  };
  if (order.corrupt_a) corrupt(frame_a);
  if (order.corrupt_b) corrupt(frame_b);
  auto header = [](const Bytes& frame) {
    return static_cast<int64_t>((kPreambleBytes + gsk::parse_frame(frame).l4_offset + 19) / 4);
  };
  int64_t earliest = static_cast<int64_t>(std::max(order.earliest, env.cycle + 1));
  int64_t free_a = std::max<int64_t>(env.feeds[0]->next_free(), earliest);
  int64_t free_b = std::max<int64_t>(env.feeds[1]->next_free(), earliest);
  int64_t offset = header(frame_a) + order.skew - header(frame_b);
  int64_t start_a = order.send_b ? std::max(free_a, free_b - offset) : free_a;
  int64_t start_b = order.send_a ? start_a + offset : free_b;
  auto place = [&](int feed, const gsk::Trigger& trigger, const Bytes& frame, int64_t start,
                   const LineFault& fault, bool bad) {
    RiskCopy copy;
    copy.id = trigger.id;
    copy.feed = feed;
    copy.trigger = trigger;
    copy.index = test.send_one(feed, frame, static_cast<uint64_t>(start), fault);
    size_t fields_end = gsk::parse_frame(frame).l4_offset + 8 + 12 + 8 * trigger.patch_count;
    copy.fields_damaged = fault.error_char_at >= 0 && static_cast<size_t>(fault.error_char_at) < fields_end + 3;
    copy.good = !bad && fault.error_char_at < 0 && fault.truncate_to < 0 &&
                fault.never_ends_bytes == 0 && !fault.bad_preamble;
    copy.round = round_;
    copies.push_back(copy);
  };
  if (order.send_a) place(0, order.a, frame_a, start_a, order.fault_a, order.corrupt_a);
  if (order.send_b) place(1, order.b, frame_b, start_b, order.fault_b, order.corrupt_b);
  return order.a.id;
}

const RiskCopy* RiskBench::copy_of(uint64_t id, int feed) const {
  for (const RiskCopy& copy : copies) {
    if (copy.id == id && copy.feed == feed) return &copy;
  }
  return nullptr;
}

void RiskBench::collect_records() {
  const auto& records = env.host_rx->records;
  for (; records_from_ < records.size(); records_from_++) {
    gsk::HostRecord record = gsk::decode_record(records[records_from_].bytes);
    if (record.type == static_cast<int>(gsk::RecordType::kTriggerFull)) {
      gsk::TriggerReport parsed;
      if (!gsk::parse_trigger_report(record, parsed)) continue;
      RoundReport& entry = reports[parsed.id];
      env.check.expect(!entry.reported, "trigger " + std::to_string(parsed.id) + ": second report");
      entry.reported = true;
      entry.report = parsed;
      entry.cycle = records[records_from_].first_cycle;
    } else if (record.type == static_cast<int>(gsk::RecordType::kAbort)) {
      gsk::AbortReport parsed;
      if (gsk::parse_abort_report(record, parsed)) aborts[parsed.id].push_back(parsed);
    }
  }
}

// request cycle of an order that started at the given cycle
Window RiskBench::pick_window(const RiskCopy& copy, int port, uint64_t start, bool speculative) {
  uint64_t lead = speculative ? kStartSpeculative : kStartPlain;
  Window window;
  window.hi = start >= lead ? start - lead : 0;
  bool idle = true;
  for (const ReceivedFrame& frame : env.block_frames[port]) {
    if (frame.start_cycle >= start) break;
    if (frame.end_cycle + 16 >= start) idle = false;
  }
  if (idle) {
    window.lo = window.hi;
    return window;
  }
  const ScheduledFrame& feed = env.sent_copies[copy.index].frame;
  window.lo = speculative ? fields_cycle(copy) + 1 : feed.end_cycle + 1;
  window.lo = std::min(window.lo, window.hi);
  return window;
}

// the checks a round's pins and reports show
void RiskBench::infer_checks(const std::set<uint64_t>& ids) {
  std::map<std::pair<int, uint64_t>, const ReceivedFrame*> aborted;
  for (int p = 0; p < gsk::kNumPorts; p++) {
    for (size_t i = frames_seen_[p]; i < env.block_frames[p].size(); i++) {
      const ReceivedFrame& frame = env.block_frames[p][i];
      if (frame.error_char) aborted[{p, gsk::counter_ns(frame.start_cycle - test.cycle0())}] = &frame;
    }
  }
  auto frame_at = [&](int port, uint64_t ns, bool whole) -> const ReceivedFrame* {
    for (size_t i = frames_seen_[port]; i < env.block_frames[port].size(); i++) {
      const ReceivedFrame& frame = env.block_frames[port][i];
      if (frame.error_char != !whole) continue;
      if (gsk::counter_ns(frame.start_cycle - test.cycle0()) == ns) return &frame;
    }
    return nullptr;
  };

  for (uint64_t id : ids) {
    std::vector<RiskCheck> found;
    auto add = [&](const RiskCopy& copy, const Window& pick, const std::string& what) {
      RiskCheck check;
      check.id = id;
      check.feed = copy.feed;
      check.session = copy.trigger.session_byte & 0x3F;
      check.pick = pick;
      check.round = round_;
      check.what = "trigger " + std::to_string(id) + " copy " + (copy.feed ? "B" : "A") + " " + what;
      found.push_back(check);
      return &found.back();
    };

    auto implied = implied_.equal_range(id);
    for (auto it = implied.first; it != implied.second; ++it) {
      const RiskCopy* copy = copy_of(id, it->second.feed);
      if (!copy) continue;
      RiskCheck* check = add(*copy, it->second.pick, "implied by the test");
      check->rollback_cycle = it->second.rollback_cycle;
    }
    implied_.erase(id);

    // every frame on the wire was picked and checked
    for (const gsk::AbortReport& abort : aborts[id]) {
      const RiskCopy* copy = copy_of(id, abort.feed);
      const ReceivedFrame* frame = frame_at(abort.port, abort.order_ns, false);
      std::string where = "trigger " + std::to_string(id) + " abort report";
      if (!copy || !frame) {
        env.check.fail(where + " names no aborted frame of a copy the bench sent");
        continue;
      }
      // only a speculative send can be aborted
      RiskCheck* check = add(*copy, pick_window(*copy, abort.port, frame->start_cycle, true),
                             "aborted at cycle " + cycle_text(frame->start_cycle));
      check->rollback_cycle = frame->end_cycle + 1;
      if (abort.reason == gsk::kAbortRisk) {
        check->observed = true;
        check->pass = false;
        check->reason = static_cast<RiskReason>(abort.risk_reason);
        bool known = true;
        bool speculative_start = speculation_at(frame->start_cycle - kStartSpeculative - 1, known);
        env.check.expect(speculative_start || !known,
                         where + ": a rejected order started with CTRL.SPEC_EN clear");
      } else if (copy->good) {
        env.check.fail(where + ": reason " + std::to_string(abort.reason) + " for a good copy");
      }
    }

    // an unseen pick of a bad copy can only show in the statistics
    for (const RiskCopy& copy : copies) {
      if (copy.id != id || copy.good || copy.round != round_ || !env.config.speculation) continue;
      bool on_wire = false;
      for (const RiskCheck& check : found) on_wire |= check.feed == copy.feed;
      if (on_wire) continue;
      uint64_t pick = fields_cycle(copy) + 1;
      int tpl = copy.trigger.template_byte & 0x7F;
      gsk::RiskState state = timeline.state_at(pick);
      gsk::RiskVerdict verdict =
          state.evaluate(copy.trigger.session_byte & 0x3F, env.config.templates[tpl], tpl, copy.trigger);
      if (!verdict.checked) continue;
      if (copy.fields_damaged) {
        allow_any(verdict.session);
        continue;
      }
      optional_stats_[gsk::kRiskStatChecks]++;
      if (!verdict.pass) {
        optional_stats_[static_cast<int>(verdict.reason)]++;
        optional_rejects_[verdict.session]++;
      }
    }

    auto entry = reports.find(id);
    if (entry != reports.end() && entry->second.reported) {
      const gsk::TriggerReport& report = entry->second.report;
      const RiskCopy* copy = copy_of(id, report.feed);
      if (!copy) {
        env.check.fail("trigger " + std::to_string(id) + ": report for a copy the bench never sent");
        continue;
      }
      if (report.outcome == gsk::Outcome::kSent) {
        uint64_t ns = report.order_ns;
        int port = report.port;
        const ReceivedFrame* frame = frame_at(port, ns, true);
        if (!frame) {
          env.check.fail("trigger " + std::to_string(id) + ": sent report names no frame on port " +
                         std::to_string(port));
        } else {
          bool sure = true;
          // the pick of a started order falls between its start less the plain and the speculative lead
          bool speculative = speculation_at(frame->start_cycle - kStartPlain - 1, sure);
          Window pick = pick_window(*copy, port, frame->start_cycle, speculative || !sure);
          if (!sure) pick.lo = std::min(pick.lo, frame->start_cycle - kStartPlain);
          RiskCheck* check = add(*copy, pick, "sent at cycle " + cycle_text(frame->start_cycle));
          check->observed = true;
          check->pass = true;
        }
      } else if (report.outcome == gsk::Outcome::kRisk) {
        bool shown = false;
        for (RiskCheck& check : found) {
          if (check.feed == report.feed && check.observed && !check.pass) {
            shown = true;
            env.check.expect(static_cast<int>(check.reason) == report.risk_reason,
                             check.what + ": abort reason bits " +
                                 std::to_string(static_cast<int>(check.reason)) +
                                 ", trigger report " + std::to_string(report.risk_reason));
          }
        }
        if (!shown) {
          const ScheduledFrame& feed = env.sent_copies[copy->index].frame;
          Window pick;
          pick.lo = env.config.speculation ? fields_cycle(*copy) + 1 : feed.end_cycle + 1;
          pick.hi = std::max(pick.lo, entry->second.cycle > kVerdict + 1 ? entry->second.cycle - kVerdict - 1 : 0);
          RiskCheck* check = add(*copy, pick, "rejected off the wire");
          check->observed = true;
          check->pass = false;
          check->reason = static_cast<RiskReason>(report.risk_reason);
        }
      }
    }

    // picks of one session keep their order and are a verdict apart
    std::sort(found.begin(), found.end(),
              [](const RiskCheck& a, const RiskCheck& b) { return a.pick.hi < b.pick.hi; });
    for (size_t i = 1; i < found.size(); i++) {
      if (found[i].session != found[i - 1].session) continue;
      found[i].pick.lo = std::max(found[i].pick.lo, found[i - 1].pick.hi + kRequestSpacing);
      found[i].pick.lo = std::min(found[i].pick.lo, found[i].pick.hi);
    }
    for (RiskCheck& check : found) {
      bool sure = true;
      bool enabled = enabled_at(check.pick, sure);
      if (!sure) {
        env.check.fail("stimulus: " + check.what + ": CTRL.RISK_EN switched near the pick " +
                       check.pick.text());
      }
      if (!enabled) {
        env.check.expect(!check.observed || check.pass,
                         check.what + ": rejected while CTRL.RISK_EN was clear");
        continue;
      }
      const RiskCopy* copy = copy_of(id, check.feed);
      int tpl = copy->trigger.template_byte & 0x7F;
      if (copy->fields_damaged) {
        allow_any(check.session);
        continue;
      }
      check.check = timeline.check(check.pick.hi, check.session, tpl, env.config.templates[tpl],
                                   copy->trigger);
      if (check.rollback_cycle != 0) {
        check.rollback_cycle = std::max(check.rollback_cycle, check.pick.hi + kShrinkAfter);
        check.rollback = timeline.rollback(check.rollback_cycle, check.check);
      }
      checks.push_back(check);
    }
  }
}

// The round passes when some placement of its changes and picks inside
// their windows gives every verdict the pins show and every exposure read.
bool RiskBench::resolve(const std::map<int, RiskExposure>& read) {
  struct Item {
    int event = -1;
    int rollback = -1;
    uint64_t rollback_cycle = 0;
    int session = -1;
    std::vector<uint64_t> cycles;
  };
  std::vector<const RiskCheck*> mine;
  for (const RiskCheck& check : checks) {
    if (check.round == round_ && check.check >= 0) mine.push_back(&check);
  }

  // a change with an uncertain cycle, every cycle of its window when a check
  // of its session is near enough to tell them apart
  std::vector<Item> items;
  for (const RiskChange& change : changes) {
    if (change.round != round_ || change.window.exact()) continue;
    Item item;
    item.event = change.event;
    item.session = timeline.session_of(change.event);
    bool near = false;
    for (const RiskCheck* check : mine) {
      if (item.session >= 0 && check->session != item.session) continue;
      near |= change.window.lo <= check->pick.hi + kShrinkAfter && change.window.hi + 1 >= check->pick.lo;
    }
    for (uint64_t cycle = near ? change.window.lo : change.window.hi; cycle <= change.window.hi; cycle++) {
      item.cycles.push_back(cycle);
    }
    items.push_back(item);
  }
  size_t changes_end = items.size();

  // A check with an uncertain pick, one cycle for each span in which it sees
  // the same events and its grow meets the same adjusts.
  for (const RiskCheck* check : mine) {
    if (check->pick.exact()) continue;
    std::vector<gsk::RiskTimeline::Touch> touches = timeline.touches(check->check);
    for (size_t i = 0; i < changes_end; i++) {
      if (items[i].session >= 0 && items[i].session != check->session) continue;
      for (uint64_t cycle : items[i].cycles) touches.push_back({cycle, true});
    }
    std::set<uint64_t> cycles = {check->pick.hi};
    auto split = [&](uint64_t seen_from) {
      if (seen_from > check->pick.lo && seen_from <= check->pick.hi) cycles.insert(seen_from - 1);
    };
    for (const gsk::RiskTimeline::Touch& touch : touches) {
      split(touch.cycle);
      if (touch.counter && touch.cycle > kVerdict) split(touch.cycle - kVerdict);
    }
    Item item;
    item.event = timeline.check_event(check->check);
    item.rollback = check->rollback;
    item.rollback_cycle = check->rollback_cycle;
    item.session = check->session;
    item.cycles.assign(cycles.begin(), cycles.end());
    items.push_back(item);
  }

  auto place = [&](const Item& item, uint64_t cycle) {
    timeline.move(item.event, cycle);
    if (item.rollback >= 0) timeline.move(item.rollback, std::max(item.rollback_cycle, cycle + kShrinkAfter));
  };

  // what the pins show of one session, or of all with session -1
  auto miss_of = [&](int session) -> std::string {
    timeline.run();
    if (!timeline.errors().empty()) return "model: " + timeline.errors().front();
    std::map<int, uint64_t> last_pick;
    std::vector<const RiskCheck*> placed = mine;
    std::sort(placed.begin(), placed.end(), [&](const RiskCheck* a, const RiskCheck* b) {
      return timeline.verdict(a->check).pick < timeline.verdict(b->check).pick;
    });
    for (const RiskCheck* check : placed) {
      if (session >= 0 && check->session != session) continue;
      const gsk::RiskVerdict& verdict = timeline.verdict(check->check);
      auto previous = last_pick.find(check->session);
      if (previous != last_pick.end() && verdict.pick < previous->second + kRequestSpacing) {
        return check->what + " picked in " + cycle_text(verdict.pick) + ", closer to the check before";
      }
      last_pick[check->session] = verdict.pick;
      if (!check->observed) continue;
      if (verdict.pass != check->pass || (!check->pass && verdict.reason != check->reason)) {
        return check->what + " picked in " + cycle_text(verdict.pick) + ": " +
               (check->pass ? std::string("passed")
                            : std::string("rejected with ") + gsk::risk_reason_name(check->reason)) +
               ", model " +
               (verdict.pass ? std::string("pass")
                             : std::string("reject with ") + gsk::risk_reason_name(verdict.reason));
      }
    }
    for (const auto& [reader, value] : read) {
      if (session >= 0 && reader != session) continue;
      const RiskExposure& model = timeline.state().exposure[reader];
      if (model != value) {
        return "session " + std::to_string(reader) + " exposure reads " + gsk::exposure_text(value) +
               ", model " + gsk::exposure_text(model);
      }
    }
    return "";
  };

  // Sessions share only the global changes, so each session's items are
  // placed on their own for every placement of the global ones. The
  // placement with every item at its latest cycle comes first.
  constexpr size_t kMostPlacements = 4096;
  std::vector<size_t> global;
  std::map<int, std::vector<size_t>> sessions;
  for (size_t i = 0; i < items.size(); i++) {
    if (items[i].session < 0) {
      global.push_back(i);
    } else {
      sessions[items[i].session].push_back(i);
    }
  }
  auto count = [&](const std::vector<size_t>& group) {
    size_t combinations = 1;
    for (size_t i : group) {
      combinations *= items[i].cycles.size();
      if (combinations > kMostPlacements) break;
    }
    return combinations;
  };
  auto choose = [&](const std::vector<size_t>& group, size_t tried, size_t combinations) {
    size_t rest = combinations - 1 - tried;
    for (size_t i : group) {
      size_t choice = rest % items[i].cycles.size();
      rest /= items[i].cycles.size();
      place(items[i], items[i].cycles[choice]);
    }
  };
  for (const Item& item : items) place(item, item.cycles.back());

  std::string first_miss;
  bool too_many = count(global) > kMostPlacements;
  for (const auto& [session, group] : sessions) too_many |= count(group) > kMostPlacements;
  if (too_many) {
    first_miss = std::to_string(items.size()) + " uncertain changes and picks, more placements than " +
                 std::to_string(kMostPlacements) + " in one session";
  } else {
    size_t global_count = count(global);
    for (size_t global_tried = 0; global_tried < global_count; global_tried++) {
      choose(global, global_tried, global_count);
      bool placed = global_tried != 0;
      std::string miss;
      for (const auto& [session, group] : sessions) {
        size_t combinations = count(group);
        std::string session_miss = "none";
        for (size_t tried = 0; tried < combinations && !session_miss.empty(); tried++) {
          choose(group, tried, combinations);
          session_miss = miss_of(session);
          placed |= tried != 0 && session_miss.empty();
        }
        if (!session_miss.empty()) {
          miss = session_miss;
          break;
        }
      }
      if (miss.empty()) miss = miss_of(-1);
      if (miss.empty()) {
        placed_rounds += placed;
        return true;
      }
      if (first_miss.empty()) first_miss = miss;
      for (size_t i = 0; i < items.size(); i++) {
        if (items[i].session >= 0) place(items[i], items[i].cycles.back());
      }
    }
  }

  // leave every uncertain item at its latest cycle
  for (const Item& item : items) place(item, item.cycles.back());
  timeline.run();
  for (const std::string& error : timeline.errors()) env.check.fail("model: " + error);
  std::string changes_text;
  for (const RiskChange& change : changes) {
    if (change.round == round_) changes_text += ", " + change.what + " in " + change.window.text();
  }
  env.check.fail("round " + std::to_string(round_) + ": " + first_miss + changes_text);
  return false;
}

bool RiskBench::round(const std::string& name) {
  std::set<uint64_t> ids;
  std::set<int> sessions;
  for (const RiskCopy& copy : copies) {
    if (copy.round != round_) continue;
    ids.insert(copy.id);
    sessions.insert(copy.trigger.session_byte & 0x3F);
  }

  // run the scheduled actions until every trigger with a good copy is reported
  std::sort(actions_.begin(), actions_.end(),
            [](const Action& a, const Action& b) { return a.cycle < b.cycle; });
  size_t next = 0;
  uint64_t end = env.cycle + kRoundLimit;
  auto pending = [&] {
    collect_records();
    if (next < actions_.size() || !writes_.empty() || !env.axil->idle()) return true;
    if (test.feeds_free() > env.cycle + 1) return true;
    for (const RiskCopy& copy : copies) {
      if (copy.round != round_ || !copy.good) continue;
      auto entry = reports.find(copy.id);
      if (entry == reports.end() || !entry->second.reported) return true;
    }
    return false;
  };
  while (pending() && env.cycle < end) {
    while (next < actions_.size() && actions_[next].cycle <= env.cycle) actions_[next++].run();
    settle_writes();
    env.step();
  }
  if (env.cycle >= end) {
    env.check.fail("round " + name + ": triggers not reported within " + std::to_string(kRoundLimit) +
                   " cycles");
  }
  actions_.clear();
  env.run(300);
  collect_records();
  settle_writes();

  // exposure of every session the round touched, and of the watched ones
  infer_checks(ids);
  std::map<int, RiskExposure> read;
  if (read_exposure_each_round) {
    std::set<int> all = sessions;
    all.insert(watched.begin(), watched.end());
    for (int session : all) read[session] = test.driver.read_exposure(session);
  }
  bool ok = resolve(read);

  // outcomes for the scoreboard, from the model's verdict of the last check
  for (uint64_t id : ids) {
    if (test.outcome_override.count(id)) continue;
    const RiskCheck* last = nullptr;
    for (const RiskCheck& check : checks) {
      const RiskCopy* copy = copy_of(id, check.feed);
      if (check.id == id && check.check >= 0 && copy && copy->good) last = &check;
    }
    if (!last) continue;
    const gsk::RiskVerdict& verdict = timeline.verdict(last->check);
    if (verdict.pass) continue;
    auto entry = reports.find(id);
    gsk::Outcome seen = entry != reports.end() ? entry->second.report.outcome : gsk::Outcome::kRisk;
    auto allowed = other_outcomes.find(id);
    if (allowed != other_outcomes.end() && allowed->second.count(seen)) {
      test.outcome_override[id] = seen;
      continue;
    }
    test.outcome_override[id] = gsk::Outcome::kRisk;
    test.risk_reasons[id] = verdict.reason;
  }
  for (uint64_t id : ids) {
    auto allowed = other_outcomes.find(id);
    auto entry = reports.find(id);
    if (allowed == other_outcomes.end() || entry == reports.end() || test.outcome_override.count(id)) {
      continue;
    }
    if (allowed->second.count(entry->second.report.outcome)) {
      test.outcome_override[id] = entry->second.report.outcome;
    }
  }

  for (int p = 0; p < gsk::kNumPorts; p++) frames_seen_[p] = env.block_frames[p].size();
  rounds++;
  round_++;
  return ok;
}

gsk::RiskVerdict RiskBench::last_verdict(uint64_t id) const {
  gsk::RiskVerdict verdict;
  for (const RiskCheck& check : checks) {
    if (check.id == id && check.check >= 0) verdict = timeline.verdict(check.check);
  }
  return verdict;
}

const RoundReport& RiskBench::report(uint64_t id) const {
  static const RoundReport none;
  auto found = reports.find(id);
  return found == reports.end() ? none : found->second;
}

std::vector<const RiskCheck*> RiskBench::checks_of(uint64_t id) const {
  std::vector<const RiskCheck*> list;
  for (const RiskCheck& check : checks) {
    if (check.id == id && check.check >= 0) list.push_back(&check);
  }
  return list;
}

// each counter between the model's count and that plus the checks the pins
// could not show
void RiskBench::check_statistics() {
  const gsk::RiskState& state = timeline.state();
  for (int index = 0; index < gsk::kRiskStats; index++) {
    uint32_t value = env.read(reg::risk_counter(index));
    uint32_t least = state.stats[index];
    uint32_t most = least + optional_stats_[index];
    std::string name = index == 0 ? "PST_CHECKS"
                                  : std::string("risk counter ") +
                                        gsk::risk_reason_name(static_cast<RiskReason>(index));
    env.check.expect(value >= least && value <= most,
                     name + " reads " + std::to_string(value) + ", model " + std::to_string(least) +
                         (most != least ? " to " + std::to_string(most) : std::string()));
  }
  for (int session = 0; session < gsk::kNumSessions; session++) {
    uint32_t least = state.rejects[session];
    uint32_t most = least + optional_rejects_[session];
    if (most == 0 && !watched.count(session)) continue;
    uint32_t value = env.read(reg::session_rejects(session));
    env.check.expect(value >= least && value <= most,
                     "session " + std::to_string(session) + " reject counter reads " +
                         std::to_string(value) + ", model " + std::to_string(least) +
                         (most != least ? " to " + std::to_string(most) : std::string()));
  }
}

bool RiskBench::finish() {
  settle_writes();
  for (const std::string& error : timeline.errors()) env.check.fail("model: " + error);
  bool ok = test.finish();
  check_statistics();
  std::printf("risk rounds %llu, checks %zu, placed within a window %llu, PST_CHECKS model %u\n",
              static_cast<unsigned long long>(rounds), timeline.checks(),
              static_cast<unsigned long long>(placed_rounds),
              timeline.state().stats[gsk::kRiskStatChecks]);
  return ok && env.check.failures.empty();
}

bool start(TopTest& test, RiskBench& bench, int sessions, bool speculation,
           const std::function<void()>& settings = {}) {
  test.default_config(sessions);
  test.env.config.speculation = speculation;
  bench.configure();
  if (settings) settings();
  if (!test.bring_up()) return false;
  return bench.prepare();
}

std::string reason_text(RiskReason reason) { return gsk::risk_reason_name(reason); }

// one trigger in a round of its own, with the reason the test means it to get
uint64_t single(RiskBench& bench, const gsk::Trigger& trigger, RiskReason meant,
                const std::string& name) {
  uint64_t id = bench.send(trigger, bench.idle_from());
  bench.round(name);
  gsk::RiskVerdict verdict = bench.last_verdict(id);
  bench.env.check.expect(verdict.reason == meant, "stimulus: " + name + " is meant to give " +
                                                      reason_text(meant) + ", the model gives " +
                                                      reason_text(verdict.reason));
  return id;
}

// the pick of an order on an idle port from its copy's start on the feed,
// and the cycles from posting a command to its response
struct PickTiming {
  int64_t pick_after_copy = 0;
  uint64_t response_after_post = 0;
  bool ok = false;
};

PickTiming calibrate(RiskBench& bench, int session) {
  PickTiming timing;
  uint64_t id = bench.send(bench.order(session, kBuy, 1, 10), bench.idle_from());
  bench.round("calibration");
  std::vector<const RiskCheck*> list = bench.checks_of(id);
  const RiskCopy* copy = nullptr;
  for (const RiskCopy& candidate : bench.copies) {
    if (candidate.id == id && candidate.feed == 0) copy = &candidate;
  }
  if (list.empty() || !copy || !list.back()->pick.exact()) {
    bench.env.check.fail("calibration order left no exact pick on the idle port");
    return timing;
  }
  uint64_t copy_start = bench.env.sent_copies[copy->index].frame.start_cycle;
  timing.pick_after_copy = static_cast<int64_t>(list.back()->pick.hi) - static_cast<int64_t>(copy_start);
  size_t before = bench.changes.size();
  bench.adjust(session, RiskCounter::kOpenSell, 0);
  if (bench.changes.size() == before) {
    bench.env.check.fail("calibration adjust not answered OKAY");
    return timing;
  }
  const RiskChange& change = bench.changes.back();
  timing.response_after_post = change.window.hi + 1 - change.posted;
  timing.ok = true;
  std::printf("calibration: pick %lld cycles after the copy's start, command answered %llu cycles "
              "after it is posted\n",
              static_cast<long long>(timing.pick_after_copy),
              static_cast<unsigned long long>(timing.response_after_post));
  return timing;
}

uint64_t copy_start(RiskBench& bench, uint64_t id) {
  for (const RiskCopy& copy : bench.copies) {
    if (copy.id == id && copy.feed == 0) return bench.env.sent_copies[copy.index].frame.start_cycle;
  }
  return 0;
}

// cycle in which to post a command whose latest change cycle is offset from the pick
uint64_t post_cycle(const PickTiming& timing, uint64_t copy_start, int64_t offset) {
  int64_t pick = static_cast<int64_t>(copy_start) + timing.pick_after_copy;
  return static_cast<uint64_t>(pick + offset - static_cast<int64_t>(timing.response_after_post) + 1);
}

void set_buy_counter(RiskBench& bench, int session, uint32_t target) {
  uint32_t now = bench.exposure(session).buy;
  if (now > target) {
    bench.adjust(session, RiskCounter::kOpenBuy, now - target);
  } else if (now < target) {
    uint64_t id = bench.send(bench.order(session, kBuy, target - now, 1), bench.idle_from());
    bench.round("filler");
    bench.env.check.expect(bench.last_verdict(id).pass, "stimulus: filler order rejected");
  }
}

}  // namespace

// each reason at its limit, equal passes and one more fails, with the kill
// bits, precedence, a cut below the counter and an inverted band
bool tc_risk_limits(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 4, true)) return false;
  int buyer = test.sessions[0];
  int seller = test.sessions[2];

  RiskLimits limits = wide_limits();
  limits.order_quantity = 100;
  limits.order_notional = 5000;
  bench.commit_limits(buyer, limits);
  bench.commit_descriptor(kBuy, descriptor(RiskClass::kBuy, 0, 1, 10, 60));

  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kNone, "band minimum");
  single(bench, bench.order(buyer, kBuy, 1, 9), RiskReason::kBand, "below the band");
  single(bench, bench.order(buyer, kBuy, 1, 60), RiskReason::kNone, "band maximum");
  single(bench, bench.order(buyer, kBuy, 1, 61), RiskReason::kBand, "above the band");
  single(bench, bench.order(buyer, kBuy, 100, 10), RiskReason::kNone, "order quantity at its limit");
  single(bench, bench.order(buyer, kBuy, 101, 10), RiskReason::kOrderQuantity, "order quantity above");
  single(bench, bench.order(buyer, kBuy, 100, 50), RiskReason::kNone, "order notional at its limit");
  single(bench, bench.order(buyer, kBuy, 100, 51), RiskReason::kOrderNotional, "order notional above");

  // open limits just above the counters
  limits.open_buy = bench.exposure(buyer).buy + 40;
  bench.commit_limits(buyer, limits);
  single(bench, bench.order(buyer, kBuy, 40, 10), RiskReason::kNone, "open buy at its limit");
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kOpenQuantity, "open buy above");
  limits.open_buy = wide_limits().open_buy;
  limits.open_notional = bench.exposure(buyer).notional + 500;
  bench.commit_limits(buyer, limits);
  single(bench, bench.order(buyer, kBuy, 50, 10), RiskReason::kNone, "open notional at its limit");
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kOpenNotional, "open notional above");
  bench.adjust(buyer, RiskCounter::kOpenNotional, 10);
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kNone, "open notional after an adjust");
  limits.open_notional = wide_limits().open_notional;
  bench.commit_limits(buyer, limits);

  RiskLimits sell = wide_limits();
  sell.open_sell = 30;
  bench.commit_limits(seller, sell);
  single(bench, bench.order(seller, kSell, 30, 10), RiskReason::kNone, "open sell at its limit");
  single(bench, bench.order(seller, kSell, 1, 10), RiskReason::kOpenQuantity, "open sell above");
  single(bench, bench.order(seller, kBuy, 1, 10), RiskReason::kNone, "buy beside a full sell side");
  bench.adjust(seller, RiskCounter::kOpenSell, 1);
  single(bench, bench.order(seller, kSell, 1, 10), RiskReason::kNone, "open sell after an adjust");

  // kill bits come first
  bench.set_kill(buyer, true);
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kKill, "session kill");
  single(bench, bench.order(buyer, kBuy, 101, 61), RiskReason::kKill, "session kill before the band");
  gsk::Trigger missing = bench.order(buyer, kBuy, 1, 10);
  missing.patch_count = 0;
  single(bench, missing, RiskReason::kKill, "session kill before the fields");
  bench.adjust(seller, RiskCounter::kOpenSell, 1);
  single(bench, bench.order(seller, kSell, 1, 10), RiskReason::kNone, "other session beside a kill");
  bench.set_kill(buyer, false);
  missing.id = bench.order(buyer, kBuy, 1, 10).id;
  single(bench, missing, RiskReason::kFields, "fields before the band");
  single(bench, bench.order(buyer, kBuy, 101, 61), RiskReason::kBand, "band before the quantity");
  single(bench, bench.order(buyer, kBuy, 101, 50), RiskReason::kOrderQuantity,
         "quantity before the notional");
  bench.set_kill_all(true);
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kKill, "global kill");
  single(bench, bench.order(seller, kSell, 1, 10), RiskReason::kKill, "global kill, sell");
  bench.set_kill_all(false);
  single(bench, bench.order(buyer, kBuy, 1, 10), RiskReason::kNone, "global kill cleared");

  // a cut below the counter rejects even a zero quantity
  limits.open_notional = wide_limits().open_notional;
  limits.open_buy = bench.exposure(buyer).buy - 1;
  bench.commit_limits(buyer, limits);
  single(bench, bench.order(buyer, kBuy, 0, 10), RiskReason::kOpenQuantity, "counter above a cut limit");
  bench.adjust(buyer, RiskCounter::kOpenBuy, 1);
  single(bench, bench.order(buyer, kBuy, 0, 10), RiskReason::kNone, "counter back at the limit");
  limits.open_buy = wide_limits().open_buy;
  bench.commit_limits(buyer, limits);

  // a band with its minimum above its maximum
  bench.commit_descriptor(kBuy, descriptor(RiskClass::kBuy, 0, 1, 50, 40));
  single(bench, bench.order(buyer, kBuy, 1, 45), RiskReason::kBand, "inverted band");
  single(bench, bench.order(buyer, kBuy, 1, 50), RiskReason::kBand, "inverted band at its minimum");
  bench.commit_descriptor(kBuy, descriptor(RiskClass::kBuy, 0, 1, 1, 1000000));
  single(bench, bench.order(buyer, kBuy, 1, 45), RiskReason::kNone, "band restored");
  return bench.finish();
}

// exempt templates pass under every kill and with zero limits, and move nothing
bool tc_risk_exempt(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 4, true)) return false;
  int session = test.sessions[1];
  bench.commit_limits(session, RiskLimits{});
  RiskExposure before = bench.exposure(session);
  single(bench, bench.order(session, kCancel, 5, 5), RiskReason::kNone, "exempt with zero limits");
  single(bench, bench.order(session, kBuy, 1, 10), RiskReason::kOrderQuantity, "checked with zero limits");
  bench.set_kill(session, true);
  bench.set_kill_all(true);
  for (int tpl : {kCancel, 0, 1, 2, 3, 4}) {
    gsk::Trigger trigger = test.random_trigger(session, tpl);
    trigger.patch_count = static_cast<uint8_t>(env.config.templates[tpl].slot_count);
    single(bench, trigger, RiskReason::kNone, "exempt template " + std::to_string(tpl) + " under kill");
  }
  single(bench, bench.order(session, kSell, 1, 10), RiskReason::kKill, "checked under kill");
  bench.set_kill(session, false);
  bench.set_kill_all(false);
  env.check.expect(bench.exposure(session) == before, "stimulus: exempt orders moved the model's exposure");

  // a descriptor commit with class 3 is refused and changes nothing
  gsk::RiskDescriptor refused = descriptor(RiskClass::kBuy, 0, 0, 0, 10);
  refused.risk_class = static_cast<RiskClass>(3);
  bench.commit_descriptor(kCancel, refused);
  single(bench, bench.order(session, kCancel, 5, 5), RiskReason::kNone, "exempt after a refused commit");
  return bench.finish();
}

// missing and out-of-range fields, one slot for both values, and 32-bit maxima
bool tc_risk_fields(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 4, true)) return false;
  int session = test.sessions[0];

  gsk::Trigger trigger = bench.order(session, kBuy, 5, 10);
  trigger.patch_count = 1;
  single(bench, trigger, RiskReason::kFields, "price slot missing");
  trigger = bench.order(session, kBuy, 5, 10);
  trigger.patch_count = 0;
  single(bench, trigger, RiskReason::kFields, "both slots missing");
  trigger = bench.order(session, kBuy, 5, 10);
  trigger.patch_count = 2;
  single(bench, trigger, RiskReason::kNone, "slot 2 missing is not named");
  single(bench, bench.order(session, kSell, 0x100000005ull, 10), RiskReason::kFields,
         "quantity above 32 bits");
  single(bench, bench.order(session, kSell, 0x8000000000000005ull, 10), RiskReason::kFields,
         "quantity with its top byte set");
  RiskLimits square = wide_limits();
  square.order_notional = 900 * 900;
  bench.commit_limits(session, square);
  single(bench, bench.order(session, kSameSlot, 900, 0), RiskReason::kNone, "one slot for both");
  single(bench, bench.order(session, kSameSlot, 1001, 0), RiskReason::kOrderNotional,
         "one slot, notional of its square");

  RiskLimits full;
  full.order_quantity = 0xFFFFFFFFu;
  full.order_notional = 0xFFFFFFFE00000001ull;
  full.open_buy = 0xFFFFFFFFu;
  full.open_sell = 0xFFFFFFFFu;
  full.open_notional = ~0ull;
  bench.commit_limits(session, full);
  bench.commit_descriptor(kBuy, descriptor(RiskClass::kBuy, 0, 1, 0, 0xFFFFFFFFu));
  bench.adjust(session, RiskCounter::kOpenBuy, 0x100000000ull);
  bench.adjust(session, RiskCounter::kOpenNotional, ~0ull);
  single(bench, bench.order(session, kSell, 0xFFFFFFFFull, 1000), RiskReason::kNone,
         "quantity of 32 bits in an 8-byte slot");
  bench.adjust(session, RiskCounter::kOpenNotional, ~0ull);
  single(bench, bench.order(session, kBuy, 0xFFFFFFFFu, 0xFFFFFFFFu), RiskReason::kNone,
         "quantity and price at their maxima");
  single(bench, bench.order(session, kBuy, 1, 0xFFFFFFFFu), RiskReason::kOpenQuantity,
         "open buy at the top of its range");

  // the high notional word is the one held by the last low read, of any session
  int other = test.sessions[1];
  uint64_t notional = bench.exposure(session).notional;
  uint64_t other_notional = bench.exposure(other).notional;
  env.read(reg::exposure_word(session, reg::kExposureReadNotionalLo));
  env.read(reg::exposure_word(other, reg::kExposureReadNotionalLo));
  uint32_t high = env.read(reg::exposure_word(session, reg::kExposureReadNotionalHi));
  env.check.expect(high == static_cast<uint32_t>(other_notional >> 32),
                   "E_NOTIONAL_HI reads " + std::to_string(high) + " after a low read of session " +
                       std::to_string(other));
  env.read(reg::exposure_word(session, reg::kExposureReadNotionalLo));
  high = env.read(reg::exposure_word(other, reg::kExposureReadNotionalHi));
  env.check.expect(high == static_cast<uint32_t>(notional >> 32),
                   "E_NOTIONAL_HI reads " + std::to_string(high) + " after a low read of session " +
                       std::to_string(session));
  bench.adjust(session, RiskCounter::kOpenBuy, 0xFFFFFFFFull);
  single(bench, bench.order(session, kBuy, 0xFFFFFFFFu, 0xFFFFFFFFu), RiskReason::kOpenNotional,
         "open notional sum above 64 bits");
  full.order_notional--;
  bench.commit_limits(session, full);
  bench.adjust(session, RiskCounter::kOpenNotional, ~0ull);
  single(bench, bench.order(session, kBuy, 0xFFFFFFFFu, 0xFFFFFFFFu), RiskReason::kOrderNotional,
         "largest notional one above its limit");
  return bench.finish();
}

// staging readback, refused commands, exposure writes and the command register
bool tc_risk_registers(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 4, true)) return false;
  int session = test.sessions[0];

  // staging registers read back what was last written, and keep it after a command
  std::vector<std::pair<uint32_t, uint32_t>> staged = {
      {reg::kLimitOrderQuantity, 0x11223344u},  {reg::kLimitOrderNotionalLo, 0x55667788u},
      {reg::kLimitOrderNotionalHi, 0x99AABBCCu}, {reg::kLimitOpenBuy, 0xDDEEFF00u},
      {reg::kLimitOpenSell, 0x01020304u},       {reg::kLimitOpenNotionalLo, 0x05060708u},
      {reg::kLimitOpenNotionalHi, 0x090A0B0Cu}, {reg::kDescriptorClass, 0x212u},
      {reg::kDescriptorPriceMin, 0x0D0E0F10u},  {reg::kDescriptorPriceMax, 0x11121314u},
      {reg::kExposureBuy, 0x15161718u},         {reg::kExposureSell, 0x191A1B1Cu},
      {reg::kExposureNotionalLo, 0x1D1E1F20u},  {reg::kExposureNotionalHi, 0x21222324u},
      {reg::kAdjustAmountLo, 0x25262728u},      {reg::kAdjustAmountHi, 0x292A2B2Cu}};
  for (const auto& [address, value] : staged) {
    test.driver.expect_ok(env.write(address, value), "staging write " + std::to_string(address));
  }
  for (const auto& [address, value] : staged) {
    uint32_t read = env.read(address);
    env.check.expect(read == value, "staging register " + std::to_string(address) + " reads " +
                                        std::to_string(read) + ", written " + std::to_string(value));
  }

  // refused commands answer SLVERR and leave the last accepted one in RISK_CMD
  bench.adjust(session, RiskCounter::kOpenBuy, 0);
  uint32_t accepted = gsk::risk_command_word(RiskOp::kAdjust, session, 0);
  for (uint32_t word : {0x400u | 1u, 0x700u | 1u, gsk::risk_command_word(RiskOp::kCommitLimits, 64 | 3),
                        gsk::risk_command_word(RiskOp::kAdjust, 3, 3),
                        gsk::risk_command_word(RiskOp::kWriteExposure, session)}) {
    uint8_t response = env.write(reg::kRiskCommand, word);
    env.check.expect(response == reg::kSlaveError, "RISK_CMD " + std::to_string(word) + " answered " +
                                                       std::to_string(response) + ", not SLVERR");
  }
  uint8_t response = env.write(reg::kRiskCommand, gsk::risk_command_word(RiskOp::kAdjust, session, 0), 0x7);
  env.check.expect(response == reg::kSlaveError, "RISK_CMD with a strobe clear answered " +
                                                     std::to_string(response));
  uint32_t last = env.read(reg::kRiskCommand);
  env.check.expect(last == accepted, "RISK_CMD reads " + std::to_string(last) + ", last accepted " +
                                         std::to_string(accepted));

  // an exposure write for a session that is not installed, then its install
  int spare = 0;
  while (env.config.sessions[spare].installed) spare++;
  RiskExposure written = {70, 30, 2100};
  bench.write_exposure(spare, written);
  RiskExposure read = test.driver.read_exposure(spare);
  env.check.expect(read == written, "session " + std::to_string(spare) + " exposure reads " +
                                        gsk::exposure_text(read) + " after a write of " +
                                        gsk::exposure_text(written));
  env.config.sessions[spare] = test.session_defaults(spare, 0);
  test.sessions.push_back(spare);
  test.driver.install_session(spare);
  bench.watched.insert(spare);
  RiskLimits limits = wide_limits();
  limits.open_buy = 80;
  bench.commit_limits(spare, limits);
  single(bench, bench.order(spare, kBuy, 10, 10), RiskReason::kNone, "written counter at its limit");
  single(bench, bench.order(spare, kBuy, 1, 10), RiskReason::kOpenQuantity, "written counter above");

  // kill bits and CTRL read back
  bench.set_kill(33, true);
  env.check.expect(env.read(reg::kRiskKillHi) == 2u, "RISK_KILL_HI reads back wrong");
  bench.set_kill(33, false);
  uint32_t ctrl = env.read(reg::kCtrl);
  env.check.expect((ctrl & (reg::kCtrlRiskEnable | reg::kCtrlRiskKill)) == reg::kCtrlRiskEnable,
                   "CTRL reads " + std::to_string(ctrl) + " with RISK_EN set and RISK_KILL clear");
  return bench.finish();
}

// kill bits of one session and of the block, switched while orders are in flight
bool tc_risk_kill_traffic(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 6, true)) return false;
  for (int round = 0; round < 36; round++) {
    uint64_t base = bench.idle_from();
    std::vector<int> order(test.sessions.begin(), test.sessions.end());
    for (size_t i = 0; i < order.size(); i++) {
      int tpl = i % 3 == 0 ? kSell : kBuy;
      gsk::Trigger trigger = bench.order(order[i], tpl, 1 + env.random() % 50, 10 + env.random() % 90);
      RiskOrder pair;
      pair.a = trigger;
      pair.b = trigger;
      pair.skew = static_cast<int>(env.random() % 5) - 2;
      pair.earliest = base + 24 * i;
      bench.send(pair);
    }
    int target = test.sessions[env.random() % test.sessions.size()];
    uint64_t at = base + env.random() % 160;
    bool global = round % 4 >= 2;
    bool value = round % 2 == 0;
    bench.at(at, [&bench, &env, target, global, value] {
      if (global) {
        env.config.risk_kill = value;
        bench.set_kill_all(value);
      } else {
        bench.set_kill(target, value);
      }
    });
    bench.round("kill round " + std::to_string(round));
  }
  bench.set_kill_all(false);
  for (int session : test.sessions) bench.set_kill(session, false);
  return bench.finish();
}

enum class Sweep { kAdjustVerdict, kAdjustOrder, kLimitRaise, kLimitCut, kNotionalRaise, kNotionalCut };

// a change at every offset of its latest cycle from the pick of an order on an idle port
bool offset_sweep(Env& env, const std::vector<Sweep>& kinds, int64_t first, int64_t last) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 2, true)) return false;
  int session = test.sessions[0];
  RiskLimits base = wide_limits();
  base.open_buy = 100;
  bench.commit_limits(session, base);
  PickTiming timing = calibrate(bench, session);
  if (!timing.ok) return bench.finish();

  std::map<std::string, std::set<bool>> outcomes;
  for (Sweep kind : kinds) {
    for (int64_t offset = first; offset <= last; offset++) {
      uint64_t quantity = 10;
      uint64_t price = 10;
      RiskLimits before = base;
      RiskLimits after = base;
      std::string name;
      switch (kind) {
        case Sweep::kAdjustVerdict:
          set_buy_counter(bench, session, 100);
          name = "adjust against the verdict";
          break;
        case Sweep::kAdjustOrder:
          set_buy_counter(bench, session, 5);
          name = "adjust against the grow";
          break;
        case Sweep::kLimitRaise:
        case Sweep::kLimitCut:
          set_buy_counter(bench, session, 0);
          before.order_quantity = kind == Sweep::kLimitRaise ? 9 : 10;
          after.order_quantity = kind == Sweep::kLimitRaise ? 10 : 9;
          name = kind == Sweep::kLimitRaise ? "order quantity raised" : "order quantity cut";
          break;
        case Sweep::kNotionalRaise:
        case Sweep::kNotionalCut:
          set_buy_counter(bench, session, 0);
          bench.adjust(session, RiskCounter::kOpenNotional, ~0ull);
          quantity = 0x10000;
          price = 0x10000;
          before.open_buy = after.open_buy = wide_limits().open_buy;
          before.order_notional = kind == Sweep::kNotionalRaise ? 0xFFFFFFFFull : 0x100000000ull;
          after.order_notional = kind == Sweep::kNotionalRaise ? 0x100000000ull : 0xFFFFFFFFull;
          name = kind == Sweep::kNotionalRaise ? "two-word notional raised" : "two-word notional cut";
          break;
      }
      gsk::Trigger trigger = bench.order(session, kBuy, quantity, price);
      uint64_t earliest = bench.idle_from() + 200;
      uint64_t post = 0;
      if (kind == Sweep::kAdjustVerdict || kind == Sweep::kAdjustOrder) {
        uint64_t amount = kind == Sweep::kAdjustVerdict ? 10 : 20;
        bench.commit_limits(session, base);
        // the copy's start is known once queued, so the command is posted after
        uint64_t id = bench.send(trigger, earliest);
        post = post_cycle(timing, copy_start(bench, id), offset);
        bench.post_adjust(post, session, RiskCounter::kOpenBuy, amount);
      } else {
        bench.commit_limits(session, before);
        test.driver.stage_limits(after);
        uint64_t id = bench.send(trigger, earliest);
        post = post_cycle(timing, copy_start(bench, id), offset);
        bench.post_limits(post, session, after);
      }
      if (post <= env.cycle) env.check.fail("stimulus: " + name + " posted late for offset " + std::to_string(offset));
      bench.round(name + " at offset " + std::to_string(offset));
      gsk::RiskVerdict verdict = bench.last_verdict(trigger.id);
      outcomes[name].insert(verdict.pass);
      std::printf("sweep %s offset %lld: %s, exposure %s\n", name.c_str(), static_cast<long long>(offset),
                  verdict.pass ? "pass" : reason_text(verdict.reason).c_str(),
                  gsk::exposure_text(bench.exposure(session)).c_str());
    }
  }
  for (const auto& [name, seen] : outcomes) {
    if (name == "adjust against the grow") continue;
    env.check.expect(seen.size() == 2, "stimulus: the sweep " + name + " never crossed the pick");
  }
  return bench.finish();
}

bool tc_risk_adjust_offsets(Env& env) {
  return offset_sweep(env, {Sweep::kAdjustVerdict, Sweep::kAdjustOrder}, -8, 12);
}

bool tc_risk_commit_offsets(Env& env) {
  return offset_sweep(env, {Sweep::kLimitRaise, Sweep::kLimitCut}, -6, 6);
}

// RL-4: a two-word limit staged and committed by one command, at every cycle around a check
bool tc_risk_limit_words(Env& env) {
  return offset_sweep(env, {Sweep::kNotionalRaise, Sweep::kNotionalCut}, -6, 6);
}

// SPEC_EN set and clear, then switched between an order's pick and its verdict
bool tc_risk_spec_switch(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 4, true)) return false;
  test.allow_aborts = true;
  test.check_abort_frames = true;
  int session = test.sessions[0];
  RiskLimits limits = wide_limits();
  limits.order_quantity = 100;
  bench.commit_limits(session, limits);
  PickTiming timing = calibrate(bench, session);
  if (!timing.ok) return bench.finish();

  for (bool speculation : {true, false}) {
    bench.set_speculation(speculation);
    for (int i = 0; i < 6; i++) {
      bool reject = i % 2 == 1;
      single(bench, bench.order(session, i % 3 == 2 ? kSell : kBuy, reject ? 150 : 20, 10),
             reject ? RiskReason::kOrderQuantity : RiskReason::kNone,
             std::string(speculation ? "speculative" : "plain") + (reject ? " reject" : " pass"));
    }
  }

  // the switch lands from before the pick to after the verdict
  for (int64_t offset = -2; offset <= 10; offset++) {
    for (bool reject : {false, true}) {
      bool from = offset % 2 == 0;
      bench.set_speculation(from);
      gsk::Trigger trigger = bench.order(session, kBuy, reject ? 150 : 20, 10);
      uint64_t id = bench.send(trigger, bench.idle_from() + 200);
      bench.post_speculation(post_cycle(timing, copy_start(bench, id), offset), !from);
      bench.round("SPEC_EN switched at offset " + std::to_string(offset));
    }
  }

  // RISK_EN cleared after the pick changes nothing for the order
  bench.set_speculation(true);
  for (int64_t offset = 1; offset <= 6; offset++) {
    gsk::Trigger trigger = bench.order(session, kBuy, 150, 10);
    uint64_t id = bench.send(trigger, bench.idle_from() + 200);
    // posted after the pick, so the whole switch window follows it
    int64_t pick = static_cast<int64_t>(copy_start(bench, id)) + timing.pick_after_copy;
    bench.post_enable(static_cast<uint64_t>(pick + offset), false);
    bench.round("RISK_EN cleared at offset " + std::to_string(offset));
    env.check.expect(bench.last_verdict(trigger.id).reason == RiskReason::kOrderQuantity,
                     "order picked before RISK_EN was cleared was not checked");
    single(bench, bench.order(session, kBuy, 150, 10), RiskReason::kNone, "unchecked while RISK_EN clear");
    bench.set_enable(true);
  }
  return bench.finish();
}

enum class Close { kRemove, kFin, kRst };

// remove, FIN or RST of a session around the check of its order, which passes or fails
bool tc_risk_close(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 40, true)) return false;
  bench.read_exposure_each_round = true;
  PickTiming timing = calibrate(bench, test.sessions[0]);
  if (!timing.ok) return bench.finish();

  int index = 0;
  for (size_t i = 1; i < test.sessions.size(); i++, index++) {
    int session = test.sessions[i];
    Close kind = static_cast<Close>(index % 3);
    bool reject = (index / 3) % 2 == 1;
    int64_t offset = -4 + static_cast<int64_t>(index % 13);
    int port = env.config.sessions[session].port;
    if (reject) bench.set_kill(session, true);

    gsk::Trigger trigger = bench.order(session, kBuy, 10, 10);
    uint64_t id = bench.send(trigger, bench.idle_from() + 200);
    uint64_t when = post_cycle(timing, copy_start(bench, id), offset);
    std::set<gsk::Outcome> allowed;
    if (kind == Close::kRemove) {
      allowed = {gsk::Outcome::kRemoved};
      bench.at(when, [&env, session] {
        env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(session) | 1u << 8);
      });
      test.expected_events[session].push_back({4, 0});
    } else {
      allowed = {gsk::Outcome::kClosing};
      ExchangePeer& peer = *env.peers[port];
      PeerSession& state = peer.sessions[session];
      gsk::TcpFields tcp;
      tcp.seq = state.snd_nxt;
      tcp.ack = state.rcv_nxt;
      tcp.window = state.window_raw;
      tcp.flags = kind == Close::kFin ? gsk::kTcpFin | gsk::kTcpAck : gsk::kTcpRst | gsk::kTcpAck;
      // the segment's end reaches the pins near the pick
      peer.send_segment(session, tcp, {}, when > 18 ? when - 18 : 0);
      if (kind == Close::kFin) state.snd_nxt++;
      test.expected_events[session].push_back({kind == Close::kFin ? 1 : 2, 0});
    }
    bench.other_outcomes[trigger.id] = allowed;
    bench.round("close " + std::to_string(static_cast<int>(kind)) + " at offset " + std::to_string(offset));
    bench.watched.erase(session);
    std::printf("session %d close %d offset %lld %s: report %s\n", session, static_cast<int>(kind),
                static_cast<long long>(offset), reject ? "reject" : "pass",
                bench.report(trigger.id).reported
                    ? gsk::outcome_name(bench.report(trigger.id).report.outcome)
                    : "none");
  }
  return bench.finish();
}

// the retry limit halts a session around the check of its next order
bool tc_risk_halt(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  constexpr uint64_t kTick = 1024;
  if (!start(test, bench, 12, true, [&] {
        for (int session : test.sessions) {
          env.config.sessions[session].rto_init = 1;
          env.config.sessions[session].rto_max = 2;
          env.config.sessions[session].retry_limit = 1;
        }
      })) {
    return false;
  }
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.lost_segment",
                        "tcp.analysis.ack_lost_segment", "tcp.analysis.out_of_order"};
  PickTiming timing = calibrate(bench, test.sessions[0]);
  if (!timing.ok) return bench.finish();

  std::vector<int> victims(test.sessions.begin() + 1, test.sessions.end());
  std::set<int> dropped(victims.begin(), victims.end());
  for (auto& peer : env.peers) {
    peer->drop_segment_if = [dropped](const SegmentSeen& seen) { return dropped.count(seen.session) != 0; };
  }

  // the first order of every victim goes out and is never acknowledged
  for (size_t i = 0; i < victims.size(); i++) {
    bench.send(bench.order(victims[i], kBuy, 5, 10), bench.idle_from() + 40 * i);
  }
  bench.round("first orders");

  // the halt follows the first resend by two ticks, and each victim's next
  // order is picked at its own offset from that estimate
  auto resend_of = [&](int session) -> uint64_t {
    const gsk::SessionConfig& config = env.config.sessions[session];
    int data = 0;
    for (const ReceivedFrame& frame : env.block_frames[config.port]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (frame.error_char || !parsed.is_tcp || parsed.packet.payload.empty() ||
          parsed.packet.tcp.source_port != config.local_port) {
        continue;
      }
      if (++data == 2) return frame.start_cycle;
    }
    return 0;
  };
  bool resent = env.run_until(
      [&] {
        for (int session : victims) {
          if (resend_of(session) == 0) return false;
        }
        return true;
      },
      6 * kTick, "first resends of the halted sessions");
  if (!resent) return bench.finish();
  for (size_t i = 0; i < victims.size(); i++) {
    int session = victims[i];
    int64_t offset = -48 + 6 * static_cast<int64_t>(i);
    uint64_t resend = resend_of(session);
    int64_t copy_start = static_cast<int64_t>(resend + 2 * kTick) + offset - timing.pick_after_copy;
    gsk::Trigger trigger = bench.order(session, kBuy, 7, 10);
    if (i % 2 == 1) trigger = bench.order(session, kBuy, 2000000, 10);
    bench.send(trigger, static_cast<uint64_t>(std::max<int64_t>(copy_start, env.cycle + 1)));
    bench.other_outcomes[trigger.id] = {gsk::Outcome::kClosing};
    test.expected_events[session].push_back({3, 0});
  }
  bench.round("orders around the halts");
  env.run(4 * kTick);
  for (int session : victims) {
    env.peers[env.config.sessions[session].port]->sessions.erase(session);
  }
  return bench.finish();
}

// RL-1: the first copy of a speculative order turns bad at every offset from
// its pick, alone, with a standby copy, or with a takeover for another session
bool tc_risk_bad_copy_offsets(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 6, true)) return false;
  int session = test.sessions[0];
  int other_port = test.sessions[1];
  int same_port = test.sessions[2];
  std::map<int64_t, int> offsets;

  for (int variant = 0; variant < 3; variant++) {
    for (int step = 0; step < 24; step++) {
      gsk::Trigger trigger = bench.order(session, kBuy, 10 + step, 10);
      RiskOrder pair;
      pair.a = trigger;
      pair.b = trigger;
      pair.send_b = variant != 0;
      pair.skew = 3;
      pair.earliest = bench.idle_from();
      if (variant == 2) {
        int target = step % 2 == 0 ? same_port : other_port;
        pair.b = bench.order(target, kBuy, 30 + step, 20);
        pair.b.id = trigger.id;
        // every third takeover finds its own session killed
        if (step % 3 == 2) bench.set_kill(target, true);
      }
      Bytes frame = test.trigger_frame(0, trigger);
      size_t fields = gsk::parse_frame(frame).l4_offset + 8 + 12 + 8 * trigger.patch_count;
      size_t position = fields + 2 * static_cast<size_t>(step);
      if (position + 5 < frame.size()) {
        pair.fault_a.error_char_at = static_cast<int>(position);
      } else {
        pair.corrupt_a = true;
      }
      bench.send(pair);
      const RiskCopy& copy_a = *std::find_if(bench.copies.begin(), bench.copies.end(),
                                             [&](const RiskCopy& copy) { return copy.id == trigger.id; });
      const ScheduledFrame& sent = env.sent_copies[copy_a.index].frame;
      uint64_t bad_cycle = pair.corrupt_a ? sent.end_cycle : sent.byte_cycle(position);
      bench.round("bad copy variant " + std::to_string(variant) + " step " + std::to_string(step));
      for (const RiskCheck* check : bench.checks_of(trigger.id)) {
        if (check->feed == 0 && check->pick.exact()) {
          offsets[static_cast<int64_t>(bad_cycle) - static_cast<int64_t>(check->pick.hi)]++;
        }
      }
      if (variant == 2 && step % 3 == 2) bench.set_kill(pair.b.session_byte & 0x3F, false);
    }
  }
  // Offsets are taken at the feed pins from the request, the cycle after the
  // pick. A trigger frame ends at most 36 bytes
  // after its fields, so the latest offsets are a few cycles after the pick,
  // and the feed receive and dedup stages put the bad verdict at the
  // scheduler after the risk verdict for those.
  std::string seen;
  bool before = false;
  bool late = false;
  for (const auto& [offset, count] : offsets) {
    seen += " " + std::to_string(offset) + "x" + std::to_string(count);
    before |= offset <= -1;
    late |= offset >= 4;
  }
  std::printf("bad copy offsets from the pick at the feed pins (offset x rounds):%s\n", seen.c_str());
  env.check.expect(before && late, "stimulus: bad copies did not turn bad both at the pick and late after it");
  return bench.finish();
}

// RL-2: checks on both ports in one cycle, with an adjust of each session
// in that cycle and one cycle either side
bool tc_risk_both_ports(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 2, true)) return false;
  int first = test.sessions[0];
  int second = test.sessions[1];
  RiskLimits limits = wide_limits();
  limits.open_buy = 100;
  bench.commit_limits(first, limits);
  bench.commit_limits(second, limits);
  PickTiming timing = calibrate(bench, first);
  if (!timing.ok) return bench.finish();

  uint64_t same_cycle = 0;
  for (int64_t offset = -1; offset <= 1; offset++) {
    for (int lead = 0; lead < 2; lead++) {
      set_buy_counter(bench, first, 100);
      set_buy_counter(bench, second, 100);
      test.driver.stage_adjust(10);
      RiskOrder pair;
      pair.a = bench.order(first, kBuy, 10, 10);
      pair.b = bench.order(second, kBuy, 10, 10);
      pair.skew = 0;
      pair.earliest = bench.idle_from() + 200;
      bench.send(pair);
      uint64_t start = copy_start(bench, pair.a.id);
      int ahead = lead == 0 ? first : second;
      int behind = lead == 0 ? second : first;
      // one amount is staged for both, so the two commands follow each other
      bench.post_adjust(post_cycle(timing, start, offset), ahead, RiskCounter::kOpenBuy, 10, false);
      bench.post_adjust(post_cycle(timing, start, offset) + 1, behind, RiskCounter::kOpenBuy, 10,
                        false);
      bench.round("both ports, adjust offset " + std::to_string(offset));
      auto a = bench.checks_of(pair.a.id);
      auto b = bench.checks_of(pair.b.id);
      if (!a.empty() && !b.empty() && a.back()->pick.exact() && b.back()->pick.exact() &&
          a.back()->pick.hi == b.back()->pick.hi) {
        same_cycle++;
      }
    }
  }
  std::printf("rounds with both picks in one cycle: %llu\n", static_cast<unsigned long long>(same_cycle));
  env.check.expect(same_cycle > 0, "stimulus: the two ports never picked in the same cycle");
  return bench.finish();
}

// RL-3: entries reused with a small then a large quantity on an idle port
bool tc_risk_entry_reuse(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 2, true)) return false;
  int session = test.sessions[0];
  RiskLimits limits = wide_limits();
  limits.order_quantity = 100;
  bench.commit_limits(session, limits);
  bench.gap = 120;
  for (int i = 0; i < 160; i++) {
    bool large = i % 2 == 1;
    single(bench, bench.order(session, i % 4 < 2 ? kBuy : kSell, large ? 500 + i : 5, 10),
           large ? RiskReason::kOrderQuantity : RiskReason::kNone,
           std::string(large ? "large" : "small") + " order " + std::to_string(i));
  }
  return bench.finish();
}

// RL-5: rejects and passes of templates of 1 to 9 bytes on both ports, one
// of them tagged, each reject aborted on the wire
bool tc_risk_short_templates(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 2, true)) return false;
  for (int session : test.sessions) {
    RiskLimits limits = wide_limits();
    limits.order_quantity = 100;
    bench.commit_limits(session, limits);
  }
  for (int k = 0; k < kShortCount; k++) {
    for (int session : test.sessions) {
      int tpl = kShortFirst + k;
      single(bench, bench.order(session, tpl, 3, 3), RiskReason::kNone,
             "template of " + std::to_string(k + 1) + " bytes passes");
      uint64_t id = single(bench, bench.order(session, tpl, 200, 200), RiskReason::kOrderQuantity,
                           "template of " + std::to_string(k + 1) + " bytes rejected");
      bool aborted = false;
      for (const gsk::AbortReport& abort : bench.aborts[id]) aborted |= abort.reason == gsk::kAbortRisk;
      env.check.expect(aborted, "trigger " + std::to_string(id) + ": rejected order of " +
                                    std::to_string(k + 1) + " bytes on port " +
                                    std::to_string(env.config.sessions[session].port) +
                                    " not aborted with ABORT_RISK on the idle port");
    }
  }
  return bench.finish();
}

// a rejected order of port 0 behind a raw host frame whose length grows a
// byte at a time, so that the order's start moves from before its verdict to
// after it, through the cycles between its grant and its start
bool tc_risk_cancel_sweep(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 2, true)) return false;
  int session = test.sessions[0];
  if (env.config.sessions[session].port != 0) {
    env.check.fail("stimulus: session " + std::to_string(session) + " is not on port 0");
    return false;
  }
  RiskLimits limits = wide_limits();
  limits.order_quantity = 100;
  bench.commit_limits(session, limits);
  bench.gap = 120;
  env.host_tx->valid_probability = 1.0;
  const size_t order_bytes = env.config.templates[kBuy].payload.size();
  uint32_t next_seq = env.config.sessions[session].snd_nxt;

  auto read_snd_nxt = [&](const std::string& when) {
    uint32_t value = env.read(reg::session_word(session, 2));
    env.check.expect(value == next_seq, "session " + std::to_string(session) + " snd_nxt reads " +
                                            std::to_string(value) + " " + when + ", expected " +
                                            std::to_string(next_seq));
  };
  auto expect_counters = [&](const std::string& when) {
    const gsk::RiskState& state = bench.timeline.state();
    for (int index : {gsk::kRiskStatChecks, static_cast<int>(RiskReason::kOrderQuantity)}) {
      uint32_t value = env.read(reg::risk_counter(index));
      env.check.expect(value == state.stats[index], "risk counter " + std::to_string(index) + " reads " +
                                                        std::to_string(value) + " " + when + ", model " +
                                                        std::to_string(state.stats[index]));
    }
    uint32_t rejects = env.read(reg::session_rejects(session));
    env.check.expect(rejects == state.rejects[session], "session reject counter reads " +
                                                            std::to_string(rejects) + " " + when + ", model " +
                                                            std::to_string(state.rejects[session]));
    RiskExposure exposure = test.driver.read_exposure(session);
    env.check.expect(exposure == bench.exposure(session), "exposure reads " + gsk::exposure_text(exposure) +
                                                              " " + when + ", model " +
                                                              gsk::exposure_text(bench.exposure(session)));
  };
  // a passing order on the session, sent whole at the next sequence number
  auto passing = [&](const std::string& name) {
    uint64_t id = single(bench, bench.order(session, kBuy, 1, 10), RiskReason::kNone, name);
    const RoundReport& report = bench.report(id);
    bool sent = report.reported && report.report.outcome == gsk::Outcome::kSent;
    env.check.expect(sent, name + ": trigger " + std::to_string(id) + " not reported sent");
    env.check.expect(!sent || report.report.seq == next_seq,
                     name + ": sent at sequence " + std::to_string(report.report.seq) + ", expected " +
                         std::to_string(next_seq));
    if (sent) next_seq += static_cast<uint32_t>(order_bytes);
    read_snd_nxt("after " + name);
    return id;
  };

  // pick of an order on the idle port, counted from its copy's start
  read_snd_nxt("after bring-up");
  uint64_t calibration = passing("calibration");
  std::vector<const RiskCheck*> picks = bench.checks_of(calibration);
  if (picks.empty() || !picks.back()->pick.exact()) {
    env.check.fail("calibration order left no exact pick on the idle port");
    return bench.finish();
  }
  int64_t pick_after_copy = static_cast<int64_t>(picks.back()->pick.hi) -
                            static_cast<int64_t>(copy_start(bench, calibration));

  // The blocker ends (12 + length) / 4 cycles after its start, and the copy
  // starts one cycle after it, so the centre length ends the blocker in the
  // cycle of the order's verdict.
  int64_t centre = 4 * (1 + pick_after_copy + static_cast<int64_t>(kVerdict)) - 12;
  int64_t first = std::max<int64_t>(14, centre - 48);
  int64_t last = centre + 64;
  std::printf("cancel sweep: pick %lld cycles after the copy, raw lengths %lld to %lld\n",
              static_cast<long long>(pick_after_copy), static_cast<long long>(first),
              static_cast<long long>(last));

  int on_wire = 0;
  int off_wire = 0;
  bool first_on_wire = false;
  int64_t last_abort = -1;
  for (int64_t length = first; length <= last; length++) {
    std::string name = "raw frame of " + std::to_string(length) + " bytes";
    uint64_t idle = bench.idle_from();
    env.run_until([&] { return env.cycle >= idle && !env.port_tx[0]->in_frame(); }, 5000,
                  "idle feeds and port");
    size_t frames_from = env.block_frames[0].size();

    // The blocker carries a local experimental EtherType, so the packet
    // checks leave its random body alone. The order's copy starts in the
    // cycle after the blocker's start character.
    const gsk::PortConfig& port = env.config.ports[0];
    Bytes raw(port.next_hop_mac.begin(), port.next_hop_mac.end());
    raw.insert(raw.end(), port.local_mac.begin(), port.local_mac.end());
    raw.push_back(0x88);
    raw.push_back(0xB5);
    while (raw.size() < static_cast<size_t>(length)) raw.push_back(static_cast<uint8_t>(env.random()));
    Bytes wire = raw;
    if (wire.size() < 60) wire.resize(60, 0);
    uint32_t crc = gsk::crc32(wire);
    for (int i = 0; i < 4; i++) wire.push_back(static_cast<uint8_t>(crc >> (8 * i)));
    test.raw_from_host[0].push_back(wire);
    env.host_tx->send(gsk::encode_record(gsk::RecordType::kRawPort, 0, raw));
    if (!env.run_until([&] { return env.port_tx[0]->in_frame(); }, 5000, name + " started")) break;
    uint64_t planned = env.cycle + 1;
    gsk::Trigger trigger = bench.order(session, kBuy, 200, 10);
    uint64_t id = bench.send(trigger, planned);
    env.check.expect(copy_start(bench, id) == planned, "stimulus: " + name + ": copy placed at " +
                                                           std::to_string(copy_start(bench, id)) +
                                                           ", planned " + std::to_string(planned));
    bench.round(name);

    // outcome against the model
    gsk::RiskVerdict verdict = bench.last_verdict(id);
    env.check.expect(verdict.checked && !verdict.pass && verdict.reason == RiskReason::kOrderQuantity,
                     "stimulus: " + name + ": the model does not reject the order on its quantity");
    const RoundReport& report = bench.report(id);
    env.check.expect(report.reported && report.report.outcome == gsk::Outcome::kRisk &&
                         report.report.risk_reason == static_cast<int>(verdict.reason),
                     name + ": trigger " + std::to_string(id) + " reported " +
                         (report.reported ? gsk::outcome_name(report.report.outcome) : "nothing") +
                         " with reason bits " + std::to_string(report.report.risk_reason) + ", model OUT_RISK with " +
                         reason_text(verdict.reason));

    // the order's frames on port 0, errored or whole
    int errored = 0;
    bool blocker_seen = false;
    uint64_t blocker_end = 0;
    for (size_t i = frames_from; i < env.block_frames[0].size(); i++) {
      const ReceivedFrame& frame = env.block_frames[0][i];
      if (!frame.error_char && frame.bytes == wire) {
        blocker_seen = true;
        blocker_end = frame.end_cycle;
        continue;
      }
      if (frame.error_char) {
        errored++;
        continue;
      }
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      bool order = parsed.is_tcp && parsed.packet.payload.size() == order_bytes &&
                   parsed.packet.tcp.seq == next_seq;
      env.check.expect(!order, name + ": the rejected order was sent whole at cycle " +
                                   std::to_string(frame.start_cycle));
    }
    env.check.expect(blocker_seen, name + ": the raw frame did not leave port 0 whole");
    const std::vector<gsk::AbortReport>& aborts = bench.aborts[id];
    env.check.expect(static_cast<int>(aborts.size()) == errored && errored <= 1,
                     name + ": " + std::to_string(errored) + " errored frames on port 0 and " +
                         std::to_string(aborts.size()) + " abort reports");
    for (const gsk::AbortReport& abort : aborts) {
      env.check.expect(abort.reason == gsk::kAbortRisk && abort.risk_reason == static_cast<int>(verdict.reason) &&
                           abort.port == 0 && abort.seq == next_seq,
                       name + ": abort report with reason " + std::to_string(abort.reason) + ", reason bits " +
                           std::to_string(abort.risk_reason) + ", port " + std::to_string(abort.port) +
                           " and sequence " + std::to_string(abort.seq));
    }
    if (errored > 0) {
      on_wire++;
      last_abort = length;
      first_on_wire |= length == first;
    } else {
      off_wire++;
    }
    std::printf("cancel sweep: %lld bytes, blocker ends %lld cycles after the copy's start, order %s\n",
                static_cast<long long>(length),
                static_cast<long long>(blocker_end) - static_cast<long long>(planned),
                errored ? "aborted on the wire" : "not on the wire");

    // sequence state, counters and exposure, then the session's next order
    read_snd_nxt("after " + name);
    expect_counters("after " + name);
    passing("order after " + name);
  }

  std::printf("cancel sweep: %d orders aborted on the wire, %d with nothing on the wire\n", on_wire, off_wire);
  env.check.expect(on_wire > 0 && off_wire > 0,
                   "stimulus: the sweep does not span the order's start, " + std::to_string(on_wire) +
                       " aborted and " + std::to_string(off_wire) + " with nothing on the wire");
  env.check.expect(first_on_wire,
                   "stimulus: the shortest blocker already leaves nothing of the order on the wire");
  env.check.expect(last_abort < last - 16,
                   "stimulus: fewer than 16 blocker lengths after the last abort on the wire");
  return bench.finish();
}

// RL-6: order 1 passes and waits at a busy port, order 2 is rejected on open
// quantity only because of it, order 1 is cancelled at its grant as stale and
// order 2 marked failed behind it. The reject is void and order 2 is checked
// again and sent.
bool tc_risk_void_reject(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  int session = 0;
  if (!start(test, bench, 6, true, [&] {
        session = test.sessions[0];
        env.config.sessions[session].deadline = 80;
      })) {
    return false;
  }
  std::vector<int> background = {test.sessions[2], test.sessions[4]};
  RiskLimits limits = wide_limits();
  limits.open_buy = 19;
  bench.commit_limits(session, limits);

  uint64_t voided = 0;
  uint64_t sent_after = 0;
  for (int round = 0; round < 12; round++) {
    set_buy_counter(bench, session, 0);
    uint32_t rejects_before = env.read(reg::risk_counter(static_cast<int>(RiskReason::kOpenQuantity)));

    // frames of 256 bytes from other sessions fill the port ahead of order 1
    uint64_t base = bench.idle_from();
    int frames = 3;
    for (int k = 0; k < frames; k++) {
      gsk::Trigger filler = test.random_trigger(background[k % 2], 3);
      filler.patch_count = 0;
      bench.send(filler, base + 20 * k);
    }
    gsk::Trigger first = bench.order(session, kBuy, 10, 10);
    gsk::Trigger second = bench.order(session, kBuy, 10, 10);
    uint64_t first_start = base + 20 * frames + 10;
    bench.send(first, first_start);
    uint64_t second_start = first_start + 100 + 20 * static_cast<uint64_t>(round);
    bench.send(second, second_start);
    const RiskCopy& copy = *std::find_if(bench.copies.begin(), bench.copies.end(),
                                         [&](const RiskCopy& c) { return c.id == first.id && c.feed == 0; });
    const ScheduledFrame& feed = env.sent_copies[copy.index].frame;
    gsk::ParsedFrame parsed = gsk::parse_frame(feed.bytes);
    uint64_t fields = feed.byte_cycle(parsed.l4_offset + 8 + 12 + 8 * first.patch_count);
    bench.imply(first.id, 0, {fields + 1, fields + 40}, fields + 48);
    test.outcome_override[first.id] = gsk::Outcome::kStale;
    bench.other_outcomes[second.id] = {gsk::Outcome::kStale};
    bench.allow_unseen(session, RiskReason::kOpenQuantity);
    bench.round("void reject round " + std::to_string(round));

    uint32_t rejects = env.read(reg::risk_counter(static_cast<int>(RiskReason::kOpenQuantity))) - rejects_before;
    const RoundReport& report = bench.report(second.id);
    bool sent = report.reported && report.report.outcome == gsk::Outcome::kSent;
    env.check.expect(!report.reported || report.report.outcome != gsk::Outcome::kRisk,
                     "trigger " + std::to_string(second.id) + ": a void reject retired its trigger with OUT_RISK");
    env.check.expect(rejects <= 1, "round " + std::to_string(round) + ": " + std::to_string(rejects) +
                                       " open quantity rejects for one void");
    voided += rejects == 1;
    sent_after += rejects == 1 && sent;
    std::printf("void round %d: first %s, second %s, open quantity rejects %u\n", round,
                bench.report(first.id).reported ? gsk::outcome_name(bench.report(first.id).report.outcome) : "none",
                report.reported ? gsk::outcome_name(report.report.outcome) : "none", rejects);
  }
  env.check.expect(sent_after > 0, "stimulus: no round had a void reject followed by the order's own send (" +
                                       std::to_string(voided) + " voids)");
  return bench.finish();
}

// random traffic where limits bind for about one order in ten, with host
// adjusts, feed faults and peer impairments
bool tc_risk_random(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 8, true)) return false;
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.fast_retransmission",
                        "tcp.analysis.spurious_retransmission", "tcp.analysis.out_of_order",
                        "tcp.analysis.lost_segment", "tcp.analysis.ack_lost_segment",
                        "tcp.analysis.duplicate_ack"};
  for (auto& peer : env.peers) {
    peer->faults.drop_ack = 0.05;
    peer->faults.duplicate_ack = 0.05;
    peer->faults.reorder = 0.05;
    peer->faults.drop_data = 0.02;
  }
  for (int session : test.sessions) {
    RiskLimits limits = wide_limits();
    limits.order_quantity = 100;
    limits.order_notional = 60000;
    limits.open_buy = 2000;
    limits.open_sell = 2000;
    limits.open_notional = 400000;
    bench.commit_limits(session, limits);
  }

  uint64_t checked = 0;
  uint64_t rejected = 0;
  std::vector<int> templates = {kBuy, kSell, kSameSlot, kCancel, 1};
  for (int round = 0; round < 90; round++) {
    uint64_t base = bench.idle_from();
    std::vector<uint64_t> ids;
    for (int session : test.sessions) {
      if (env.random() % 3 == 0) continue;
      int tpl = templates[env.random() % templates.size()];
      uint64_t quantity = 1 + env.random() % 104;
      uint64_t price = 1 + env.random() % 600;
      if (tpl == kSameSlot) quantity = price = 1 + env.random() % 260;
      gsk::Trigger trigger = bench.order(session, tpl, quantity, price);
      if (env.random() % 40 == 0) trigger.patch_count = 0;
      RiskOrder pair;
      pair.a = trigger;
      pair.b = trigger;
      pair.skew = static_cast<int>(env.random() % 9) - 4;
      pair.earliest = base + env.random() % 120;
      int fault = static_cast<int>(env.random() % 10);
      if (fault == 0) pair.corrupt_a = true;
      if (fault == 1) pair.fault_a.error_char_at = 60 + static_cast<int>(env.random() % 20);
      if (fault == 2) {
        pair.corrupt_a = true;
        pair.corrupt_b = true;
      }
      if (fault == 3) pair.send_b = false;
      bench.send(pair);
      ids.push_back(trigger.id);
    }
    // host adjusts inside the round, and a limit commit now and then
    for (int k = 0; k < 2; k++) {
      int session = test.sessions[env.random() % test.sessions.size()];
      RiskCounter counter = static_cast<RiskCounter>(env.random() % 3);
      uint64_t amount = counter == RiskCounter::kOpenNotional ? env.random() % 40000 : env.random() % 300;
      uint64_t when = base + env.random() % 200;
      bench.at(when, [&bench, session, counter, amount, when] {
        bench.post_adjust(when, session, counter, amount);
      });
    }
    if (round % 15 == 14) {
      int session = test.sessions[env.random() % test.sessions.size()];
      RiskLimits limits = bench.limits(session);
      limits.open_buy = 1000 + env.random() % 2000;
      limits.open_notional = 200000 + env.random() % 400000;
      bench.commit_limits(session, limits);
    }
    bench.round("random round " + std::to_string(round));
    for (uint64_t id : ids) {
      for (const RiskCheck* check : bench.checks_of(id)) {
        const gsk::RiskVerdict& verdict = bench.timeline.verdict(check->check);
        checked += verdict.checked;
        rejected += verdict.checked && !verdict.pass;
      }
    }
    // the host takes fills off so the open limits bind only now and then
    if (round % 3 == 2) {
      for (int session : test.sessions) {
        if (env.random() % 2) continue;
        bench.adjust(session, RiskCounter::kOpenBuy, env.random() % 900);
        bench.adjust(session, RiskCounter::kOpenNotional, env.random() % 200000);
        bench.adjust(session, RiskCounter::kOpenSell, env.random() % 900);
      }
    }
  }
  double percent = checked ? 100.0 * static_cast<double>(rejected) / static_cast<double>(checked) : 0.0;
  std::printf("random: %llu checks, %llu rejected (%.1f%%)\n", static_cast<unsigned long long>(checked),
              static_cast<unsigned long long>(rejected), percent);
  env.check.expect(percent >= 5.0 && percent <= 20.0,
                   "stimulus: limits bound for " + std::to_string(percent) + "% of checks, not about 10%");
  return bench.finish();
}

// register setup of the load tests: every order checked and none rejected
bool enable_unbound_checks(TopTest& test, const std::vector<int>& templates, int quantity_slot,
                           int price_slot) {
  BlockDriver& driver = test.driver;
  Env& env = test.env;
  env.config.risk_enable = true;
  bool ok = driver.expect_ok(env.write(reg::kCtrl, driver.ctrl_value()), "CTRL write");
  for (int tpl : templates) {
    driver.stage_descriptor(descriptor(RiskClass::kBuy, quantity_slot, price_slot, 0, 0xFFFFFFFFu));
    ok &= driver.expect_ok(driver.risk_command(RiskOp::kCommitDescriptor, tpl), "descriptor commit");
  }
  RiskLimits open;
  open.order_quantity = 0xFFFFFFFFu;
  open.order_notional = ~0ull;
  open.open_buy = 0xFFFFFFFFu;
  open.open_sell = 0xFFFFFFFFu;
  open.open_notional = ~0ull;
  driver.stage_limits(open);
  for (int session : test.sessions) {
    ok &= driver.expect_ok(driver.risk_command(RiskOp::kCommitLimits, session), "limit commit");
  }
  return ok;
}

// no reject, and the checks counted
bool expect_no_rejects(TopTest& test, uint64_t least_checks) {
  Env& env = test.env;
  uint32_t checks = env.read(reg::risk_counter(0));
  env.check.expect(checks >= least_checks, "PST_CHECKS reads " + std::to_string(checks) + ", at least " +
                                               std::to_string(least_checks) + " checked orders were sent");
  for (int index = 1; index < gsk::kRiskStats; index++) {
    uint32_t value = env.read(reg::risk_counter(index));
    env.check.expect(value == 0, std::string("risk counter ") +
                                     reason_text(static_cast<RiskReason>(index)) + " reads " +
                                     std::to_string(value) + " with no limit binding");
  }
  return env.check.failures.empty();
}

size_t sent_orders(TopTest& test, const std::set<int>& templates) {
  size_t count = 0;
  for (const gsk::Commit& commit : test.dedup->commits()) {
    const gsk::CopyClass& cls = test.dedup->results()[commit.copy_index].copy_class;
    count += commit.outcome == gsk::Outcome::kSent && templates.count(cls.trigger.template_byte & 0x7F);
  }
  return count;
}

LoadOptions latency_options(const std::vector<int>& templates, bool short_templates) {
  LoadOptions options;
  if (short_templates) {
    options.configure = [](TopTest& test) {
      for (int k = 0; k < kShortCount; k++) {
        int length = k + 1;
        test.set_template(kShortFirst + k, length, {{0, static_cast<uint8_t>(std::min(length, 4))}});
      }
    };
  }
  options.prepare = [templates](TopTest& test) { return enable_unbound_checks(test, templates, 0, 0); };
  options.shape = [](TopTest&, gsk::Trigger& trigger) {
    for (uint64_t& patch : trigger.patches) patch &= 0xFFFF;
  };
  options.templates = templates;
  options.take_case = [](int, int patches) { return patches >= 1; };
  options.check = [templates](TopTest& test) {
    std::set<int> checked(templates.begin(), templates.end());
    return expect_no_rejects(test, sent_orders(test, checked));
  };
  return options;
}

bool tm_latency_risk(Env& env) { return latency_test(env, latency_options({1, 2, 3, 4}, false)); }

bool tm_latency_risk_short(Env& env) {
  std::vector<int> templates;
  for (int k = 0; k < kShortCount; k++) templates.push_back(kShortFirst + k);
  return latency_test(env, latency_options(templates, true));
}

// every order of template 3 checked: quantity in slot 1 (3 bytes), price in slot 2 (1 byte)
bool throughput_risk(Env& env, bool one_session) {
  LoadOptions options;
  options.one_session_per_port = one_session;
  options.prepare = [](TopTest& test) { return enable_unbound_checks(test, {3}, 1, 2); };
  options.shape = [](TopTest&, gsk::Trigger& trigger) {
    trigger.patch_count = 3;
    trigger.patches[1] &= 0xFFF;
  };
  options.check = [](TopTest& test) {
    Env& env = test.env;
    size_t orders = sent_orders(test, {3});
    bool ok = expect_no_rejects(test, orders);
    uint32_t checks = env.read(reg::risk_counter(0));
    env.check.expect(checks == orders, "PST_CHECKS reads " + std::to_string(checks) + " for " +
                                           std::to_string(orders) + " orders picked once each");

    // every committed order stays in the counters of its session
    std::map<int, RiskExposure> expected;
    for (const gsk::Commit& commit : test.dedup->commits()) {
      if (commit.outcome != gsk::Outcome::kSent) continue;
      const gsk::Trigger& trigger = test.dedup->results()[commit.copy_index].copy_class.trigger;
      uint64_t quantity = trigger.patches[1] & 0xFFFFFF;
      uint64_t price = trigger.patches[2] & 0xFF;
      expected[commit.session].buy += static_cast<uint32_t>(quantity);
      expected[commit.session].notional += quantity * price;
    }
    for (int session : test.sessions) {
      RiskExposure read = test.driver.read_exposure(session);
      env.check.expect(read == expected[session], "session " + std::to_string(session) + " exposure reads " +
                                                      gsk::exposure_text(read) + ", committed orders " +
                                                      gsk::exposure_text(expected[session]));
    }
    return ok && env.check.failures.empty();
  };
  return throughput_test(env, options);
}

bool tm_throughput_risk(Env& env) { return throughput_risk(env, false); }
bool tm_throughput_risk_one_session(Env& env) { return throughput_risk(env, true); }

namespace {

enum class InCheck { kRemove, kFin, kRst };

// a session closed while the risk check of its order runs, then installed again
struct InCheckCase {
  InCheck kind = InCheck::kRemove;
  bool speculation = false;
  int64_t offset = 0;
  int session = 0;
  gsk::SessionConfig install;
  uint64_t id = 0;
  uint64_t after_id = 0;
  size_t length = 0;
  uint64_t pick = 0;
  int request = -1;
  uint64_t response = 0;
  uint64_t halt = 0;
  uint64_t removed = 0;
  uint64_t reinstall = 0;
  std::string name;
};

struct SessionRecord {
  uint64_t cycle = 0;
  gsk::HostRecord record;
};

std::vector<SessionRecord> session_records(Env& env, int session, gsk::RecordType type) {
  std::vector<SessionRecord> list;
  for (const StreamRecord& stream : env.host_rx->records) {
    gsk::HostRecord record = gsk::decode_record(stream.bytes);
    if (record.error.empty() && record.type == static_cast<int>(type) && record.source == session) {
      list.push_back({stream.first_cycle, record});
    }
  }
  return list;
}

// the first event of a kind after a cycle, or none
const SessionRecord* find_event(const std::vector<SessionRecord>& events, gsk::SessionEvent kind,
                                uint64_t after) {
  for (const SessionRecord& event : events) {
    if (event.cycle >= after && event.record.length == 12 &&
        (event.record.word(0) & 7) == static_cast<uint32_t>(kind)) {
      return &event;
    }
  }
  return nullptr;
}

struct RetxCounts {
  uint32_t stored = 0;
  uint32_t freed = 0;
  uint32_t rollback = 0;
};

RetxCounts retx_counts(Env& env) {
  return {env.read(reg::retx_counter(0)), env.read(reg::retx_counter(1)), env.read(reg::retx_counter(2))};
}

const char* in_check_name(InCheck kind) {
  return kind == InCheck::kRemove ? "remove" : kind == InCheck::kFin ? "FIN" : "RST";
}

}  // namespace

// A remove, FIN or RST lands while the risk check of an idle session's order
// runs, with SPEC_EN clear and set. The order is sent whole once the check has
// passed, the removal waits for its commit and acknowledgment, and the same
// session index then takes a new install and one more order.
bool tc_risk_remove_in_check(Env& env) {
  TopTest test(env);
  RiskBench bench(test);
  if (!start(test, bench, 61, false)) return false;
  Checker& check = env.check;
  env.host_rx->ready_probability = 1.0;
  bench.watched.clear();
  test.allowed_flags = {"tcp.analysis.retransmission", "tcp.analysis.lost_segment",
                        "tcp.analysis.ack_lost_segment"};
  test.allowed_peer_flags = {"tcp.analysis.duplicate_ack", "tcp.analysis.reused_ports"};

  // write response of SESS_CMD remove after its post, on a spare session
  constexpr int kSpare = 44;
  env.config.sessions[kSpare] = test.session_defaults(kSpare, 0);
  if (!test.driver.install_session(kSpare)) return bench.finish();
  int spare_remove = env.axil->post_write(reg::kSessionCommand, kSpare | 1u << 8);
  uint64_t spare_posted = env.cycle;
  env.run_until([&] { return env.axil->done(spare_remove); }, 1000, "remove of the spare session");
  if (!env.axil->done(spare_remove)) return bench.finish();
  uint64_t command_latency = env.axil->result(spare_remove).cycle - spare_posted;
  test.expected_events[kSpare].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
  env.run(500);
  env.config.sessions[kSpare].installed = false;
  env.peers[0]->sessions.erase(kSpare);

  PickTiming timing[2];
  timing[0] = calibrate(bench, test.sessions[0]);
  bench.set_speculation(true);
  timing[1] = calibrate(bench, test.sessions[0]);
  if (!timing[0].ok || !timing[1].ok) return bench.finish();
  std::printf("SESS_CMD remove answered %llu cycles after its post\n",
              static_cast<unsigned long long>(command_latency));

  std::vector<InCheckCase> cases;
  size_t next_session = 1;
  for (bool speculation : {false, true}) {
    for (int64_t offset = -3; offset <= 12; offset++) {
      InCheckCase item;
      item.speculation = speculation;
      item.offset = offset;
      cases.push_back(item);
    }
    for (InCheck kind : {InCheck::kFin, InCheck::kRst}) {
      for (int64_t offset = -6; offset <= 12; offset += 3) {
        InCheckCase item;
        item.kind = kind;
        item.speculation = speculation;
        item.offset = offset;
        cases.push_back(item);
      }
    }
  }
  for (InCheckCase& item : cases) item.session = test.sessions[next_session++];

  std::set<int64_t> offsets_seen[2];
  size_t halts_in_check = 0;
  for (InCheckCase& item : cases) {
    int session = item.session;
    int port = env.config.sessions[session].port;
    ExchangePeer& peer = *env.peers[port];
    const PickTiming& calibrated = timing[item.speculation];
    item.name = "session " + std::to_string(session) + " (" + in_check_name(item.kind) + ", SPEC_EN " +
                (item.speculation ? "set" : "clear") + ", offset " + std::to_string(item.offset) + ")";
    bench.set_speculation(item.speculation);
    item.install = env.config.sessions[session];
    bench.watched = {session};
    // the halted session never sees the order acknowledged, so it goes to the host
    if (item.kind == InCheck::kRst) peer.sessions[session].withhold_acks = true;
    RetxCounts before = retx_counts(env);

    gsk::Trigger trigger = bench.order(session, kBuy, 10, 10);
    item.id = bench.send(trigger, bench.idle_from() + 200);
    item.length = gsk::apply_template(env.config.templates[kBuy], trigger).size();
    item.pick = copy_start(bench, item.id) + static_cast<uint64_t>(calibrated.pick_after_copy);
    int64_t when = static_cast<int64_t>(item.pick) + item.offset;
    if (item.kind == InCheck::kRemove) {
      uint64_t post = static_cast<uint64_t>(when - static_cast<int64_t>(command_latency));
      size_t index = static_cast<size_t>(&item - cases.data());
      bench.at(post, [&env, &cases, index] {
        cases[index].request =
            env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(cases[index].session) | 1u << 8);
      });
      // A removal answered by the pick may take hold before the order reaches
      // its queue head. One answered later must leave it sent, checked below.
      bench.other_outcomes[item.id] = {gsk::Outcome::kRemoved};
    } else {
      PeerSession& state = peer.sessions[session];
      gsk::TcpFields tcp;
      tcp.seq = state.snd_nxt;
      tcp.ack = state.rcv_nxt;
      tcp.window = state.window_raw;
      tcp.flags = item.kind == InCheck::kFin ? gsk::kTcpFin | gsk::kTcpAck : gsk::kTcpRst | gsk::kTcpAck;
      // the halt record follows the segment's start by about 30 cycles, which
      // spreads the halts from before the pick to after the offer
      peer.send_segment(session, tcp, {}, static_cast<uint64_t>(when - 30));
      if (item.kind == InCheck::kFin) state.snd_nxt++;
      bench.other_outcomes[item.id] = {gsk::Outcome::kClosing};
      test.expected_events[session].push_back(
          {static_cast<int>(item.kind == InCheck::kFin ? gsk::SessionEvent::kFin : gsk::SessionEvent::kRst), 0});
    }
    test.expected_events[session].push_back({static_cast<int>(gsk::SessionEvent::kRemoved), 0});
    bench.round(item.name);

    // a halted session is taken back by the host
    if (item.kind != InCheck::kRemove) {
      gsk::SessionEvent kind = item.kind == InCheck::kFin ? gsk::SessionEvent::kFin : gsk::SessionEvent::kRst;
      env.run_until(
          [&] { return find_event(session_records(env, session, gsk::RecordType::kSessionEvent), kind, 0) != nullptr; },
          20000, "halt record of " + item.name);
      std::vector<SessionRecord> events = session_records(env, session, gsk::RecordType::kSessionEvent);
      const SessionRecord* halt = find_event(events, kind, 0);
      if (!halt) return bench.finish();
      item.halt = halt->cycle;
      item.request = env.axil->post_write(reg::kSessionCommand, static_cast<uint32_t>(session) | 1u << 8);
    }
    bool answered = env.run_until([&] { return item.request >= 0 && env.axil->done(item.request); }, 20000,
                                  "remove of " + item.name);
    if (!answered) return bench.finish();
    const AxilResult& response = env.axil->result(item.request);
    item.response = response.cycle;
    check.expect(response.response == reg::kOkay, item.name + ": remove refused");
    bool removed = env.run_until(
        [&] {
          return find_event(session_records(env, session, gsk::RecordType::kSessionEvent),
                            gsk::SessionEvent::kRemoved, 0) != nullptr;
        },
        40000, "SEV_REMOVED of " + item.name);
    if (!removed) return bench.finish();
    SessionRecord event = *find_event(session_records(env, session, gsk::RecordType::kSessionEvent),
                                      gsk::SessionEvent::kRemoved, 0);
    item.removed = event.cycle;
    test.removed_at[session] = item.removed;
    uint32_t read_una = env.read(reg::session_word(session, 1));
    uint32_t read_nxt = env.read(reg::session_word(session, 2));
    env.run(1000);
    RetxCounts after = retx_counts(env);

    // the order is sent exactly when the model's outcome is OUT_SENT
    const RoundReport& report = bench.report(item.id);
    bool sent = report.reported && report.report.outcome == gsk::Outcome::kSent;
    int64_t response_offset = static_cast<int64_t>(item.response) - static_cast<int64_t>(item.pick);
    bool must_send = item.kind == InCheck::kRemove && response_offset >= 1;
    if (item.kind == InCheck::kRemove) offsets_seen[item.speculation].insert(response_offset);
    bool halt_in_check = item.kind != InCheck::kRemove && item.halt > item.pick &&
                         item.halt <= item.pick + kVerdict + 1;
    halts_in_check += halt_in_check && sent;
    check.expect(!must_send || sent, item.name + ": remove answered " + std::to_string(response_offset) +
                                         " cycles after the pick stopped the check in flight, outcome " +
                                         (report.reported ? gsk::outcome_name(report.report.outcome) : "none"));
    uint32_t nxt = item.install.snd_nxt + static_cast<uint32_t>(sent ? item.length : 0);
    uint32_t una = item.kind == InCheck::kRst ? item.install.snd_una : nxt;
    check.expect(event.record.word(1) == una && event.record.word(2) == nxt,
                 item.name + ": SEV_REMOVED SEQ " + std::to_string(event.record.word(1)) + " ACK " +
                     std::to_string(event.record.word(2)) + ", expected snd_una " + std::to_string(una) +
                     " snd_nxt " + std::to_string(nxt) + " (" + (sent ? "order sent, " : "order not sent, ") +
                     "snd_nxt before it " + std::to_string(item.install.snd_nxt) + ")");
    check.expect(read_una == una && read_nxt == nxt,
                 item.name + ": R_SND_UNA " + std::to_string(read_una) + " R_SND_NXT " + std::to_string(read_nxt) +
                     " after the removal, expected " + std::to_string(una) + " and " + std::to_string(nxt));
    check.expect(after.stored - before.stored == (sent ? 1u : 0u) && after.freed - before.freed == (sent ? 1u : 0u) &&
                     after.rollback == before.rollback,
                 item.name + ": BST_SEGMENTS +" + std::to_string(after.stored - before.stored) + ", BST_FREED +" +
                     std::to_string(after.freed - before.freed) + ", BST_ROLLBACK +" +
                     std::to_string(after.rollback - before.rollback) + " 1000 cycles after SEV_REMOVED, expected +" +
                     std::to_string(sent ? 1 : 0) + ", +" + std::to_string(sent ? 1 : 0) + ", +0");

    // the old install's frames end before the removal completes
    for (const ReceivedFrame& frame : env.block_frames[port]) {
      gsk::ParsedFrame parsed = gsk::parse_frame(frame.bytes);
      if (!parsed.is_tcp || parsed.packet.tcp.source_port != item.install.local_port) continue;
      if (frame.start_cycle < copy_start(bench, item.id)) continue;
      check.expect(!frame.error_char, item.name + ": frame at cycle " + std::to_string(frame.start_cycle) +
                                          " aborted");
      check.expect(frame.end_cycle < item.removed, item.name + ": frame at cycle " +
                                                       std::to_string(frame.start_cycle) + " ends at cycle " +
                                                       std::to_string(frame.end_cycle) + ", SEV_REMOVED at cycle " +
                                                       std::to_string(item.removed));
    }

    // a halted session hands its unacknowledged order to the host
    std::vector<SessionRecord> unacked = session_records(env, session, gsk::RecordType::kUnacked);
    if (item.kind == InCheck::kRst && sent) {
      Bytes payload = gsk::apply_template(env.config.templates[kBuy], trigger);
      bool whole = unacked.size() == 1 && unacked[0].record.word(0) == item.install.snd_nxt &&
                   Bytes(unacked[0].record.body.begin() + 4, unacked[0].record.body.end()) == payload &&
                   unacked[0].cycle < item.removed;
      check.expect(whole, item.name + ": " + std::to_string(unacked.size()) +
                              " REC_UNACKED records, expected one with the order's " +
                              std::to_string(payload.size()) + " bytes at sequence " +
                              std::to_string(item.install.snd_nxt) + " before SEV_REMOVED");
    } else {
      check.expect(unacked.empty(), item.name + ": " + std::to_string(unacked.size()) + " REC_UNACKED records");
    }
    std::string halt_text = item.halt ? ", halt record " + std::to_string(static_cast<int64_t>(item.halt - item.pick))
                                      : std::string();
    std::printf("%s: pick %llu, remove answered %+lld%s, SEV_REMOVED %+lld, outcome %s\n", item.name.c_str(),
                static_cast<unsigned long long>(item.pick), static_cast<long long>(response_offset), halt_text.c_str(),
                static_cast<long long>(item.removed - item.pick),
                report.reported ? gsk::outcome_name(report.report.outcome) : "none");

    // the same index again, ahead of the old numbers, and one order on it
    peer.sessions.erase(session);
    gsk::SessionConfig fresh = test.session_defaults(session, port);
    fresh.snd_una = nxt + 0x10000 + static_cast<uint32_t>(env.random() % 0x10000);
    fresh.snd_nxt = fresh.snd_una;
    fresh.rcv_nxt = item.install.rcv_nxt + 0x10000 + static_cast<uint32_t>(env.random() % 0x10000);
    item.reinstall = env.cycle;
    test.reinstalls[session] = {item.reinstall, item.install, false};
    env.config.sessions[session] = fresh;
    if (!test.driver.install_session(session)) return bench.finish();
    RetxCounts again = retx_counts(env);
    item.after_id = bench.send(bench.order(session, kBuy, 10, 10), bench.idle_from());
    bench.round(item.name + ", order after the new install");
    env.run(1000);
    RetxCounts last = retx_counts(env);
    const RoundReport& after_report = bench.report(item.after_id);
    check.expect(after_report.reported && after_report.report.outcome == gsk::Outcome::kSent,
                 item.name + ": order after the new install reported " +
                     (after_report.reported ? gsk::outcome_name(after_report.report.outcome) : "never"));
    check.expect(last.stored - again.stored == 1 && last.freed - again.freed == 1,
                 item.name + ": order after the new install moved BST_SEGMENTS by " +
                     std::to_string(last.stored - again.stored) + " and BST_FREED by " +
                     std::to_string(last.freed - again.freed));
  }

  // the removes span the check from before the pick to after the offer
  for (int mode = 0; mode < 2; mode++) {
    bool spans = !offsets_seen[mode].empty() && *offsets_seen[mode].begin() < 0 &&
                 *offsets_seen[mode].rbegin() > static_cast<int64_t>(kVerdict + 1);
    check.expect(spans, std::string("stimulus: removes with SPEC_EN ") + (mode ? "set" : "clear") +
                            " do not span the check");
  }
  check.expect(halts_in_check > 0, "stimulus: no halt record fell between a pick and its offer");
  return bench.finish();
}

const bool registered = [] {
  auto& tests = added_tests();
  tests["tc_risk_limits"] = tc_risk_limits;
  tests["tc_risk_registers"] = tc_risk_registers;
  tests["tc_risk_exempt"] = tc_risk_exempt;
  tests["tc_risk_fields"] = tc_risk_fields;
  tests["tc_risk_kill_traffic"] = tc_risk_kill_traffic;
  tests["tc_risk_adjust_offsets"] = tc_risk_adjust_offsets;
  tests["tc_risk_commit_offsets"] = tc_risk_commit_offsets;
  tests["tc_risk_limit_words"] = tc_risk_limit_words;
  tests["tc_risk_spec_switch"] = tc_risk_spec_switch;
  tests["tc_risk_close"] = tc_risk_close;
  tests["tc_risk_halt"] = tc_risk_halt;
  tests["tc_risk_bad_copy_offsets"] = tc_risk_bad_copy_offsets;
  tests["tc_risk_both_ports"] = tc_risk_both_ports;
  tests["tc_risk_entry_reuse"] = tc_risk_entry_reuse;
  tests["tc_risk_short_templates"] = tc_risk_short_templates;
  tests["tc_risk_cancel_sweep"] = tc_risk_cancel_sweep;
  tests["tc_risk_void_reject"] = tc_risk_void_reject;
  tests["tc_risk_random"] = tc_risk_random;
  tests["tm_latency_risk"] = tm_latency_risk;
  tests["tm_latency_risk_short"] = tm_latency_risk_short;
  tests["tm_throughput_risk"] = tm_throughput_risk;
  tests["tm_throughput_risk_one_session"] = tm_throughput_risk_one_session;
  tests["tc_risk_remove_in_check"] = tc_risk_remove_in_check;
  return true;
}();

}  // namespace tb
