#include "gsk_risk.h"

#include <algorithm>
#include <limits>
#include <map>
#include <numeric>

namespace gsk {

const char* risk_reason_name(RiskReason reason) {
  switch (reason) {
    case RiskReason::kNone: return "none";
    case RiskReason::kKill: return "kill";
    case RiskReason::kFields: return "fields";
    case RiskReason::kBand: return "band";
    case RiskReason::kOrderQuantity: return "order_qty";
    case RiskReason::kOrderNotional: return "order_notional";
    case RiskReason::kOpenQuantity: return "open_qty";
    case RiskReason::kOpenNotional: return "open_notional";
  }
  return "unknown";
}

std::string exposure_text(const RiskExposure& exposure) {
  return "buy " + std::to_string(exposure.buy) + " sell " + std::to_string(exposure.sell) +
         " notional " + std::to_string(exposure.notional);
}

RiskValues risk_values(const TemplateConfig& tpl, const RiskDescriptor& descriptor,
                       const Trigger& trigger) {
  RiskValues values;
  auto take = [&](int slot, uint32_t& out) {
    if (slot >= trigger.patch_count || slot >= kNumSlots) {
      values.missing = true;
      return;
    }
    int width = tpl.slots[slot].width;
    uint64_t value = trigger.patches[slot];
    if (width < 8) value &= (1ull << (8 * width)) - 1;
    values.out_of_range |= (value >> 32) != 0;
    out = static_cast<uint32_t>(value);
  };
  take(descriptor.quantity_slot, values.quantity);
  take(descriptor.price_slot, values.price);
  values.notional = static_cast<uint64_t>(values.quantity) * values.price;
  return values;
}

RiskReason risk_reason(const RiskDescriptor& descriptor, const RiskValues& values,
                       const RiskLimits& limits, const RiskExposure& exposure, bool kill) {
  if (kill) return RiskReason::kKill;
  if (values.missing || values.out_of_range) return RiskReason::kFields;
  if (values.price < descriptor.price_min || values.price > descriptor.price_max) {
    return RiskReason::kBand;
  }
  if (values.quantity > limits.order_quantity) return RiskReason::kOrderQuantity;
  if (values.notional > limits.order_notional) return RiskReason::kOrderNotional;

  // sums at full width, so they never wrap
  bool sell = descriptor.risk_class == RiskClass::kSell;
  uint64_t open = sell ? exposure.sell : exposure.buy;
  uint64_t side_limit = sell ? limits.open_sell : limits.open_buy;
  if (open + values.quantity > side_limit) return RiskReason::kOpenQuantity;
  unsigned __int128 notional = static_cast<unsigned __int128>(exposure.notional) + values.notional;
  if (notional > limits.open_notional) return RiskReason::kOpenNotional;
  return RiskReason::kNone;
}

uint32_t risk_command_word(RiskOp op, int index, int counter) {
  return (static_cast<uint32_t>(index) & 0x7F) | (static_cast<uint32_t>(op) & 7) << 8 |
         (static_cast<uint32_t>(counter) & 3) << 12;
}

bool risk_command_accepted(uint32_t word, RiskClass staged_class, bool session_held) {
  uint32_t op = (word >> 8) & 7;
  uint32_t index = word & 0x7F;
  uint32_t counter = (word >> 12) & 3;
  if (op >= 4) return false;
  bool session_op = op != static_cast<uint32_t>(RiskOp::kCommitDescriptor);
  if (session_op && (index & 0x40)) return false;
  if (op == static_cast<uint32_t>(RiskOp::kAdjust) && counter == 3) return false;
  if (op == static_cast<uint32_t>(RiskOp::kCommitDescriptor) &&
      static_cast<uint32_t>(staged_class) == 3) {
    return false;
  }
  if (op == static_cast<uint32_t>(RiskOp::kWriteExposure) && session_held) return false;
  return true;
}

uint32_t risk_class_word(const RiskDescriptor& descriptor) {
  return (static_cast<uint32_t>(descriptor.risk_class) & 3) |
         (static_cast<uint32_t>(descriptor.quantity_slot) & 3) << 4 |
         (static_cast<uint32_t>(descriptor.price_slot) & 3) << 8;
}

RiskVerdict RiskState::evaluate(int session, const TemplateConfig& tpl, int tpl_index,
                                const Trigger& trigger) const {
  RiskVerdict verdict;
  verdict.session = session;
  const RiskDescriptor& descriptor = descriptors[tpl_index];
  if (descriptor.risk_class == RiskClass::kExempt) return verdict;
  verdict.checked = true;
  RiskValues values = risk_values(tpl, descriptor, trigger);
  verdict.reason = risk_reason(descriptor, values, limits[session], exposure[session],
                               kill[session] || kill_all);
  verdict.pass = verdict.reason == RiskReason::kNone;
  verdict.added = verdict.pass;
  verdict.sell = descriptor.risk_class == RiskClass::kSell;
  if (verdict.added) {
    verdict.quantity = values.quantity;
    verdict.notional = values.notional;
  }
  return verdict;
}

void RiskState::count(const RiskVerdict& verdict) {
  if (!verdict.checked) return;
  stats[kRiskStatChecks]++;
  if (verdict.pass) return;
  stats[static_cast<int>(verdict.reason)]++;
  rejects[verdict.session]++;
}

namespace {

template <typename T>
T saturating_add(T value, uint64_t amount) {
  uint64_t top = std::numeric_limits<T>::max();
  return static_cast<T>(amount > top - value ? top : value + amount);
}

template <typename T>
T saturating_sub(T value, uint64_t amount) {
  return static_cast<T>(amount >= value ? 0 : value - amount);
}

}  // namespace

void RiskState::grow(const RiskVerdict& verdict) {
  if (!verdict.added) return;
  RiskExposure& counters = exposure[verdict.session];
  uint32_t& side = verdict.sell ? counters.sell : counters.buy;
  side = saturating_add(side, verdict.quantity);
  counters.notional = saturating_add(counters.notional, verdict.notional);
}

void RiskState::shrink(const RiskVerdict& verdict) {
  if (!verdict.added) return;
  RiskExposure& counters = exposure[verdict.session];
  uint32_t& side = verdict.sell ? counters.sell : counters.buy;
  side = saturating_sub(side, verdict.quantity);
  counters.notional = saturating_sub(counters.notional, verdict.notional);
}

void RiskState::adjust(int session, RiskCounter counter, uint64_t amount) {
  RiskExposure& counters = exposure[session];
  switch (counter) {
    case RiskCounter::kOpenBuy: counters.buy = saturating_sub(counters.buy, amount); break;
    case RiskCounter::kOpenSell: counters.sell = saturating_sub(counters.sell, amount); break;
    case RiskCounter::kOpenNotional:
      counters.notional = saturating_sub(counters.notional, amount);
      break;
  }
}

int RiskTimeline::phase(Kind kind) {
  switch (kind) {
    case Kind::kLimits:
    case Kind::kDescriptor:
    case Kind::kExposure:
    case Kind::kKill:
    case Kind::kKillAll:
      return 0;
    case Kind::kAdjust:
    case Kind::kShrink:
      return 1;
    case Kind::kCheck:
      return 3;
  }
  return 3;
}

int RiskTimeline::add(const Event& event) {
  events_.push_back(event);
  return static_cast<int>(events_.size()) - 1;
}

int RiskTimeline::check(uint64_t pick, int session, int tpl_index, const TemplateConfig& tpl,
                        const Trigger& trigger) {
  Event event;
  event.cycle = pick;
  event.kind = Kind::kCheck;
  event.session = session;
  event.tpl_index = tpl_index;
  event.tpl = tpl;
  event.tpl.payload.clear();
  event.trigger = trigger;
  event.check = static_cast<int>(verdicts_.size());
  verdicts_.emplace_back();
  check_events_.push_back(add(event));
  return event.check;
}

int RiskTimeline::rollback(uint64_t cycle, int check) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kShrink;
  event.check = check;
  return add(event);
}

