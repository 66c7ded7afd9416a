#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "env.h"
#include "../model/gsk_model.h"

namespace tb {

// register programming of the block from a model configuration
class BlockDriver {
 public:
  explicit BlockDriver(Env& env) : env_(env) {}

  bool wait_init(uint64_t limit = 4096);
  void program_globals();
  bool write_template(int tpl, bool enable = true);
  bool install_session(int session);
  uint8_t session_command(int session, int operation);
  void stage_session(const gsk::SessionConfig& session);
  std::vector<int> post_stage_session(const gsk::SessionConfig& session);
  uint32_t ctrl_value() const;
  uint32_t counter(uint32_t address) { return env_.read(address); }
  bool expect_ok(uint8_t response, const std::string& what);

 private:
  Env& env_;
};

}  // namespace tb
