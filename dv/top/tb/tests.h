#pragma once

#include <functional>
#include <map>
#include <string>

#include "../model/gsk_model.h"

#include "env.h"

namespace tb {

using TestFunction = bool (*)(Env&);

const std::map<std::string, TestFunction>& test_table();
// tests in other files add themselves here during static initialization
std::map<std::string, TestFunction>& added_tests();

class TopTest;
// after finish(), every aborted order is followed by an ACK of its session
// exactly when one is due, counted by kind
void expect_acks_after_aborts(TopTest& test, size_t& due, size_t& not_due);

// settings of the throughput and latency measurements, so that the same
// measurement runs with other features switched on
struct LoadOptions {
  // settings and templates before bring-up
  std::function<void(TopTest&)> configure;
  // after bring-up, false stops the test
  std::function<bool(TopTest&)> prepare;
  // every trigger before it is sent
  std::function<void(TopTest&, gsk::Trigger&)> shape;
  // after the scoreboard has run
  std::function<bool(TopTest&)> check;
  // the load of each port comes from its first session alone
  bool one_session_per_port = false;
  // latency cases: templates measured, all when empty, and a filter
  std::vector<int> templates;
  std::function<bool(int tpl, int patches)> take_case;
};

bool throughput_test(Env& env, const LoadOptions& options);
bool latency_test(Env& env, const LoadOptions& options);

}  // namespace tb