int RiskTimeline::commit_limits(uint64_t cycle, int session, const RiskLimits& limits) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kLimits;
  event.session = session;
  event.limits = limits;
  return add(event);
}

int RiskTimeline::commit_descriptor(uint64_t cycle, int tpl, const RiskDescriptor& descriptor) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kDescriptor;
  event.tpl_index = tpl;
  event.descriptor = descriptor;
  return add(event);
}

int RiskTimeline::write_exposure(uint64_t cycle, int session, const RiskExposure& exposure) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kExposure;
  event.session = session;
  event.exposure = exposure;
  return add(event);
}

int RiskTimeline::adjust(uint64_t cycle, int session, RiskCounter counter, uint64_t amount) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kAdjust;
  event.session = session;
  event.counter = counter;
  event.amount = amount;
  return add(event);
}

int RiskTimeline::set_kill(uint64_t cycle, int session, bool kill) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kKill;
  event.session = session;
  event.flag = kill;
  return add(event);
}

int RiskTimeline::set_kill_all(uint64_t cycle, bool kill) {
  Event event;
  event.cycle = cycle;
  event.kind = Kind::kKillAll;
  event.flag = kill;
  return add(event);
}

int RiskTimeline::session_of(int event) const {
  const Event& found = events_[event];
  switch (found.kind) {
    case Kind::kKillAll:
    case Kind::kDescriptor:
      return -1;
    case Kind::kShrink:
      return events_[check_events_[found.check]].session;
    default:
      return found.session;
  }
}

