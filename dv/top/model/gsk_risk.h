#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gsk_model.h"

namespace gsk {

// reject reasons (risk_reason_e), also the index of each reason's counter
enum class RiskReason : uint8_t {
  kNone = 0,
  kKill = 1,
  kFields = 2,
  kBand = 3,
  kOrderQuantity = 4,
  kOrderNotional = 5,
  kOpenQuantity = 6,
  kOpenNotional = 7,
};

const char* risk_reason_name(RiskReason reason);

constexpr int kRiskStats = 8;
constexpr int kRiskStatChecks = 0;
constexpr int kAbortRisk = 4;
constexpr uint64_t kRiskVerdictCycles = 7;

enum class RiskClass : uint8_t { kExempt = 0, kBuy = 1, kSell = 2 };
enum class RiskCounter : uint8_t { kOpenBuy = 0, kOpenSell = 1, kOpenNotional = 2 };
enum class RiskOp : uint8_t { kCommitLimits = 0, kCommitDescriptor = 1, kWriteExposure = 2, kAdjust = 3 };

struct RiskDescriptor {
  RiskClass risk_class = RiskClass::kExempt;
  int quantity_slot = 0;
  int price_slot = 0;
  uint32_t price_min = 0;
  uint32_t price_max = 0;
};

struct RiskLimits {
  uint32_t order_quantity = 0;
  uint64_t order_notional = 0;
  uint32_t open_buy = 0;
  uint32_t open_sell = 0;
  uint64_t open_notional = 0;
};

struct RiskExposure {
  uint32_t buy = 0;
  uint32_t sell = 0;
  uint64_t notional = 0;
  bool operator==(const RiskExposure& other) const {
    return buy == other.buy && sell == other.sell && notional == other.notional;
  }
  bool operator!=(const RiskExposure& other) const { return !(*this == other); }
};

std::string exposure_text(const RiskExposure& exposure);

// the checked values of one order, as written into its payload
struct RiskValues {
  bool missing = false;
  bool out_of_range = false;
  uint32_t quantity = 0;
  uint32_t price = 0;
  uint64_t notional = 0;
};

RiskValues risk_values(const TemplateConfig& tpl, const RiskDescriptor& descriptor,
                       const Trigger& trigger);

// first reason that applies to an order of a buy or sell template
RiskReason risk_reason(const RiskDescriptor& descriptor, const RiskValues& values,
                       const RiskLimits& limits, const RiskExposure& exposure, bool kill);

struct RiskVerdict {
  int session = 0;
  uint64_t pick = 0;
  bool checked = false;
  bool pass = true;
  RiskReason reason = RiskReason::kNone;
  bool added = false;
  bool sell = false;
  uint32_t quantity = 0;
  uint64_t notional = 0;
};

// RISK_CMD word, and whether the command is accepted. An exposure write is
// refused for a session that is installed or under removal (held).
uint32_t risk_command_word(RiskOp op, int index, int counter = 0);
bool risk_command_accepted(uint32_t word, RiskClass staged_class, bool session_held);

// descriptor and limit words as the staging registers take them
uint32_t risk_class_word(const RiskDescriptor& descriptor);

// the state of the check in one cycle
class RiskState {
 public:
  RiskVerdict evaluate(int session, const TemplateConfig& tpl, int tpl_index,
                       const Trigger& trigger) const;
  void count(const RiskVerdict& verdict);
  void grow(const RiskVerdict& verdict);
  void shrink(const RiskVerdict& verdict);
  void adjust(int session, RiskCounter counter, uint64_t amount);

  RiskDescriptor descriptors[kNumTemplates];
  RiskLimits limits[kNumSessions];
  RiskExposure exposure[kNumSessions];
  bool kill[kNumSessions] = {};
  bool kill_all = false;
  uint32_t stats[kRiskStats] = {};
  uint32_t rejects[kNumSessions] = {};
};

// Changes and checks in unit cycles, applied in cycle order. Within a cycle
// host writes come first, then adjusts and shrinks, then grows, and a check
// reads the state after all of them, so a change in cycle X is seen by every
// check picked in X or later. A grow lands kRiskVerdictCycles after its pick.
class RiskTimeline {
 public:
  int check(uint64_t pick, int session, int tpl_index, const TemplateConfig& tpl,
            const Trigger& trigger);
  // rollback of the frame of a check, a shrink when the check added
  int rollback(uint64_t cycle, int check);
  int check_event(int check) const { return check_events_[check]; }

  int commit_limits(uint64_t cycle, int session, const RiskLimits& limits);
  int commit_descriptor(uint64_t cycle, int tpl, const RiskDescriptor& descriptor);
  int write_exposure(uint64_t cycle, int session, const RiskExposure& exposure);
  int adjust(uint64_t cycle, int session, RiskCounter counter, uint64_t amount);
  int set_kill(uint64_t cycle, int session, bool kill);
  int set_kill_all(uint64_t cycle, bool kill);
  void move(int event, uint64_t cycle) { events_[event].cycle = cycle; }
  uint64_t cycle_of(int event) const { return events_[event].cycle; }
  // session of a change or check, -1 for a change of every session
  int session_of(int event) const;

  // the events a check can see, with the grows of the other checks of its session
  struct Touch {
    uint64_t cycle = 0;
    bool counter = false;
  };
  std::vector<Touch> touches(int check) const;

  // state after every event, and the verdicts
  void run();
  // state with every event up to and including cycle applied
  RiskState state_at(uint64_t cycle) const;
  const RiskState& state() const { return final_; }
  const RiskVerdict& verdict(int check) const { return verdicts_[check]; }
  size_t checks() const { return verdicts_.size(); }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  enum class Kind : uint8_t { kLimits, kDescriptor, kExposure, kKill, kKillAll, kAdjust, kShrink, kCheck };
  static constexpr int kGrowPhase = 2;
  struct Event {
    uint64_t cycle = 0;
    Kind kind = Kind::kCheck;
    int session = 0;
    int tpl_index = 0;
    RiskLimits limits;
    RiskDescriptor descriptor;
    RiskExposure exposure;
    RiskCounter counter = RiskCounter::kOpenBuy;
    uint64_t amount = 0;
    bool flag = false;
    int check = -1;
    // the template's slots without its bytes
    TemplateConfig tpl;
    Trigger trigger;
  };
  static int phase(Kind kind);
  int add(const Event& event);
  RiskState replay(uint64_t until, std::vector<RiskVerdict>& verdicts,
                   std::vector<std::string>& errors) const;

  std::vector<Event> events_;
  std::vector<int> check_events_;
  std::vector<RiskVerdict> verdicts_;
  RiskState final_;
  std::vector<std::string> errors_;
};

}  // namespace gsk
