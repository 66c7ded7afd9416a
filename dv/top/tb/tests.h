#pragma once

#include <map>
#include <string>

#include "env.h"

namespace tb {

using TestFunction = bool (*)(Env&);

const std::map<std::string, TestFunction>& test_table();
// tests in other files add themselves here during static initialization
std::map<std::string, TestFunction>& added_tests();

}  // namespace tb