std::vector<RiskTimeline::Touch> RiskTimeline::touches(int check) const {
  const Event& own = events_[check_events_[check]];
  std::vector<Touch> list;
  for (const Event& event : events_) {
    switch (event.kind) {
      case Kind::kKillAll:
        list.push_back({event.cycle, false});
        break;
      case Kind::kDescriptor:
        if (event.tpl_index == own.tpl_index) list.push_back({event.cycle, false});
        break;
      case Kind::kLimits:
      case Kind::kKill:
        if (event.session == own.session) list.push_back({event.cycle, false});
        break;
      case Kind::kExposure:
      case Kind::kAdjust:
        if (event.session == own.session) list.push_back({event.cycle, true});
        break;
      case Kind::kShrink:
        if (events_[check_events_[event.check]].session == own.session) {
          list.push_back({event.cycle, true});
        }
        break;
      case Kind::kCheck:
        if (event.check != check && event.session == own.session) {
          list.push_back({event.cycle + kRiskVerdictCycles, true});
        }
        break;
    }
  }
  return list;
}

RiskState RiskTimeline::replay(uint64_t until, std::vector<RiskVerdict>& verdicts,
                               std::vector<std::string>& errors) const {
  RiskState state;
  verdicts.assign(verdicts_.size(), RiskVerdict{});
  std::vector<bool> landed(verdicts_.size(), false);
  std::vector<size_t> order(events_.size());
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) {
    const Event& first = events_[a];
    const Event& second = events_[b];
    if (first.cycle != second.cycle) return first.cycle < second.cycle;
    return phase(first.kind) < phase(second.kind);
  });

  // verdicts land in the grow phase of their cycle
  std::multimap<uint64_t, int> due;
  auto land = [&](uint64_t cycle, int before_phase) {
    while (!due.empty()) {
      auto first = due.begin();
      if (first->first > cycle || (first->first == cycle && before_phase <= kGrowPhase)) {
        break;
      }
      const RiskVerdict& verdict = verdicts[first->second];
      state.count(verdict);
      state.grow(verdict);
      landed[first->second] = true;
      due.erase(first);
    }
  };

  for (size_t index : order) {
    const Event& event = events_[index];
    if (event.cycle > until) break;
    land(event.cycle, phase(event.kind));
    switch (event.kind) {
      case Kind::kLimits:
        state.limits[event.session] = event.limits;
        break;
      case Kind::kDescriptor:
        state.descriptors[event.tpl_index] = event.descriptor;
        break;
      case Kind::kExposure:
        state.exposure[event.session] = event.exposure;
        break;
      case Kind::kKill:
        state.kill[event.session] = event.flag;
        break;
      case Kind::kKillAll:
        state.kill_all = event.flag;
        break;
      case Kind::kAdjust:
        state.adjust(event.session, event.counter, event.amount);
        break;
      case Kind::kShrink:
        if (event.check < 0 || event.check >= static_cast<int>(landed.size()) ||
            !landed[event.check]) {
          errors.push_back("rollback in cycle " + std::to_string(event.cycle) + " of check " +
                           std::to_string(event.check) + " before its verdict");
          break;
        }
        state.shrink(verdicts[event.check]);
        break;
      case Kind::kCheck: {
        RiskVerdict verdict = state.evaluate(event.session, event.tpl, event.tpl_index, event.trigger);
        verdict.pick = event.cycle;
        verdicts[event.check] = verdict;
        due.insert({event.cycle + kRiskVerdictCycles, event.check});
        break;
      }
    }
  }
  land(until, phase(Kind::kCheck));
  return state;
}

void RiskTimeline::run() {
  errors_.clear();
  final_ = replay(std::numeric_limits<uint64_t>::max(), verdicts_, errors_);
}

RiskState RiskTimeline::state_at(uint64_t cycle) const {
  std::vector<RiskVerdict> verdicts;
  std::vector<std::string> errors;
  return replay(cycle, verdicts, errors);
}

}  // namespace gsk
