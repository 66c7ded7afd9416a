#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "env.h"
#include "../model/gsk_model.h"
#include "../model/gsk_risk.h"

namespace tb {

// register programming of the block from a model configuration
class BlockDriver {
 public:
  explicit BlockDriver(Env& env) : env_(env) {}

  bool wait_init(uint64_t limit = 4096);
  // CAPS against the sizes the harness was built for
  bool expect_sizes();
  void program_globals();
  bool write_template(int tpl, bool enable = true);
  bool install_session(int session);
  uint8_t session_command(int session, int operation);
  void stage_session(const gsk::SessionConfig& session);
  std::vector<int> post_stage_session(const gsk::SessionConfig& session);
  uint32_t ctrl_value() const;
  uint32_t counter(uint32_t address) { return env_.read(address); }

  // risk window: staging registers, then one command that copies them
  void stage_limits(const gsk::RiskLimits& limits);
  void stage_descriptor(const gsk::RiskDescriptor& descriptor);
  void stage_exposure(const gsk::RiskExposure& exposure);
  void stage_adjust(uint64_t amount);
  uint8_t risk_command(gsk::RiskOp op, int index, int counter = 0);
  int post_risk_command(gsk::RiskOp op, int index, int counter = 0);
  void write_kill_bits(uint64_t bits);
  gsk::RiskExposure read_exposure(int session);
  bool expect_ok(uint8_t response, const std::string& what);

 private:
  Env& env_;
};

}  // namespace tb
