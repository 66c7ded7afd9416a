#pragma once

#include <map>
#include <string>

#include "env.h"

namespace tb {

using TestFunction = bool (*)(Env&);

const std::map<std::string, TestFunction>& test_table();

}  // namespace tb
